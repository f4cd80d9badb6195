// Record stages 2 to 4, context compare, periodic placement and sync points.

module sbt_sync (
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
    sbt_itm_bare_s5,
    sbt_syn_grp_s7,
    sbt_syn_aligned_s7,
    sbt_syn_pend_set_q,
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
    sbt_syn_barrier_s6,
    sbt_syn_reason_s6,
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
    sbt_syn_time_s6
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
  input wire sbt_itm_bare_s5;
  input wire sbt_syn_grp_s7;
  input wire sbt_syn_aligned_s7;
  input wire sbt_syn_pend_set_q;
  output reg [SBT_LANES-1:0] sbt_syn_ctx_new_s4;
  output reg sbt_syn_per_charge_s5;
  output wire sbt_syn_dq_charge_s5;
  output reg [SBT_LANES-1:0] sbt_syn_clear_s5;
  output reg [SBT_LANES-1:0] sbt_syn_push_s5;
  output reg [SBT_LANES-1:0] sbt_syn_pop_s5;
  output wire [LANE_ADDR_W-1:0] sbt_syn_fall_s5;
  output reg sbt_syn_hold_s5;
  output reg sbt_syn_hold_s6;
  output reg sbt_syn_grp_s6;
  output reg sbt_syn_aligned_s6;
  output reg sbt_syn_flush_s6;
  output reg [LANE_BAR_W-1:0] sbt_syn_barrier_s6;
  output reg [LANE_REASON_W-1:0] sbt_syn_reason_s6;
  output reg [LANE_TCL_W-1:0] sbt_syn_tcl_s6;
  output reg [SBT_LANES-1:0] sbt_syn_branch_s6;
  output reg [SBT_LANES-1:0] sbt_syn_jal_s6;
  output reg [SBT_LANES-1:0] sbt_syn_jreset_s6;
  output reg [SBT_LANES-1:0] sbt_syn_taken_s6;
  output reg [LANE_ADDR_W-1:0] sbt_syn_point_s6;
  output reg [LANE_ADDR_W-1:0] sbt_syn_target_s6;
  output reg [LANE_PRIV_W-1:0] sbt_syn_priv_s6;
  output reg [LANE_CTX_W-1:0] sbt_syn_ctx_s6;
  output reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s6;
  output reg [SBT_TIME_W-1:0] sbt_syn_time_s6;

  `include "sbt_canonical.vh"

  // RECORD STAGES 2 TO 4
  reg [LANE_ADDR_W-1:0] sbt_syn_target_s2;
  reg [LANE_KIND_W-1:0] sbt_syn_kind_s2;
  reg [SBT_LANES-1:0] sbt_syn_taken_s2;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s2;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s2;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s2;
  reg [LANE_ADDR_W-1:0] sbt_syn_start_s3;
  reg [LANE_ADDR_W-1:0] sbt_syn_fall_s3;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_s3;
  reg [LANE_KIND_W-1:0] sbt_syn_kind_s3;
  reg [SBT_LANES-1:0] sbt_syn_taken_s3;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s3;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s3;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s3;
  reg [LANE_ADDR_W-1:0] sbt_syn_start_s4;
  reg [LANE_ADDR_W-1:0] sbt_syn_fall_s4;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_s4;
  reg [LANE_KIND_W-1:0] sbt_syn_kind_s4;
  reg [SBT_LANES-1:0] sbt_syn_taken_s4;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s4;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s4;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s4;

  // CONTEXT COMPARE
  reg [SBT_CTX_W-1:0] sbt_syn_last_ctx_q;
  reg [SBT_LANES-1:0] sbt_syn_ctx_set_q;
  reg [SBT_LANES-1:1] sbt_syn_ctx_eq_s3;
  reg sbt_syn_last_eq_s3;
  reg [SBT_LANES-1:0] sbt_syn_prev_eq_s3;
  reg [SBT_LANES-1:1] sbt_syn_ctx_eq_s4;
  reg sbt_syn_last_eq_s4;
  reg [SBT_LANES-1:0] sbt_syn_prev_eq_s4;
  reg [SBT_CTX_W-1:0] sbt_syn_set_ctx_s4;

  // CANONICAL ADDRESSES
  reg [LANE_ADDR_W-1:0] sbt_syn_start_c_s4;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_c_s4;
  reg [LANE_ADDR_W-1:0] sbt_syn_fall_c_s4;

  // STAGE 5 REGISTERS
  reg sbt_syn_grp_s5;
  reg sbt_syn_aligned_s5;
  reg sbt_syn_flush_s5;
  reg [SBT_LANES-1:0] sbt_syn_rec_s5;
  reg [SBT_LANES-1:0] sbt_syn_trap_s5;
  reg [LANE_BAR_W-1:0] sbt_syn_bar_s5;
  reg [LANE_REASON_W-1:0] sbt_syn_reason_s5;
  reg [LANE_KIND_W-1:0] sbt_syn_kind_s5;
  reg [SBT_LANES-1:0] sbt_syn_call_s5;  // pushes the return stack
  reg [SBT_LANES-1:0] sbt_syn_ret_s5;  // pops the return stack
  reg [SBT_LANES-1:0] sbt_syn_taken_s5;
  reg [LANE_ADDR_W-1:0] sbt_syn_start_s5;
  reg [LANE_ADDR_W-1:0] sbt_syn_target_s5;
  reg [LANE_ADDR_W-1:0] sbt_syn_fall_q_s5;
  reg [LANE_PRIV_W-1:0] sbt_syn_priv_s5;
  reg [LANE_CTX_W-1:0] sbt_syn_ctx_s5;
  reg [LANE_CAUSE_W-1:0] sbt_syn_cause_s5;
  reg [SBT_TIME_W-1:0] sbt_syn_time_s5;

  // PERIODIC PLACEMENT
  reg [1:0] sbt_syn_per_state_q;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_skip_q;
  reg [1:0] sbt_syn_per_state_s5;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_skip_s5;
  reg [1:0] sbt_syn_per_state_next;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_skip_next;
  reg [SBT_PER_SKIP_W-1:0] sbt_syn_per_passed_s5;
  reg sbt_syn_per_cancel_s5;
  reg [SBT_LANES-1:0] sbt_syn_per_lane_s5;
  reg sbt_syn_placed_s5;

  // STAGE 5 RESULTS
  reg [LANE_BAR_W-1:0] sbt_syn_bar_f_s5;
  reg [LANE_REASON_W-1:0] sbt_syn_reason_f_s5;
  reg [LANE_ADDR_W-1:0] sbt_syn_point_s5;
  reg [LANE_TCL_W-1:0] sbt_syn_tcl_s5;
  reg [SBT_LANES-1:0] sbt_syn_branch_s5;
  reg [SBT_LANES-1:0] sbt_syn_jal_s5;
  reg [SBT_LANES-1:0] sbt_syn_jreset_s5;
  reg [SBT_ADDR_W-1:0] sbt_syn_last_next_q;
  reg [SBT_ADDR_W-1:0] sbt_syn_next_s5;
  reg [SBT_KIND_W-1:0] sbt_syn_kind_l_s5;

  // ===========================================================================
  // RECORD STAGES 2 TO 4
  // ===========================================================================

  always @(posedge clk_core) begin
    sbt_syn_target_s2 <= sbt_ing_target_s1;
    sbt_syn_kind_s2   <= sbt_ing_kind_s1;
    sbt_syn_taken_s2  <= sbt_ing_taken_s1;
    sbt_syn_priv_s2   <= sbt_ing_priv_s1;
    sbt_syn_ctx_s2    <= sbt_ing_context_s1;
    sbt_syn_cause_s2  <= sbt_ing_cause_s1;

    sbt_syn_start_s3  <= sbt_ing_start_s2;
    sbt_syn_fall_s3   <= sbt_ing_fall_s2;
    sbt_syn_target_s3 <= sbt_syn_target_s2;
    sbt_syn_kind_s3   <= sbt_syn_kind_s2;
    sbt_syn_taken_s3  <= sbt_syn_taken_s2;
    sbt_syn_priv_s3   <= sbt_syn_priv_s2;
    sbt_syn_ctx_s3    <= sbt_syn_ctx_s2;
    sbt_syn_cause_s3  <= sbt_syn_cause_s2;

    sbt_syn_start_s4  <= sbt_syn_start_s3;
    sbt_syn_fall_s4   <= sbt_syn_fall_s3;
    sbt_syn_target_s4 <= sbt_syn_target_s3;
    sbt_syn_kind_s4   <= sbt_syn_kind_s3;
    sbt_syn_taken_s4  <= sbt_syn_taken_s3;
    sbt_syn_priv_s4   <= sbt_syn_priv_s3;
    sbt_syn_ctx_s4    <= sbt_syn_ctx_s3;
    sbt_syn_cause_s4  <= sbt_syn_cause_s3;
  end

  // ===========================================================================
  // CONTEXT COMPARE
  // ===========================================================================

  // Lane 0 is compared one stage early with the last context as it stands
  // and with every lane of the group now in admission. Stage 4 then picks
  // the compare of the lane that group left as the last context, so no
  // 32-bit compare sits in the admission loop.
  always @(*) begin : p_ctx_eq
    integer lane;
    for (lane = 1; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_ctx_eq_s3[lane] = sbt_syn_ctx_s3[lane*SBT_CTX_W+:SBT_CTX_W] ==
          sbt_syn_ctx_s3[(lane-1)*SBT_CTX_W+:SBT_CTX_W];
    end
    sbt_syn_last_eq_s3 = sbt_syn_ctx_s3[SBT_CTX_W-1:0] == sbt_syn_last_ctx_q;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_prev_eq_s3[lane] = sbt_syn_ctx_s3[SBT_CTX_W-1:0] ==
          sbt_syn_ctx_s4[lane*SBT_CTX_W+:SBT_CTX_W];
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_ctx_eq_s4  <= sbt_syn_ctx_eq_s3;
    sbt_syn_last_eq_s4 <= sbt_syn_last_eq_s3;
    sbt_syn_prev_eq_s4 <= sbt_syn_prev_eq_s3;
  end

  always @(*) begin : p_ctx_new
    integer lane;
    sbt_syn_ctx_new_s4[0] = (sbt_syn_ctx_set_q != {SBT_LANES{1'b0}}) ?
        ~|(sbt_syn_prev_eq_s4 & sbt_syn_ctx_set_q) : ~sbt_syn_last_eq_s4;
    for (lane = 1; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_ctx_new_s4[lane] = ~sbt_syn_ctx_eq_s4[lane];
    end

    sbt_syn_set_ctx_s4 = sbt_syn_last_ctx_q;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (sbt_ing_ctx_set_s4[lane]) begin
        sbt_syn_set_ctx_s4 = sbt_syn_ctx_s4[lane*SBT_CTX_W+:SBT_CTX_W];
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_last_ctx_q <= {SBT_CTX_W{1'b0}};
      sbt_syn_ctx_set_q  <= {SBT_LANES{1'b0}};
    end else begin
      sbt_syn_last_ctx_q <= sbt_syn_set_ctx_s4;
      sbt_syn_ctx_set_q  <= sbt_ing_ctx_set_s4;
    end
  end

  // ===========================================================================
  // STAGE 4 CANONICAL ADDRESSES
  // ===========================================================================

  always @(*) begin : p_canonical
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_start_c_s4[lane*SBT_ADDR_W+:SBT_ADDR_W] =
          sbt_canonical(sbt_syn_start_s4[lane*SBT_ADDR_W+:SBT_ADDR_W], sbt_ing_va);
      sbt_syn_target_c_s4[lane*SBT_ADDR_W+:SBT_ADDR_W] =
          sbt_canonical(sbt_syn_target_s4[lane*SBT_ADDR_W+:SBT_ADDR_W], sbt_ing_va);
      sbt_syn_fall_c_s4[lane*SBT_ADDR_W+:SBT_ADDR_W] =
          sbt_canonical(sbt_syn_fall_s4[lane*SBT_ADDR_W+:SBT_ADDR_W], sbt_ing_va);
    end
  end

  // STAGE 5 REGISTERS
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_hold_s5 <= 1'b0;
      sbt_syn_grp_s5 <= 1'b0;
      sbt_syn_aligned_s5 <= 1'b0;
      sbt_syn_flush_s5 <= 1'b0;
      sbt_syn_rec_s5 <= {SBT_LANES{1'b0}};
      sbt_syn_trap_s5 <= {SBT_LANES{1'b0}};
      sbt_syn_bar_s5 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s5 <= {LANE_REASON_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_hold_s5 <= 1'b0;
      sbt_syn_grp_s5 <= 1'b0;
      sbt_syn_aligned_s5 <= 1'b0;
      sbt_syn_flush_s5 <= 1'b0;
      sbt_syn_rec_s5 <= {SBT_LANES{1'b0}};
      sbt_syn_trap_s5 <= {SBT_LANES{1'b0}};
      sbt_syn_bar_s5 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s5 <= {LANE_REASON_W{1'b0}};
    end else begin
      sbt_syn_hold_s5 <= sbt_ing_grp_s4 | sbt_ing_ovf_s4 | sbt_ing_stop_s4;
      sbt_syn_grp_s5 <= sbt_ing_grp_s4;
      sbt_syn_aligned_s5 <= sbt_ing_opened_s4;
      sbt_syn_flush_s5 <= sbt_ing_stop_s4;
      sbt_syn_rec_s5 <= sbt_ing_rec_s4;
      sbt_syn_trap_s5 <= sbt_ing_trap_s4;
      sbt_syn_bar_s5 <= sbt_ing_bar_s4;
      sbt_syn_reason_s5 <= sbt_ing_reason_s4;
    end
  end

  // The timestamp is taken as the group leaves admission.
  always @(posedge clk_core) begin : p_stage5_records
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_call_s5[lane] <= sbt_syn_kind_s4[lane*SBT_KIND_W+:SBT_KIND_W] == SBT_KIND_CALL ||
          sbt_syn_kind_s4[lane*SBT_KIND_W+:SBT_KIND_W] == SBT_KIND_ICALL ||
          sbt_syn_kind_s4[lane*SBT_KIND_W+:SBT_KIND_W] == SBT_KIND_SWAP;
      sbt_syn_ret_s5[lane] <= sbt_syn_kind_s4[lane*SBT_KIND_W+:SBT_KIND_W] == SBT_KIND_RETURN ||
          sbt_syn_kind_s4[lane*SBT_KIND_W+:SBT_KIND_W] == SBT_KIND_SWAP;
    end
    sbt_syn_kind_s5 <= sbt_syn_kind_s4;
    sbt_syn_taken_s5 <= sbt_syn_taken_s4;
    sbt_syn_start_s5 <= sbt_syn_start_c_s4;
    sbt_syn_target_s5 <= sbt_syn_target_c_s4;
    sbt_syn_fall_q_s5 <= sbt_syn_fall_c_s4;
    sbt_syn_priv_s5 <= sbt_syn_priv_s4;
    sbt_syn_ctx_s5 <= sbt_syn_ctx_s4;
    sbt_syn_cause_s5 <= sbt_syn_cause_s4;
    sbt_syn_time_s5 <= time_count;
  end

  assign sbt_syn_fall_s5 = sbt_syn_fall_q_s5;

  // ===========================================================================
  // STAGE 5 PERIODIC PLACEMENT
  // ===========================================================================

  // A pending sync set after group g arrives here while g+1 and g+2 can
  // still sit in stages 6 and 7, so those two count toward the lag of three
  // and an aligned sync in either of them cancels it.
  always @(*) begin
    sbt_syn_per_passed_s5 = {1'b0, sbt_syn_grp_s6} + {1'b0, sbt_syn_grp_s7};
    sbt_syn_per_cancel_s5 = (sbt_syn_grp_s6 & sbt_syn_aligned_s6) |
        (sbt_syn_grp_s7 & sbt_syn_aligned_s7);
    if (!sbt_syn_pend_set_q) begin
      sbt_syn_per_state_s5 = sbt_syn_per_state_q;
      sbt_syn_per_skip_s5  = sbt_syn_per_skip_q;
    end else if (sbt_syn_per_cancel_s5) begin
      sbt_syn_per_state_s5 = SBT_PER_IDLE;
      sbt_syn_per_skip_s5  = {SBT_PER_SKIP_W{1'b0}};
    end else if (sbt_syn_per_passed_s5 == SBT_PERIODIC_LAG - 1) begin
      sbt_syn_per_state_s5 = SBT_PER_ARMED;
      sbt_syn_per_skip_s5  = {SBT_PER_SKIP_W{1'b0}};
    end else begin
      sbt_syn_per_state_s5 = SBT_PER_WAIT;
      sbt_syn_per_skip_s5  = SBT_PERIODIC_LAG - 1 - sbt_syn_per_passed_s5;
    end

    sbt_syn_per_state_next = sbt_syn_per_state_s5;
    sbt_syn_per_skip_next = sbt_syn_per_skip_s5;
    sbt_syn_per_lane_s5 = {SBT_LANES{1'b0}};
    sbt_syn_placed_s5 = 1'b0;
    if (sbt_syn_grp_s5) begin
      case (sbt_syn_per_state_s5)
        SBT_PER_ARMED: begin
          if (|sbt_syn_rec_s5) begin
            sbt_syn_per_lane_s5 = sbt_syn_rec_s5 & ~(sbt_syn_rec_s5 - 1'b1);
            sbt_syn_placed_s5 = 1'b1;
            sbt_syn_per_state_next = SBT_PER_IDLE;
          end
        end
        SBT_PER_WAIT: begin
          if (sbt_syn_aligned_s5) begin
            sbt_syn_per_state_next = SBT_PER_IDLE;
          end else if (sbt_syn_per_skip_s5 == 1) begin
            sbt_syn_per_state_next = SBT_PER_ARMED;
            sbt_syn_per_skip_next  = {SBT_PER_SKIP_W{1'b0}};
          end else begin
            sbt_syn_per_skip_next = sbt_syn_per_skip_s5 - 1'b1;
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
  // STAGE 5 BARRIERS, STACK OPERATIONS AND POINTS
  // ===========================================================================

  always @(*) begin : p_barriers
    integer lane;
    sbt_syn_bar_f_s5 = sbt_syn_bar_s5;
    sbt_syn_reason_f_s5 = sbt_syn_reason_s5;
    sbt_syn_next_s5 = sbt_syn_last_next_q;
    sbt_syn_per_charge_s5 = 1'b0;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_kind_l_s5 = sbt_syn_kind_s5[lane*SBT_KIND_W+:SBT_KIND_W];

      // Periodic reason outranks context only. A lane without a barrier
      // gains a payload, which takes the credit held back at admission.
      if (sbt_syn_per_lane_s5[lane]) begin
        sbt_syn_per_charge_s5 = sbt_syn_bar_s5[lane*3+:3] == SBT_BAR_NONE;
        if (sbt_syn_bar_s5[lane*3+:3] == SBT_BAR_NONE ||
            sbt_syn_reason_s5[lane*4+:4] == SBT_REASON_CONTEXT) begin
          sbt_syn_bar_f_s5[lane*3+:3] = SBT_BAR_SYNC;
          sbt_syn_reason_f_s5[lane*4+:4] = SBT_REASON_PERIODIC;
        end
      end

      sbt_syn_clear_s5[lane] = sbt_syn_bar_f_s5[lane*3+:3] == SBT_BAR_SYNC ||
          sbt_syn_bar_f_s5[lane*3+:3] == SBT_BAR_TRAP;
      sbt_syn_push_s5[lane] = sbt_syn_rec_s5[lane] & sbt_syn_call_s5[lane];
      sbt_syn_pop_s5[lane] = sbt_syn_rec_s5[lane] & sbt_syn_ret_s5[lane];
      sbt_syn_branch_s5[lane] = sbt_syn_rec_s5[lane] && sbt_syn_kind_l_s5 == SBT_KIND_BRANCH;
      sbt_syn_jal_s5[lane] = sbt_syn_rec_s5[lane] &&
          (sbt_syn_kind_l_s5 == SBT_KIND_JUMP || sbt_syn_kind_l_s5 == SBT_KIND_CALL);
      sbt_syn_jreset_s5[lane] = sbt_syn_rec_s5[lane] &&
          (sbt_syn_kind_l_s5 == SBT_KIND_BRANCH ||
           (sbt_syn_kind_l_s5 >= SBT_KIND_IJUMP && sbt_syn_kind_l_s5 <= SBT_KIND_XRET));

      if (!sbt_syn_rec_s5[lane]) begin
        sbt_syn_tcl_s5[lane*2+:2] = SBT_TCL_NONE;
      end else begin
        case (sbt_syn_kind_l_s5)
          SBT_KIND_IJUMP, SBT_KIND_ICALL: sbt_syn_tcl_s5[lane*2+:2] = SBT_TCL_INDIRECT;
          SBT_KIND_RETURN, SBT_KIND_SWAP: sbt_syn_tcl_s5[lane*2+:2] = SBT_TCL_RETURN;
          SBT_KIND_XRET: sbt_syn_tcl_s5[lane*2+:2] = SBT_TCL_ADDR;
          default: sbt_syn_tcl_s5[lane*2+:2] = SBT_TCL_NONE;
        endcase
      end

      // Stop and overflow points are the next address of the last traced record.
      if (sbt_syn_bar_f_s5[lane*3+:3] == SBT_BAR_STOP ||
          sbt_syn_bar_f_s5[lane*3+:3] == SBT_BAR_OVF) begin
        sbt_syn_point_s5[lane*SBT_ADDR_W+:SBT_ADDR_W] = sbt_syn_next_s5;
      end else begin
        sbt_syn_point_s5[lane*SBT_ADDR_W+:SBT_ADDR_W] =
            sbt_syn_start_s5[lane*SBT_ADDR_W+:SBT_ADDR_W];
      end

      if (sbt_syn_rec_s5[lane] || sbt_syn_trap_s5[lane]) begin
        if (sbt_syn_kind_l_s5 == SBT_KIND_NONE ||
            (sbt_syn_kind_l_s5 == SBT_KIND_BRANCH && !sbt_syn_taken_s5[lane])) begin
          sbt_syn_next_s5 = sbt_syn_fall_q_s5[lane*SBT_ADDR_W+:SBT_ADDR_W];
        end else begin
          sbt_syn_next_s5 = sbt_syn_target_s5[lane*SBT_ADDR_W+:SBT_ADDR_W];
        end
      end
    end
  end

  // A periodic sync in a group that has neither an item nor a barrier adds
  // a count entry, which takes the data credit held back at admission.
  assign sbt_syn_dq_charge_s5 = sbt_syn_placed_s5 & sbt_itm_bare_s5 & ~|sbt_syn_bar_s5;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_last_next_q <= {SBT_ADDR_W{1'b0}};
    end else begin
      sbt_syn_last_next_q <= sbt_syn_next_s5;
    end
  end

  // STAGE 6 REGISTERS
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_hold_s6 <= 1'b0;
      sbt_syn_grp_s6 <= 1'b0;
      sbt_syn_aligned_s6 <= 1'b0;
      sbt_syn_flush_s6 <= 1'b0;
      sbt_syn_barrier_s6 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s6 <= {LANE_REASON_W{1'b0}};
      sbt_syn_tcl_s6 <= {LANE_TCL_W{1'b0}};
      sbt_syn_branch_s6 <= {SBT_LANES{1'b0}};
      sbt_syn_jal_s6 <= {SBT_LANES{1'b0}};
      sbt_syn_jreset_s6 <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_hold_s6 <= 1'b0;
      sbt_syn_grp_s6 <= 1'b0;
      sbt_syn_aligned_s6 <= 1'b0;
      sbt_syn_flush_s6 <= 1'b0;
      sbt_syn_barrier_s6 <= {LANE_BAR_W{1'b0}};
      sbt_syn_reason_s6 <= {LANE_REASON_W{1'b0}};
      sbt_syn_tcl_s6 <= {LANE_TCL_W{1'b0}};
      sbt_syn_branch_s6 <= {SBT_LANES{1'b0}};
      sbt_syn_jal_s6 <= {SBT_LANES{1'b0}};
      sbt_syn_jreset_s6 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_syn_hold_s6 <= sbt_syn_hold_s5;
      sbt_syn_grp_s6 <= sbt_syn_grp_s5;
      sbt_syn_aligned_s6 <= sbt_syn_aligned_s5 | sbt_syn_placed_s5;
      sbt_syn_flush_s6 <= sbt_syn_flush_s5;
      sbt_syn_barrier_s6 <= sbt_syn_bar_f_s5;
      sbt_syn_reason_s6 <= sbt_syn_reason_f_s5;
      sbt_syn_tcl_s6 <= sbt_syn_tcl_s5;
      sbt_syn_branch_s6 <= sbt_syn_branch_s5;
      sbt_syn_jal_s6 <= sbt_syn_jal_s5;
      sbt_syn_jreset_s6 <= sbt_syn_jreset_s5;
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_taken_s6 <= sbt_syn_taken_s5;
    sbt_syn_point_s6 <= sbt_syn_point_s5;
    sbt_syn_target_s6 <= sbt_syn_target_s5;
    sbt_syn_priv_s6 <= sbt_syn_priv_s5;
    sbt_syn_ctx_s6 <= sbt_syn_ctx_s5;
    sbt_syn_cause_s6 <= sbt_syn_cause_s5;
    sbt_syn_time_s6 <= sbt_syn_time_s5;
  end

endmodule
