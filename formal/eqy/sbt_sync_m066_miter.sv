// Sync control and counters of M066 against the mutated copy, from reset.

module sbt_sync_m066_miter (
    clk_core,
    rst_core_n,
    fabric_reset,
    time_count,
    sbt_ing_kind_s1,
    sbt_ing_taken_s1,
    sbt_ing_target_s1,
    sbt_ing_priv_s1,
    sbt_ing_context_s1,
    sbt_ing_cause_s1,
    sbt_ing_start_s2,
    sbt_ing_fall_s2,
    sbt_ing_grp_s4,
    sbt_ing_ovf_s4,
    sbt_ing_stop_s4,
    sbt_ing_opened_s4,
    sbt_ing_rec_s4,
    sbt_ing_trap_s4,
    sbt_ing_bar_s4,
    sbt_ing_reason_s4,
    sbt_ing_ctx_set_s4,
    sbt_ing_va,
    sbt_ing_sync_per,
    sbt_ras_full_s6,
    sbt_ras_full_s7,
    sbt_ras_hit_s7,
    sbt_bmp_pmap_valid_s7,
    sbt_bmp_pmap_count_s7,
    sbt_bmp_pmap_bits_s7,
    sbt_bmp_map_valid_s7,
    sbt_bmp_map_bits_s7,
    sbt_itm_bare_s5,
    sbt_itm_lane_items_s7
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam LANE_KIND_W = SBT_LANES * SBT_KIND_W;
  localparam LANE_PRIV_W = SBT_LANES * SBT_PRIV_W;
  localparam LANE_CTX_W = SBT_LANES * SBT_CTX_W;
  localparam LANE_CAUSE_W = SBT_LANES * SBT_CAUSE_W;
  localparam LANE_BAR_W = SBT_LANES * 3;
  localparam LANE_REASON_W = SBT_LANES * 4;
  localparam LANE_TCL_W = SBT_LANES * 2;
  localparam LANE_MAP_W = SBT_LANES * SBT_MAP_W;
  localparam VIEW_W = 11 * SBT_LANES + 3 * LANE_ADDR_W + 14 + LANE_TCL_W + LANE_PRIV_W + LANE_CTX_W +
      LANE_CAUSE_W + SBT_TIME_W + SBT_ME_W + SBT_BQ_PUSH_W + SBT_LANES * SBT_BP_W + SBT_OVF_CNT_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire [SBT_TIME_W-1:0] time_count;
  input wire [LANE_KIND_W-1:0] sbt_ing_kind_s1;
  input wire [SBT_LANES-1:0] sbt_ing_taken_s1;
  input wire [LANE_ADDR_W-1:0] sbt_ing_target_s1;
  input wire [LANE_PRIV_W-1:0] sbt_ing_priv_s1;
  input wire [LANE_CTX_W-1:0] sbt_ing_context_s1;
  input wire [LANE_CAUSE_W-1:0] sbt_ing_cause_s1;
  input wire [LANE_ADDR_W-1:0] sbt_ing_start_s2;
  input wire [LANE_ADDR_W-1:0] sbt_ing_fall_s2;
  input wire sbt_ing_grp_s4;
  input wire sbt_ing_ovf_s4;
  input wire sbt_ing_stop_s4;
  input wire sbt_ing_opened_s4;
  input wire [SBT_LANES-1:0] sbt_ing_rec_s4;
  input wire [SBT_LANES-1:0] sbt_ing_trap_s4;
  input wire [LANE_BAR_W-1:0] sbt_ing_bar_s4;
  input wire [LANE_REASON_W-1:0] sbt_ing_reason_s4;
  input wire [SBT_LANES-1:0] sbt_ing_ctx_set_s4;
  input wire [1:0] sbt_ing_va;
  input wire [SBT_SYNC_PER_W-1:0] sbt_ing_sync_per;
  input wire [SBT_LANES-1:0] sbt_ras_full_s6;
  input wire [SBT_LANES-1:0] sbt_ras_full_s7;
  input wire [SBT_LANES-1:0] sbt_ras_hit_s7;
  input wire [SBT_LANES-1:0] sbt_bmp_pmap_valid_s7;
  input wire [SBT_LANES*SBT_PMAP_CNT_W-1:0] sbt_bmp_pmap_count_s7;
  input wire [LANE_MAP_W-1:0] sbt_bmp_pmap_bits_s7;
  input wire [SBT_LANES-1:0] sbt_bmp_map_valid_s7;
  input wire [LANE_MAP_W-1:0] sbt_bmp_map_bits_s7;
  input wire sbt_itm_bare_s5;
  input wire [SBT_LANES*SBT_DQ_PUSH_W-1:0] sbt_itm_lane_items_s7;

  wire [VIEW_W-1:0] gold_view;
  wire [VIEW_W-1:0] gate_view;

  sbt_sync_view #(
      .GATE(0)
  ) u_gold (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .fabric_reset(fabric_reset),
      .time_count(time_count),
      .sbt_ing_kind_s1(sbt_ing_kind_s1),
      .sbt_ing_taken_s1(sbt_ing_taken_s1),
      .sbt_ing_target_s1(sbt_ing_target_s1),
      .sbt_ing_priv_s1(sbt_ing_priv_s1),
      .sbt_ing_context_s1(sbt_ing_context_s1),
      .sbt_ing_cause_s1(sbt_ing_cause_s1),
      .sbt_ing_start_s2(sbt_ing_start_s2),
      .sbt_ing_fall_s2(sbt_ing_fall_s2),
      .sbt_ing_grp_s4(sbt_ing_grp_s4),
      .sbt_ing_ovf_s4(sbt_ing_ovf_s4),
      .sbt_ing_stop_s4(sbt_ing_stop_s4),
      .sbt_ing_opened_s4(sbt_ing_opened_s4),
      .sbt_ing_rec_s4(sbt_ing_rec_s4),
      .sbt_ing_trap_s4(sbt_ing_trap_s4),
      .sbt_ing_bar_s4(sbt_ing_bar_s4),
      .sbt_ing_reason_s4(sbt_ing_reason_s4),
      .sbt_ing_ctx_set_s4(sbt_ing_ctx_set_s4),
      .sbt_ing_va(sbt_ing_va),
      .sbt_ing_sync_per(sbt_ing_sync_per),
      .sbt_ras_full_s6(sbt_ras_full_s6),
      .sbt_ras_full_s7(sbt_ras_full_s7),
      .sbt_ras_hit_s7(sbt_ras_hit_s7),
      .sbt_bmp_pmap_valid_s7(sbt_bmp_pmap_valid_s7),
      .sbt_bmp_pmap_count_s7(sbt_bmp_pmap_count_s7),
      .sbt_bmp_pmap_bits_s7(sbt_bmp_pmap_bits_s7),
      .sbt_bmp_map_valid_s7(sbt_bmp_map_valid_s7),
      .sbt_bmp_map_bits_s7(sbt_bmp_map_bits_s7),
      .sbt_itm_bare_s5(sbt_itm_bare_s5),
      .sbt_itm_lane_items_s7(sbt_itm_lane_items_s7),
      .view_out(gold_view)
  );

  sbt_sync_view #(
      .GATE(1)
  ) u_gate (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .fabric_reset(fabric_reset),
      .time_count(time_count),
      .sbt_ing_kind_s1(sbt_ing_kind_s1),
      .sbt_ing_taken_s1(sbt_ing_taken_s1),
      .sbt_ing_target_s1(sbt_ing_target_s1),
      .sbt_ing_priv_s1(sbt_ing_priv_s1),
      .sbt_ing_context_s1(sbt_ing_context_s1),
      .sbt_ing_cause_s1(sbt_ing_cause_s1),
      .sbt_ing_start_s2(sbt_ing_start_s2),
      .sbt_ing_fall_s2(sbt_ing_fall_s2),
      .sbt_ing_grp_s4(sbt_ing_grp_s4),
      .sbt_ing_ovf_s4(sbt_ing_ovf_s4),
      .sbt_ing_stop_s4(sbt_ing_stop_s4),
      .sbt_ing_opened_s4(sbt_ing_opened_s4),
      .sbt_ing_rec_s4(sbt_ing_rec_s4),
      .sbt_ing_trap_s4(sbt_ing_trap_s4),
      .sbt_ing_bar_s4(sbt_ing_bar_s4),
      .sbt_ing_reason_s4(sbt_ing_reason_s4),
      .sbt_ing_ctx_set_s4(sbt_ing_ctx_set_s4),
      .sbt_ing_va(sbt_ing_va),
      .sbt_ing_sync_per(sbt_ing_sync_per),
      .sbt_ras_full_s6(sbt_ras_full_s6),
      .sbt_ras_full_s7(sbt_ras_full_s7),
      .sbt_ras_hit_s7(sbt_ras_hit_s7),
      .sbt_bmp_pmap_valid_s7(sbt_bmp_pmap_valid_s7),
      .sbt_bmp_pmap_count_s7(sbt_bmp_pmap_count_s7),
      .sbt_bmp_pmap_bits_s7(sbt_bmp_pmap_bits_s7),
      .sbt_bmp_map_valid_s7(sbt_bmp_map_valid_s7),
      .sbt_bmp_map_bits_s7(sbt_bmp_map_bits_s7),
      .sbt_itm_bare_s5(sbt_itm_bare_s5),
      .sbt_itm_lane_items_s7(sbt_itm_lane_items_s7),
      .view_out(gate_view)
  );

  `define SYNC(name) (u_gold.g_sync.u_sync.name == u_gate.g_sync.u_sync.name)
  `define COUNT(name) (u_gold.u_count.name == u_gate.u_count.name)

  // RECORD STAGES
  wire same_records =
  `SYNC(sbt_syn_target_s2)
  &&
  `SYNC(sbt_syn_kind_s2)
  &&
  `SYNC(sbt_syn_taken_s2)
  &&
  `SYNC(sbt_syn_priv_s2)
  &&
  `SYNC(sbt_syn_ctx_s2)
  &&
  `SYNC(sbt_syn_cause_s2)
  &&
  `SYNC(sbt_syn_start_s3)
  &&
  `SYNC(sbt_syn_fall_s3)
  &&
  `SYNC(sbt_syn_target_s3)
  &&
  `SYNC(sbt_syn_kind_s3)
  &&
  `SYNC(sbt_syn_taken_s3)
  &&
  `SYNC(sbt_syn_priv_s3)
  &&
  `SYNC(sbt_syn_ctx_s3)
  &&
  `SYNC(sbt_syn_cause_s3)
  &&
  `SYNC(sbt_syn_start_s4)
  &&
  `SYNC(sbt_syn_fall_s4)
  &&
  `SYNC(sbt_syn_target_s4)
  &&
  `SYNC(sbt_syn_kind_s4)
  &&
  `SYNC(sbt_syn_taken_s4)
  &&
  `SYNC(sbt_syn_priv_s4)
  &&
  `SYNC(sbt_syn_ctx_s4)
  &&
  `SYNC(sbt_syn_cause_s4)
  &&
  `SYNC(sbt_syn_ctx_eq_s4)
  &&
  `SYNC(sbt_syn_last_eq_s4)
  &&
  `SYNC(sbt_syn_prev_eq_s4)
  ;
  wire same_record_s5 =
  `SYNC(sbt_syn_call_s5)
  &&
  `SYNC(sbt_syn_ret_s5)
  &&
  `SYNC(sbt_syn_kind_s5)
  &&
  `SYNC(sbt_syn_taken_s5)
  &&
  `SYNC(sbt_syn_start_s5)
  &&
  `SYNC(sbt_syn_target_s5)
  &&
  `SYNC(sbt_syn_fall_q_s5)
  &&
  `SYNC(sbt_syn_priv_s5)
  &&
  `SYNC(sbt_syn_ctx_s5)
  &&
  `SYNC(sbt_syn_cause_s5)
  &&
  `SYNC(sbt_syn_time_s5)
  ;
  wire same_record_s6 =
  `SYNC(sbt_syn_taken_s6)
  &&
  `SYNC(sbt_syn_point_s6)
  &&
  `SYNC(sbt_syn_target_s6)
  &&
  `SYNC(sbt_syn_priv_s6)
  &&
  `SYNC(sbt_syn_ctx_s6)
  &&
  `SYNC(sbt_syn_cause_s6)
  &&
  `SYNC(sbt_syn_time_s6)
  ;

  // SYNC CONTROL STATE
  wire same_control =
  `SYNC(sbt_syn_last_ctx_q)
  &&
  `SYNC(sbt_syn_ctx_set_q)
  &&
  `SYNC(sbt_syn_hold_s5)
  &&
  `SYNC(sbt_syn_grp_s5)
  &&
  `SYNC(sbt_syn_aligned_s5)
  &&
  `SYNC(sbt_syn_flush_s5)
  &&
  `SYNC(sbt_syn_rec_s5)
  &&
  `SYNC(sbt_syn_trap_s5)
  &&
  `SYNC(sbt_syn_bar_s5)
  &&
  `SYNC(sbt_syn_reason_s5)
  &&
  `SYNC(sbt_syn_per_state_q)
  &&
  `SYNC(sbt_syn_per_skip_q)
  &&
  `SYNC(sbt_syn_last_next_q)
  &&
  `SYNC(sbt_syn_hold_s6)
  &&
  `SYNC(sbt_syn_grp_s6)
  &&
  `SYNC(sbt_syn_aligned_s6)
  &&
  `SYNC(sbt_syn_flush_s6)
  &&
  `SYNC(sbt_syn_barrier_s6)
  &&
  `SYNC(sbt_syn_tcl_s6)
  &&
  `SYNC(sbt_syn_branch_s6)
  &&
  `SYNC(sbt_syn_jal_s6)
  &&
  `SYNC(sbt_syn_jreset_s6)
  ;

  // A fabric reset leaves different reasons in the two copies, always beside
  // a lane with no barrier, so a reason is compared under its barrier only.
  reg same_reason;
  integer lane;

  always @(*) begin
    same_reason = 1'b1;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (u_gold.g_sync.u_sync.sbt_syn_barrier_s6[lane*3+:3] != SBT_BAR_NONE) begin
        same_reason = same_reason && (u_gold.g_sync.u_sync.sbt_syn_reason_s6[lane*4+:4] ==
            u_gate.g_sync.u_sync.sbt_syn_reason_s6[lane*4+:4]);
      end
    end
  end

  // COUNTERS
  wire same_counters =
  `COUNT(sbt_syn_jcnt_q)
  &&
  `COUNT(sbt_syn_neg_per_q)
  &&
  `COUNT(sbt_syn_dist_q)
  &&
  `COUNT(sbt_syn_pend_q)
  &&
  `COUNT(sbt_syn_pend_set_q)
  &&
  `COUNT(sbt_syn_ovf_cnt_q)
  &&
  `COUNT(ovf_count_gray)
  ;
  wire same_count_s7 =
  `COUNT(sbt_syn_hold_s7)
  &&
  `COUNT(sbt_syn_grp_s7)
  &&
  `COUNT(sbt_syn_aligned_s7)
  &&
  `COUNT(sbt_syn_flush_s7)
  &&
  `COUNT(sbt_syn_jlimit_s7)
  &&
  `COUNT(sbt_syn_barrier_s7)
  &&
  `COUNT(sbt_syn_align_s7)
  &&
  `COUNT(sbt_syn_tcl_s7)
  &&
  `COUNT(sbt_syn_jv_s7)
  &&
  `COUNT(sbt_syn_bit_s7)
  &&
  `COUNT(sbt_syn_tsel_s7)
  &&
  `COUNT(sbt_syn_bp_push_s7)
  ;
  wire same_count_data =
  `COUNT(sbt_syn_taken_s7)
  &&
  `COUNT(sbt_syn_target0_s7)
  &&
  `COUNT(sbt_syn_target1_s7)
  &&
  `COUNT(sbt_syn_bp_addr_s7)
  &&
  `COUNT(sbt_syn_bp_ctx_s7)
  &&
  `COUNT(sbt_syn_bp_jcnt_s7)
  &&
  `COUNT(sbt_syn_bp_cause_s7)
  &&
  `COUNT(sbt_syn_bp_reason_s7)
  &&
  `COUNT(sbt_syn_bp_priv_s7)
  &&
  `COUNT(sbt_syn_time_s7)
  ;

  `undef SYNC
  `undef COUNT

  // RESET AND START STATE
  // Both copies leave one core reset together. Flops without a reset power
  // up alike in both, because the row changes a reset value only.
  reg step_zero = 1'b1;

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    if (step_zero) begin
      assume (!rst_core_n);
      assume (same_records && same_record_s5 && same_record_s6 && same_count_data);
    end
  end

  // PROPERTIES
  always @(*) begin
    assert (gold_view == gate_view);
    assert (same_records && same_record_s5 && same_record_s6);
    assert (same_control);
    assert (same_reason);
    assert (same_counters && same_count_s7 && same_count_data);
  end

endmodule
