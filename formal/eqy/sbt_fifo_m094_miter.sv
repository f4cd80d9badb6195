// Encoder FIFO with the original and with the mutated reset bridges of M094, on both clocks.

module sbt_fifo_m094_miter (
    input wire        core_tick,
    input wire        fabric_tick,
    input wire        rst_core_in_n,
    input wire        rst_fabric_in_n,
    input wire [31:0] ovf_count_gray,
    input wire        fifo_enable,
    input wire        frame_ready
);

  // CLOCKS AND RESETS
  // Each clock net becomes a load enable, as in the FIFO proof, and two
  // tick-ratio monitors hold the fabric to core ratio to the specified 0.4
  // to 2.5 at any phase.
  wire step_clock = 1'b1;
  wire clk_core = core_tick;
  wire clk_fabric = fabric_tick;
  wire rst_core_n;
  wire rst_fabric_n;
  reg  step_zero = 1'b1;

  always @(posedge step_clock) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    assume (core_tick || fabric_tick);
    if (step_zero) assume (!rst_core_in_n && !rst_fabric_in_n);
  end

  sbt_tick_ratio #(
      .WINDOW(2),
      .LIMIT (5)
  ) u_fabric_in_core (
      .step_clock    (step_clock),
      .reference_tick(core_tick),
      .other_tick    (fabric_tick)
  );

  sbt_tick_ratio #(
      .WINDOW(2),
      .LIMIT (5)
  ) u_core_in_fabric (
      .step_clock    (step_clock),
      .reference_tick(fabric_tick),
      .other_tick    (core_tick)
  );

  sbt_reset_sync u_core_reset (
      .clk      (clk_core),
      .rst_in_n (rst_core_in_n),
      .rst_out_n(rst_core_n)
  );

  sbt_reset_sync u_fabric_reset (
      .clk      (clk_fabric),
      .rst_in_n (rst_fabric_in_n),
      .rst_out_n(rst_fabric_n)
  );

  // GOLD AND GATE
  // The encoder is idle and writes nothing, so only the handshake moves.
  // Every synchronizer of the gate resolves a late bit as its twin in the
  // gold copy does.
  wire         gold_hart_enable;
  wire         gold_fabric_reset;
  wire [  7:0] gold_fifo_free;
  wire         gold_fifo_done;
  wire         gold_frame_valid;
  wire [127:0] gold_frame_data;
  wire         gold_frame_entry;
  wire [ 31:0] gold_ovf_count;
  wire         gate_hart_enable;
  wire         gate_fabric_reset;
  wire [  7:0] gate_fifo_free;
  wire         gate_fifo_done;
  wire         gate_frame_valid;
  wire [127:0] gate_frame_data;
  wire         gate_frame_entry;
  wire [ 31:0] gate_ovf_count;

  sbt_enc_fifo u_gold (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .hart_enable   (gold_hart_enable),
      .fabric_reset  (gold_fabric_reset),
      .fifo_free     (gold_fifo_free),
      .fifo_wr_valid (1'b0),
      .fifo_wr_data  (64'd0),
      .fifo_wr_entry (1'b0),
      .enc_idle      (1'b1),
      .enc_idle_front(1'b1),
      .back_idle     (1'b1),
      .ovf_count_gray(ovf_count_gray),
      .clk_fabric    (clk_fabric),
      .rst_fabric_n  (rst_fabric_n),
      .fifo_enable   (fifo_enable),
      .fifo_done     (gold_fifo_done),
      .frame_valid   (gold_frame_valid),
      .frame_ready   (frame_ready),
      .frame_data    (gold_frame_data),
      .frame_entry   (gold_frame_entry),
      .ovf_count     (gold_ovf_count)
  );

  sbt_enc_fifo_gate u_gate (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .hart_enable   (gate_hart_enable),
      .fabric_reset  (gate_fabric_reset),
      .fifo_free     (gate_fifo_free),
      .fifo_wr_valid (1'b0),
      .fifo_wr_data  (64'd0),
      .fifo_wr_entry (1'b0),
      .enc_idle      (1'b1),
      .enc_idle_front(1'b1),
      .back_idle     (1'b1),
      .ovf_count_gray(ovf_count_gray),
      .clk_fabric    (clk_fabric),
      .rst_fabric_n  (rst_fabric_n),
      .fifo_enable   (fifo_enable),
      .fifo_done     (gate_fifo_done),
      .frame_valid   (gate_frame_valid),
      .frame_ready   (frame_ready),
      .frame_data    (gate_frame_data),
      .frame_entry   (gate_frame_entry),
      .ovf_count     (gate_ovf_count)
  );

  assign u_gate.u_wr_bridge.u_sync.sync_late = u_gold.u_wr_bridge.u_sync.sync_late;
  assign u_gate.u_rd_bridge.u_sync.sync_late = u_gold.u_rd_bridge.u_sync.sync_late;
  assign u_gate.u_enable_sync.sync_late = u_gold.u_enable_sync.sync_late;
  assign u_gate.u_rd_ptr_sync.sync_late = u_gold.u_rd_ptr_sync.sync_late;
  assign u_gate.u_wr_ptr_sync.sync_late = u_gold.u_wr_ptr_sync.sync_late;
  assign u_gate.u_ack_sync.sync_late = u_gold.u_ack_sync.sync_late;
  assign u_gate.u_busy_sync.sync_late = u_gold.u_busy_sync.sync_late;
  assign u_gate.u_ovf_sync.sync_late = u_gold.u_ovf_sync.sync_late;

  // POWER-ON STATE
  always @(*) begin
    if (step_zero) begin
      assume (u_gate.sbt_fifo_entry_flags == u_gold.sbt_fifo_entry_flags);
      assume (u_gate.sbt_fifo_rd_entry_s1 == u_gold.sbt_fifo_rd_entry_s1);
      assume (u_gate.sbt_fifo_stage_head == u_gold.sbt_fifo_stage_head);
      assume (u_gate.sbt_fifo_stage_head_entry == u_gold.sbt_fifo_stage_head_entry);
      assume (u_gate.sbt_fifo_stage_next == u_gold.sbt_fifo_stage_next);
      assume (u_gate.sbt_fifo_stage_next_entry == u_gold.sbt_fifo_stage_next_entry);
      assume (u_gate.u_wr_bridge.u_sync.d_last_step == u_gold.u_wr_bridge.u_sync.d_last_step);
      assume (u_gate.u_rd_bridge.u_sync.d_last_step == u_gold.u_rd_bridge.u_sync.d_last_step);
      assume (u_gate.u_enable_sync.d_last_step == u_gold.u_enable_sync.d_last_step);
      assume (u_gate.u_rd_ptr_sync.d_last_step == u_gold.u_rd_ptr_sync.d_last_step);
      assume (u_gate.u_wr_ptr_sync.d_last_step == u_gold.u_wr_ptr_sync.d_last_step);
      assume (u_gate.u_ack_sync.d_last_step == u_gold.u_ack_sync.d_last_step);
      assume (u_gate.u_busy_sync.d_last_step == u_gold.u_busy_sync.d_last_step);
      assume (u_gate.u_ovf_sync.d_last_step == u_gold.u_ovf_sync.d_last_step);
    end
  end

  // LEGAL INPUTS
  // The enable and ready come from fabric-domain flops and the overflow
  // count from a core-domain flop, so each changes only after an edge of its
  // own clock and is cleared while its domain is in reset. The count is gray
  // coded and steps by one code at a time.
  reg last_core_tick = 1'b0;
  reg last_fabric_tick = 1'b0;
  reg last_enable = 1'b0;
  reg last_ready = 1'b0;
  reg [31:0] last_ovf_count_gray = 32'd0;
  wire [31:0] ovf_count_change = ovf_count_gray ^ last_ovf_count_gray;

  always @(posedge step_clock) begin
    last_core_tick <= core_tick;
    last_fabric_tick <= fabric_tick;
    last_enable <= fifo_enable;
    last_ready <= frame_ready;
    last_ovf_count_gray <= ovf_count_gray;
  end

  always @(*) begin
    if (!step_zero && !last_fabric_tick) begin
      assume (fifo_enable == last_enable);
      assume (frame_ready == last_ready);
    end
    if (!rst_fabric_n) assume (!fifo_enable && !frame_ready);
    if (!step_zero && !last_core_tick) assume (ovf_count_change == 32'd0);
    assume ((ovf_count_change & (ovf_count_change - 32'd1)) == 32'd0);
    if (!rst_core_n) assume (ovf_count_gray == 32'd0);
  end

  // PORTS THAT DIFFER
  // Each is reached after a short reset of one domain alone.
  always @(*) begin
    cover (gate_hart_enable != gold_hart_enable);
    cover (gate_fifo_done != gold_fifo_done);
    cover (gate_ovf_count != gold_ovf_count);
  end

endmodule
