// Retire ingress outputs, with the stage 4 lanes as the admission reads them.

module sbt_ingress_view (
    clk_core,
    rst_core_n,
    fabric_reset,
    fabric_reset_port,
    rt_valid,
    rt_start,
    rt_size,
    rt_kind,
    rt_taken,
    rt_target,
    rt_priv,
    rt_context,
    rt_cause,
    hart_enable,
    cfg_hart,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    cfg_data,
    fifo_free,
    sbt_evq_take,
    sbt_bq_take,
    sbt_dq_take,
    sbt_itm_sel_s4,
    sbt_itm_block_s4,
    sbt_flt_trace_s4,
    sbt_flt_on_q,
    sbt_syn_ctx_new_s4,
    sbt_syn_per_charge_s5,
    sbt_syn_dq_charge_s5,
    sbt_syn_release_s7,
    stall,
    sbt_ing_valid_s1,
    sbt_ing_enable_s1,
    sbt_ing_kind_s1,
    sbt_ing_taken_s1,
    sbt_ing_target_s1,
    sbt_ing_priv_s1,
    sbt_ing_context_s1,
    sbt_ing_cause_s1,
    sbt_ing_start_s1,
    sbt_ing_size_s1,
    sbt_ing_trap_kind_s1,
    sbt_ing_start_s2,
    sbt_ing_fall_s2,
    sbt_ing_judge_s3,
    sbt_ing_judge_s4,
    sbt_ing_en_rise_s4,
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
    sbt_ing_bmap,
    sbt_ing_ras,
    sbt_ing_sync_per,
    sbt_ing_credits,
    sbt_ing_bq_credits,
    sbt_ing_dq_credits,
    sbt_ing_dmode,
    sbt_ing_busy,
    view_session,
    view_valid_s4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam LANE_BAR_W = SBT_LANES * 3;
  localparam LANE_REASON_W = SBT_LANES * 4;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire fabric_reset_port;
  input wire [SBT_LANES-1:0] rt_valid;
  input wire [LANE_ADDR_W-1:0] rt_start;
  input wire [SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  input wire [SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  input wire [SBT_LANES-1:0] rt_taken;
  input wire [LANE_ADDR_W-1:0] rt_target;
  input wire [SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  input wire [SBT_LANES*SBT_CTX_W-1:0] rt_context;
  input wire [SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  input wire hart_enable;
  input wire [SBT_CFG_W-1:0] cfg_hart;
  input wire [SBT_SYNC_PER_W-1:0] cfg_sync_per;
  input wire [SBT_STALL_LIMIT_W-1:0] cfg_stall_limit;
  input wire [SBT_OVF_SPACE_W-1:0] cfg_ovf_space;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  input wire [SBT_FIFO_FREE_W-1:0] fifo_free;
  input wire sbt_evq_take;
  input wire sbt_bq_take;
  input wire [SBT_DQ_PUSH_W-1:0] sbt_dq_take;
  input wire [SBT_MEM_LANES-1:0] sbt_itm_sel_s4;
  input wire [SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] sbt_itm_block_s4;
  input wire [SBT_LANES-1:0] sbt_flt_trace_s4;
  input wire sbt_flt_on_q;
  input wire [SBT_LANES-1:0] sbt_syn_ctx_new_s4;
  input wire sbt_syn_per_charge_s5;
  input wire sbt_syn_dq_charge_s5;
  input wire sbt_syn_release_s7;
  output wire stall;
  output wire [SBT_LANES-1:0] sbt_ing_valid_s1;
  output wire sbt_ing_enable_s1;
  output wire [SBT_LANES*SBT_KIND_W-1:0] sbt_ing_kind_s1;
  output wire [SBT_LANES-1:0] sbt_ing_taken_s1;
  output wire [LANE_ADDR_W-1:0] sbt_ing_target_s1;
  output wire [SBT_LANES*SBT_PRIV_W-1:0] sbt_ing_priv_s1;
  output wire [SBT_LANES*SBT_CTX_W-1:0] sbt_ing_context_s1;
  output wire [SBT_LANES*SBT_CAUSE_W-1:0] sbt_ing_cause_s1;
  output wire [LANE_ADDR_W-1:0] sbt_ing_start_s1;
  output wire [SBT_LANES*SBT_SIZE_W-1:0] sbt_ing_size_s1;
  output wire [SBT_LANES-1:0] sbt_ing_trap_kind_s1;
  output wire [LANE_ADDR_W-1:0] sbt_ing_start_s2;
  output wire [LANE_ADDR_W-1:0] sbt_ing_fall_s2;
  output wire sbt_ing_judge_s3;
  output wire sbt_ing_judge_s4;
  output wire sbt_ing_en_rise_s4;
  output wire sbt_ing_grp_s4;
  output wire sbt_ing_ovf_s4;
  output wire sbt_ing_stop_s4;
  output wire sbt_ing_opened_s4;
  output wire [SBT_LANES-1:0] sbt_ing_rec_s4;
  output wire [SBT_LANES-1:0] sbt_ing_trap_s4;
  output wire [LANE_BAR_W-1:0] sbt_ing_bar_s4;
  output wire [LANE_REASON_W-1:0] sbt_ing_reason_s4;
  output wire [SBT_LANES-1:0] sbt_ing_ctx_set_s4;
  output wire [1:0] sbt_ing_va;
  output wire [SBT_CFG_BMAP_W-1:0] sbt_ing_bmap;
  output wire [SBT_CFG_RAS_W-1:0] sbt_ing_ras;
  output wire [SBT_SYNC_PER_W-1:0] sbt_ing_sync_per;
  output wire [SBT_CREDIT_W-1:0] sbt_ing_credits;
  output wire [SBT_BQ_CREDIT_W-1:0] sbt_ing_bq_credits;
  output wire [SBT_DQ_CREDIT_W-1:0] sbt_ing_dq_credits;
  output wire [SBT_CFG_DMODE_W-1:0] sbt_ing_dmode;
  output wire sbt_ing_busy;
  output wire view_session;
  output wire [SBT_LANES-1:0] view_valid_s4;

  sbt_ingress u_ingress (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .fabric_reset(fabric_reset),
      .fabric_reset_port(fabric_reset_port),
      .rt_valid(rt_valid),
      .rt_start(rt_start),
      .rt_size(rt_size),
      .rt_kind(rt_kind),
      .rt_taken(rt_taken),
      .rt_target(rt_target),
      .rt_priv(rt_priv),
      .rt_context(rt_context),
      .rt_cause(rt_cause),
      .hart_enable(hart_enable),
      .cfg_hart(cfg_hart),
      .cfg_sync_per(cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space(cfg_ovf_space),
      .cfg_data(cfg_data),
      .fifo_free(fifo_free),
      .sbt_evq_take(sbt_evq_take),
      .sbt_bq_take(sbt_bq_take),
      .sbt_dq_take(sbt_dq_take),
      .sbt_itm_sel_s4(sbt_itm_sel_s4),
      .sbt_itm_block_s4(sbt_itm_block_s4),
      .sbt_flt_trace_s4(sbt_flt_trace_s4),
      .sbt_flt_on_q(sbt_flt_on_q),
      .sbt_syn_ctx_new_s4(sbt_syn_ctx_new_s4),
      .sbt_syn_per_charge_s5(sbt_syn_per_charge_s5),
      .sbt_syn_dq_charge_s5(sbt_syn_dq_charge_s5),
      .sbt_syn_release_s7(sbt_syn_release_s7),
      .stall(stall),
      .sbt_ing_valid_s1(sbt_ing_valid_s1),
      .sbt_ing_enable_s1(sbt_ing_enable_s1),
      .sbt_ing_kind_s1(sbt_ing_kind_s1),
      .sbt_ing_taken_s1(sbt_ing_taken_s1),
      .sbt_ing_target_s1(sbt_ing_target_s1),
      .sbt_ing_priv_s1(sbt_ing_priv_s1),
      .sbt_ing_context_s1(sbt_ing_context_s1),
      .sbt_ing_cause_s1(sbt_ing_cause_s1),
      .sbt_ing_start_s1(sbt_ing_start_s1),
      .sbt_ing_size_s1(sbt_ing_size_s1),
      .sbt_ing_trap_kind_s1(sbt_ing_trap_kind_s1),
      .sbt_ing_start_s2(sbt_ing_start_s2),
      .sbt_ing_fall_s2(sbt_ing_fall_s2),
      .sbt_ing_judge_s3(sbt_ing_judge_s3),
      .sbt_ing_judge_s4(sbt_ing_judge_s4),
      .sbt_ing_en_rise_s4(sbt_ing_en_rise_s4),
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
      .sbt_ing_bmap(sbt_ing_bmap),
      .sbt_ing_ras(sbt_ing_ras),
      .sbt_ing_sync_per(sbt_ing_sync_per),
      .sbt_ing_credits(sbt_ing_credits),
      .sbt_ing_bq_credits(sbt_ing_bq_credits),
      .sbt_ing_dq_credits(sbt_ing_dq_credits),
      .sbt_ing_dmode(sbt_ing_dmode),
      .sbt_ing_busy(sbt_ing_busy)
  );

  // SESSION AND STAGE 4 LANES
  // Every reader of the stage 4 lanes is gated by the session flop, so the
  // lanes are compared only under it. The proof keeps both flops unmatched,
  // and the session is shown on its own because most outputs depend on it.
  assign view_session  = u_ingress.sbt_ing_session_q;
  assign view_valid_s4 = u_ingress.sbt_ing_valid_s4 & {SBT_LANES{u_ingress.sbt_ing_session_q}};

endmodule
