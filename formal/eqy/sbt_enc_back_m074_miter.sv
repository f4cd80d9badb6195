`define SBT_M074_SYNC(path) \
    assert (u_gate_fifo.path.sync_meta == u_gold_fifo.path.sync_meta); \
    assert (u_gate_fifo.path.sync_out == u_gold_fifo.path.sync_out); \
    assert (u_gate_fifo.path.d_last_step == u_gold_fifo.path.d_last_step);

module sbt_enc_back_m074_miter (
    core_tick,
    fabric_tick,
    rst_core_in_n,
    rst_fabric_in_n,
    cfg_hart,
    me_push,
    me_entry,
    bp_push,
    bp_data,
    front_idle,
    front_idle_pipe,
    ovf_count_gray,
    fifo_enable,
    frame_ready,
    evq_valid,
    evq_entry,
    evq_take,
    evq_empty,
    bq_valid,
    bq_payload,
    bq_take,
    bq_empty,
    evq_pop,
    bq_pop,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    be_idle
);

  // Shared include files declare more constants than the miter uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire core_tick;
  input wire fabric_tick;
  input wire rst_core_in_n;
  input wire rst_fabric_in_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire me_push;
  input wire [SBT_ME_W-1:0] me_entry;
  input wire [SBT_BQ_PUSH_W-1:0] bp_push;
  input wire [SBT_LANES*SBT_BP_W-1:0] bp_data;
  input wire front_idle;  // idle of the encoder front end
  input wire front_idle_pipe;  // the same without its queued entries
  input wire [SBT_FAB_OVF_COUNT_W-1:0] ovf_count_gray;
  input wire fifo_enable;
  input wire frame_ready;

  // OUTPUTS OF THE REMOVED UNITS
  input wire evq_valid;
  input wire [SBT_ME_W-1:0] evq_entry;
  input wire evq_take;
  input wire evq_empty;
  input wire bq_valid;
  input wire [SBT_BP_W-1:0] bq_payload;
  input wire bq_take;
  input wire bq_empty;
  input wire evq_pop;
  input wire bq_pop;
  input wire fifo_wr_valid;
  input wire [SBT_WORD_W-1:0] fifo_wr_data;
  input wire fifo_wr_entry;
  input wire be_idle;

  // CLOCKS AND RESETS
  // Each clock net becomes a load enable, as in the FIFO proofs. No ratio
  // monitor is bound, so every schedule of the two clocks is covered. Both
  // copies take their resets from the same two synchronizers.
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

  // CORE EDGES SINCE RESET
  reg [1:0] core_edges;  // saturates at 3

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_edges <= 2'd0;
    end else if (core_edges != 2'd3) begin
      core_edges <= core_edges + 2'd1;
    end
  end

  // GOLD AND GATE
  wire                      gold_hart_enable;
  wire                      gold_fabric_reset;
  wire [SBT_FAB_FREE_W-1:0] gold_fifo_free;
  wire                      gold_evq_take;
  wire                      gold_bq_take;
  wire                      gold_fifo_wr_valid;
  wire [    SBT_WORD_W-1:0] gold_fifo_wr_data;
  wire                      gold_fifo_wr_entry;
  wire                      gold_back_idle;
  wire                      gold_fifo_done;
  wire                      gold_frame_valid;
  wire [   SBT_FRAME_W-1:0] gold_frame_data;
  wire                      gold_frame_entry;
  wire [SBT_FAB_OVF_COUNT_W-1:0] gold_ovf_count;
  wire                      gate_hart_enable;
  wire                      gate_fabric_reset;
  wire [SBT_FAB_FREE_W-1:0] gate_fifo_free;
  wire                      gate_evq_take;
  wire                      gate_bq_take;
  wire                      gate_fifo_wr_valid;
  wire [    SBT_WORD_W-1:0] gate_fifo_wr_data;
  wire                      gate_fifo_wr_entry;
  wire                      gate_back_idle;
  wire                      gate_fifo_done;
  wire                      gate_frame_valid;
  wire [   SBT_FRAME_W-1:0] gate_frame_data;
  wire                      gate_frame_entry;
  wire [SBT_FAB_OVF_COUNT_W-1:0] gate_ovf_count;

  sbt_enc_back u_gold_back (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .cfg_data(7'd0),
      .hart_enable  (gold_hart_enable),
      .fabric_reset (gold_fabric_reset),
      .me_push      (me_push),
      .me_entry     (me_entry),
      .bp_push      (bp_push),
      .bp_data      (bp_data),
      .evq_take     (gold_evq_take),
      .bq_take      (gold_bq_take),
      .fifo_free    (gold_fifo_free),
      .fifo_wr_valid(gold_fifo_wr_valid),
      .fifo_wr_data (gold_fifo_wr_data),
      .fifo_wr_entry(gold_fifo_wr_entry),
      .dp_push(3'd0),
      .dp_data('0),
      .dp_take(),
      .data_idle(1'b1),
      .back_idle    (gold_back_idle)
  );

  sbt_enc_fifo u_gold_fifo (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .hart_enable   (gold_hart_enable),
      .fabric_reset  (gold_fabric_reset),
      .fifo_free     (gold_fifo_free),
      .fifo_wr_valid (gold_fifo_wr_valid),
      .fifo_wr_data  (gold_fifo_wr_data),
      .fifo_wr_entry (gold_fifo_wr_entry),
      .enc_idle      (front_idle && gold_back_idle),
      .enc_idle_front(front_idle_pipe),
      .back_idle     (gold_back_idle),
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

  sbt_enc_back_gate u_gate_back (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .cfg_data(7'd0),
      .hart_enable  (gate_hart_enable),
      .fabric_reset (gate_fabric_reset),
      .me_push      (me_push),
      .me_entry     (me_entry),
      .bp_push      (bp_push),
      .bp_data      (bp_data),
      .evq_take     (gate_evq_take),
      .bq_take      (gate_bq_take),
      .fifo_free    (gate_fifo_free),
      .fifo_wr_valid(gate_fifo_wr_valid),
      .fifo_wr_data (gate_fifo_wr_data),
      .fifo_wr_entry(gate_fifo_wr_entry),
      .dp_push(3'd0),
      .dp_data('0),
      .dp_take(),
      .data_idle(1'b1),
      .back_idle    (gate_back_idle)
  );

  sbt_enc_fifo u_gate_fifo (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .hart_enable   (gate_hart_enable),
      .fabric_reset  (gate_fabric_reset),
      .fifo_free     (gate_fifo_free),
      .fifo_wr_valid (gate_fifo_wr_valid),
      .fifo_wr_data  (gate_fifo_wr_data),
      .fifo_wr_entry (gate_fifo_wr_entry),
      .enc_idle      (front_idle && gate_back_idle),
      .enc_idle_front(front_idle_pipe),
      .back_idle     (gate_back_idle),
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

  // A late bit of a gate synchronizer resolves as its twin in gold does, and
  // both macros return the same word.
  assign u_gate_fifo.u_wr_bridge.u_sync.sync_late = u_gold_fifo.u_wr_bridge.u_sync.sync_late;
  assign u_gate_fifo.u_rd_bridge.u_sync.sync_late = u_gold_fifo.u_rd_bridge.u_sync.sync_late;
  assign u_gate_fifo.u_enable_sync.sync_late = u_gold_fifo.u_enable_sync.sync_late;
  assign u_gate_fifo.u_rd_ptr_sync.sync_late = u_gold_fifo.u_rd_ptr_sync.sync_late;
  assign u_gate_fifo.u_wr_ptr_sync.sync_late = u_gold_fifo.u_wr_ptr_sync.sync_late;
  assign u_gate_fifo.u_ack_sync.sync_late = u_gold_fifo.u_ack_sync.sync_late;
  assign u_gate_fifo.u_busy_sync.sync_late = u_gold_fifo.u_busy_sync.sync_late;
  assign u_gate_fifo.u_ovf_sync.sync_late = u_gold_fifo.u_ovf_sync.sync_late;
  assign u_gate_fifo.u_ram_even.u_macro.read_word = u_gold_fifo.u_ram_even.u_macro.read_word;
  assign u_gate_fifo.u_ram_odd.u_macro.read_word = u_gold_fifo.u_ram_odd.u_macro.read_word;

  // POWER-ON STATE
  // Flops without a reset start alike in both copies, except the gate's
  // idle flop, which is free.
  always @(*) begin
    if (step_zero) begin
      assume (u_gate_fifo.sbt_fifo_entry_flags == u_gold_fifo.sbt_fifo_entry_flags);
      assume (u_gate_fifo.sbt_fifo_rd_entry_s1 == u_gold_fifo.sbt_fifo_rd_entry_s1);
      assume (u_gate_fifo.sbt_fifo_stage_head == u_gold_fifo.sbt_fifo_stage_head);
      assume (u_gate_fifo.sbt_fifo_stage_head_entry == u_gold_fifo.sbt_fifo_stage_head_entry);
      assume (u_gate_fifo.sbt_fifo_stage_next == u_gold_fifo.sbt_fifo_stage_next);
      assume (u_gate_fifo.sbt_fifo_stage_next_entry == u_gold_fifo.sbt_fifo_stage_next_entry);
      assume (u_gate_fifo.u_wr_bridge.u_sync.d_last_step == u_gold_fifo.u_wr_bridge.u_sync.d_last_step);
      assume (u_gate_fifo.u_rd_bridge.u_sync.d_last_step == u_gold_fifo.u_rd_bridge.u_sync.d_last_step);
      assume (u_gate_fifo.u_enable_sync.d_last_step == u_gold_fifo.u_enable_sync.d_last_step);
      assume (u_gate_fifo.u_rd_ptr_sync.d_last_step == u_gold_fifo.u_rd_ptr_sync.d_last_step);
      assume (u_gate_fifo.u_wr_ptr_sync.d_last_step == u_gold_fifo.u_wr_ptr_sync.d_last_step);
      assume (u_gate_fifo.u_ack_sync.d_last_step == u_gold_fifo.u_ack_sync.d_last_step);
      assume (u_gate_fifo.u_busy_sync.d_last_step == u_gold_fifo.u_busy_sync.d_last_step);
      assume (u_gate_fifo.u_ovf_sync.d_last_step == u_gold_fifo.u_ovf_sync.d_last_step);
    end
  end

  // OUTPUTS
  // What the fabric, the front end and the removed units see.
  always @(*) begin
    assert (gate_fifo_done == gold_fifo_done);
    assert (gate_frame_valid == gold_frame_valid);
    assert (gate_frame_data == gold_frame_data);
    assert (gate_frame_entry == gold_frame_entry);
    assert (gate_ovf_count == gold_ovf_count);
    assert (gate_hart_enable == gold_hart_enable);
    assert (gate_fabric_reset == gold_fabric_reset);
    assert (gate_fifo_free == gold_fifo_free);
    assert (gate_evq_take == gold_evq_take);
    assert (gate_bq_take == gold_bq_take);
    assert (u_gate_back.sbt_eb_clear_q == u_gold_back.sbt_eb_clear_q);
    assert (u_gate_back.sbt_eb_dp_count == 5'd0 && u_gold_back.sbt_eb_dp_count == 5'd0);
  end

  // MACRO WRITE INPUTS
  always @(*) begin
    assert (u_gate_fifo.sbt_fifo_wr_store == u_gold_fifo.sbt_fifo_wr_store);
    assert (u_gate_fifo.sbt_fifo_wr_addr == u_gold_fifo.sbt_fifo_wr_addr);
    if (u_gold_fifo.sbt_fifo_wr_store) assert (gate_fifo_wr_data == gold_fifo_wr_data);
  end

  // THE WRITE SIDE STAYS DOWN
  // The write bridge needs more than 3 core edges out of reset to come up,
  // and the fabric reset to the encoder stays high until the second.
  always @(*) begin
    if (core_edges != 2'd3) begin
      assert (!u_gold_fifo.u_wr_bridge.bridge_up);
      assert (u_gold_fifo.u_wr_bridge.hold_count <= {2'd0, core_edges});
      assert (!gold_hart_enable);
      assert (gold_fifo_free == {SBT_FAB_FREE_W{1'b0}});
    end
    if (core_edges == 2'd0) begin
      assert (!u_gold_fifo.u_wr_bridge.u_sync.sync_meta[0]);
    end
    if (core_edges == 2'd0 || core_edges == 2'd1) begin
      assert (!u_gold_fifo.u_wr_bridge.u_sync.sync_out[0]);
      assert (gold_fabric_reset);
    end
  end

  // BUSY AND ACKNOWLEDGE FLAGS
  // The gate's idle can be low until the first core edge, so its busy and
  // acknowledge flags can be set for that one cycle. The read side only
  // samples either flag with the write side's up level, which is low then,
  // so it never acts on them.
  wire busy_meta_differs = u_gate_fifo.u_busy_sync.sync_meta != u_gold_fifo.u_busy_sync.sync_meta;
  wire busy_out_differs = u_gate_fifo.u_busy_sync.sync_out != u_gold_fifo.u_busy_sync.sync_out;
  wire busy_last_differs = u_gate_fifo.u_busy_sync.d_last_step != u_gold_fifo.u_busy_sync.d_last_step;
  wire ack_meta_differs = u_gate_fifo.u_ack_sync.sync_meta != u_gold_fifo.u_ack_sync.sync_meta;
  wire ack_out_differs = u_gate_fifo.u_ack_sync.sync_out != u_gold_fifo.u_ack_sync.sync_out;
  wire ack_last_differs = u_gate_fifo.u_ack_sync.d_last_step != u_gold_fifo.u_ack_sync.d_last_step;

  always @(*) begin
    if (u_gate_fifo.sbt_fifo_wr_busy != u_gold_fifo.sbt_fifo_wr_busy) begin
      assert (core_edges == 2'd1);
    end
    if (busy_last_differs) begin
      assert (core_edges != 2'd3);
      assert (!u_gold_fifo.u_rd_bridge.u_sync.d_last_step[0]);
    end
    if (busy_meta_differs) begin
      assert (!u_gold_fifo.u_rd_bridge.u_sync.sync_meta[0]);
    end
    if (busy_out_differs) begin
      assert (!u_gold_fifo.u_rd_bridge.u_sync.sync_out[0]);
    end

    if (u_gate_fifo.sbt_fifo_wr_ack != u_gold_fifo.sbt_fifo_wr_ack) begin
      assert (core_edges == 2'd1);
    end
    if (ack_last_differs) begin
      assert (core_edges != 2'd3);
      assert (!u_gold_fifo.u_rd_bridge.u_sync.d_last_step[0]);
    end
    if (ack_meta_differs) begin
      assert (!u_gold_fifo.u_rd_bridge.u_sync.sync_meta[0]);
    end
    if (ack_out_differs) begin
      assert (!u_gold_fifo.u_rd_bridge.u_sync.sync_out[0]);
    end
  end

  // STATE CORRESPONDENCE
  // The idle flop of the gate differs only until the first core edge, and
  // its copy in the FIFO only in the cycle after it.
  always @(*) begin
    if (core_edges != 2'd0) assert (gate_back_idle == gold_back_idle);
    if (u_gate_fifo.sbt_fifo_wr_back_idle != u_gold_fifo.sbt_fifo_wr_back_idle) begin
      assert (core_edges == 2'd1);
    end

    assert (u_gate_fifo.ovf_count == u_gold_fifo.ovf_count);
    assert (u_gate_fifo.sbt_fifo_wr_rd_ptr == u_gold_fifo.sbt_fifo_wr_rd_ptr);
    assert (u_gate_fifo.sbt_fifo_wr_ptr == u_gold_fifo.sbt_fifo_wr_ptr);
    assert (u_gate_fifo.sbt_fifo_wr_gray == u_gold_fifo.sbt_fifo_wr_gray);
    assert (u_gate_fifo.sbt_fifo_wr_free == u_gold_fifo.sbt_fifo_wr_free);
    assert (u_gate_fifo.sbt_fifo_entry_flags == u_gold_fifo.sbt_fifo_entry_flags);
    assert (u_gate_fifo.sbt_fifo_wr_drain_count == u_gold_fifo.sbt_fifo_wr_drain_count);
    assert (u_gate_fifo.sbt_fifo_wr_ptr_plus1 == u_gold_fifo.sbt_fifo_wr_ptr_plus1);
    assert (u_gate_fifo.sbt_fifo_wr_gray_plus1 == u_gold_fifo.sbt_fifo_wr_gray_plus1);
    assert (u_gate_fifo.sbt_fifo_wr_room_less0 == u_gold_fifo.sbt_fifo_wr_room_less0);
    assert (u_gate_fifo.sbt_fifo_wr_room_less1 == u_gold_fifo.sbt_fifo_wr_room_less1);
    assert (u_gate_fifo.sbt_fifo_wr_room_less2 == u_gold_fifo.sbt_fifo_wr_room_less2);
    assert (u_gate_fifo.sbt_fifo_wr_room_clear == u_gold_fifo.sbt_fifo_wr_room_clear);
    assert (u_gate_fifo.sbt_fifo_wr_room_clear_less1 == u_gold_fifo.sbt_fifo_wr_room_clear_less1);
    assert (u_gate_fifo.sbt_fifo_wr_wrote == u_gold_fifo.sbt_fifo_wr_wrote);
    assert (u_gate_fifo.sbt_fifo_wr_cleared == u_gold_fifo.sbt_fifo_wr_cleared);
    assert (u_gate_fifo.sbt_fifo_rd_ovf_gray_s3 == u_gold_fifo.sbt_fifo_rd_ovf_gray_s3);
    assert (u_gate_fifo.sbt_fifo_rd_wr_ptr == u_gold_fifo.sbt_fifo_rd_wr_ptr);
    assert (u_gate_fifo.sbt_fifo_rd_ptr == u_gold_fifo.sbt_fifo_rd_ptr);
    assert (u_gate_fifo.sbt_fifo_rd_gray == u_gold_fifo.sbt_fifo_rd_gray);
    assert (u_gate_fifo.sbt_fifo_rd_en_req == u_gold_fifo.sbt_fifo_rd_en_req);
    assert (u_gate_fifo.sbt_fifo_rd_valid_s1 == u_gold_fifo.sbt_fifo_rd_valid_s1);
    assert (u_gate_fifo.sbt_fifo_rd_entry_s1 == u_gold_fifo.sbt_fifo_rd_entry_s1);
    assert (u_gate_fifo.sbt_fifo_stage_count == u_gold_fifo.sbt_fifo_stage_count);
    assert (u_gate_fifo.sbt_fifo_stage_head == u_gold_fifo.sbt_fifo_stage_head);
    assert (u_gate_fifo.sbt_fifo_stage_head_entry == u_gold_fifo.sbt_fifo_stage_head_entry);
    assert (u_gate_fifo.sbt_fifo_stage_next == u_gold_fifo.sbt_fifo_stage_next);
    assert (u_gate_fifo.sbt_fifo_stage_next_entry == u_gold_fifo.sbt_fifo_stage_next_entry);
    assert (u_gate_fifo.u_wr_bridge.bridge_up == u_gold_fifo.u_wr_bridge.bridge_up);
    assert (u_gate_fifo.u_wr_bridge.bridge_seen == u_gold_fifo.u_wr_bridge.bridge_seen);
    assert (u_gate_fifo.u_wr_bridge.hold_count == u_gold_fifo.u_wr_bridge.hold_count);
    assert (u_gate_fifo.u_rd_bridge.bridge_up == u_gold_fifo.u_rd_bridge.bridge_up);
    assert (u_gate_fifo.u_rd_bridge.bridge_seen == u_gold_fifo.u_rd_bridge.bridge_seen);
    assert (u_gate_fifo.u_rd_bridge.hold_count == u_gold_fifo.u_rd_bridge.hold_count);
    `SBT_M074_SYNC(u_wr_bridge.u_sync)
    `SBT_M074_SYNC(u_rd_bridge.u_sync)
    `SBT_M074_SYNC(u_enable_sync)
    `SBT_M074_SYNC(u_rd_ptr_sync)
    `SBT_M074_SYNC(u_wr_ptr_sync)
    `SBT_M074_SYNC(u_ovf_sync)
  end

endmodule
