// Back end, compressor and former of M040 against the mutated copy, from reset.

module sbt_backend_m040_miter (
    clk_core,
    rst_core_n,
    cfg_hart,
    hart_enable,
    fabric_reset,
    evq_valid,
    evq_entry,
    bq_valid,
    bq_payload,
    fifo_free,
    jtc_op_hit_s3,
    jtc_op_index_s3,
    packer_beat_ready,
    packer_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OPS = SBT_BE_LANES;
  localparam IDX_W = SBT_BE_LANE_IDX_W;
  localparam RANK_W = SBT_BE_PKT_IDX_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire hart_enable;
  input wire fabric_reset;
  input wire evq_valid;
  input wire [SBT_ME_W-1:0] evq_entry;
  input wire bq_valid;
  input wire [SBT_BP_W-1:0] bq_payload;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;

  // The proof script removes the cache and the packer from both copies and
  // drives their outputs in both from these inputs.
  input wire [OPS-1:0] jtc_op_hit_s3;
  input wire [OPS*SBT_BE_JTC_IDX_W-1:0] jtc_op_index_s3;
  input wire packer_beat_ready;
  input wire packer_idle;

  wire gold_evq_pop;
  wire gold_bq_pop;
  wire gold_be_idle;
  wire gate_evq_pop;
  wire gate_bq_pop;
  wire gate_be_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  sbt_backend u_gold (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .cfg_data(7'd0),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .evq_valid    (evq_valid),
      .evq_entry    (evq_entry),
      .evq_pop      (gold_evq_pop),
      .bq_valid     (bq_valid),
      .bq_payload   (bq_payload),
      .bq_pop       (gold_bq_pop),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(),
      .fifo_wr_data (),
      .fifo_wr_entry(),
      .dp_valid(3'd0),
      .dp_head('0),
      .dp_take(),
      .be_idle      (gold_be_idle)
  );

  sbt_backend_gate u_gate (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .cfg_data(7'd0),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .evq_valid    (evq_valid),
      .evq_entry    (evq_entry),
      .evq_pop      (gate_evq_pop),
      .bq_valid     (bq_valid),
      .bq_payload   (bq_payload),
      .bq_pop       (gate_bq_pop),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(),
      .fifo_wr_data (),
      .fifo_wr_entry(),
      .dp_valid(3'd0),
      .dp_head('0),
      .dp_take(),
      .be_idle      (gate_be_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`define BOTH(name) (u_gold.name == u_gate.name)
`define FORMER(name) (u_gold.u_former.name == u_gate.u_former.name)
`define TRIM(name) (u_gold.u_addr.g_op[op].name == u_gate.u_addr.g_op[op].name)

  // BACK-END REGISTERS
  // An op lane differs between the copies while its op is not valid. The
  // back end keeps no op valid of its own, so each stage's lane is compared
  // under the compressor's valid bit of the same stage.
  wire same_config = `BOTH(sbt_be_enable_q) && `BOTH(sbt_be_va_code) && `BOTH(sbt_be_bmap) &&
      `BOTH(sbt_be_jtc_code) && `BOTH(sbt_be_ras);
  wire same_s1 = `BOTH(sbt_be_valid_s1) && `BOTH(sbt_be_sent_s1) && `BOTH(sbt_be_barrier_s1) &&
      `BOTH(sbt_be_last_s1) && `BOTH(sbt_be_entry_s1);
  wire same_control = `BOTH(sbt_be_valid_s2) && `BOTH(sbt_be_valid_s3) && `BOTH(sbt_be_valid_s4) &&
      `BOTH(sbt_be_first_s2) && `BOTH(sbt_be_first_s3) && `BOTH(sbt_be_first_s4) &&
      `BOTH(sbt_be_last_s2) && `BOTH(sbt_be_last_s3) && `BOTH(sbt_be_last_s4) &&
      `BOTH(sbt_be_skid_valid);
  wire same_fields = `BOTH(sbt_be_flush_s2) && `BOTH(sbt_be_flush_s3) && `BOTH(sbt_be_flush_s4) &&
      `BOTH(sbt_be_lanes_s2) && `BOTH(sbt_be_lanes_s3) && `BOTH(sbt_be_lanes_s4) &&
      `BOTH(sbt_be_ctrl_s2) && `BOTH(sbt_be_ctrl_s3) && `BOTH(sbt_be_ctrl_s4) &&
      `BOTH(sbt_be_map_s2) && `BOTH(sbt_be_map_s3) && `BOTH(sbt_be_map_s4) &&
      `BOTH(sbt_be_map_count_s2) && `BOTH(sbt_be_map_count_s3) && `BOTH(sbt_be_map_count_s4) &&
      `BOTH(sbt_be_payload_s2) && `BOTH(sbt_be_payload_s3) && `BOTH(sbt_be_payload_s4) &&
      `BOTH(sbt_be_op_hit_s4) && `BOTH(sbt_be_op_index_s4);
  wire same_lane_start = `BOTH(sbt_be_op_lane_s2) && `BOTH(sbt_be_op_lane_s3) && `BOTH(sbt_be_op_lane_s4) &&
      `BOTH(sbt_be_skid);

  // A pass waiting in the skid slot is compared as the former sees it, with
  // the fields of each op under the op's valid bit.
  wire same_pass_common = `BOTH(sbt_be_pass_first) && `BOTH(sbt_be_pass_last) &&
      `BOTH(sbt_be_pass_flush) && `BOTH(sbt_be_pass_lanes) && `BOTH(sbt_be_pass_ctrl) &&
      `BOTH(sbt_be_pass_map) && `BOTH(sbt_be_pass_map_count) && `BOTH(sbt_be_pass_op_valid) &&
      `BOTH(sbt_be_pass_op_hit) && `BOTH(sbt_be_pass_op_index) && `BOTH(sbt_be_pass_payload);

  wire [OPS-1:0] same_lane;  // by op, each stage under its valid bit
  wire [OPS-1:0] same_addr_data;
  wire [OPS-1:0] same_addr_valid;
  wire [OPS-1:0] same_addr_start;
  wire [OPS-1:0] same_pass_op;
  wire [OPS-1:0] same_cache_lookup;

  genvar op;
  generate
    for (op = 0; op < OPS; op = op + 1) begin : g_op
      wire valid_s2 = u_gold.u_addr.g_op[op].sbt_addr_valid_s2;
      wire valid_s3 = u_gold.u_addr.g_op[op].sbt_addr_valid_s3;
      wire valid_s4 = u_gold.u_addr.g_op[op].sbt_addr_valid_s4;

      assign same_lane[op] =
          (!valid_s2 || `BOTH(sbt_be_op_lane_s2[op*IDX_W+:IDX_W])) &&
          (!valid_s3 || `BOTH(sbt_be_op_lane_s3[op*IDX_W+:IDX_W])) &&
          (!valid_s4 || `BOTH(sbt_be_op_lane_s4[op*IDX_W+:IDX_W]));

      // COMPRESSOR LANE
      assign same_addr_valid[op] = `TRIM(sbt_addr_valid_s2) && `TRIM(sbt_addr_valid_s3) &&
          `TRIM(sbt_addr_valid_s4);
      assign same_addr_data[op] =
          (!valid_s2 || (`TRIM(sbt_addr_target_s2) && `TRIM(sbt_addr_ref_s2))) &&
          (!valid_s3 || (`TRIM(sbt_addr_low_s3) && `TRIM(sbt_addr_carry_s3) &&
                         `TRIM(sbt_addr_target_hi_s3) && `TRIM(sbt_addr_ref_hi_s3) &&
                         `TRIM(sbt_addr_xor_s3))) &&
          (!valid_s4 || (`TRIM(sbt_addr_delta_s4) && `TRIM(sbt_addr_xor_s4)));
      assign same_addr_start[op] = `TRIM(sbt_addr_target_s2) && `TRIM(sbt_addr_ref_s2) &&
          `TRIM(sbt_addr_low_s3) && `TRIM(sbt_addr_carry_s3) && `TRIM(sbt_addr_target_hi_s3) &&
          `TRIM(sbt_addr_ref_hi_s3) && `TRIM(sbt_addr_xor_s3) && `TRIM(sbt_addr_delta_s4) &&
          `TRIM(sbt_addr_xor_s4);

      // PASS OP FIELDS
      assign same_pass_op[op] = !u_gold.sbt_be_pass_op_valid[op] ||
          (`BOTH(sbt_be_pass_op_lane[op*IDX_W+:IDX_W]) &&
           `BOTH(sbt_be_pass_op_value[op*SBT_ADDR_W+:SBT_ADDR_W]) &&
           `BOTH(sbt_be_pass_op_length[op*SBT_BE_ALEN_W+:SBT_BE_ALEN_W]) &&
           `BOTH(sbt_be_pass_op_form[op]));

      // CACHE LOOKUPS
      // The cache task of this proof shows on the cache alone that it reads
      // the lookup and target of an op only under the op's valid bit.
      assign same_cache_lookup[op] = !u_gold.sbt_be_op_valid_s1[op] || !u_gold.sbt_be_go_s1 ||
          (`BOTH(sbt_be_op_lookup_s1[op]) && `BOTH(sbt_be_op_target_s1[op*SBT_ADDR_W+:SBT_ADDR_W]));
    end
  endgenerate

  wire same_skid = !u_gold.sbt_be_skid_valid || (same_pass_common && (&same_pass_op));

  // COMPRESSOR REFERENCE
  wire same_addr_ref = `BOTH(u_addr.sbt_addr_ref_q);

  // CACHE CONTROL
  wire same_cache_in = `BOTH(sbt_be_advance) && `BOTH(sbt_be_jtc_code) &&
      ((u_gold.sbt_be_op_valid_s1 & {OPS{u_gold.sbt_be_go_s1}}) ==
       (u_gate.sbt_be_op_valid_s1 & {OPS{u_gate.sbt_be_go_s1}})) &&
      `BOTH(sbt_be_op_clear_s1) && ((u_gold.sbt_be_pass_clear_s1 && u_gold.sbt_be_go_s1) ==
      (u_gate.sbt_be_pass_clear_s1 && u_gate.sbt_be_go_s1));

  // FORMER REGISTERS
  // The target candidate of an op that is not valid is built from its lane
  // all the same and held in the pass registers. It is read only through
  // sbt_former_cvalid_s5, which is clear for it.
  wire same_former_control = `FORMER(sbt_former_map_sent_q) && `FORMER(sbt_former_later_bits_q) &&
      `FORMER(sbt_former_later_cnt_q) && `FORMER(sbt_former_valid_s5) && `FORMER(sbt_former_next_q) &&
      `FORMER(sbt_former_slice_q) && `FORMER(sbt_former_have_s5) && `FORMER(sbt_former_finish_s5) &&
      `FORMER(sbt_former_bar_ahead_s5) && `FORMER(sbt_former_remain_s5) && `FORMER(beat_valid) &&
      `FORMER(sbt_former_skid_valid);
  wire same_former_pass = `FORMER(sbt_former_flush_s5) && `FORMER(sbt_former_total_s5) &&
      `FORMER(sbt_former_cvalid_s5) && `FORMER(sbt_former_aligned_s5) &&
      `FORMER(sbt_former_pmap_first_s5) && `FORMER(sbt_former_pmap_nibble_s5) &&
      `FORMER(sbt_former_pmap_cnt_s5) && `FORMER(sbt_former_jcnt_s5) && `FORMER(sbt_former_bar_s5) &&
      `FORMER(sbt_former_wide_s5) && `FORMER(sbt_former_map_first_s5) &&
      `FORMER(sbt_former_map_nibble_s5) &&
      `FORMER(sbt_former_rank_s5[SBT_BE_CAND_TGT*RANK_W-1:0]);
  wire same_former_beat = `FORMER(beat_data) && `FORMER(beat_count) && `FORMER(beat_align) &&
      `FORMER(beat_flush) && `FORMER(sbt_former_skid);

  reg same_former_arrays;
  reg same_former_start;
  integer candidate;

  always @(*) begin
    same_former_arrays = 1'b1;
    for (candidate = 0; candidate < SBT_BE_CAND_TGT; candidate = candidate + 1) begin
      same_former_arrays = same_former_arrays && `FORMER(sbt_former_len_s5[candidate]);
    end
    for (candidate = 0; candidate < OPS; candidate = candidate + 1) begin
      if (u_gold.u_former.sbt_former_cvalid_s5[SBT_BE_CAND_TGT+candidate]) begin
        same_former_arrays = same_former_arrays &&
            `FORMER(sbt_former_len_s5[SBT_BE_CAND_TGT+candidate]) &&
            `FORMER(sbt_former_tgt_s5[candidate]) &&
            `FORMER(sbt_former_rank_s5[(SBT_BE_CAND_TGT+candidate)*RANK_W+:RANK_W]);
      end
    end

    same_former_start = `FORMER(sbt_former_rank_s5);
    for (candidate = 0; candidate < SBT_BE_CANDS; candidate = candidate + 1) begin
      same_former_start = same_former_start && `FORMER(sbt_former_len_s5[candidate]);
    end
    for (candidate = 0; candidate < OPS; candidate = candidate + 1) begin
      same_former_start = same_former_start && `FORMER(sbt_former_tgt_s5[candidate]);
    end
  end

  // INPUTS OF THE PACKER
  // The packer sees the same beats in both copies, so its outputs are the
  // same in both.
  wire same_packer_in = `BOTH(sbt_be_beat_valid) && `BOTH(sbt_be_beat_data) &&
      `BOTH(sbt_be_beat_count) && `BOTH(sbt_be_beat_align) && `BOTH(sbt_be_beat_flush);

  // OUTPUTS
  wire same_ports = (gold_evq_pop == gate_evq_pop) && (gold_bq_pop == gate_bq_pop) &&
      (gold_be_idle == gate_be_idle) && `BOTH(sbt_be_former_ready);

`undef BOTH
`undef FORMER
`undef TRIM

  // RESET AND START STATE
  // Both copies leave one core reset together. Flops without a reset power
  // up alike in both, because the row changes a default value only.
  reg step_zero = 1'b1;

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    if (step_zero) begin
      assume (!rst_core_n);
      assume (same_s1 && same_fields && same_lane_start && (&same_addr_start));
      assume (same_former_pass && same_former_beat && same_former_start);
    end
  end

  // PROPERTIES
  always @(*) begin
    assert (same_ports);
    assert (same_packer_in);
    assert (same_config && same_s1 && same_control && same_fields);
    assert (&same_lane);
    assert (same_skid);
    assert (same_addr_ref && (&same_addr_valid) && (&same_addr_data));
    assert (same_cache_in && (&same_cache_lookup));
    assert (same_former_control && same_former_pass && same_former_beat && same_former_arrays);
    assert (u_gold.sbt_be_data_config == 8'd0 && u_gate.sbt_be_data_config == 8'd0);
    assert (!u_gold.u_former.sbt_former_token_q && !u_gate.u_former.sbt_former_token_q);
    assert (!u_gold.u_former.sbt_former_data_full_q && !u_gate.u_former.sbt_former_data_full_q);
  end

endmodule
