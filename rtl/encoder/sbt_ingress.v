// Retire ingress, lane walk and credit admission, markers and stall.

module sbt_ingress (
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
    sbt_ing_busy
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam LANE_BAR_W = SBT_LANES * 3;
  localparam LANE_REASON_W = SBT_LANES * 4;
  localparam HALF_W = SBT_ADDR_W / 2;

  // The FIFO is read in whole frames, so the first word of a frame can stay
  // in it through a whole drop, and at most one word less than its size is
  // sure to come free. A larger OVF_SPACE would never end the drop.
  localparam [SBT_OVF_SPACE_W-1:0] OVF_SPACE_SURE = (1 << SBT_FIFO_PTR_W) - 1;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;  // registered, a cycle after the port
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
  // Only the mode is read here, the table size is for the data unit.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  /* verilator lint_on UNUSEDSIGNAL */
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
  output reg [SBT_LANES-1:0] sbt_ing_valid_s1;
  output reg sbt_ing_enable_s1;
  output reg [SBT_LANES*SBT_KIND_W-1:0] sbt_ing_kind_s1;
  output reg [SBT_LANES-1:0] sbt_ing_taken_s1;
  output reg [LANE_ADDR_W-1:0] sbt_ing_target_s1;
  output reg [SBT_LANES*SBT_PRIV_W-1:0] sbt_ing_priv_s1;
  output reg [SBT_LANES*SBT_CTX_W-1:0] sbt_ing_context_s1;
  output reg [SBT_LANES*SBT_CAUSE_W-1:0] sbt_ing_cause_s1;
  output reg [LANE_ADDR_W-1:0] sbt_ing_start_s1;
  output reg [SBT_LANES*SBT_SIZE_W-1:0] sbt_ing_size_s1;
  output reg [SBT_LANES-1:0] sbt_ing_trap_kind_s1;
  output reg [LANE_ADDR_W-1:0] sbt_ing_start_s2;
  output reg [LANE_ADDR_W-1:0] sbt_ing_fall_s2;
  output wire sbt_ing_judge_s3;
  output wire sbt_ing_judge_s4;
  output wire sbt_ing_en_rise_s4;
  output wire sbt_ing_grp_s4;
  output wire sbt_ing_ovf_s4;
  output wire sbt_ing_stop_s4;
  output wire sbt_ing_opened_s4;
  output wire [SBT_LANES-1:0] sbt_ing_rec_s4;
  output wire [SBT_LANES-1:0] sbt_ing_trap_s4;
  output reg [LANE_BAR_W-1:0] sbt_ing_bar_s4;
  output wire [LANE_REASON_W-1:0] sbt_ing_reason_s4;
  output wire [SBT_LANES-1:0] sbt_ing_ctx_set_s4;
  output reg [1:0] sbt_ing_va;
  output reg [SBT_CFG_BMAP_W-1:0] sbt_ing_bmap;
  output reg [SBT_CFG_RAS_W-1:0] sbt_ing_ras;
  output reg [SBT_SYNC_PER_W-1:0] sbt_ing_sync_per;
  output reg [SBT_CREDIT_W-1:0] sbt_ing_credits;
  output reg [SBT_BQ_CREDIT_W-1:0] sbt_ing_bq_credits;
  output reg [SBT_DQ_CREDIT_W-1:0] sbt_ing_dq_credits;
  output reg [SBT_CFG_DMODE_W-1:0] sbt_ing_dmode;
  output wire sbt_ing_busy;

  // RECORD STAGES
  reg sbt_ing_first_q;
  reg [SBT_LANES-1:0] sbt_ing_valid_s2;
  reg [SBT_LANES-1:0] sbt_ing_valid_s3;
  reg [SBT_LANES-1:0] sbt_ing_valid_s4;
  reg sbt_ing_enable_s2;
  reg sbt_ing_enable_s3;
  reg sbt_ing_enable_s4;
  reg [SBT_LANES-1:0] sbt_ing_trap_kind_s2;
  reg [SBT_LANES-1:0] sbt_ing_trap_kind_s3;
  reg [SBT_LANES-1:0] sbt_ing_trap_kind_s4;

  // FALL-THROUGH ADD
  reg [SBT_LANES*(HALF_W+1)-1:0] sbt_ing_fall_lo_s1;
  reg [SBT_LANES*(HALF_W+1)-1:0] sbt_ing_fall_lo_s2;

  // DECISIONS
  wire sbt_ing_present_s4;
  wire sbt_ing_admit_s4;
  wire sbt_ing_drop_s4;
  wire sbt_ing_mark_ovf_s4;
  wire sbt_ing_mark_stop_s4;
  wire sbt_ing_untraced_s4;
  // Watched by the testbench decision monitor only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sbt_ing_restart_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sbt_ing_ovf_stop_s4;
  wire sbt_ing_en_fall_s4;
  wire sbt_ing_charge_s4;
  wire sbt_ing_credit_group;
  wire sbt_ing_credit_stop;
  wire sbt_ing_credit_ovf;
  reg [SBT_FIFO_FREE_W-1:0] sbt_ing_fifo_free_q;
  reg sbt_ing_fifo_ok_q;

  // SESSION AND DROP STATE
  reg sbt_ing_session_q;
  wire sbt_ing_session_next;
  reg sbt_ing_stop_pend_q;
  reg sbt_ing_drop_q;

  // TRACE STATE
  reg sbt_ing_open_q;
  reg sbt_ing_restart_pend_q;
  reg sbt_ing_ovf_pend_q;
  reg sbt_ing_enable_pend_q;

  // LANE WALK
  reg sbt_ing_walk_open_s4;
  reg sbt_ing_walk_opened_s4;
  reg [3:0] sbt_ing_open_reason_s4;
  reg [SBT_LANES-1:0] sbt_ing_walk_rec_s4;
  reg [SBT_LANES-1:0] sbt_ing_walk_trap_s4;
  reg [LANE_BAR_W-1:0] sbt_ing_walk_bar_s4;
  reg [LANE_REASON_W-1:0] sbt_ing_walk_reason_s4;
  reg [SBT_LANES-1:0] sbt_ing_walk_ctx_set_s4;
  reg [SBT_BQ_PUSH_W-1:0] sbt_ing_bq_demand_s4;
  wire [SBT_LANES-1:0] sbt_ing_barrier_lane_s4;
  wire [SBT_BQ_PUSH_W-1:0] sbt_ing_bq_charge_s4;

  // DATA ITEMS
  wire sbt_ing_dq_on;
  reg [SBT_DQ_PUSH_W-1:0] sbt_ing_dq_items_s4;
  wire [SBT_DQ_PUSH_W-1:0] sbt_ing_dq_demand_s4;
  wire [SBT_DQ_PUSH_W-1:0] sbt_ing_dq_charge_s4;
  wire sbt_ing_dq_credit_group;
  wire sbt_ing_dq_credit_stop;
  wire sbt_ing_dq_credit_ovf;

  // CREDITS
  reg [SBT_CREDIT_W-1:0] sbt_ing_credits_base;
  reg [SBT_CREDIT_W-1:0] sbt_ing_credits_taken;
  reg [SBT_BQ_CREDIT_W-1:0] sbt_ing_bq_credits_base;
  reg [SBT_BQ_CREDIT_W-1:0] sbt_ing_bq_credits_taken;
  wire [SBT_CREDIT_W-1:0] sbt_ing_credits_next;
  wire [SBT_BQ_CREDIT_W-1:0] sbt_ing_bq_credits_next;
  reg [SBT_DQ_CREDIT_W-1:0] sbt_ing_dq_credits_base;
  reg [SBT_DQ_BANKS*SBT_DQ_CREDIT_W-1:0] sbt_ing_dq_credits_taken;
  reg [SBT_DQ_CREDIT_W-1:0] sbt_ing_dq_credits_next;

  // SAMPLED CONFIGURATION
  reg sbt_ing_stall_en;
  reg [SBT_STALL_LIMIT_W-1:0] sbt_ing_stall_last;  // STALL_LIMIT minus one
  reg [SBT_OVF_SPACE_W-1:0] sbt_ing_ovf_space;

  // STALL STATE
  reg [SBT_PIPE_COUNT_W-1:0] sbt_ing_pipe_groups;
  reg [SBT_PIPE_LANES_W-1:0] sbt_ing_pipe_lanes;
  reg [SBT_CREDIT_W-1:0] sbt_ing_main_floor;
  reg [SBT_BQ_CREDIT_W-1:0] sbt_ing_bq_floor;
  reg [SBT_DQ_CREDIT_W-1:0] sbt_ing_dq_floor;
  reg sbt_ing_stall_q;
  reg sbt_ing_stall_block_q;
  reg [SBT_STALL_LIMIT_W-1:0] sbt_ing_stall_held_q;  // cycles high before this one
  wire sbt_ing_stall_want;
  wire sbt_ing_stall_expire;
  wire sbt_ing_stall_next;

  // ===========================================================================
  // STAGES 1 TO 4
  // ===========================================================================

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_valid_s1  <= {SBT_LANES{1'b0}};
      sbt_ing_valid_s2  <= {SBT_LANES{1'b0}};
      sbt_ing_valid_s3  <= {SBT_LANES{1'b0}};
      sbt_ing_valid_s4  <= {SBT_LANES{1'b0}};
      sbt_ing_enable_s1 <= 1'b0;
      sbt_ing_enable_s2 <= 1'b0;
      sbt_ing_enable_s3 <= 1'b0;
      sbt_ing_enable_s4 <= 1'b0;
      sbt_ing_first_q   <= 1'b1;
    end else begin
      sbt_ing_valid_s1  <= rt_valid;
      sbt_ing_valid_s2  <= sbt_ing_valid_s1;
      sbt_ing_valid_s3  <= sbt_ing_valid_s2;
      sbt_ing_valid_s4  <= sbt_ing_valid_s3;
      sbt_ing_enable_s1 <= hart_enable & ~fabric_reset;
      sbt_ing_enable_s2 <= sbt_ing_enable_s1 & ~fabric_reset;
      sbt_ing_enable_s3 <= sbt_ing_enable_s2 & ~fabric_reset;
      sbt_ing_enable_s4 <= sbt_ing_enable_s3 & ~fabric_reset;
      sbt_ing_first_q   <= 1'b0;
    end
  end

  always @(posedge clk_core) begin : p_records
    integer lane;
    sbt_ing_start_s1   <= rt_start;
    sbt_ing_size_s1    <= rt_size;
    sbt_ing_kind_s1    <= rt_kind;
    sbt_ing_taken_s1   <= rt_taken;
    sbt_ing_target_s1  <= rt_target;
    sbt_ing_priv_s1    <= rt_priv;
    sbt_ing_context_s1 <= rt_context;
    sbt_ing_cause_s1   <= rt_cause;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_trap_kind_s1[lane] <= rt_kind[lane*SBT_KIND_W+:SBT_KIND_W] == SBT_KIND_TRAP;
    end
    sbt_ing_start_s2 <= sbt_ing_start_s1;
    sbt_ing_trap_kind_s2 <= sbt_ing_trap_kind_s1;
    sbt_ing_trap_kind_s3 <= sbt_ing_trap_kind_s2;
    sbt_ing_trap_kind_s4 <= sbt_ing_trap_kind_s3;
  end

  assign sbt_ing_restart_s1 = sbt_ing_first_q;

  // FALL-THROUGH LOW HALF
  always @(*) begin : p_fall_lo
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_fall_lo_s1[lane*(HALF_W+1)+:HALF_W+1] =
          {1'b0, sbt_ing_start_s1[lane*SBT_ADDR_W+:HALF_W]} +
          {{(HALF_W + 1 - SBT_SIZE_W) {1'b0}}, sbt_ing_size_s1[lane*SBT_SIZE_W+:SBT_SIZE_W]};
    end
  end

  always @(posedge clk_core) begin
    sbt_ing_fall_lo_s2 <= sbt_ing_fall_lo_s1;
  end

  // FALL-THROUGH HIGH HALF
  always @(*) begin : p_fall_hi
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_fall_s2[lane*SBT_ADDR_W+:HALF_W] = sbt_ing_fall_lo_s2[lane*(HALF_W+1)+:HALF_W];
      sbt_ing_fall_s2[lane*SBT_ADDR_W+HALF_W+:HALF_W] =
          sbt_ing_start_s2[lane*SBT_ADDR_W+HALF_W+:HALF_W] +
          {{(HALF_W - 1) {1'b0}}, sbt_ing_fall_lo_s2[lane*(HALF_W+1)+HALF_W]};
    end
  end

  // ===========================================================================
  // STAGE 4 LANE WALK
  // ===========================================================================

  // Opening reason by priority
  always @(*) begin
    if (sbt_ing_restart_pend_q) begin
      sbt_ing_open_reason_s4 = SBT_REASON_RESTART;
    end else if (sbt_ing_ovf_pend_q) begin
      sbt_ing_open_reason_s4 = SBT_REASON_OVERFLOW;
    end else if (sbt_ing_enable_pend_q) begin
      sbt_ing_open_reason_s4 = SBT_REASON_ENABLE;
    end else begin
      sbt_ing_open_reason_s4 = SBT_REASON_START;
    end
  end

  // The walk assumes the group is admitted. Its barrier count is the group's
  // demand, so admission charges exactly what stage 7 writes, apart from a
  // periodic sync that stage 5 adds.
  always @(*) begin : p_lane_walk
    integer lane;
    sbt_ing_walk_open_s4 = sbt_ing_open_q;
    sbt_ing_walk_opened_s4 = 1'b0;
    sbt_ing_walk_rec_s4 = {SBT_LANES{1'b0}};
    sbt_ing_walk_trap_s4 = {SBT_LANES{1'b0}};
    sbt_ing_walk_bar_s4 = {LANE_BAR_W{1'b0}};
    sbt_ing_walk_reason_s4 = {LANE_REASON_W{1'b0}};
    sbt_ing_walk_ctx_set_s4 = {SBT_LANES{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (sbt_ing_valid_s4[lane] && sbt_flt_trace_s4[lane]) begin
        if (sbt_ing_trap_kind_s4[lane]) begin
          // A trap record meeting a closed trace sends nothing.
          if (sbt_ing_walk_open_s4) begin
            sbt_ing_walk_trap_s4[lane] = 1'b1;
            sbt_ing_walk_bar_s4[lane*3+:3] = SBT_BAR_TRAP;
          end
        end else begin
          sbt_ing_walk_rec_s4[lane] = 1'b1;
          if (!sbt_ing_walk_open_s4) begin
            sbt_ing_walk_bar_s4[lane*3+:3] = SBT_BAR_SYNC;
            sbt_ing_walk_reason_s4[lane*4+:4] =
                sbt_ing_walk_opened_s4 ? SBT_REASON_START : sbt_ing_open_reason_s4;
            sbt_ing_walk_open_s4 = 1'b1;
            sbt_ing_walk_opened_s4 = 1'b1;
          end else if (sbt_syn_ctx_new_s4[lane]) begin
            sbt_ing_walk_bar_s4[lane*3+:3] = SBT_BAR_SYNC;
            sbt_ing_walk_reason_s4[lane*4+:4] = SBT_REASON_CONTEXT;
          end
        end
        if (sbt_ing_walk_open_s4) begin
          sbt_ing_walk_ctx_set_s4 = {SBT_LANES{1'b0}};
          sbt_ing_walk_ctx_set_s4[lane] = 1'b1;
        end
      end else if (sbt_ing_valid_s4[lane] && sbt_ing_walk_open_s4) begin
        sbt_ing_walk_bar_s4[lane*3+:3] = SBT_BAR_STOP;
        sbt_ing_walk_open_s4 = 1'b0;
      end
    end
  end

  genvar g_lane;
  generate
    for (g_lane = 0; g_lane < SBT_LANES; g_lane = g_lane + 1) begin : g_barrier_lane
      assign sbt_ing_barrier_lane_s4[g_lane] = sbt_ing_walk_bar_s4[g_lane*3+:3] != SBT_BAR_NONE;
    end
  endgenerate

  always @(*) begin : p_demand
    integer lane;
    sbt_ing_bq_demand_s4 = {SBT_BQ_PUSH_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_bq_demand_s4 = sbt_ing_bq_demand_s4 +
          {{(SBT_BQ_PUSH_W - 1) {1'b0}}, sbt_ing_barrier_lane_s4[lane]};
    end
  end

  // A group with no traced record and no barrier sends nothing, so it takes
  // no credit, is never dropped and does not enter stage 5.
  assign sbt_ing_untraced_s4 = ~|sbt_ing_walk_rec_s4 & ~|sbt_ing_barrier_lane_s4;

  // Data-queue demand, one entry an item of a traced block, or one count
  // entry for a group with barriers and no item
  assign sbt_ing_dq_on = sbt_ing_dmode != SBT_DMODE_OFF;

  always @(*) begin : p_items
    integer item;
    sbt_ing_dq_items_s4 = {SBT_DQ_PUSH_W{1'b0}};
    for (item = 0; item < SBT_MEM_LANES; item = item + 1) begin
      sbt_ing_dq_items_s4 = sbt_ing_dq_items_s4 + {{(SBT_DQ_PUSH_W - 1) {1'b0}},
          sbt_itm_sel_s4[item] &
          sbt_ing_walk_rec_s4[sbt_itm_block_s4[item*SBT_MEM_BLOCK_W+:SBT_MEM_BLOCK_W]]};
    end
  end

  assign sbt_ing_dq_demand_s4 = (sbt_ing_dq_items_s4 != {SBT_DQ_PUSH_W{1'b0}}) ?
      sbt_ing_dq_items_s4 : {{(SBT_DQ_PUSH_W - 1) {1'b0}}, |sbt_ing_barrier_lane_s4};

  // ===========================================================================
  // STAGE 4 ADMISSION
  // ===========================================================================

  // A group is charged one main entry and its payloads, and one payload is
  // held back for the periodic sync that stage 5 may add to it.
  assign sbt_ing_credit_group = sbt_ing_credits != {SBT_CREDIT_W{1'b0}} &&
      sbt_ing_bq_credits >= {{(SBT_BQ_CREDIT_W - SBT_BQ_PUSH_W) {1'b0}}, sbt_ing_bq_demand_s4} +
      SBT_BQ_HOLD[SBT_BQ_CREDIT_W-1:0] && sbt_ing_dq_credit_group;
  assign sbt_ing_credit_stop = sbt_ing_credits != {SBT_CREDIT_W{1'b0}} &&
      sbt_ing_bq_credits >= SBT_BQ_HOLD + 1 && sbt_ing_dq_credit_stop;
  // In stall mode the marker also waits until both queues are above their
  // stall thresholds, so stall can again keep every group once it is taken.
  assign sbt_ing_credit_ovf = sbt_ing_credits >= SBT_OVF_CREDITS &&
      sbt_ing_bq_credits >= SBT_BQ_OVF_CREDITS &&
      (~sbt_ing_stall_en | (sbt_ing_credits > sbt_ing_main_floor &&
                            sbt_ing_bq_credits > sbt_ing_bq_floor)) && sbt_ing_dq_credit_ovf;

  // The data queue is checked only while the data mode is on.
  assign sbt_ing_dq_credit_group = ~sbt_ing_dq_on |
      (sbt_ing_dq_credits >= {{(SBT_DQ_CREDIT_W - SBT_DQ_PUSH_W) {1'b0}}, sbt_ing_dq_demand_s4} +
       SBT_DQ_HOLD[SBT_DQ_CREDIT_W-1:0]);
  assign sbt_ing_dq_credit_stop = ~sbt_ing_dq_on | sbt_ing_dq_credits >= SBT_DQ_HOLD + 1;
  assign sbt_ing_dq_credit_ovf = ~sbt_ing_dq_on | (sbt_ing_dq_credits >= SBT_DQ_OVF_CREDITS &&
      (~sbt_ing_stall_en | sbt_ing_dq_credits > sbt_ing_dq_floor));
  // The FIFO space is judged two cycles late, because the free count
  // arrives late in the cycle from outside the unit.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_fifo_free_q <= {SBT_FIFO_FREE_W{1'b0}};
      sbt_ing_fifo_ok_q   <= 1'b0;
    end else begin
      sbt_ing_fifo_free_q <= fifo_free;
      sbt_ing_fifo_ok_q   <= sbt_ing_fifo_free_q >= sbt_ing_ovf_space;
    end
  end

  // A group that meets a fabric reset is still decided, as not traced, so the
  // decision log pairs with every presented group.
  assign sbt_ing_present_s4 = |sbt_ing_valid_s4;
  assign sbt_ing_judge_s4 = sbt_ing_present_s4 & sbt_ing_session_q & ~fabric_reset;
  // Whether the group now in stage 3 is judged in the next cycle, apart from
  // a fabric reset arriving in this one
  assign sbt_ing_judge_s3 = |sbt_ing_valid_s3 & sbt_ing_session_next;
  assign sbt_ing_admit_s4 = sbt_ing_present_s4 & sbt_ing_session_q & ~fabric_reset &
      (sbt_ing_untraced_s4 | (~sbt_ing_drop_q & sbt_ing_credit_group));
  assign sbt_ing_drop_s4 = sbt_ing_present_s4 & sbt_ing_session_q & ~fabric_reset &
      ~sbt_ing_untraced_s4 & (sbt_ing_drop_q | ~sbt_ing_credit_group);

  // A marker never shares a cycle with an admitted group. The overflow marker
  // therefore waits while untraced groups are admitted during a drop.
  assign sbt_ing_mark_ovf_s4 = sbt_ing_drop_q & sbt_ing_credit_ovf & sbt_ing_fifo_ok_q &
      ~sbt_ing_admit_s4 & ~fabric_reset;
  assign sbt_ing_mark_stop_s4 = sbt_ing_stop_pend_q & ~sbt_ing_drop_q & sbt_ing_credit_stop &
      ~fabric_reset;

  assign sbt_ing_session_next = ~fabric_reset & sbt_ing_enable_s4 &
      (sbt_ing_session_q | ~sbt_ing_stop_pend_q);

  // A new session waits for the stop marker of the old one, so the marker
  // always reaches the queue ahead of the first group of the new session.
  assign sbt_ing_en_rise_s4 = sbt_ing_enable_s4 & ~sbt_ing_session_q & ~sbt_ing_stop_pend_q;
  assign sbt_ing_en_fall_s4 = ~sbt_ing_enable_s4 & sbt_ing_session_q;

  // Into stage 5
  assign sbt_ing_grp_s4 = sbt_ing_admit_s4 & ~sbt_ing_untraced_s4;
  assign sbt_ing_ovf_s4 = sbt_ing_mark_ovf_s4 & sbt_ing_open_q;
  // A stop state at the marker owes the STOP that the dropped records would
  // have carried. It follows the OVF in lane 1, and no overflow SYNC is due.
  assign sbt_ing_ovf_stop_s4 = sbt_ing_ovf_s4 & ~sbt_flt_on_q;
  assign sbt_ing_stop_s4 = sbt_ing_mark_stop_s4;
  assign sbt_ing_opened_s4 = sbt_ing_grp_s4 & sbt_ing_walk_opened_s4;
  assign sbt_ing_rec_s4 = sbt_ing_walk_rec_s4 & {SBT_LANES{sbt_ing_grp_s4}};
  assign sbt_ing_trap_s4 = sbt_ing_walk_trap_s4 & {SBT_LANES{sbt_ing_grp_s4}};
  assign sbt_ing_reason_s4 = sbt_ing_walk_reason_s4 & {LANE_REASON_W{sbt_ing_grp_s4}};
  assign sbt_ing_ctx_set_s4 = sbt_ing_walk_ctx_set_s4 & {SBT_LANES{sbt_ing_grp_s4}};

  // Markers close an open trace in lane 0
  always @(*) begin
    sbt_ing_bar_s4 = sbt_ing_walk_bar_s4 & {LANE_BAR_W{sbt_ing_grp_s4}};
    if (sbt_ing_ovf_s4) begin
      sbt_ing_bar_s4[2:0] = SBT_BAR_OVF;
      if (sbt_ing_ovf_stop_s4) begin
        sbt_ing_bar_s4[3+:3] = SBT_BAR_STOP;
      end
    end else if (sbt_ing_stop_s4 && sbt_ing_open_q) begin
      sbt_ing_bar_s4[2:0] = SBT_BAR_STOP;
    end
  end

  assign sbt_ing_charge_s4 = sbt_ing_grp_s4 | sbt_ing_ovf_s4 | sbt_ing_stop_s4;
  assign sbt_ing_bq_charge_s4 = sbt_ing_grp_s4 ? sbt_ing_bq_demand_s4 :
      {{(SBT_BQ_PUSH_W - 1) {1'b0}}, sbt_ing_ovf_s4 | (sbt_ing_stop_s4 & sbt_ing_open_q)} +
      {{(SBT_BQ_PUSH_W - 1) {1'b0}}, sbt_ing_ovf_stop_s4};
  // A marker with a barrier writes one count entry.
  assign sbt_ing_dq_charge_s4 = ~sbt_ing_dq_on ? {SBT_DQ_PUSH_W{1'b0}} :
      sbt_ing_grp_s4 ? sbt_ing_dq_demand_s4 :
      {{(SBT_DQ_PUSH_W - 1) {1'b0}}, sbt_ing_ovf_s4 | (sbt_ing_stop_s4 & sbt_ing_open_q)};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_session_q <= 1'b0;
      sbt_ing_stop_pend_q <= 1'b0;
      sbt_ing_drop_q <= 1'b0;
    end else if (fabric_reset) begin
      sbt_ing_session_q <= 1'b0;
      sbt_ing_stop_pend_q <= 1'b0;
      sbt_ing_drop_q <= 1'b0;
    end else begin
      sbt_ing_session_q <= sbt_ing_session_next;
      sbt_ing_stop_pend_q <= (sbt_ing_stop_pend_q & ~sbt_ing_mark_stop_s4) | sbt_ing_en_fall_s4;
      sbt_ing_drop_q <= sbt_ing_drop_q ? ~sbt_ing_mark_ovf_s4 : sbt_ing_drop_s4;
    end
  end

  // TRACE STATE
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_open_q <= 1'b0;
      sbt_ing_restart_pend_q <= 1'b1;
      sbt_ing_ovf_pend_q <= 1'b0;
      sbt_ing_enable_pend_q <= 1'b0;
    end else if (fabric_reset) begin
      // Keep a pending restart, because the core reset is still unreported.
      sbt_ing_open_q <= 1'b0;
      sbt_ing_ovf_pend_q <= 1'b0;
      sbt_ing_enable_pend_q <= 1'b0;
    end else begin
      if (sbt_ing_grp_s4) begin
        sbt_ing_open_q <= sbt_ing_walk_open_s4;
      end
      if (sbt_ing_mark_ovf_s4 || sbt_ing_mark_stop_s4) begin
        sbt_ing_open_q <= 1'b0;
      end
      if (sbt_ing_opened_s4) begin
        sbt_ing_restart_pend_q <= 1'b0;
        sbt_ing_ovf_pend_q <= 1'b0;
        sbt_ing_enable_pend_q <= 1'b0;
      end
      if (sbt_ing_mark_ovf_s4) begin
        sbt_ing_ovf_pend_q <= ~sbt_ing_ovf_stop_s4;
      end
      if (sbt_ing_mark_stop_s4) begin
        sbt_ing_ovf_pend_q <= 1'b0;
      end
      if (sbt_ing_en_rise_s4) begin
        sbt_ing_enable_pend_q <= 1'b1;
      end
    end
  end

  assign sbt_ing_busy = sbt_ing_session_q | sbt_ing_stop_pend_q | sbt_ing_drop_q |
      sbt_ing_enable_s1 | sbt_ing_enable_s2 | sbt_ing_enable_s3 | sbt_ing_enable_s4;

  // ===========================================================================
  // CREDITS
  // ===========================================================================

  // The takes come from the back-end unit late in the cycle, so both sums
  // are formed without them and a take only selects one.
  always @(*) begin
    sbt_ing_credits_base = sbt_ing_credits +
        {{(SBT_CREDIT_W - 1) {1'b0}}, sbt_syn_release_s7} -
        {{(SBT_CREDIT_W - 1) {1'b0}}, sbt_ing_charge_s4};
    sbt_ing_credits_taken = sbt_ing_credits_base + 1'b1;
    sbt_ing_bq_credits_base = sbt_ing_bq_credits -
        {{(SBT_BQ_CREDIT_W - SBT_BQ_PUSH_W) {1'b0}}, sbt_ing_bq_charge_s4} -
        {{(SBT_BQ_CREDIT_W - 1) {1'b0}}, sbt_syn_per_charge_s5};
    sbt_ing_bq_credits_taken = sbt_ing_bq_credits_base + 1'b1;
  end

  // The data take is 0 to 4, and it selects one of five sums.
  always @(*) begin : p_dq_credits
    integer taken;
    sbt_ing_dq_credits_base = sbt_ing_dq_credits -
        {{(SBT_DQ_CREDIT_W - SBT_DQ_PUSH_W) {1'b0}}, sbt_ing_dq_charge_s4} -
        {{(SBT_DQ_CREDIT_W - 1) {1'b0}}, sbt_syn_dq_charge_s5};
    sbt_ing_dq_credits_next = sbt_ing_dq_credits_base;
    for (taken = 1; taken <= SBT_DQ_BANKS; taken = taken + 1) begin
      sbt_ing_dq_credits_taken[(taken-1)*SBT_DQ_CREDIT_W+:SBT_DQ_CREDIT_W] =
          sbt_ing_dq_credits_base + taken[SBT_DQ_CREDIT_W-1:0];
      if (sbt_dq_take == taken[SBT_DQ_PUSH_W-1:0]) begin
        sbt_ing_dq_credits_next =
            sbt_ing_dq_credits_taken[(taken-1)*SBT_DQ_CREDIT_W+:SBT_DQ_CREDIT_W];
      end
    end
  end

  assign sbt_ing_credits_next = sbt_evq_take ? sbt_ing_credits_taken : sbt_ing_credits_base;
  assign sbt_ing_bq_credits_next = sbt_bq_take ? sbt_ing_bq_credits_taken : sbt_ing_bq_credits_base;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_credits <= SBT_EVQ_DEPTH[SBT_CREDIT_W-1:0];
      sbt_ing_bq_credits <= SBT_BQ_DEPTH[SBT_BQ_CREDIT_W-1:0];
      sbt_ing_dq_credits <= SBT_DQ_DEPTH[SBT_DQ_CREDIT_W-1:0];
    end else if (fabric_reset) begin
      sbt_ing_credits <= SBT_EVQ_DEPTH[SBT_CREDIT_W-1:0];
      sbt_ing_bq_credits <= SBT_BQ_DEPTH[SBT_BQ_CREDIT_W-1:0];
      sbt_ing_dq_credits <= SBT_DQ_DEPTH[SBT_DQ_CREDIT_W-1:0];
    end else begin
      sbt_ing_credits <= sbt_ing_credits_next;
      sbt_ing_bq_credits <= sbt_ing_bq_credits_next;
      sbt_ing_dq_credits <= sbt_ing_dq_credits_next;
    end
  end

  // ===========================================================================
  // CONFIGURATION SAMPLE
  // ===========================================================================

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_va <= SBT_VA_64;
      sbt_ing_bmap <= SBT_MAP_W[SBT_CFG_BMAP_W-1:0];
      sbt_ing_ras <= {SBT_CFG_RAS_W{1'b0}};
      sbt_ing_stall_en <= 1'b0;
      sbt_ing_sync_per <= SBT_RST_SYNC_PER[SBT_SYNC_PER_W-1:0];
      sbt_ing_stall_last <= SBT_RST_STALL_LIMIT[SBT_STALL_LIMIT_W-1:0] - 1'b1;
      sbt_ing_ovf_space <= SBT_RST_OVF_SPACE[SBT_OVF_SPACE_W-1:0];
      sbt_ing_dmode <= SBT_DMODE_OFF;
    end else if (sbt_ing_en_rise_s4) begin
      case (cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH])
        SBT_VA_BITS_39: sbt_ing_va <= SBT_VA_39;
        SBT_VA_BITS_48: sbt_ing_va <= SBT_VA_48;
        SBT_VA_BITS_57: sbt_ing_va <= SBT_VA_57;
        default: sbt_ing_va <= SBT_VA_64;
      endcase
      sbt_ing_bmap <= cfg_hart[SBT_HART_CFG_BMAP_LSB+:SBT_HART_CFG_BMAP_WIDTH];
      sbt_ing_ras <= cfg_hart[SBT_HART_CFG_RAS_LSB+:SBT_HART_CFG_RAS_WIDTH];
      sbt_ing_stall_en <= cfg_hart[SBT_HART_CFG_STALL_EN_LSB];
      sbt_ing_sync_per <= cfg_sync_per;
      sbt_ing_stall_last <= cfg_stall_limit - 1'b1;
      sbt_ing_ovf_space <= (cfg_ovf_space > OVF_SPACE_SURE) ? OVF_SPACE_SURE : cfg_ovf_space;
      sbt_ing_dmode <= cfg_data[SBT_CFG_DMODE_LSB+:SBT_CFG_DMODE_W];
    end
  end

  // ===========================================================================
  // STALL
  // ===========================================================================

  // Known demand of stages 1 to 3, one entry a group and one payload a lane
  always @(*) begin
    sbt_ing_pipe_groups = {{(SBT_PIPE_COUNT_W - 1) {1'b0}}, |sbt_ing_valid_s1} +
        {{(SBT_PIPE_COUNT_W - 1) {1'b0}}, |sbt_ing_valid_s2} +
        {{(SBT_PIPE_COUNT_W - 1) {1'b0}}, |sbt_ing_valid_s3};
    sbt_ing_pipe_lanes = {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s1[0]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s1[1]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s1[2]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s1[3]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s2[0]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s2[1]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s2[2]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s2[3]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s3[0]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s3[1]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s3[2]} +
        {{(SBT_PIPE_LANES_W - 1) {1'b0}}, sbt_ing_valid_s3[3]};
  end

  always @(*) begin
    sbt_ing_main_floor = SBT_STALL_MAIN_BASE[SBT_CREDIT_W-1:0] +
        {{(SBT_CREDIT_W - SBT_PIPE_COUNT_W) {1'b0}}, sbt_ing_pipe_groups};
    sbt_ing_bq_floor = SBT_STALL_BQ_BASE[SBT_BQ_CREDIT_W-1:0] +
        {{(SBT_BQ_CREDIT_W - SBT_PIPE_LANES_W) {1'b0}}, sbt_ing_pipe_lanes};
    sbt_ing_dq_floor = SBT_STALL_DQ_BASE[SBT_DQ_CREDIT_W-1:0] +
        ({{(SBT_DQ_CREDIT_W - SBT_PIPE_COUNT_W) {1'b0}}, sbt_ing_pipe_groups} <<
         SBT_DQ_FLOOR_SHIFT);
  end

  // Stall stays low during a drop, which only the overflow marker ends. The
  // decision leaves out the takes of this cycle, which makes it a cycle more
  // conservative and keeps the back end's take off the stall flops.
  assign sbt_ing_stall_want = sbt_ing_session_q & sbt_ing_stall_en & ~sbt_ing_drop_q &
      ~fabric_reset &
      (sbt_ing_credits_base < sbt_ing_main_floor || sbt_ing_bq_credits_base < sbt_ing_bq_floor ||
       (sbt_ing_dq_on && sbt_ing_dq_credits_base < sbt_ing_dq_floor));
  // The run length counts from the registered stall, so the decision
  // reaches only the stall and block flops and not the counter.
  assign sbt_ing_stall_expire = sbt_ing_stall_q & (sbt_ing_stall_held_q == sbt_ing_stall_last);
  assign sbt_ing_stall_next = sbt_ing_stall_want & ~sbt_ing_stall_block_q & ~sbt_ing_stall_expire;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_stall_q <= 1'b0;
      sbt_ing_stall_block_q <= 1'b0;
      sbt_ing_stall_held_q <= {SBT_STALL_LIMIT_W{1'b0}};
    end else begin
      sbt_ing_stall_q <= sbt_ing_stall_next & ~fabric_reset_port;
      sbt_ing_stall_block_q <= sbt_ing_stall_want & (sbt_ing_stall_block_q | sbt_ing_stall_expire);
      if (!sbt_ing_stall_q) begin
        sbt_ing_stall_held_q <= {SBT_STALL_LIMIT_W{1'b0}};
      end else begin
        sbt_ing_stall_held_q <= sbt_ing_stall_held_q + 1'b1;
      end
    end
  end

  assign stall = sbt_ing_stall_q;

endmodule
