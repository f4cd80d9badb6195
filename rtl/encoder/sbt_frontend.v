// Encoder front end from the retire lanes to the main and barrier queues.

module sbt_frontend (
    clk_core,
    rst_core_n,
    rt_valid,
    rt_start,
    rt_count,
    rt_size,
    rt_kind,
    rt_taken,
    rt_target,
    rt_priv,
    rt_context,
    rt_cause,
    mr_valid,
    mr_block,
    mr_offset,
    mr_store,
    mr_addr,
    stall,
    trigger,
    time_count,
    cfg_hart,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    cfg_cmp_addr,
    cfg_ctx_value,
    cfg_ctx_mask,
    cfg_cmp_ctrl,
    cfg_data,
    hart_enable,
    fabric_reset,
    fifo_free,
    me_push,
    me_entry,
    bp_push,
    bp_data,
    evq_take,
    bq_take,
    dq_push,
    dq_data,
    dq_take,
    fe_idle,
    fe_idle_pipe,
    ovf_count_gray
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam LANE_MAP_W = SBT_LANES * SBT_MAP_W;
  localparam LANE_PRIV_W = SBT_LANES * SBT_PRIV_W;
  localparam LANE_CTX_W = SBT_LANES * SBT_CTX_W;
  localparam LANE_CAUSE_W = SBT_LANES * SBT_CAUSE_W;
  localparam LANE_BAR_W = SBT_LANES * 3;
  localparam LANE_REASON_W = SBT_LANES * 4;
  localparam LANE_TCL_W = SBT_LANES * 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_LANES-1:0] rt_valid;
  input wire [LANE_ADDR_W-1:0] rt_start;
  // Instruction counts carry nothing the front end encodes.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_LANES*SBT_COUNT_W-1:0] rt_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  input wire [SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  input wire [SBT_LANES-1:0] rt_taken;
  input wire [LANE_ADDR_W-1:0] rt_target;
  input wire [SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  input wire [SBT_LANES*SBT_CTX_W-1:0] rt_context;
  input wire [SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  input wire [SBT_MEM_LANES-1:0] mr_valid;
  input wire [SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] mr_block;
  input wire [SBT_MEM_LANES*SBT_MEM_OFFSET_W-1:0] mr_offset;
  input wire [SBT_MEM_LANES-1:0] mr_store;
  input wire [SBT_MEM_LANES*SBT_ADDR_W-1:0] mr_addr;
  output wire stall;
  output reg trigger;
  input wire [SBT_TIME_W-1:0] time_count;
  input wire [SBT_CFG_W-1:0] cfg_hart;
  input wire [SBT_SYNC_PER_W-1:0] cfg_sync_per;
  input wire [SBT_STALL_LIMIT_W-1:0] cfg_stall_limit;
  input wire [SBT_OVF_SPACE_W-1:0] cfg_ovf_space;
  input wire [SBT_CMP_ADDRS*SBT_ADDR_W-1:0] cfg_cmp_addr;
  input wire [SBT_CMP_CTXS*SBT_CTX_W-1:0] cfg_ctx_value;
  input wire [SBT_CMP_CTXS*SBT_CTX_W-1:0] cfg_ctx_mask;
  input wire [2*SBT_CMP_CODE_W*SBT_CMP_ADDRS-1:0] cfg_cmp_ctrl;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  input wire hart_enable;
  input wire fabric_reset;
  input wire [SBT_FIFO_FREE_W-1:0] fifo_free;
  output reg me_push;
  output reg [SBT_ME_W-1:0] me_entry;
  output reg [SBT_BQ_PUSH_W-1:0] bp_push;
  output reg [SBT_LANES*SBT_BP_W-1:0] bp_data;
  input wire evq_take;
  input wire bq_take;
  output reg [SBT_DQ_PUSH_W-1:0] dq_push;
  output reg [SBT_MEM_LANES*SBT_DE_W-1:0] dq_data;
  input wire [SBT_DQ_PUSH_W-1:0] dq_take;
  output reg fe_idle;
  output reg fe_idle_pipe;  // queued entries not counted
  output wire [SBT_OVF_CNT_W-1:0] ovf_count_gray;

  // BOUNDARY
  reg sbt_fe_reset_q;
  wire sbt_fe_trigger_s3;
  wire sbt_fe_me_push_s7;
  wire [SBT_ME_W-1:0] sbt_fe_me_entry_s7;
  wire [SBT_BQ_PUSH_W-1:0] sbt_fe_bp_push_s7;
  wire [SBT_LANES*SBT_BP_W-1:0] sbt_fe_bp_data_s7;

  // INGRESS
  wire [SBT_LANES-1:0] sbt_ing_valid_s1;
  wire sbt_ing_enable_s1;
  wire [SBT_LANES*SBT_KIND_W-1:0] sbt_ing_kind_s1;
  wire [SBT_LANES-1:0] sbt_ing_taken_s1;
  wire [LANE_ADDR_W-1:0] sbt_ing_target_s1;
  wire [SBT_LANES*SBT_PRIV_W-1:0] sbt_ing_priv_s1;
  wire [SBT_LANES*SBT_CTX_W-1:0] sbt_ing_context_s1;
  wire [SBT_LANES*SBT_CAUSE_W-1:0] sbt_ing_cause_s1;
  wire [LANE_ADDR_W-1:0] sbt_ing_start_s1;
  wire [SBT_LANES*SBT_SIZE_W-1:0] sbt_ing_size_s1;
  wire [SBT_LANES-1:0] sbt_ing_trap_kind_s1;
  wire [LANE_ADDR_W-1:0] sbt_ing_start_s2;
  wire [LANE_ADDR_W-1:0] sbt_ing_fall_s2;
  wire sbt_ing_judge_s3;
  wire sbt_ing_judge_s4;
  wire sbt_ing_en_rise_s4;
  wire sbt_ing_grp_s4;
  wire sbt_ing_ovf_s4;
  wire sbt_ing_stop_s4;
  wire sbt_ing_opened_s4;
  wire [SBT_LANES-1:0] sbt_ing_rec_s4;
  wire [SBT_LANES-1:0] sbt_ing_trap_s4;
  wire [LANE_BAR_W-1:0] sbt_ing_bar_s4;
  wire [LANE_REASON_W-1:0] sbt_ing_reason_s4;
  wire [SBT_LANES-1:0] sbt_ing_ctx_set_s4;
  wire [1:0] sbt_ing_va;
  wire [SBT_CFG_BMAP_W-1:0] sbt_ing_bmap;
  wire [SBT_CFG_RAS_W-1:0] sbt_ing_ras;
  wire [SBT_SYNC_PER_W-1:0] sbt_ing_sync_per;
  wire [SBT_CREDIT_W-1:0] sbt_ing_credits;
  wire [SBT_BQ_CREDIT_W-1:0] sbt_ing_bq_credits;
  wire [SBT_DQ_CREDIT_W-1:0] sbt_ing_dq_credits;
  wire [SBT_CFG_DMODE_W-1:0] sbt_ing_dmode;
  wire sbt_ing_busy;

  // FILTER
  wire [SBT_LANES-1:0] sbt_flt_trace_s4;
  wire sbt_flt_on_q;

  // SYNC CONTROL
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
  wire [LANE_BAR_W-1:0] sbt_syn_barrier_s6;
  wire [LANE_REASON_W-1:0] sbt_syn_reason_s6;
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

  // JUMP AND PACKET COUNTERS
  wire [SBT_LANES-1:0] sbt_syn_bar_s6;
  wire [SBT_LANES-1:0] sbt_syn_bit_s6;
  wire [SBT_LANES-1:0] sbt_syn_value_s7;
  wire sbt_syn_hold_s7;
  wire sbt_syn_grp_s7;
  wire sbt_syn_aligned_s7;
  wire sbt_syn_pend_set_q;
  wire sbt_syn_release_s7;
  wire sbt_syn_jcount_zero;

  // RETURN STACK
  wire [SBT_LANES-1:0] sbt_ras_full_s6;
  wire [SBT_LANES-1:0] sbt_ras_full_s7;
  wire [SBT_LANES-1:0] sbt_ras_hit_s7;

  // BRANCH MAP
  wire [SBT_LANES-1:0] sbt_bmp_pmap_valid_s7;
  wire [SBT_LANES*SBT_PMAP_CNT_W-1:0] sbt_bmp_pmap_count_s7;
  wire [LANE_MAP_W-1:0] sbt_bmp_pmap_bits_s7;
  wire [SBT_LANES-1:0] sbt_bmp_map_valid_s7;
  wire [LANE_MAP_W-1:0] sbt_bmp_map_bits_s7;
  wire sbt_bmp_empty;

  // DATA ITEMS
  wire [SBT_MEM_LANES-1:0] sbt_itm_sel_s4;
  wire [SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] sbt_itm_block_s4;
  wire sbt_itm_bare_s5;
  wire [SBT_LANES*SBT_DQ_PUSH_W-1:0] sbt_itm_lane_items_s7;
  wire [SBT_DQ_PUSH_W-1:0] sbt_itm_dq_push_s7;
  wire [SBT_MEM_LANES*SBT_DE_W-1:0] sbt_itm_dq_data_s7;

  // FABRIC RESET
  // The fabric reset is registered before any logic uses it, so the front
  // end clears a cycle after the queues do. The output pushes are also
  // cleared by the port itself to cover that cycle.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fe_reset_q <= 1'b0;
    end else begin
      sbt_fe_reset_q <= fabric_reset;
    end
  end

  sbt_ingress u_ingress (
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .fabric_reset         (sbt_fe_reset_q),
      .fabric_reset_port    (fabric_reset),
      .rt_valid             (rt_valid),
      .rt_start             (rt_start),
      .rt_size              (rt_size),
      .rt_kind              (rt_kind),
      .rt_taken             (rt_taken),
      .rt_target            (rt_target),
      .rt_priv              (rt_priv),
      .rt_context           (rt_context),
      .rt_cause             (rt_cause),
      .hart_enable          (hart_enable),
      .cfg_hart             (cfg_hart),
      .cfg_sync_per         (cfg_sync_per),
      .cfg_stall_limit      (cfg_stall_limit),
      .cfg_ovf_space        (cfg_ovf_space),
      .cfg_data             (cfg_data),
      .fifo_free            (fifo_free),
      .sbt_evq_take         (evq_take),
      .sbt_bq_take          (bq_take),
      .sbt_dq_take          (dq_take),
      .sbt_itm_sel_s4       (sbt_itm_sel_s4),
      .sbt_itm_block_s4     (sbt_itm_block_s4),
      .sbt_flt_trace_s4     (sbt_flt_trace_s4),
      .sbt_flt_on_q         (sbt_flt_on_q),
      .sbt_syn_ctx_new_s4   (sbt_syn_ctx_new_s4),
      .sbt_syn_per_charge_s5(sbt_syn_per_charge_s5),
      .sbt_syn_dq_charge_s5 (sbt_syn_dq_charge_s5),
      .sbt_syn_release_s7   (sbt_syn_release_s7),
      .stall                (stall),
      .sbt_ing_valid_s1     (sbt_ing_valid_s1),
      .sbt_ing_enable_s1    (sbt_ing_enable_s1),
      .sbt_ing_kind_s1      (sbt_ing_kind_s1),
      .sbt_ing_taken_s1     (sbt_ing_taken_s1),
      .sbt_ing_target_s1    (sbt_ing_target_s1),
      .sbt_ing_priv_s1      (sbt_ing_priv_s1),
      .sbt_ing_context_s1   (sbt_ing_context_s1),
      .sbt_ing_cause_s1     (sbt_ing_cause_s1),
      .sbt_ing_start_s1     (sbt_ing_start_s1),
      .sbt_ing_size_s1      (sbt_ing_size_s1),
      .sbt_ing_trap_kind_s1 (sbt_ing_trap_kind_s1),
      .sbt_ing_start_s2     (sbt_ing_start_s2),
      .sbt_ing_fall_s2      (sbt_ing_fall_s2),
      .sbt_ing_judge_s3     (sbt_ing_judge_s3),
      .sbt_ing_judge_s4     (sbt_ing_judge_s4),
      .sbt_ing_en_rise_s4   (sbt_ing_en_rise_s4),
      .sbt_ing_grp_s4       (sbt_ing_grp_s4),
      .sbt_ing_ovf_s4       (sbt_ing_ovf_s4),
      .sbt_ing_stop_s4      (sbt_ing_stop_s4),
      .sbt_ing_opened_s4    (sbt_ing_opened_s4),
      .sbt_ing_rec_s4       (sbt_ing_rec_s4),
      .sbt_ing_trap_s4      (sbt_ing_trap_s4),
      .sbt_ing_bar_s4       (sbt_ing_bar_s4),
      .sbt_ing_reason_s4    (sbt_ing_reason_s4),
      .sbt_ing_ctx_set_s4   (sbt_ing_ctx_set_s4),
      .sbt_ing_va           (sbt_ing_va),
      .sbt_ing_bmap         (sbt_ing_bmap),
      .sbt_ing_ras          (sbt_ing_ras),
      .sbt_ing_sync_per     (sbt_ing_sync_per),
      .sbt_ing_credits      (sbt_ing_credits),
      .sbt_ing_bq_credits   (sbt_ing_bq_credits),
      .sbt_ing_dq_credits   (sbt_ing_dq_credits),
      .sbt_ing_dmode        (sbt_ing_dmode),
      .sbt_ing_busy         (sbt_ing_busy)
  );

  sbt_filter u_filter (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart(cfg_hart),
      .cfg_cmp_addr(cfg_cmp_addr),
      .cfg_ctx_value(cfg_ctx_value),
      .cfg_ctx_mask(cfg_ctx_mask),
      .cfg_cmp_ctrl(cfg_cmp_ctrl),
      .sbt_ing_valid_s1(sbt_ing_valid_s1),
      .sbt_ing_enable_s1(sbt_ing_enable_s1),
      .sbt_ing_priv_s1(sbt_ing_priv_s1),
      .sbt_ing_context_s1(sbt_ing_context_s1),
      .sbt_ing_start_s1(sbt_ing_start_s1),
      .sbt_ing_target_s1(sbt_ing_target_s1),
      .sbt_ing_size_s1(sbt_ing_size_s1),
      .sbt_ing_trap_kind_s1(sbt_ing_trap_kind_s1),
      .sbt_ing_judge_s4(sbt_ing_judge_s4),
      .sbt_ing_en_rise_s4(sbt_ing_en_rise_s4),
      .sbt_flt_trace_s4(sbt_flt_trace_s4),
      .sbt_flt_on_q(sbt_flt_on_q),
      .sbt_flt_trigger_s3(sbt_fe_trigger_s3)
  );

  sbt_sync u_sync (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .fabric_reset(sbt_fe_reset_q),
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
      .sbt_itm_bare_s5(sbt_itm_bare_s5),
      .sbt_syn_grp_s7(sbt_syn_grp_s7),
      .sbt_syn_aligned_s7(sbt_syn_aligned_s7),
      .sbt_syn_pend_set_q(sbt_syn_pend_set_q),
      .sbt_syn_ctx_new_s4(sbt_syn_ctx_new_s4),
      .sbt_syn_per_charge_s5(sbt_syn_per_charge_s5),
      .sbt_syn_dq_charge_s5(sbt_syn_dq_charge_s5),
      .sbt_syn_clear_s5(sbt_syn_clear_s5),
      .sbt_syn_push_s5(sbt_syn_push_s5),
      .sbt_syn_pop_s5(sbt_syn_pop_s5),
      .sbt_syn_fall_s5(sbt_syn_fall_s5),
      .sbt_syn_hold_s5(sbt_syn_hold_s5),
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
      .sbt_syn_time_s6(sbt_syn_time_s6)
  );

  sbt_sync_count u_sync_count (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .fabric_reset(sbt_fe_reset_q),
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
      .sbt_syn_me_push_s7(sbt_fe_me_push_s7),
      .sbt_syn_me_entry_s7(sbt_fe_me_entry_s7),
      .sbt_syn_bp_push_s7(sbt_fe_bp_push_s7),
      .sbt_syn_bp_data_s7(sbt_fe_bp_data_s7),
      .sbt_syn_release_s7(sbt_syn_release_s7),
      .sbt_syn_jcount_zero(sbt_syn_jcount_zero),
      .ovf_count_gray(ovf_count_gray)
  );

  sbt_items u_items (
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .fabric_reset         (sbt_fe_reset_q),
      .mr_valid             (mr_valid),
      .mr_block             (mr_block),
      .mr_offset            (mr_offset),
      .mr_store             (mr_store),
      .mr_addr              (mr_addr),
      .sbt_ing_start_s1     (sbt_ing_start_s1),
      .sbt_ing_dmode        (sbt_ing_dmode),
      .sbt_ing_rec_s4       (sbt_ing_rec_s4),
      .sbt_syn_hold_s6      (sbt_syn_hold_s6),
      .sbt_syn_barrier_s6   (sbt_syn_barrier_s6),
      .sbt_itm_sel_s4       (sbt_itm_sel_s4),
      .sbt_itm_block_s4     (sbt_itm_block_s4),
      .sbt_itm_bare_s5      (sbt_itm_bare_s5),
      .sbt_itm_lane_items_s7(sbt_itm_lane_items_s7),
      .sbt_itm_dq_push_s7   (sbt_itm_dq_push_s7),
      .sbt_itm_dq_data_s7   (sbt_itm_dq_data_s7)
  );

  // The return stack and the map merger keep their own stage numbers, two
  // behind the front end's.
  sbt_ras u_ras (
      .clk_core         (clk_core),
      .rst_core_n       (rst_core_n),
      .fabric_reset     (sbt_fe_reset_q),
      .sbt_ing_ras      (sbt_ing_ras),
      .sbt_syn_clear_s3 (sbt_syn_clear_s5),
      .sbt_syn_push_s3  (sbt_syn_push_s5),
      .sbt_syn_pop_s3   (sbt_syn_pop_s5),
      .sbt_syn_fall_s3  (sbt_syn_fall_s5),
      .sbt_syn_target_s4(sbt_syn_target_s6),
      .sbt_ras_full_s4  (sbt_ras_full_s6),
      .sbt_ras_full_s5  (sbt_ras_full_s7),
      .sbt_ras_hit_s5   (sbt_ras_hit_s7)
  );

  sbt_bmap u_bmap (
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .fabric_reset         (sbt_fe_reset_q),
      .sbt_ing_bmap         (sbt_ing_bmap),
      .sbt_syn_bar_s4       (sbt_syn_bar_s6),
      .sbt_syn_bit_s4       (sbt_syn_bit_s6),
      .sbt_syn_value_s5     (sbt_syn_value_s7),
      .sbt_bmp_pmap_valid_s5(sbt_bmp_pmap_valid_s7),
      .sbt_bmp_pmap_count_s5(sbt_bmp_pmap_count_s7),
      .sbt_bmp_pmap_bits_s5 (sbt_bmp_pmap_bits_s7),
      .sbt_bmp_map_valid_s5 (sbt_bmp_map_valid_s7),
      .sbt_bmp_map_bits_s5  (sbt_bmp_map_bits_s7),
      .sbt_bmp_empty        (sbt_bmp_empty)
  );

  // BOUNDARY OUTPUTS
  // Stage 8 only registers what leaves the unit.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      me_push <= 1'b0;
      bp_push <= {SBT_BQ_PUSH_W{1'b0}};
      dq_push <= {SBT_DQ_PUSH_W{1'b0}};
    end else if (fabric_reset || sbt_fe_reset_q) begin
      me_push <= 1'b0;
      bp_push <= {SBT_BQ_PUSH_W{1'b0}};
      dq_push <= {SBT_DQ_PUSH_W{1'b0}};
    end else begin
      me_push <= sbt_fe_me_push_s7;
      bp_push <= sbt_fe_bp_push_s7;
      dq_push <= sbt_itm_dq_push_s7;
    end
  end

  // The trigger is registered from stage 3, so it still pulses with the
  // stage 4 decision of its group.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      trigger <= 1'b0;
    end else begin
      trigger <= sbt_fe_trigger_s3 & sbt_ing_judge_s3 & ~fabric_reset;
    end
  end

  always @(posedge clk_core) begin
    me_entry <= sbt_fe_me_entry_s7;
    bp_data  <= sbt_fe_bp_data_s7;
    dq_data  <= sbt_itm_dq_data_s7;
  end

  // IDLE STATUS
  // Registered because the fabric side samples it through a synchronizer.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fe_idle <= 1'b1;
    end else begin
      fe_idle <= sbt_ing_credits == SBT_EVQ_DEPTH[SBT_CREDIT_W-1:0] &&
          sbt_ing_bq_credits == SBT_BQ_DEPTH[SBT_BQ_CREDIT_W-1:0] &&
          sbt_ing_dq_credits == SBT_DQ_DEPTH[SBT_DQ_CREDIT_W-1:0] &&
          !sbt_syn_hold_s5 && !sbt_syn_hold_s6 && !sbt_syn_hold_s7 && !sbt_ing_busy &&
          sbt_bmp_empty && sbt_syn_jcount_zero;
    end
  end

  // The enable handshake waits only for this one. Once the stop marker has
  // left stage 8, the next session queues behind the entries of the last.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fe_idle_pipe <= 1'b1;
    end else begin
      fe_idle_pipe <= !sbt_syn_hold_s5 && !sbt_syn_hold_s6 && !sbt_syn_hold_s7 && !sbt_ing_busy &&
          sbt_bmp_empty && sbt_syn_jcount_zero && !me_push &&
          bp_push == {SBT_BQ_PUSH_W{1'b0}} && dq_push == {SBT_DQ_PUSH_W{1'b0}};
    end
  end

endmodule
