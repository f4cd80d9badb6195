// Sync control and its counters as the rest of the front end reads them.

module sbt_sync_view #(
    parameter GATE = 0  // 1 takes the mutated copy of the sync control
) (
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
    sbt_itm_lane_items_s7,
    view_out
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
  output wire [VIEW_W-1:0] view_out;

  // SYNC CONTROL OUTPUTS
  wire [SBT_LANES-1:0] sbt_syn_ctx_new_s4;
  wire sbt_syn_per_charge_s5;
  wire sbt_syn_dq_charge_s5;
  wire [SBT_LANES-1:0] sbt_syn_clear_s5;
  wire [SBT_LANES-1:0] sbt_syn_push_s5;
  wire [SBT_LANES-1:0] sbt_syn_pop_s5;
  wire [LANE_ADDR_W-1:0] sbt_syn_fall_s5;
  wire sbt_syn_hold_s5;
  wire sbt_syn_hold_s6;
  wire sbt_syn_grp_s6;
  wire sbt_syn_aligned_s6;
  wire sbt_syn_flush_s6;
  wire [LANE_TCL_W-1:0] sbt_syn_tcl_s6;
  wire [SBT_LANES-1:0] sbt_syn_branch_s6;
  wire [SBT_LANES-1:0] sbt_syn_jal_s6;
  wire [SBT_LANES-1:0] sbt_syn_jreset_s6;
  wire [SBT_LANES-1:0] sbt_syn_taken_s6;
  wire [LANE_ADDR_W-1:0] sbt_syn_point_s6;
  wire [LANE_ADDR_W-1:0] sbt_syn_target_s6;
  wire [LANE_PRIV_W-1:0] sbt_syn_priv_s6;
  wire [LANE_CTX_W-1:0] sbt_syn_ctx_s6;
  wire [LANE_CAUSE_W-1:0] sbt_syn_cause_s6;
  wire [SBT_TIME_W-1:0] sbt_syn_time_s6;

  // STAGE 6 CODES
  // The barrier codes and reasons of stage 6 are read by the counters only.
  wire [LANE_BAR_W-1:0] sbt_syn_barrier_s6;
  wire [LANE_REASON_W-1:0] sbt_syn_reason_s6;

  // COUNTER OUTPUTS
  wire [SBT_LANES-1:0] sbt_syn_bar_s6;
  wire [SBT_LANES-1:0] sbt_syn_bit_s6;
  wire [SBT_LANES-1:0] sbt_syn_value_s7;
  wire sbt_syn_hold_s7;
  wire sbt_syn_grp_s7;
  wire sbt_syn_aligned_s7;
  wire sbt_syn_pend_set_q;
  wire sbt_syn_me_push_s7;
  wire [SBT_ME_W-1:0] sbt_syn_me_entry_s7;
  wire [SBT_BQ_PUSH_W-1:0] sbt_syn_bp_push_s7;
  wire [SBT_LANES*SBT_BP_W-1:0] sbt_syn_bp_data_s7;
  wire sbt_syn_release_s7;
  wire sbt_syn_jcount_zero;
  wire [SBT_OVF_CNT_W-1:0] ovf_count_gray;

  // The mutated copy carries its own module name, so both copies can be read
  // into one proof. Every port has a signal of its own name here.
  generate
    if (GATE) begin : g_sync
      sbt_sync_gate u_sync (.*);
    end else begin : g_sync
      sbt_sync u_sync (.*);
    end
  endgenerate

  sbt_sync_count u_count (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .fabric_reset(fabric_reset),
      .sbt_ing_sync_per(sbt_ing_sync_per),
      .sbt_syn_hold_s6(sbt_syn_hold_s6),
      .sbt_syn_grp_s6(sbt_syn_grp_s6),
      .sbt_syn_aligned_s6(sbt_syn_aligned_s6),
      .sbt_syn_flush_s6(sbt_syn_flush_s6),
      .sbt_syn_barrier_s6(sbt_syn_barrier_s6),
      .sbt_syn_reason_s6(sbt_syn_reason_s6),
      .sbt_syn_tcl_s6(sbt_syn_tcl_s6),
      .sbt_syn_branch_s6(sbt_syn_branch_s6),
      .sbt_syn_jal_s6(sbt_syn_jal_s6),
      .sbt_syn_jreset_s6(sbt_syn_jreset_s6),
      .sbt_syn_taken_s6(sbt_syn_taken_s6),
      .sbt_syn_point_s6(sbt_syn_point_s6),
      .sbt_syn_target_s6(sbt_syn_target_s6),
      .sbt_syn_priv_s6(sbt_syn_priv_s6),
      .sbt_syn_ctx_s6(sbt_syn_ctx_s6),
      .sbt_syn_cause_s6(sbt_syn_cause_s6),
      .sbt_syn_time_s6(sbt_syn_time_s6),
      .sbt_ras_full_s6(sbt_ras_full_s6),
      .sbt_ras_full_s7(sbt_ras_full_s7),
      .sbt_ras_hit_s7(sbt_ras_hit_s7),
      .sbt_bmp_pmap_valid_s7(sbt_bmp_pmap_valid_s7),
      .sbt_bmp_pmap_count_s7(sbt_bmp_pmap_count_s7),
      .sbt_bmp_pmap_bits_s7(sbt_bmp_pmap_bits_s7),
      .sbt_bmp_map_valid_s7(sbt_bmp_map_valid_s7),
      .sbt_bmp_map_bits_s7(sbt_bmp_map_bits_s7),
      .sbt_itm_lane_items_s7(sbt_itm_lane_items_s7),
      .sbt_syn_bar_s6(sbt_syn_bar_s6),
      .sbt_syn_bit_s6(sbt_syn_bit_s6),
      .sbt_syn_value_s7(sbt_syn_value_s7),
      .sbt_syn_hold_s7(sbt_syn_hold_s7),
      .sbt_syn_grp_s7(sbt_syn_grp_s7),
      .sbt_syn_aligned_s7(sbt_syn_aligned_s7),
      .sbt_syn_pend_set_q(sbt_syn_pend_set_q),
      .sbt_syn_me_push_s7(sbt_syn_me_push_s7),
      .sbt_syn_me_entry_s7(sbt_syn_me_entry_s7),
      .sbt_syn_bp_push_s7(sbt_syn_bp_push_s7),
      .sbt_syn_bp_data_s7(sbt_syn_bp_data_s7),
      .sbt_syn_release_s7(sbt_syn_release_s7),
      .sbt_syn_jcount_zero(sbt_syn_jcount_zero),
      .ovf_count_gray(ovf_count_gray)
  );

  // VIEW
  // Every output of the pair but the stage 6 codes.
  assign view_out = {
    sbt_syn_ctx_new_s4,
    sbt_syn_per_charge_s5,
    sbt_syn_dq_charge_s5,
    sbt_syn_clear_s5,
    sbt_syn_push_s5,
    sbt_syn_pop_s5,
    sbt_syn_fall_s5,
    sbt_syn_hold_s5,
    sbt_syn_hold_s6,
    sbt_syn_grp_s6,
    sbt_syn_aligned_s6,
    sbt_syn_flush_s6,
    sbt_syn_tcl_s6,
    sbt_syn_branch_s6,
    sbt_syn_jal_s6,
    sbt_syn_jreset_s6,
    sbt_syn_taken_s6,
    sbt_syn_point_s6,
    sbt_syn_target_s6,
    sbt_syn_priv_s6,
    sbt_syn_ctx_s6,
    sbt_syn_cause_s6,
    sbt_syn_time_s6,
    sbt_syn_bar_s6,
    sbt_syn_bit_s6,
    sbt_syn_value_s7,
    sbt_syn_hold_s7,
    sbt_syn_grp_s7,
    sbt_syn_aligned_s7,
    sbt_syn_pend_set_q,
    sbt_syn_me_push_s7,
    sbt_syn_me_entry_s7,
    sbt_syn_bp_push_s7,
    sbt_syn_bp_data_s7,
    sbt_syn_release_s7,
    sbt_syn_jcount_zero,
    ovf_count_gray
  };

endmodule
