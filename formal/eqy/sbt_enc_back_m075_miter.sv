// Encoder back-end unit of M075 against the mutated copy, queues removed.

module sbt_enc_back_m075_miter (
    clk_core,
    rst_core_n,
    cfg_hart,
    hart_enable,
    fabric_reset,
    me_push,
    me_entry,
    bp_push,
    bp_data,
    fifo_free,
    evq_valid,
    evq_entry,
    evq_take,
    evq_empty,
    bq_valid,
    bq_payload,
    bq_take,
    bq_empty
);

  // Shared include files declare more constants than the miter uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire hart_enable;
  input wire fabric_reset;
  input wire me_push;
  input wire [SBT_ME_W-1:0] me_entry;
  input wire [SBT_BQ_PUSH_W-1:0] bp_push;
  input wire [SBT_LANES*SBT_BP_W-1:0] bp_data;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;

  // OUTPUTS OF THE REMOVED QUEUES
  input wire evq_valid;
  input wire [SBT_ME_W-1:0] evq_entry;
  input wire evq_take;
  input wire evq_empty;
  input wire bq_valid;
  input wire [SBT_BP_W-1:0] bq_payload;
  input wire bq_take;
  input wire bq_empty;

  // GOLD AND GATE
  wire gold_evq_take;
  wire gold_bq_take;
  wire gold_fifo_wr_valid;
  wire [SBT_WORD_W-1:0] gold_fifo_wr_data;
  wire gold_fifo_wr_entry;
  wire gold_back_idle;
  wire gate_evq_take;
  wire gate_bq_take;
  wire gate_fifo_wr_valid;
  wire [SBT_WORD_W-1:0] gate_fifo_wr_data;
  wire gate_fifo_wr_entry;
  wire gate_back_idle;

  sbt_enc_back u_gold (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .cfg_data(7'd0),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .me_push      (me_push),
      .me_entry     (me_entry),
      .bp_push      (bp_push),
      .bp_data      (bp_data),
      .evq_take     (gold_evq_take),
      .bq_take      (gold_bq_take),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(gold_fifo_wr_valid),
      .fifo_wr_data (gold_fifo_wr_data),
      .fifo_wr_entry(gold_fifo_wr_entry),
      .dp_push(3'd0),
      .dp_data('0),
      .dp_take(),
      .data_idle(1'b1),
      .back_idle    (gold_back_idle)
  );

  sbt_enc_back_gate u_gate (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .cfg_data(7'd0),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .me_push      (me_push),
      .me_entry     (me_entry),
      .bp_push      (bp_push),
      .bp_data      (bp_data),
      .evq_take     (gate_evq_take),
      .bq_take      (gate_bq_take),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(gate_fifo_wr_valid),
      .fifo_wr_data (gate_fifo_wr_data),
      .fifo_wr_entry(gate_fifo_wr_entry),
      .dp_push(3'd0),
      .dp_data('0),
      .dp_take(),
      .data_idle(1'b1),
      .back_idle    (gate_back_idle)
  );

  // RESET
  reg step_zero = 1'b1;
  reg [1:0] core_edges;  // since reset, saturates at 3
  reg [2:0] settle;  // edges since the back ends last saw a clear, saturates at 6

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_edges <= 2'd0;
      settle <= 3'd0;
    end else begin
      if (core_edges != 2'd3) core_edges <= core_edges + 2'd1;
      if (u_gold.sbt_eb_clear_q || u_gate.sbt_eb_clear_q) begin
        settle <= 3'd0;
      end else if (settle != 3'd6) begin
        settle <= settle + 3'd1;
      end
    end
  end

  // INPUTS FROM THE FIFO AND THE QUEUES
  // The FIFO reset lemma proves that the FIFO holds fabric_reset high until
  // the second core edge out of reset, and the queue task below that no
  // queue head is valid until the first.
  always @(*) begin
    if (step_zero) assume (!rst_core_n);
    if (core_edges == 2'd0 || core_edges == 2'd1) assume (fabric_reset);
    if (core_edges == 2'd0) assume (!evq_valid && !bq_valid);
  end

`define BOTH(name) (u_gold.name == u_gate.name)
`define BE(name) (u_gold.u_backend.name == u_gate.u_backend.name)
`define ADDR(name) (u_gold.u_backend.u_addr.g_op[0].name == u_gate.u_backend.u_addr.g_op[0].name && \
    u_gold.u_backend.u_addr.g_op[1].name == u_gate.u_backend.u_addr.g_op[1].name)
`define JTC(name) (u_gold.u_backend.u_jtc.name == u_gate.u_backend.u_jtc.name)
`define FORMER(name) (u_gold.u_backend.u_former.name == u_gate.u_backend.u_former.name)
`define PACKER(name) (u_gold.u_backend.u_packer.name == u_gate.u_backend.u_packer.name)

  // FLOPS WITH A RESET
  // The first core edge out of reset meets a clear in the gate only, and the
  // two that follow meet one in both copies.
  wire same_back_control = `BE(sbt_be_enable_q) && `BE(sbt_be_va_code) && `BE(sbt_be_bmap) &&
      `BE(sbt_be_jtc_code) && `BE(sbt_be_ras) && `BE(sbt_be_skid_valid) && `BE(sbt_be_valid_s1) &&
      `BE(sbt_be_valid_s2) && `BE(sbt_be_valid_s3) && `BE(sbt_be_valid_s4) && `BE(sbt_be_barrier_s1) &&
      `BE(sbt_be_last_s1) && `BE(sbt_be_sent_s1) && `BE(sbt_be_first_s2) && `BE(sbt_be_first_s3) &&
      `BE(sbt_be_first_s4) && `BE(sbt_be_last_s2) && `BE(sbt_be_last_s3) && `BE(sbt_be_last_s4);
  wire same_unit_control = `ADDR(sbt_addr_valid_s2) && `ADDR(sbt_addr_valid_s3) &&
      `ADDR(sbt_addr_valid_s4) && `BE(u_addr.sbt_addr_ref_q) && `JTC(sbt_jtc_pass_clear_s2) &&
      `JTC(sbt_jtc_valid_s2) && `JTC(sbt_jtc_prev_index_q) && `JTC(sbt_jtc_prev_write_q) &&
      `JTC(sbt_jtc_ptr_q) && `JTC(sbt_jtc_valid_q) && `JTC(op_index_s3) && `JTC(op_hit_s3);
  wire same_former_control = `FORMER(sbt_former_skid_valid) && `FORMER(sbt_former_slice_q) &&
      `FORMER(sbt_former_next_q) && `FORMER(sbt_former_remain_s5) && `FORMER(sbt_former_bar_ahead_s5) &&
      `FORMER(sbt_former_finish_s5) && `FORMER(sbt_former_have_s5) && `FORMER(sbt_former_valid_s5) &&
      `FORMER(sbt_former_later_cnt_q) && `FORMER(sbt_former_later_bits_q) &&
      `FORMER(sbt_former_map_sent_q) && `FORMER(beat_valid);
  wire same_packer = `PACKER(sbt_packer_wr_prev_q) && `PACKER(sbt_packer_wr_valid_q) &&
      `PACKER(sbt_packer_free3_q) && `PACKER(sbt_packer_free2_q) && `PACKER(sbt_packer_free1_q) &&
      `PACKER(sbt_packer_pad_q) && `PACKER(sbt_packer_odd_q) && `PACKER(sbt_packer_entry_q) &&
      `PACKER(sbt_packer_carry_q) && `PACKER(sbt_packer_mask_q) && `PACKER(sbt_packer_wr_entry_q) &&
      `PACKER(sbt_packer_wr_data_q);

  // FLOPS WITHOUT A RESET
  // Those written only under a valid bit match at every step. The pipeline
  // registers load on every advance, which gold alone takes in the window,
  // and match again once the stage has advanced from a cleared pipeline.
  reg same_cache;
  reg same_cache_compare;
  reg same_former_arrays;
  integer index;

  always @(*) begin
    same_cache = 1'b1;
    for (index = 0; index < SBT_BE_JTC_ENTRIES; index = index + 1) begin
      same_cache = same_cache &&
          (u_gold.u_backend.u_jtc.sbt_jtc_entry_q[index] == u_gate.u_backend.u_jtc.sbt_jtc_entry_q[index]);
    end
    same_cache_compare = 1'b1;
    for (index = 0; index < SBT_BE_LANES; index = index + 1) begin
      same_cache_compare = same_cache_compare &&
          (u_gold.u_backend.u_jtc.sbt_jtc_eq_entry_s2[index] == u_gate.u_backend.u_jtc.sbt_jtc_eq_entry_s2[index]) &&
          (u_gold.u_backend.u_jtc.sbt_jtc_eq_prev_s2[index] == u_gate.u_backend.u_jtc.sbt_jtc_eq_prev_s2[index]);
    end
    same_former_arrays = 1'b1;
    for (index = 0; index < SBT_BE_CANDS; index = index + 1) begin
      same_former_arrays = same_former_arrays &&
          (u_gold.u_backend.u_former.sbt_former_len_s5[index] == u_gate.u_backend.u_former.sbt_former_len_s5[index]);
    end
    for (index = 0; index < SBT_BE_LANES; index = index + 1) begin
      same_former_arrays = same_former_arrays &&
          (u_gold.u_backend.u_former.sbt_former_tgt_s5[index] == u_gate.u_backend.u_former.sbt_former_tgt_s5[index]);
    end
  end

  wire same_s2 = `BE(sbt_be_flush_s2) && `BE(sbt_be_lanes_s2) && `BE(sbt_be_ctrl_s2) && `BE(sbt_be_map_s2) &&
      `BE(sbt_be_map_count_s2) && `BE(sbt_be_op_lane_s2) && `BE(sbt_be_payload_s2) &&
      `ADDR(sbt_addr_target_s2) && `ADDR(sbt_addr_ref_s2) && `JTC(sbt_jtc_target_s2) &&
      `JTC(sbt_jtc_lookup_s2) && `JTC(sbt_jtc_clear_s2) && `JTC(sbt_jtc_eq_pair_s2);
  wire same_s3 = `BE(sbt_be_flush_s3) && `BE(sbt_be_lanes_s3) && `BE(sbt_be_ctrl_s3) && `BE(sbt_be_map_s3) &&
      `BE(sbt_be_map_count_s3) && `BE(sbt_be_op_lane_s3) && `BE(sbt_be_payload_s3) &&
      `ADDR(sbt_addr_low_s3) && `ADDR(sbt_addr_carry_s3) && `ADDR(sbt_addr_target_hi_s3) &&
      `ADDR(sbt_addr_ref_hi_s3) && `ADDR(sbt_addr_xor_s3) && same_cache_compare;
  wire same_s4 = `BE(sbt_be_flush_s4) && `BE(sbt_be_lanes_s4) && `BE(sbt_be_ctrl_s4) && `BE(sbt_be_map_s4) &&
      `BE(sbt_be_map_count_s4) && `BE(sbt_be_op_lane_s4) && `BE(sbt_be_payload_s4) &&
      `BE(sbt_be_op_hit_s4) && `BE(sbt_be_op_index_s4) && `ADDR(sbt_addr_delta_s4) && `ADDR(sbt_addr_xor_s4);
  wire same_s5 = `BE(sbt_be_skid) && `FORMER(sbt_former_flush_s5) && `FORMER(sbt_former_total_s5) &&
      `FORMER(sbt_former_cvalid_s5) && `FORMER(sbt_former_rank_s5) && `FORMER(sbt_former_aligned_s5) &&
      `FORMER(sbt_former_pmap_first_s5) && `FORMER(sbt_former_pmap_nibble_s5) &&
      `FORMER(sbt_former_pmap_cnt_s5) && `FORMER(sbt_former_jcnt_s5) && `FORMER(sbt_former_bar_s5) &&
      `FORMER(sbt_former_wide_s5) && `FORMER(sbt_former_map_first_s5) &&
      `FORMER(sbt_former_map_nibble_s5) && same_former_arrays;
  wire same_beat = `FORMER(beat_data) && `FORMER(beat_count) && `FORMER(beat_align) && `FORMER(beat_flush);
  wire same_former_skid = !u_gold.u_backend.u_former.sbt_former_skid_valid || `FORMER(sbt_former_skid);

  // OUTPUTS
  wire same_ports = (gate_evq_take == gold_evq_take) && (gate_bq_take == gold_bq_take) &&
      (gate_fifo_wr_valid == gold_fifo_wr_valid) && (gate_fifo_wr_data == gold_fifo_wr_data) &&
      (gate_fifo_wr_entry == gold_fifo_wr_entry) && (gate_back_idle == gold_back_idle) &&
      `BOTH(sbt_eb_evq_pop) && `BOTH(sbt_eb_bq_pop);

  // POWER-ON STATE
  // Flops without a reset start alike in both copies.
  always @(*) begin
    if (step_zero) begin
      assume (`BE(sbt_be_entry_s1) && same_cache && same_s2 && same_s3 && same_s4 && same_s5 && same_beat);
      assume (`FORMER(sbt_former_skid) && `PACKER(sbt_packer_wr_entry_q) && `PACKER(sbt_packer_wr_data_q));
    end
  end

  // PROPERTIES
  always @(*) begin
    assert (same_ports);
    assert (u_gold.sbt_eb_dp_count == 5'd0 && u_gate.sbt_eb_dp_count == 5'd0);
    assert (u_gold.u_backend.sbt_be_data_config == 8'd0 && u_gate.u_backend.sbt_be_data_config == 8'd0);
    assert (!u_gold.u_backend.u_former.sbt_former_token_q && !u_gate.u_backend.u_former.sbt_former_token_q);
    assert (!u_gold.u_backend.u_former.sbt_former_data_full_q &&
            !u_gate.u_backend.u_former.sbt_former_data_full_q);
    if (core_edges != 2'd0) assert (`BOTH(sbt_eb_clear_q));
    if (core_edges != 2'd1) begin
      assert (same_back_control && same_unit_control && same_former_control);
    end
    assert (same_packer);
    assert (`BE(sbt_be_entry_s1) && same_cache);
    assert (same_former_skid);

    // Reset and each clear leave every stage empty, and the first three
    // core edges out of reset meet a clear.
    if (core_edges == 2'd0) begin
      assert (settle == 3'd0);
      assert (!u_gold.sbt_eb_clear_q && u_gate.sbt_eb_clear_q);
    end
    if (core_edges == 2'd1 || core_edges == 2'd2) begin
      assert (settle == 3'd0);
      assert (u_gold.sbt_eb_clear_q);
    end
    if (settle == 3'd0) begin
      assert (!u_gold.u_backend.sbt_be_skid_valid && !u_gold.u_backend.u_former.sbt_former_valid_s5);
      assert (!u_gold.u_backend.u_former.beat_valid && !u_gold.u_backend.u_former.sbt_former_skid_valid);
      assert (!u_gold.u_backend.u_packer.sbt_packer_wr_valid_q && !u_gold.u_backend.u_packer.sbt_packer_wr_prev_q);
      assert (!u_gold.u_backend.u_packer.sbt_packer_pad_q);
      assert (u_gold.u_backend.u_packer.sbt_packer_mask_q == {SBT_BE_CARRY_BYTES{1'b0}});
    end

    // A cleared pipeline fills one stage an edge.
    if (settle < 3'd1) assert (!u_gold.u_backend.sbt_be_valid_s1);
    if (settle < 3'd2) begin
      assert (!u_gold.u_backend.sbt_be_valid_s2 && !u_gold.u_backend.u_jtc.sbt_jtc_valid_s2);
      assert (!u_gold.u_backend.u_addr.g_op[0].sbt_addr_valid_s2);
      assert (!u_gold.u_backend.u_addr.g_op[1].sbt_addr_valid_s2);
    end
    if (settle < 3'd3) begin
      assert (!u_gold.u_backend.sbt_be_valid_s3);
      assert (!u_gold.u_backend.u_addr.g_op[0].sbt_addr_valid_s3);
      assert (!u_gold.u_backend.u_addr.g_op[1].sbt_addr_valid_s3);
    end
    if (settle < 3'd4) begin
      assert (!u_gold.u_backend.sbt_be_valid_s4);
      assert (!u_gold.u_backend.u_addr.g_op[0].sbt_addr_valid_s4);
      assert (!u_gold.u_backend.u_addr.g_op[1].sbt_addr_valid_s4);
    end
    if (settle < 3'd5) begin
      assert (!u_gold.u_backend.sbt_be_skid_valid);
      assert (!u_gold.u_backend.u_former.sbt_former_valid_s5);
    end
    if (settle < 3'd6) assert (!u_gold.u_backend.u_former.beat_valid);
    if (settle >= 3'd1) assert (same_s2);
    if (settle >= 3'd2) assert (same_s3);
    if (settle >= 3'd3) assert (same_s4);
    if (settle >= 3'd4) assert (same_s5);
    if (settle >= 3'd5) assert (same_beat);
  end

`undef BOTH
`undef BE
`undef ADDR
`undef JTC
`undef FORMER
`undef PACKER

endmodule
