`define SBT_MITER_SYNC(path) \
    assert (u_gate.path.sync_meta == u_gold.path.sync_meta); \
    assert (u_gate.path.sync_out == u_gold.path.sync_out); \
    assert (u_gate.path.d_last_step == u_gold.path.d_last_step);

module sbt_fifo_miter (
    input wire        core_tick,
    input wire        fabric_tick,
    input wire        rst_core_in_n,
    input wire        rst_fabric_in_n,
    input wire        fifo_wr_valid,
    input wire [63:0] fifo_wr_data,
    input wire        fifo_wr_entry,
    input wire        enc_idle,
    input wire        enc_idle_front,
    input wire        back_idle,
    input wire [31:0] ovf_count_gray,
    input wire        fifo_enable,
    input wire        frame_ready
);

  // CLOCKS AND RESETS
  // Each clock net becomes a load enable, as in the FIFO proof. No ratio
  // monitor is bound, so every schedule of the two clocks is covered.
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
  // Both copies take the same inputs. Each macro stand-in returns a free
  // word, which the gate's bank takes from its twin in gold, and every
  // synchronizer of the gate resolves a late bit as its twin does.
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
      .fifo_wr_valid (fifo_wr_valid),
      .fifo_wr_data  (fifo_wr_data),
      .fifo_wr_entry (fifo_wr_entry),
      .enc_idle      (enc_idle),
      .enc_idle_front(enc_idle_front),
      .back_idle     (back_idle),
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
      .fifo_wr_valid (fifo_wr_valid),
      .fifo_wr_data  (fifo_wr_data),
      .fifo_wr_entry (fifo_wr_entry),
      .enc_idle      (enc_idle),
      .enc_idle_front(enc_idle_front),
      .back_idle     (back_idle),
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
  assign u_gate.u_ram_even.u_macro.read_word = u_gold.u_ram_even.u_macro.read_word;
  assign u_gate.u_ram_odd.u_macro.read_word = u_gold.u_ram_odd.u_macro.read_word;

  // POWER-ON STATE
  // Flops without reset power up alike in both copies. The flop that the
  // row changes starts free in the gate.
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

  // READ STAGE HISTORY
  // A fabric edge out of reset clears the read stage in both copies,
  // because the read side's view of the write side is still down then.
  reg fabric_loaded = 1'b0;

  always @(posedge step_clock) begin
    if (!rst_fabric_n) begin
      fabric_loaded <= 1'b0;
    end else if (fabric_tick) begin
      fabric_loaded <= 1'b1;
    end
  end

  // OUTPUTS
  // Frame data is compared while a frame is offered, which is when the
  // funnel can take it.
  always @(*) begin
    assert (gate_hart_enable == gold_hart_enable);
    assert (gate_fabric_reset == gold_fabric_reset);
    assert (gate_fifo_free == gold_fifo_free);
    assert (gate_fifo_done == gold_fifo_done);
    assert (gate_frame_valid == gold_frame_valid);
    if (gold_frame_valid) begin
      assert (gate_frame_data == gold_frame_data);
      assert (gate_frame_entry == gold_frame_entry);
    end
    assert (gate_ovf_count == gold_ovf_count);
  end

  // STATE CORRESPONDENCE
  // These strengthen the induction. Every flop of the two copies matches,
  // except the valid of the frame at the macro outputs, which the gate keeps
  // through a fabric reset and clears at the first fabric edge after it,
  // and the stager flops that its stale frame can load in that edge while
  // the stager counts none.
  always @(*) begin
    assert (u_gate.ovf_count == u_gold.ovf_count);
    assert (u_gate.sbt_fifo_wr_rd_ptr == u_gold.sbt_fifo_wr_rd_ptr);
    assert (u_gate.sbt_fifo_wr_ptr == u_gold.sbt_fifo_wr_ptr);
    assert (u_gate.sbt_fifo_wr_gray == u_gold.sbt_fifo_wr_gray);
    assert (u_gate.sbt_fifo_wr_free == u_gold.sbt_fifo_wr_free);
    assert (u_gate.sbt_fifo_entry_flags == u_gold.sbt_fifo_entry_flags);
    assert (u_gate.sbt_fifo_wr_drain_count == u_gold.sbt_fifo_wr_drain_count);
    assert (u_gate.sbt_fifo_wr_busy == u_gold.sbt_fifo_wr_busy);
    assert (u_gate.sbt_fifo_wr_ack == u_gold.sbt_fifo_wr_ack);
    assert (u_gate.sbt_fifo_wr_back_idle == u_gold.sbt_fifo_wr_back_idle);
    assert (u_gate.sbt_fifo_wr_ptr_plus1 == u_gold.sbt_fifo_wr_ptr_plus1);
    assert (u_gate.sbt_fifo_wr_gray_plus1 == u_gold.sbt_fifo_wr_gray_plus1);
    assert (u_gate.sbt_fifo_wr_room_less0 == u_gold.sbt_fifo_wr_room_less0);
    assert (u_gate.sbt_fifo_wr_room_less1 == u_gold.sbt_fifo_wr_room_less1);
    assert (u_gate.sbt_fifo_wr_room_less2 == u_gold.sbt_fifo_wr_room_less2);
    assert (u_gate.sbt_fifo_wr_room_clear == u_gold.sbt_fifo_wr_room_clear);
    assert (u_gate.sbt_fifo_wr_room_clear_less1 == u_gold.sbt_fifo_wr_room_clear_less1);
    assert (u_gate.sbt_fifo_wr_wrote == u_gold.sbt_fifo_wr_wrote);
    assert (u_gate.sbt_fifo_wr_cleared == u_gold.sbt_fifo_wr_cleared);
    assert (u_gate.sbt_fifo_rd_ovf_gray_s3 == u_gold.sbt_fifo_rd_ovf_gray_s3);
    assert (u_gate.sbt_fifo_rd_wr_ptr == u_gold.sbt_fifo_rd_wr_ptr);
    assert (u_gate.sbt_fifo_rd_ptr == u_gold.sbt_fifo_rd_ptr);
    assert (u_gate.sbt_fifo_rd_gray == u_gold.sbt_fifo_rd_gray);
    assert (u_gate.sbt_fifo_rd_en_req == u_gold.sbt_fifo_rd_en_req);
    assert (u_gate.sbt_fifo_rd_entry_s1 == u_gold.sbt_fifo_rd_entry_s1);
    assert (u_gate.sbt_fifo_stage_count == u_gold.sbt_fifo_stage_count);
    assert (u_gold.sbt_fifo_stage_count != 2'd3);
    if (u_gold.sbt_fifo_stage_count != 2'd0) begin
      assert (u_gate.sbt_fifo_stage_head == u_gold.sbt_fifo_stage_head);
      assert (u_gate.sbt_fifo_stage_head_entry == u_gold.sbt_fifo_stage_head_entry);
    end
    if (u_gold.sbt_fifo_stage_count == 2'd2) begin
      assert (u_gate.sbt_fifo_stage_next == u_gold.sbt_fifo_stage_next);
      assert (u_gate.sbt_fifo_stage_next_entry == u_gold.sbt_fifo_stage_next_entry);
    end
    assert (u_gate.u_wr_bridge.bridge_up == u_gold.u_wr_bridge.bridge_up);
    assert (u_gate.u_wr_bridge.bridge_seen == u_gold.u_wr_bridge.bridge_seen);
    assert (u_gate.u_wr_bridge.hold_count == u_gold.u_wr_bridge.hold_count);
    assert (u_gate.u_rd_bridge.bridge_up == u_gold.u_rd_bridge.bridge_up);
    assert (u_gate.u_rd_bridge.bridge_seen == u_gold.u_rd_bridge.bridge_seen);
    assert (u_gate.u_rd_bridge.hold_count == u_gold.u_rd_bridge.hold_count);
    `SBT_MITER_SYNC(u_wr_bridge.u_sync)
    `SBT_MITER_SYNC(u_rd_bridge.u_sync)
    `SBT_MITER_SYNC(u_enable_sync)
    `SBT_MITER_SYNC(u_rd_ptr_sync)
    `SBT_MITER_SYNC(u_wr_ptr_sync)
    `SBT_MITER_SYNC(u_ack_sync)
    `SBT_MITER_SYNC(u_busy_sync)
    `SBT_MITER_SYNC(u_ovf_sync)

    // Reset clears the gold read stage, and it keeps its reset value until
    // the first fabric edge after the reset, when the gate's is cleared too.
    if (!fabric_loaded) begin
      assert (!u_gold.sbt_fifo_rd_valid_s1);
      assert (u_gold.sbt_fifo_stage_count == 2'd0);
      assert (!u_gold.sbt_fifo_rd_peer_up);
    end
    if (fabric_loaded && rst_fabric_n) begin
      assert (u_gate.sbt_fifo_rd_valid_s1 == u_gold.sbt_fifo_rd_valid_s1);
    end
  end

endmodule
