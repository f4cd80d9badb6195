// Sync control: trace state, sync points, jump and packet counters, queue entries.

module sbt_sync (
    clk_core,
    rst_core_n,
    fabric_reset,
    time_count,
    sbt_ing_lane_s1,
    sbt_ing_pass_s1,
    sbt_ing_start_s1,
    sbt_ing_kind_s1,
    sbt_ing_taken_s1,
    sbt_ing_target_s1,
    sbt_ing_priv_s1,
    sbt_ing_context_s1,
    sbt_ing_cause_s1,
    sbt_ing_fall_s2,
    sbt_ing_admit_s1,
    sbt_ing_mark_ovf_s1,
    sbt_ing_mark_stop_s1,
    sbt_ing_en_rise_s1,
    sbt_ing_va,
    sbt_ing_sync_per,
    sbt_ras_full_s4,
    sbt_ras_full_s5,
    sbt_ras_hit_s5,
    sbt_bmp_pmap_valid_s5,
    sbt_bmp_pmap_count_s5,
    sbt_bmp_pmap_bits_s5,
    sbt_bmp_map_valid_s5,
    sbt_bmp_map_bits_s5,
    sbt_syn_clear_s3,
    sbt_syn_push_s3,
    sbt_syn_pop_s3,
    sbt_syn_fall_s3,
    sbt_syn_target_s4,
    sbt_syn_bar_s4,
    sbt_syn_bit_s4,
    sbt_syn_value_s5,
    sbt_syn_push_s5,
    sbt_syn_entry_s5,
    sbt_syn_release_s5,
    sbt_syn_hold,
    sbt_syn_jcount_zero,
    ovf_count_gray
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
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
  localparam LANE_JCNT_W = SBT_LANES * SBT_JCNT_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire [SBT_TIME_W-1:0] time_count;
  input wire [SBT_LANES-1:0] sbt_ing_lane_s1;
  input wire [SBT_LANES-1:0] sbt_ing_pass_s1;
  input wire [LANE_ADDR_W-1:0] sbt_ing_start_s1;
  input wire [LANE_KIND_W-1:0] sbt_ing_kind_s1;
  input wire [SBT_LANES-1:0] sbt_ing_taken_s1;
  input wire [LANE_ADDR_W-1:0] sbt_ing_target_s1;
  input wire [LANE_PRIV_W-1:0] sbt_ing_priv_s1;
  input wire [LANE_CTX_W-1:0] sbt_ing_context_s1;
  input wire [LANE_CAUSE_W-1:0] sbt_ing_cause_s1;
  input wire [LANE_ADDR_W-1:0] sbt_ing_fall_s2;
  input wire sbt_ing_admit_s1;
  input wire sbt_ing_mark_ovf_s1;
  input wire sbt_ing_mark_stop_s1;
  input wire sbt_ing_en_rise_s1;
  input wire [1:0] sbt_ing_va;
  input wire [SBT_SYNC_PER_W-1:0] sbt_ing_sync_per;
  input wire [SBT_LANES-1:0] sbt_ras_full_s4;
  input wire [SBT_LANES-1:0] sbt_ras_full_s5;
  input wire [SBT_LANES-1:0] sbt_ras_hit_s5;
  input wire [SBT_LANES-1:0] sbt_bmp_pmap_valid_s5;
  input wire [SBT_LANES*SBT_PMAP_CNT_W-1:0] sbt_bmp_pmap_count_s5;
  input wire [LANE_MAP_W-1:0] sbt_bmp_pmap_bits_s5;
  input wire [SBT_LANES-1:0] sbt_bmp_map_valid_s5;
  input wire [LANE_MAP_W-1:0] sbt_bmp_map_bits_s5;
  output reg [SBT_LANES-1:0] sbt_syn_clear_s3;
  output reg [SBT_LANES-1:0] sbt_syn_push_s3;
  output reg [SBT_LANES-1:0] sbt_syn_pop_s3;
  output wire [LANE_ADDR_W-1:0] sbt_syn_fall_s3;
  output wire [LANE_ADDR_W-1:0] sbt_syn_target_s4;
  output reg [SBT_LANES-1:0] sbt_syn_bar_s4;
  output reg [SBT_LANES-1:0] sbt_syn_bit_s4;
  output reg [SBT_LANES-1:0] sbt_syn_value_s5;
  output wire sbt_syn_push_s5;
  output reg [SBT_EV_W-1:0] sbt_syn_entry_s5;
  output wire sbt_syn_release_s5;
  output wire [3:0] sbt_syn_hold;
  output wire sbt_syn_jcount_zero;
  output reg [SBT_OVF_CNT_W-1:0] ovf_count_gray;

  `include "sbt_canonical.vh"


  // STAGE 2 REGISTERS
  reg [SBT_TIME_W-1:0] sbt_syn_time_s1;
  reg [SBT_LANES-1:1] sbt_syn_ctx_eq_s1;
  reg sbt_syn_grp_s2;
  reg sbt_syn_ovf_s2;
  reg sbt_syn_stop_s2;
  reg sbt_syn_rise_s2;
  reg [SBT_LANES-1:0] sbt_syn_lane_s2;
  reg [SBT_LANES-1:0] sbt_syn_pass_s2;
  reg [SBT_LANES-1:1] sbt_syn_ctx_eq_s2;
  reg [LANE_ADDR_W-1:0] sbt_syn_start_s2;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_s2;
  reg [LANE_KIND_W-1:0] sbt_syn_kind_s2;
  reg [SBT_LANES-1:0] sbt_syn_taken_s2;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s2;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s2;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s2;
  reg [SBT_TIME_W-1:0] sbt_syn_time_s2;

  // TRACE STATE
  reg sbt_syn_open_q;
  reg sbt_syn_restart_pend_q;
  reg sbt_syn_ovf_pend_q;
  reg sbt_syn_enable_pend_q;
  reg [SBT_CTX_W-1:0] sbt_syn_last_ctx_q;
  reg sbt_syn_open_s2;
  reg sbt_syn_opened_s2;
  reg [3:0] sbt_syn_open_reason_s2;
  reg [SBT_LANES-1:0] sbt_syn_rec_s2;
  reg [SBT_LANES-1:0] sbt_syn_trap_s2;
  reg [LANE_BAR_W-1:0] sbt_syn_bar_s2;
  reg [LANE_REASON_W-1:0] sbt_syn_reason_s2;
  reg [SBT_CTX_W-1:0] sbt_syn_last_ctx_s2;
  reg [LANE_ADDR_W-1:0] sbt_syn_start_c_s2;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_c_s2;
  reg [LANE_ADDR_W-1:0] sbt_syn_fall_c_s2;
  wire sbt_syn_hold_s2;

  // STAGE 3 REGISTERS
  reg sbt_syn_hold_s3;
  reg sbt_syn_grp_s3;
  reg sbt_syn_aligned_s3;
  reg sbt_syn_flush_s3;
  reg [SBT_LANES-1:0] sbt_syn_rec_s3;
  reg [SBT_LANES-1:0] sbt_syn_trap_s3;
  reg [LANE_BAR_W-1:0] sbt_syn_bar_s3;
  reg [LANE_REASON_W-1:0] sbt_syn_reason_s3;
  reg [LANE_KIND_W-1:0] sbt_syn_kind_s3;
  reg [SBT_LANES-1:0] sbt_syn_taken_s3;
  reg [LANE_ADDR_W-1:0] sbt_syn_start_s3;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_s3;
  reg [LANE_ADDR_W-1:0] sbt_syn_fall_q_s3;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s3;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s3;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s3;
  reg [SBT_TIME_W-1:0] sbt_syn_time_s3;

  // PERIODIC PLACEMENT
  reg [1:0] sbt_syn_per_state_q;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_skip_q;
  reg [1:0] sbt_syn_per_state_s3;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_skip_s3;
  reg [1:0] sbt_syn_per_state_next;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_skip_next;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_passed_s3;
  reg sbt_syn_per_cancel_s3;
  reg [SBT_LANES-1:0] sbt_syn_per_lane_s3;
  reg sbt_syn_placed_s3;
  reg sbt_syn_pend_set_q;

  // STAGE 3 RESULTS
  reg [LANE_BAR_W-1:0] sbt_syn_bar_f_s3;
  reg [LANE_REASON_W-1:0] sbt_syn_reason_f_s3;
  reg [LANE_ADDR_W-1:0] sbt_syn_point_s3;
  reg [LANE_TCL_W-1:0] sbt_syn_tcl_s3;
  reg [SBT_LANES-1:0] sbt_syn_branch_s3;
  reg [SBT_LANES-1:0] sbt_syn_jal_s3;
  reg [SBT_LANES-1:0] sbt_syn_jreset_s3;
  reg [SBT_ADDR_W-1:0] sbt_syn_last_next_q;
  reg [SBT_ADDR_W-1:0] sbt_syn_next_s3;
  reg [SBT_KIND_W-1:0] sbt_syn_kind_l_s3;

  // STAGE 4 REGISTERS
  reg sbt_syn_hold_s4;
  reg sbt_syn_grp_s4;
  reg sbt_syn_aligned_s4;
  reg sbt_syn_flush_s4;
  reg [LANE_BAR_W-1:0] sbt_syn_bar_q_s4;
  reg [LANE_REASON_W-1:0] sbt_syn_reason_s4;
  reg [LANE_TCL_W-1:0] sbt_syn_tcl_s4;
  reg [SBT_LANES-1:0] sbt_syn_branch_s4;
  reg [SBT_LANES-1:0] sbt_syn_jal_s4;
  reg [SBT_LANES-1:0] sbt_syn_jreset_s4;
  reg [SBT_LANES-1:0] sbt_syn_taken_s4;
  reg [LANE_ADDR_W-1:0] sbt_syn_point_s4;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_q_s4;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s4;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s4;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s4;
  reg [SBT_TIME_W-1:0] sbt_syn_time_s4;

  // JUMP COUNTER
  reg [SBT_JCNT_W-1:0] sbt_syn_jcnt_q;
  reg [SBT_JCNT_W-1:0] sbt_syn_jcnt_s4;
  reg [SBT_LANES-1:0] sbt_syn_jv_s4;
  reg [LANE_JCNT_W-1:0] sbt_syn_jval_s4;
  reg [2:0] sbt_syn_jrun_s4;
  reg sbt_syn_jkeep_s4;

  // STAGE 5 REGISTERS
  reg sbt_syn_hold_s5;
  reg sbt_syn_grp_s5;
  reg sbt_syn_aligned_s5;
  reg sbt_syn_flush_s5;
  reg sbt_syn_jlimit_s5;
  reg [LANE_BAR_W-1:0] sbt_syn_bar_s5;
  reg [LANE_REASON_W-1:0] sbt_syn_reason_s5;
  reg [LANE_TCL_W-1:0] sbt_syn_tcl_s5;
  reg [SBT_LANES-1:0] sbt_syn_jv_s5;
  reg [LANE_JCNT_W-1:0] sbt_syn_jval_s5;
  reg [SBT_LANES-1:0] sbt_syn_taken_s5;
  reg [LANE_ADDR_W-1:0] sbt_syn_point_s5;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_s5;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s5;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s5;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s5;
  reg [SBT_TIME_W-1:0] sbt_syn_time_s5;

  // PACKET COUNTER
  reg [SBT_PKT_DIST_W-1:0] sbt_syn_dist_q;
  reg [SBT_PKT_DIST_W-1:0] sbt_syn_neg_per_q;
  reg [SBT_PKT_DIST_W-1:0] sbt_syn_dist_s5;
  reg sbt_syn_pend_q;
  reg sbt_syn_trig_s5;
  reg [LANE_TCL_W-1:0] sbt_syn_tgt_s5;
  reg [SBT_LANES-1:0] sbt_syn_slot_s5;
  reg [SBT_GRP_PKT_W-1:0] sbt_syn_total_s5;
  reg [SBT_GRP_PKT_W-1:0] sbt_syn_after_s5;
  reg [SBT_LANE_PKT_W-1:0] sbt_syn_lane_pkt_s5;
  reg sbt_syn_tpkt_s5;
  reg [SBT_OVF_CNT_W-1:0] sbt_syn_ovf_cnt_q;
  reg [SBT_OVF_CNT_W-1:0] sbt_syn_ovf_cnt_next;
  wire sbt_syn_ovf_sent_s5;

  // ===========================================================================
  // STAGE 1 CAPTURE
  // ===========================================================================

  always @(*) begin : p_ctx_eq
    integer lane;
    for (lane = 1; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_ctx_eq_s1[lane] = sbt_ing_context_s1[lane*SBT_CTX_W+:SBT_CTX_W] ==
          sbt_ing_context_s1[(lane-1)*SBT_CTX_W+:SBT_CTX_W];
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_time_s1 <= time_count;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_grp_s2  <= 1'b0;
      sbt_syn_ovf_s2  <= 1'b0;
      sbt_syn_stop_s2 <= 1'b0;
      sbt_syn_rise_s2 <= 1'b0;
      sbt_syn_lane_s2 <= {SBT_LANES{1'b0}};
      sbt_syn_pass_s2 <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_grp_s2  <= 1'b0;
      sbt_syn_ovf_s2  <= 1'b0;
      sbt_syn_stop_s2 <= 1'b0;
      sbt_syn_rise_s2 <= 1'b0;
      sbt_syn_lane_s2 <= {SBT_LANES{1'b0}};
      sbt_syn_pass_s2 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_syn_grp_s2  <= sbt_ing_admit_s1;
      sbt_syn_ovf_s2  <= sbt_ing_mark_ovf_s1;
      sbt_syn_stop_s2 <= sbt_ing_mark_stop_s1;
      sbt_syn_rise_s2 <= sbt_ing_en_rise_s1;
      sbt_syn_lane_s2 <= sbt_ing_lane_s1;
      sbt_syn_pass_s2 <= sbt_ing_pass_s1;
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_ctx_eq_s2 <= sbt_syn_ctx_eq_s1;
    sbt_syn_start_s2  <= sbt_ing_start_s1;
    sbt_syn_target_s2 <= sbt_ing_target_s1;
    sbt_syn_kind_s2   <= sbt_ing_kind_s1;
    sbt_syn_taken_s2  <= sbt_ing_taken_s1;
    sbt_syn_priv_s2   <= sbt_ing_priv_s1;
    sbt_syn_ctx_s2    <= sbt_ing_context_s1;
    sbt_syn_cause_s2  <= sbt_ing_cause_s1;
    sbt_syn_time_s2   <= sbt_syn_time_s1;
  end

  assign sbt_syn_hold_s2 = sbt_syn_grp_s2 | sbt_syn_ovf_s2 | sbt_syn_stop_s2;

  // ===========================================================================
  // STAGE 2 SYNC POINTS
  // ===========================================================================

  always @(*) begin : p_canonical
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_start_c_s2[lane*SBT_ADDR_W+:SBT_ADDR_W] =
          sbt_canonical(sbt_syn_start_s2[lane*SBT_ADDR_W+:SBT_ADDR_W], sbt_ing_va);
      sbt_syn_target_c_s2[lane*SBT_ADDR_W+:SBT_ADDR_W] =
          sbt_canonical(sbt_syn_target_s2[lane*SBT_ADDR_W+:SBT_ADDR_W], sbt_ing_va);
      sbt_syn_fall_c_s2[lane*SBT_ADDR_W+:SBT_ADDR_W] =
          sbt_canonical(sbt_ing_fall_s2[lane*SBT_ADDR_W+:SBT_ADDR_W], sbt_ing_va);
    end
  end

  // Opening reason by priority
  always @(*) begin
    if (sbt_syn_restart_pend_q) begin
      sbt_syn_open_reason_s2 = SBT_REASON_RESTART;
    end else if (sbt_syn_ovf_pend_q) begin
      sbt_syn_open_reason_s2 = SBT_REASON_OVERFLOW;
    end else if (sbt_syn_enable_pend_q) begin
      sbt_syn_open_reason_s2 = SBT_REASON_ENABLE;
    end else begin
      sbt_syn_open_reason_s2 = SBT_REASON_START;
    end
  end

  // Lane walk
  always @(*) begin : p_lane_walk
    integer lane;
    sbt_syn_open_s2 = sbt_syn_open_q;
    sbt_syn_opened_s2 = 1'b0;
    sbt_syn_last_ctx_s2 = sbt_syn_last_ctx_q;
    sbt_syn_rec_s2 = {SBT_LANES{1'b0}};
    sbt_syn_trap_s2 = {SBT_LANES{1'b0}};
    sbt_syn_bar_s2 = {LANE_BAR_W{1'b0}};
    sbt_syn_reason_s2 = {LANE_REASON_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (sbt_syn_lane_s2[lane] && sbt_syn_pass_s2[lane]) begin
        if (sbt_syn_kind_s2[lane*SBT_KIND_W+:SBT_KIND_W] == SBT_KIND_TRAP) begin
          // A trap record meeting a closed trace sends nothing.
          if (sbt_syn_open_s2) begin
            sbt_syn_trap_s2[lane] = 1'b1;
            sbt_syn_bar_s2[lane*3+:3] = SBT_BAR_TRAP;
          end
        end else begin
          sbt_syn_rec_s2[lane] = 1'b1;
          if (!sbt_syn_open_s2) begin
            sbt_syn_bar_s2[lane*3+:3] = SBT_BAR_SYNC;
            sbt_syn_reason_s2[lane*4+:4] =
                sbt_syn_opened_s2 ? SBT_REASON_START : sbt_syn_open_reason_s2;
            sbt_syn_open_s2 = 1'b1;
            sbt_syn_opened_s2 = 1'b1;
          end else if (lane == 0 ? sbt_syn_ctx_s2[SBT_CTX_W-1:0] != sbt_syn_last_ctx_q :
                       !sbt_syn_ctx_eq_s2[lane]) begin
            sbt_syn_bar_s2[lane*3+:3] = SBT_BAR_SYNC;
            sbt_syn_reason_s2[lane*4+:4] = SBT_REASON_CONTEXT;
          end
        end
        if (sbt_syn_open_s2) begin
          sbt_syn_last_ctx_s2 = sbt_syn_ctx_s2[lane*SBT_CTX_W+:SBT_CTX_W];
        end
      end else if (sbt_syn_lane_s2[lane] && sbt_syn_open_s2) begin
        sbt_syn_bar_s2[lane*3+:3] = SBT_BAR_STOP;
        sbt_syn_open_s2 = 1'b0;
      end
    end

    // Markers close an open trace in slot 0
    if ((sbt_syn_ovf_s2 || sbt_syn_stop_s2) && sbt_syn_open_q) begin
      sbt_syn_bar_s2[2:0] = sbt_syn_ovf_s2 ? SBT_BAR_OVF : SBT_BAR_STOP;
      sbt_syn_open_s2 = 1'b0;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_open_q <= 1'b0;
      sbt_syn_restart_pend_q <= 1'b1;
      sbt_syn_ovf_pend_q <= 1'b0;
      sbt_syn_enable_pend_q <= 1'b0;
      sbt_syn_last_ctx_q <= {SBT_CTX_W{1'b0}};
    end else if (fabric_reset) begin
      // Keep a pending restart, because the core reset is still unreported.
      sbt_syn_open_q <= 1'b0;
      sbt_syn_ovf_pend_q <= 1'b0;
      sbt_syn_enable_pend_q <= 1'b0;
    end else begin
      sbt_syn_open_q <= sbt_syn_open_s2;
      sbt_syn_last_ctx_q <= sbt_syn_last_ctx_s2;
      if (sbt_syn_opened_s2) begin
        sbt_syn_restart_pend_q <= 1'b0;
        sbt_syn_ovf_pend_q <= 1'b0;
        sbt_syn_enable_pend_q <= 1'b0;
      end
      if (sbt_syn_ovf_s2) begin
        sbt_syn_ovf_pend_q <= 1'b1;
      end
      if (sbt_syn_stop_s2) begin
        sbt_syn_ovf_pend_q <= 1'b0;
      end
      if (sbt_syn_rise_s2) begin
        sbt_syn_enable_pend_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_hold_s3 <= 1'b0;
      sbt_syn_grp_s3 <= 1'b0;
      sbt_syn_aligned_s3 <= 1'b0;
      sbt_syn_flush_s3 <= 1'b0;
      sbt_syn_rec_s3 <= {SBT_LANES{1'b0}};
      sbt_syn_trap_s3 <= {SBT_LANES{1'b0}};
      sbt_syn_bar_s3 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s3 <= {LANE_REASON_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_hold_s3 <= 1'b0;
      sbt_syn_grp_s3 <= 1'b0;
      sbt_syn_aligned_s3 <= 1'b0;
      sbt_syn_flush_s3 <= 1'b0;
      sbt_syn_rec_s3 <= {SBT_LANES{1'b0}};
      sbt_syn_trap_s3 <= {SBT_LANES{1'b0}};
      sbt_syn_bar_s3 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s3 <= {LANE_REASON_W{1'b0}};
    end else begin
      sbt_syn_hold_s3 <= sbt_syn_hold_s2;
      sbt_syn_grp_s3 <= sbt_syn_grp_s2;
      sbt_syn_aligned_s3 <= sbt_syn_opened_s2;
      sbt_syn_flush_s3 <= sbt_syn_stop_s2;
      sbt_syn_rec_s3 <= sbt_syn_rec_s2;
      sbt_syn_trap_s3 <= sbt_syn_trap_s2;
      sbt_syn_bar_s3 <= sbt_syn_bar_s2;
      sbt_syn_reason_s3 <= sbt_syn_reason_s2;
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_kind_s3 <= sbt_syn_kind_s2;
    sbt_syn_taken_s3 <= sbt_syn_taken_s2;
    sbt_syn_start_s3 <= sbt_syn_start_c_s2;
    sbt_syn_target_s3 <= sbt_syn_target_c_s2;
    sbt_syn_fall_q_s3 <= sbt_syn_fall_c_s2;
    sbt_syn_priv_s3 <= sbt_syn_priv_s2;
    sbt_syn_ctx_s3 <= sbt_syn_ctx_s2;
    sbt_syn_cause_s3 <= sbt_syn_cause_s2;
    sbt_syn_time_s3 <= sbt_syn_time_s2;
  end

  assign sbt_syn_fall_s3 = sbt_syn_fall_q_s3;

  // ===========================================================================
  // STAGE 3 PERIODIC PLACEMENT
  // ===========================================================================

  // A pending sync set after group g arrives here while g+1 and g+2 can
  // still sit in stages 4 and 5, so those two count toward the lag of three
  // and an aligned sync in either of them cancels it.
  always @(*) begin
    sbt_syn_per_passed_s3 = {1'b0, sbt_syn_grp_s4} + {1'b0, sbt_syn_grp_s5};
    sbt_syn_per_cancel_s3 = (sbt_syn_grp_s4 & sbt_syn_aligned_s4) |
        (sbt_syn_grp_s5 & sbt_syn_aligned_s5);
    if (!sbt_syn_pend_set_q) begin
      sbt_syn_per_state_s3 = sbt_syn_per_state_q;
      sbt_syn_per_skip_s3  = sbt_syn_per_skip_q;
    end else if (sbt_syn_per_cancel_s3) begin
      sbt_syn_per_state_s3 = SBT_PER_IDLE;
      sbt_syn_per_skip_s3  = {SBT_PER_SKIP_W{1'b0}};
    end else if (sbt_syn_per_passed_s3 == SBT_PERIODIC_LAG - 1) begin
      sbt_syn_per_state_s3 = SBT_PER_ARMED;
      sbt_syn_per_skip_s3  = {SBT_PER_SKIP_W{1'b0}};
    end else begin
      sbt_syn_per_state_s3 = SBT_PER_WAIT;
      sbt_syn_per_skip_s3  = SBT_PERIODIC_LAG - 1 - sbt_syn_per_passed_s3;
    end

    sbt_syn_per_state_next = sbt_syn_per_state_s3;
    sbt_syn_per_skip_next = sbt_syn_per_skip_s3;
    sbt_syn_per_lane_s3 = {SBT_LANES{1'b0}};
    sbt_syn_placed_s3 = 1'b0;
    if (sbt_syn_grp_s3) begin
      case (sbt_syn_per_state_s3)
        SBT_PER_ARMED: begin
          if (|sbt_syn_rec_s3) begin
            sbt_syn_per_lane_s3 = sbt_syn_rec_s3 & ~(sbt_syn_rec_s3 - 1'b1);
            sbt_syn_placed_s3 = 1'b1;
            sbt_syn_per_state_next = SBT_PER_IDLE;
          end
        end
        SBT_PER_WAIT: begin
          if (sbt_syn_aligned_s3) begin
            sbt_syn_per_state_next = SBT_PER_IDLE;
          end else if (sbt_syn_per_skip_s3 == 1) begin
            sbt_syn_per_state_next = SBT_PER_ARMED;
            sbt_syn_per_skip_next  = {SBT_PER_SKIP_W{1'b0}};
          end else begin
            sbt_syn_per_skip_next = sbt_syn_per_skip_s3 - 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_per_state_q <= SBT_PER_IDLE;
      sbt_syn_per_skip_q  <= {SBT_PER_SKIP_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_per_state_q <= SBT_PER_IDLE;
      sbt_syn_per_skip_q  <= {SBT_PER_SKIP_W{1'b0}};
    end else begin
      sbt_syn_per_state_q <= sbt_syn_per_state_next;
      sbt_syn_per_skip_q  <= sbt_syn_per_skip_next;
    end
  end

  // ===========================================================================
  // STAGE 3 BARRIERS, STACK OPERATIONS AND POINTS
  // ===========================================================================

  always @(*) begin : p_barriers
    integer lane;
    sbt_syn_bar_f_s3 = sbt_syn_bar_s3;
    sbt_syn_reason_f_s3 = sbt_syn_reason_s3;
    sbt_syn_next_s3 = sbt_syn_last_next_q;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_kind_l_s3 = sbt_syn_kind_s3[lane*SBT_KIND_W+:SBT_KIND_W];

      // Periodic reason outranks context only
      if (sbt_syn_per_lane_s3[lane]) begin
        if (sbt_syn_bar_s3[lane*3+:3] == SBT_BAR_NONE ||
            sbt_syn_reason_s3[lane*4+:4] == SBT_REASON_CONTEXT) begin
          sbt_syn_bar_f_s3[lane*3+:3] = SBT_BAR_SYNC;
          sbt_syn_reason_f_s3[lane*4+:4] = SBT_REASON_PERIODIC;
        end
      end

      sbt_syn_clear_s3[lane] = sbt_syn_bar_f_s3[lane*3+:3] == SBT_BAR_SYNC ||
          sbt_syn_bar_f_s3[lane*3+:3] == SBT_BAR_TRAP;
      sbt_syn_push_s3[lane] = sbt_syn_rec_s3[lane] &&
          (sbt_syn_kind_l_s3 == SBT_KIND_CALL || sbt_syn_kind_l_s3 == SBT_KIND_ICALL ||
           sbt_syn_kind_l_s3 == SBT_KIND_SWAP);
      sbt_syn_pop_s3[lane] = sbt_syn_rec_s3[lane] &&
          (sbt_syn_kind_l_s3 == SBT_KIND_RETURN || sbt_syn_kind_l_s3 == SBT_KIND_SWAP);
      sbt_syn_branch_s3[lane] = sbt_syn_rec_s3[lane] && sbt_syn_kind_l_s3 == SBT_KIND_BRANCH;
      sbt_syn_jal_s3[lane] = sbt_syn_rec_s3[lane] &&
          (sbt_syn_kind_l_s3 == SBT_KIND_JUMP || sbt_syn_kind_l_s3 == SBT_KIND_CALL);
      sbt_syn_jreset_s3[lane] = sbt_syn_rec_s3[lane] &&
          (sbt_syn_kind_l_s3 == SBT_KIND_BRANCH ||
           (sbt_syn_kind_l_s3 >= SBT_KIND_IJUMP && sbt_syn_kind_l_s3 <= SBT_KIND_XRET));

      if (!sbt_syn_rec_s3[lane]) begin
        sbt_syn_tcl_s3[lane*2+:2] = SBT_TCL_NONE;
      end else begin
        case (sbt_syn_kind_l_s3)
          SBT_KIND_IJUMP, SBT_KIND_ICALL: sbt_syn_tcl_s3[lane*2+:2] = SBT_TCL_INDIRECT;
          SBT_KIND_RETURN, SBT_KIND_SWAP: sbt_syn_tcl_s3[lane*2+:2] = SBT_TCL_RETURN;
          SBT_KIND_XRET: sbt_syn_tcl_s3[lane*2+:2] = SBT_TCL_ADDR;
          default: sbt_syn_tcl_s3[lane*2+:2] = SBT_TCL_NONE;
        endcase
      end

      // Stop and overflow points are the next address of the last traced record.
      if (sbt_syn_bar_f_s3[lane*3+:3] == SBT_BAR_STOP ||
          sbt_syn_bar_f_s3[lane*3+:3] == SBT_BAR_OVF) begin
        sbt_syn_point_s3[lane*SBT_ADDR_W+:SBT_ADDR_W] = sbt_syn_next_s3;
      end else begin
        sbt_syn_point_s3[lane*SBT_ADDR_W+:SBT_ADDR_W] =
            sbt_syn_start_s3[lane*SBT_ADDR_W+:SBT_ADDR_W];
      end

      if (sbt_syn_rec_s3[lane] || sbt_syn_trap_s3[lane]) begin
        if (sbt_syn_kind_l_s3 == SBT_KIND_NONE ||
            (sbt_syn_kind_l_s3 == SBT_KIND_BRANCH && !sbt_syn_taken_s3[lane])) begin
          sbt_syn_next_s3 = sbt_syn_fall_q_s3[lane*SBT_ADDR_W+:SBT_ADDR_W];
        end else begin
          sbt_syn_next_s3 = sbt_syn_target_s3[lane*SBT_ADDR_W+:SBT_ADDR_W];
        end
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_last_next_q <= {SBT_ADDR_W{1'b0}};
    end else begin
      sbt_syn_last_next_q <= sbt_syn_next_s3;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_hold_s4 <= 1'b0;
      sbt_syn_grp_s4 <= 1'b0;
      sbt_syn_aligned_s4 <= 1'b0;
      sbt_syn_flush_s4 <= 1'b0;
      sbt_syn_bar_q_s4 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s4 <= {LANE_REASON_W{1'b0}};
      sbt_syn_tcl_s4 <= {LANE_TCL_W{1'b0}};
      sbt_syn_branch_s4 <= {SBT_LANES{1'b0}};
      sbt_syn_jal_s4 <= {SBT_LANES{1'b0}};
      sbt_syn_jreset_s4 <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_hold_s4 <= 1'b0;
      sbt_syn_grp_s4 <= 1'b0;
      sbt_syn_aligned_s4 <= 1'b0;
      sbt_syn_flush_s4 <= 1'b0;
      sbt_syn_bar_q_s4 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s4 <= {LANE_REASON_W{1'b0}};
      sbt_syn_tcl_s4 <= {LANE_TCL_W{1'b0}};
      sbt_syn_branch_s4 <= {SBT_LANES{1'b0}};
      sbt_syn_jal_s4 <= {SBT_LANES{1'b0}};
      sbt_syn_jreset_s4 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_syn_hold_s4 <= sbt_syn_hold_s3;
      sbt_syn_grp_s4 <= sbt_syn_grp_s3;
      sbt_syn_aligned_s4 <= sbt_syn_aligned_s3 | sbt_syn_placed_s3;
      sbt_syn_flush_s4 <= sbt_syn_flush_s3;
      sbt_syn_bar_q_s4 <= sbt_syn_bar_f_s3;
      sbt_syn_reason_s4 <= sbt_syn_reason_f_s3;
      sbt_syn_tcl_s4 <= sbt_syn_tcl_s3;
      sbt_syn_branch_s4 <= sbt_syn_branch_s3;
      sbt_syn_jal_s4 <= sbt_syn_jal_s3;
      sbt_syn_jreset_s4 <= sbt_syn_jreset_s3;
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_taken_s4 <= sbt_syn_taken_s3;
    sbt_syn_point_s4 <= sbt_syn_point_s3;
    sbt_syn_target_q_s4 <= sbt_syn_target_s3;
    sbt_syn_priv_s4 <= sbt_syn_priv_s3;
    sbt_syn_ctx_s4 <= sbt_syn_ctx_s3;
    sbt_syn_cause_s4 <= sbt_syn_cause_s3;
    sbt_syn_time_s4 <= sbt_syn_time_s3;
  end

  assign sbt_syn_target_s4 = sbt_syn_target_q_s4;

  // ===========================================================================
  // STAGE 4 JUMP COUNTER AND MAP INPUTS
  // ===========================================================================

  always @(*) begin : p_jump_count
    integer lane;
    sbt_syn_jrun_s4 = 3'd0;
    sbt_syn_jkeep_s4 = 1'b1;
    sbt_syn_jv_s4 = {SBT_LANES{1'b0}};
    sbt_syn_jval_s4 = {LANE_JCNT_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_bar_s4[lane] = sbt_syn_bar_q_s4[lane*3+:3] != SBT_BAR_NONE;
      sbt_syn_bit_s4[lane] = sbt_syn_branch_s4[lane] |
          (sbt_ras_full_s4[lane] & (sbt_syn_tcl_s4[lane*2+:2] == SBT_TCL_RETURN));

      if (sbt_syn_bar_s4[lane]) begin
        sbt_syn_jval_s4[lane*SBT_JCNT_W+:SBT_JCNT_W] =
            sbt_syn_jkeep_s4 ? sbt_syn_jcnt_q + {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s4} :
            {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s4};
        sbt_syn_jv_s4[lane] = sbt_syn_jval_s4[lane*SBT_JCNT_W+:SBT_JCNT_W] != {SBT_JCNT_W{1'b0}};
        sbt_syn_jrun_s4 = 3'd0;
        sbt_syn_jkeep_s4 = 1'b0;
      end
      if (sbt_syn_jal_s4[lane]) begin
        sbt_syn_jrun_s4 = sbt_syn_jrun_s4 + 1'b1;
      end else if (sbt_syn_jreset_s4[lane]) begin
        sbt_syn_jrun_s4  = 3'd0;
        sbt_syn_jkeep_s4 = 1'b0;
      end
    end
    sbt_syn_jcnt_s4 = sbt_syn_jkeep_s4 ?
        sbt_syn_jcnt_q + {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s4} :
        {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s4};
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_jcnt_q <= {SBT_JCNT_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_jcnt_q <= {SBT_JCNT_W{1'b0}};
    end else if (sbt_syn_hold_s4) begin
      sbt_syn_jcnt_q <= sbt_syn_jcnt_s4;
    end
  end

  assign sbt_syn_jcount_zero = sbt_syn_jcnt_q == {SBT_JCNT_W{1'b0}};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_hold_s5 <= 1'b0;
      sbt_syn_grp_s5 <= 1'b0;
      sbt_syn_aligned_s5 <= 1'b0;
      sbt_syn_flush_s5 <= 1'b0;
      sbt_syn_jlimit_s5 <= 1'b0;
      sbt_syn_bar_s5 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s5 <= {LANE_REASON_W{1'b0}};
      sbt_syn_tcl_s5 <= {LANE_TCL_W{1'b0}};
      sbt_syn_jv_s5 <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_hold_s5 <= 1'b0;
      sbt_syn_grp_s5 <= 1'b0;
      sbt_syn_aligned_s5 <= 1'b0;
      sbt_syn_flush_s5 <= 1'b0;
      sbt_syn_jlimit_s5 <= 1'b0;
      sbt_syn_bar_s5 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s5 <= {LANE_REASON_W{1'b0}};
      sbt_syn_tcl_s5 <= {LANE_TCL_W{1'b0}};
      sbt_syn_jv_s5 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_syn_hold_s5 <= sbt_syn_hold_s4;
      sbt_syn_grp_s5 <= sbt_syn_grp_s4;
      sbt_syn_aligned_s5 <= sbt_syn_aligned_s4;
      sbt_syn_flush_s5 <= sbt_syn_flush_s4;
      sbt_syn_jlimit_s5 <= sbt_syn_jcnt_s4 >= SBT_JCNT_SYNC_LIMIT;
      sbt_syn_bar_s5 <= sbt_syn_bar_q_s4;
      sbt_syn_reason_s5 <= sbt_syn_reason_s4;
      sbt_syn_tcl_s5 <= sbt_syn_tcl_s4;
      sbt_syn_jv_s5 <= sbt_syn_jv_s4;
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_jval_s5 <= sbt_syn_jval_s4;
    sbt_syn_taken_s5 <= sbt_syn_taken_s4;
    sbt_syn_point_s5 <= sbt_syn_point_s4;
    sbt_syn_target_s5 <= sbt_syn_target_q_s4;
    sbt_syn_priv_s5 <= sbt_syn_priv_s4;
    sbt_syn_ctx_s5 <= sbt_syn_ctx_s4;
    sbt_syn_cause_s5 <= sbt_syn_cause_s4;
    sbt_syn_time_s5 <= sbt_syn_time_s4;
  end

  // ===========================================================================
  // STAGE 5 TARGETS AND PACKET COUNT
  // ===========================================================================

  always @(*) begin : p_packet_count
    integer lane;
    sbt_syn_total_s5 = {SBT_GRP_PKT_W{1'b0}};
    sbt_syn_after_s5 = {SBT_GRP_PKT_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_value_s5[lane] = (sbt_syn_tcl_s5[lane*2+:2] == SBT_TCL_RETURN) ?
          sbt_ras_hit_s5[lane] : sbt_syn_taken_s5[lane];

      case (sbt_syn_tcl_s5[lane*2+:2])
        SBT_TCL_ADDR: sbt_syn_tgt_s5[lane*2+:2] = SBT_TGT_ADDR;
        SBT_TCL_INDIRECT: sbt_syn_tgt_s5[lane*2+:2] = SBT_TGT_INDIRECT;
        SBT_TCL_RETURN:
        sbt_syn_tgt_s5[lane*2+:2] = (sbt_ras_full_s5[lane] && sbt_ras_hit_s5[lane]) ?
            SBT_TGT_REF : SBT_TGT_ADDR;
        default: sbt_syn_tgt_s5[lane*2+:2] = SBT_TGT_NONE;
      endcase

      // A reference-only target updates the back end but is not a packet.
      sbt_syn_tpkt_s5 = sbt_syn_tgt_s5[lane*2+:2] == SBT_TGT_ADDR ||
          sbt_syn_tgt_s5[lane*2+:2] == SBT_TGT_INDIRECT;
      sbt_syn_lane_pkt_s5 = {2'b00, sbt_bmp_pmap_valid_s5[lane]} +
          {2'b00, sbt_syn_jv_s5[lane]} +
          {2'b00, sbt_syn_bar_s5[lane*3+:3] != SBT_BAR_NONE} +
          {2'b00, sbt_bmp_map_valid_s5[lane]} + {2'b00, sbt_syn_tpkt_s5};
      sbt_syn_slot_s5[lane] = (sbt_syn_lane_pkt_s5 != {SBT_LANE_PKT_W{1'b0}}) ||
          (sbt_syn_tgt_s5[lane*2+:2] != SBT_TGT_NONE);

      sbt_syn_total_s5 = sbt_syn_total_s5 + {2'b00, sbt_syn_lane_pkt_s5};
      if (sbt_syn_bar_s5[lane*3+:3] == SBT_BAR_SYNC &&
          sbt_syn_reason_s5[lane*4+:4] != SBT_REASON_CONTEXT) begin
        sbt_syn_after_s5 = {3'b000, sbt_bmp_map_valid_s5[lane]} + {3'b000, sbt_syn_tpkt_s5};
      end else begin
        sbt_syn_after_s5 = sbt_syn_after_s5 + {2'b00, sbt_syn_lane_pkt_s5};
      end
    end
  end

  // The counter holds the distance to the period (count minus SYNC_PER) and
  // freezes once it reaches zero, because only reaching the period matters.
  always @(*) begin
    if (sbt_syn_aligned_s5) begin
      sbt_syn_dist_s5 = sbt_syn_neg_per_q +
          {{(SBT_PKT_DIST_W - SBT_GRP_PKT_W) {1'b0}}, sbt_syn_after_s5};
    end else if (!sbt_syn_dist_q[SBT_PKT_DIST_W-1]) begin
      sbt_syn_dist_s5 = sbt_syn_dist_q;
    end else begin
      sbt_syn_dist_s5 = sbt_syn_dist_q +
          {{(SBT_PKT_DIST_W - SBT_GRP_PKT_W) {1'b0}}, sbt_syn_total_s5};
    end
    sbt_syn_trig_s5 = ~sbt_syn_dist_s5[SBT_PKT_DIST_W-1] | sbt_syn_jlimit_s5;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_neg_per_q <= SBT_PKT_DIST_FAR;
    end else begin
      sbt_syn_neg_per_q <= -{{(SBT_PKT_DIST_W - SBT_SYNC_PER_W) {1'b0}}, sbt_ing_sync_per};
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_dist_q <= SBT_PKT_DIST_FAR;
      sbt_syn_pend_q <= 1'b0;
      sbt_syn_pend_set_q <= 1'b0;
    end else if (fabric_reset) begin
      sbt_syn_dist_q <= SBT_PKT_DIST_FAR;
      sbt_syn_pend_q <= 1'b0;
      sbt_syn_pend_set_q <= 1'b0;
    end else begin
      sbt_syn_pend_set_q <= 1'b0;
      if (sbt_syn_hold_s5) begin
        sbt_syn_dist_q <= sbt_syn_dist_s5;
      end
      if (sbt_syn_grp_s5) begin
        sbt_syn_pend_set_q <= sbt_syn_trig_s5 & (sbt_syn_aligned_s5 | ~sbt_syn_pend_q);
        sbt_syn_pend_q <= sbt_syn_aligned_s5 ? sbt_syn_trig_s5 : (sbt_syn_pend_q | sbt_syn_trig_s5);
      end
    end
  end

  // ===========================================================================
  // STAGE 5 QUEUE ENTRY
  // ===========================================================================

  always @(*) begin : p_entry
    integer lane;
    sbt_syn_entry_s5 = {SBT_EV_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_VALID] = sbt_syn_slot_s5[lane];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_PMAP_VALID] = sbt_bmp_pmap_valid_s5[lane];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_PMAP_COUNT+:SBT_PMAP_CNT_W] =
          sbt_bmp_pmap_count_s5[lane*SBT_PMAP_CNT_W+:SBT_PMAP_CNT_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_PMAP_BITS+:SBT_MAP_W] =
          sbt_bmp_pmap_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_JCNT_VALID] = sbt_syn_jv_s5[lane];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_JCNT+:SBT_JCNT_W] =
          sbt_syn_jval_s5[lane*SBT_JCNT_W+:SBT_JCNT_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_BARRIER+:3] = sbt_syn_bar_s5[lane*3+:3];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_REASON+:4] = sbt_syn_reason_s5[lane*4+:4];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_MAP_VALID] = sbt_bmp_map_valid_s5[lane];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_MAP_BITS+:SBT_MAP_W] =
          sbt_bmp_map_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_TGT+:2] = sbt_syn_tgt_s5[lane*2+:2];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_TARGET+:SBT_ADDR_W] =
          sbt_syn_target_s5[lane*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_POINT+:SBT_ADDR_W] =
          sbt_syn_point_s5[lane*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_PRIV+:SBT_PRIV_W] =
          sbt_syn_priv_s5[lane*SBT_PRIV_W+:SBT_PRIV_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_CONTEXT+:SBT_CTX_W] =
          sbt_syn_ctx_s5[lane*SBT_CTX_W+:SBT_CTX_W];
      sbt_syn_entry_s5[lane*SBT_LN_W+SBT_LN_CAUSE+:SBT_CAUSE_W] =
          sbt_syn_cause_s5[lane*SBT_CAUSE_W+:SBT_CAUSE_W];
    end
    sbt_syn_entry_s5[SBT_EV_TIME+:SBT_TIME_W] = sbt_syn_time_s5;
    sbt_syn_entry_s5[SBT_EV_FLUSH] = sbt_syn_flush_s5;
  end

  // Entries that send nothing give their credit back instead of queueing.
  assign sbt_syn_push_s5 = sbt_syn_hold_s5 & ((|sbt_syn_slot_s5) | sbt_syn_flush_s5);
  assign sbt_syn_release_s5 = sbt_syn_hold_s5 & ~((|sbt_syn_slot_s5) | sbt_syn_flush_s5);
  assign sbt_syn_hold = {sbt_syn_hold_s5, sbt_syn_hold_s4, sbt_syn_hold_s3, sbt_syn_hold_s2};

  // ===========================================================================
  // OVERFLOW COUNT
  // ===========================================================================

  assign sbt_syn_ovf_sent_s5 = sbt_syn_hold_s5 && sbt_syn_bar_s5[2:0] == SBT_BAR_OVF;

  always @(*) begin
    sbt_syn_ovf_cnt_next = sbt_syn_ovf_cnt_q + {{(SBT_OVF_CNT_W - 1) {1'b0}}, sbt_syn_ovf_sent_s5};
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_ovf_cnt_q <= {SBT_OVF_CNT_W{1'b0}};
      ovf_count_gray <= {SBT_OVF_CNT_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_ovf_cnt_q <= {SBT_OVF_CNT_W{1'b0}};
      ovf_count_gray <= {SBT_OVF_CNT_W{1'b0}};
    end else begin
      sbt_syn_ovf_cnt_q <= sbt_syn_ovf_cnt_next;
      ovf_count_gray <= sbt_syn_ovf_cnt_next ^ (sbt_syn_ovf_cnt_next >> 1);
    end
  end

endmodule
