// Jump and packet counters of the sync control, and the queue entries they write.

module sbt_sync_count (
    clk_core,
    rst_core_n,
    fabric_reset,
    sbt_ing_sync_per,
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
    sbt_syn_time_s6,
    sbt_ras_full_s6,
    sbt_ras_full_s7,
    sbt_ras_hit_s7,
    sbt_bmp_pmap_valid_s7,
    sbt_bmp_pmap_count_s7,
    sbt_bmp_pmap_bits_s7,
    sbt_bmp_map_valid_s7,
    sbt_bmp_map_bits_s7,
    sbt_itm_lane_items_s7,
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
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam LANE_PRIV_W = SBT_LANES * SBT_PRIV_W;
  localparam LANE_CTX_W = SBT_LANES * SBT_CTX_W;
  localparam LANE_CAUSE_W = SBT_LANES * SBT_CAUSE_W;
  localparam LANE_BAR_W = SBT_LANES * 3;
  localparam LANE_REASON_W = SBT_LANES * 4;
  localparam LANE_TCL_W = SBT_LANES * 2;
  localparam LANE_MAP_W = SBT_LANES * SBT_MAP_W;
  localparam LANE_JCNT_W = SBT_LANES * SBT_JCNT_W;
  localparam LANE_BP_W = SBT_LANES * SBT_BP_W;
  localparam RANK_W = 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire [SBT_SYNC_PER_W-1:0] sbt_ing_sync_per;
  input wire sbt_syn_hold_s6;
  input wire sbt_syn_grp_s6;
  input wire sbt_syn_aligned_s6;
  input wire sbt_syn_flush_s6;
  input wire [LANE_BAR_W-1:0] sbt_syn_barrier_s6;
  input wire [LANE_REASON_W-1:0] sbt_syn_reason_s6;
  input wire [LANE_TCL_W-1:0] sbt_syn_tcl_s6;
  input wire [SBT_LANES-1:0] sbt_syn_branch_s6;
  input wire [SBT_LANES-1:0] sbt_syn_jal_s6;
  input wire [SBT_LANES-1:0] sbt_syn_jreset_s6;
  input wire [SBT_LANES-1:0] sbt_syn_taken_s6;
  input wire [LANE_ADDR_W-1:0] sbt_syn_point_s6;
  input wire [LANE_ADDR_W-1:0] sbt_syn_target_s6;
  input wire [LANE_PRIV_W-1:0] sbt_syn_priv_s6;
  input wire [LANE_CTX_W-1:0] sbt_syn_ctx_s6;
  input wire [LANE_CAUSE_W-1:0] sbt_syn_cause_s6;
  input wire [SBT_TIME_W-1:0] sbt_syn_time_s6;
  input wire [SBT_LANES-1:0] sbt_ras_full_s6;
  input wire [SBT_LANES-1:0] sbt_ras_full_s7;
  input wire [SBT_LANES-1:0] sbt_ras_hit_s7;
  input wire [SBT_LANES-1:0] sbt_bmp_pmap_valid_s7;
  input wire [SBT_LANES*SBT_PMAP_CNT_W-1:0] sbt_bmp_pmap_count_s7;
  input wire [LANE_MAP_W-1:0] sbt_bmp_pmap_bits_s7;
  input wire [SBT_LANES-1:0] sbt_bmp_map_valid_s7;
  input wire [LANE_MAP_W-1:0] sbt_bmp_map_bits_s7;
  input wire [SBT_LANES*SBT_DQ_PUSH_W-1:0] sbt_itm_lane_items_s7;
  output reg [SBT_LANES-1:0] sbt_syn_bar_s6;
  output reg [SBT_LANES-1:0] sbt_syn_bit_s6;
  output reg [SBT_LANES-1:0] sbt_syn_value_s7;
  output reg sbt_syn_hold_s7;
  output reg sbt_syn_grp_s7;
  output reg sbt_syn_aligned_s7;
  output reg sbt_syn_pend_set_q;
  output wire sbt_syn_me_push_s7;
  output reg [SBT_ME_W-1:0] sbt_syn_me_entry_s7;
  output reg [SBT_BQ_PUSH_W-1:0] sbt_syn_bp_push_s7;
  output reg [LANE_BP_W-1:0] sbt_syn_bp_data_s7;
  output wire sbt_syn_release_s7;
  output wire sbt_syn_jcount_zero;
  output reg [SBT_OVF_CNT_W-1:0] ovf_count_gray;

  // JUMP COUNTER
  reg [SBT_JCNT_W-1:0] sbt_syn_jcnt_q;
  reg [SBT_JCNT_W-1:0] sbt_syn_jcnt_s6;
  reg [SBT_LANES-1:0] sbt_syn_jv_s6;
  reg [LANE_JCNT_W-1:0] sbt_syn_jval_s6;
  reg [2:0] sbt_syn_jrun_s6;
  reg sbt_syn_jkeep_s6;

  // PAYLOAD PACKING AND TARGET SLOTS
  reg [SBT_BQ_PUSH_W-1:0] sbt_syn_bp_count_s6;
  reg [SBT_LANES*RANK_W-1:0] sbt_syn_bp_rank_s6;
  reg [LANE_ADDR_W-1:0] sbt_syn_bp_addr_s6;
  reg [LANE_CTX_W-1:0] sbt_syn_bp_ctx_s6;
  reg [LANE_JCNT_W-1:0] sbt_syn_bp_jcnt_s6;
  reg [LANE_CAUSE_W-1:0] sbt_syn_bp_cause_s6;
  reg [LANE_REASON_W-1:0] sbt_syn_bp_reason_s6;
  reg [LANE_PRIV_W-1:0] sbt_syn_bp_priv_s6;
  reg [SBT_LANES-1:0] sbt_syn_need_s6;
  reg [SBT_LANES-1:0] sbt_syn_tsel_s6;
  reg [SBT_ADDR_W-1:0] sbt_syn_target0_s6;
  reg [SBT_ADDR_W-1:0] sbt_syn_target1_s6;
  reg sbt_syn_slot_used_s6;
  reg [SBT_LANES-1:0] sbt_syn_align_s6;

  // STAGE 7 REGISTERS
  reg sbt_syn_flush_s7;
  reg sbt_syn_jlimit_s7;
  reg [LANE_BAR_W-1:0] sbt_syn_barrier_s7;
  reg [SBT_LANES-1:0] sbt_syn_align_s7;
  reg [LANE_TCL_W-1:0] sbt_syn_tcl_s7;
  reg [SBT_LANES-1:0] sbt_syn_jv_s7;
  reg [SBT_LANES-1:0] sbt_syn_bit_s7;
  reg [SBT_LANES-1:0] sbt_syn_tsel_s7;
  reg [SBT_LANES-1:0] sbt_syn_taken_s7;
  reg [SBT_ADDR_W-1:0] sbt_syn_target0_s7;
  reg [SBT_ADDR_W-1:0] sbt_syn_target1_s7;
  reg [LANE_ADDR_W-1:0] sbt_syn_bp_addr_s7;
  reg [LANE_CTX_W-1:0] sbt_syn_bp_ctx_s7;
  reg [LANE_JCNT_W-1:0] sbt_syn_bp_jcnt_s7;
  reg [LANE_CAUSE_W-1:0] sbt_syn_bp_cause_s7;
  reg [LANE_REASON_W-1:0] sbt_syn_bp_reason_s7;
  reg [LANE_PRIV_W-1:0] sbt_syn_bp_priv_s7;
  reg [SBT_TIME_W-1:0] sbt_syn_time_s7;

  // PACKET COUNTER
  reg [SBT_PKT_DIST_W-1:0] sbt_syn_dist_q;
  reg [SBT_PKT_DIST_W-1:0] sbt_syn_neg_per_q;
  reg [SBT_PKT_DIST_W-1:0] sbt_syn_dist_s7;
  reg sbt_syn_pend_q;
  reg sbt_syn_trig_s7;
  reg [LANE_TCL_W-1:0] sbt_syn_tgt_s7;
  reg [SBT_LANES-1:0] sbt_syn_active_s7;
  reg [SBT_GRP_PKT_W-1:0] sbt_syn_total_s7;
  reg [SBT_GRP_PKT_W-1:0] sbt_syn_after_s7;
  reg [SBT_LANE_PKT_W-1:0] sbt_syn_lane_pkt_s7;
  reg sbt_syn_tpkt_s7;

  // FIRST MAP OF THE ENTRY
  reg sbt_syn_map_found_s7;
  reg [SBT_MAP_W-1:0] sbt_syn_map_s7;
  reg [SBT_PMAP_CNT_W-1:0] sbt_syn_map_count_s7;

  // OVERFLOW COUNT
  reg [SBT_OVF_CNT_W-1:0] sbt_syn_ovf_cnt_q;
  reg [SBT_OVF_CNT_W-1:0] sbt_syn_ovf_cnt_next;
  wire sbt_syn_ovf_sent_s7;

  // ===========================================================================
  // STAGE 6 JUMP COUNTER AND MAP INPUTS
  // ===========================================================================

  always @(*) begin : p_jump_count
    integer lane;
    sbt_syn_jrun_s6 = 3'd0;
    sbt_syn_jkeep_s6 = 1'b1;
    sbt_syn_jv_s6 = {SBT_LANES{1'b0}};
    sbt_syn_jval_s6 = {LANE_JCNT_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_bar_s6[lane] = sbt_syn_barrier_s6[lane*3+:3] != SBT_BAR_NONE;
      sbt_syn_bit_s6[lane] = sbt_syn_branch_s6[lane] |
          (sbt_ras_full_s6[lane] & (sbt_syn_tcl_s6[lane*2+:2] == SBT_TCL_RETURN));

      if (sbt_syn_bar_s6[lane]) begin
        sbt_syn_jval_s6[lane*SBT_JCNT_W+:SBT_JCNT_W] =
            sbt_syn_jkeep_s6 ? sbt_syn_jcnt_q + {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s6} :
            {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s6};
        sbt_syn_jv_s6[lane] = sbt_syn_jval_s6[lane*SBT_JCNT_W+:SBT_JCNT_W] != {SBT_JCNT_W{1'b0}};
        sbt_syn_jrun_s6 = 3'd0;
        sbt_syn_jkeep_s6 = 1'b0;
      end
      if (sbt_syn_jal_s6[lane]) begin
        sbt_syn_jrun_s6 = sbt_syn_jrun_s6 + 1'b1;
      end else if (sbt_syn_jreset_s6[lane]) begin
        sbt_syn_jrun_s6  = 3'd0;
        sbt_syn_jkeep_s6 = 1'b0;
      end
    end
    sbt_syn_jcnt_s6 = sbt_syn_jkeep_s6 ?
        sbt_syn_jcnt_q + {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s6} :
        {{(SBT_JCNT_W - 3) {1'b0}}, sbt_syn_jrun_s6};
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_jcnt_q <= {SBT_JCNT_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_jcnt_q <= {SBT_JCNT_W{1'b0}};
    end else if (sbt_syn_hold_s6) begin
      sbt_syn_jcnt_q <= sbt_syn_jcnt_s6;
    end
  end

  assign sbt_syn_jcount_zero = sbt_syn_jcnt_q == {SBT_JCNT_W{1'b0}};

  // ===========================================================================
  // STAGE 6 PAYLOAD PACKING AND TARGET SLOTS
  // ===========================================================================

  // Barrier lanes in lane order
  always @(*) begin : p_payload_rank
    integer lane;
    sbt_syn_bp_count_s6 = {SBT_BQ_PUSH_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_bp_rank_s6[lane*RANK_W+:RANK_W] = sbt_syn_bp_count_s6[RANK_W-1:0];
      if (sbt_syn_bar_s6[lane]) begin
        sbt_syn_bp_count_s6 = sbt_syn_bp_count_s6 + 1'b1;
      end
    end
  end

  always @(*) begin : p_payload_pack
    integer lane;
    integer slot;
    sbt_syn_bp_addr_s6 = {LANE_ADDR_W{1'b0}};
    sbt_syn_bp_ctx_s6 = {LANE_CTX_W{1'b0}};
    sbt_syn_bp_jcnt_s6 = {LANE_JCNT_W{1'b0}};
    sbt_syn_bp_cause_s6 = {LANE_CAUSE_W{1'b0}};
    sbt_syn_bp_reason_s6 = {LANE_REASON_W{1'b0}};
    sbt_syn_bp_priv_s6 = {LANE_PRIV_W{1'b0}};
    for (slot = 0; slot < SBT_LANES; slot = slot + 1) begin
      for (lane = slot; lane < SBT_LANES; lane = lane + 1) begin
        if (sbt_syn_bar_s6[lane] && sbt_syn_bp_rank_s6[lane*RANK_W+:RANK_W] == slot[RANK_W-1:0]) begin
          sbt_syn_bp_addr_s6[slot*SBT_ADDR_W+:SBT_ADDR_W] =
              sbt_syn_point_s6[lane*SBT_ADDR_W+:SBT_ADDR_W];
          sbt_syn_bp_ctx_s6[slot*SBT_CTX_W+:SBT_CTX_W] = sbt_syn_ctx_s6[lane*SBT_CTX_W+:SBT_CTX_W];
          sbt_syn_bp_jcnt_s6[slot*SBT_JCNT_W+:SBT_JCNT_W] =
              sbt_syn_jval_s6[lane*SBT_JCNT_W+:SBT_JCNT_W];
          sbt_syn_bp_cause_s6[slot*SBT_CAUSE_W+:SBT_CAUSE_W] =
              sbt_syn_cause_s6[lane*SBT_CAUSE_W+:SBT_CAUSE_W];
          sbt_syn_bp_reason_s6[slot*4+:4] = sbt_syn_reason_s6[lane*4+:4];
          sbt_syn_bp_priv_s6[slot*SBT_PRIV_W+:SBT_PRIV_W] =
              sbt_syn_priv_s6[lane*SBT_PRIV_W+:SBT_PRIV_W];
        end
      end
    end
  end

  // A trap's handler is its record's target, so a trap lane takes a slot too.
  always @(*) begin : p_target_slots
    integer lane;
    sbt_syn_slot_used_s6 = 1'b0;
    sbt_syn_tsel_s6 = {SBT_LANES{1'b0}};
    sbt_syn_target0_s6 = {SBT_ADDR_W{1'b0}};
    sbt_syn_target1_s6 = {SBT_ADDR_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_need_s6[lane] = sbt_syn_tcl_s6[lane*2+:2] != SBT_TCL_NONE ||
          sbt_syn_barrier_s6[lane*3+:3] == SBT_BAR_TRAP;
      sbt_syn_align_s6[lane] = sbt_syn_barrier_s6[lane*3+:3] == SBT_BAR_SYNC &&
          sbt_syn_reason_s6[lane*4+:4] != SBT_REASON_CONTEXT;
      if (sbt_syn_need_s6[lane]) begin
        if (!sbt_syn_slot_used_s6) begin
          sbt_syn_target0_s6 = sbt_syn_target_s6[lane*SBT_ADDR_W+:SBT_ADDR_W];
        end else begin
          sbt_syn_target1_s6 = sbt_syn_target_s6[lane*SBT_ADDR_W+:SBT_ADDR_W];
          sbt_syn_tsel_s6[lane] = 1'b1;
        end
        sbt_syn_slot_used_s6 = 1'b1;
      end
    end
  end

  // STAGE 7 REGISTERS
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_syn_hold_s7 <= 1'b0;
      sbt_syn_grp_s7 <= 1'b0;
      sbt_syn_aligned_s7 <= 1'b0;
      sbt_syn_flush_s7 <= 1'b0;
      sbt_syn_jlimit_s7 <= 1'b0;
      sbt_syn_barrier_s7 <= {LANE_BAR_W{1'b0}};
      sbt_syn_align_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_tcl_s7 <= {LANE_TCL_W{1'b0}};
      sbt_syn_jv_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_bit_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_tsel_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_bp_push_s7 <= {SBT_BQ_PUSH_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_syn_hold_s7 <= 1'b0;
      sbt_syn_grp_s7 <= 1'b0;
      sbt_syn_aligned_s7 <= 1'b0;
      sbt_syn_flush_s7 <= 1'b0;
      sbt_syn_jlimit_s7 <= 1'b0;
      sbt_syn_barrier_s7 <= {LANE_BAR_W{1'b0}};
      sbt_syn_align_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_tcl_s7 <= {LANE_TCL_W{1'b0}};
      sbt_syn_jv_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_bit_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_tsel_s7 <= {SBT_LANES{1'b0}};
      sbt_syn_bp_push_s7 <= {SBT_BQ_PUSH_W{1'b0}};
    end else begin
      sbt_syn_hold_s7 <= sbt_syn_hold_s6;
      sbt_syn_grp_s7 <= sbt_syn_grp_s6;
      sbt_syn_aligned_s7 <= sbt_syn_aligned_s6;
      sbt_syn_flush_s7 <= sbt_syn_flush_s6;
      sbt_syn_jlimit_s7 <= sbt_syn_jcnt_s6 >= SBT_JCNT_SYNC_LIMIT;
      sbt_syn_barrier_s7 <= sbt_syn_barrier_s6;
      sbt_syn_align_s7 <= sbt_syn_align_s6;
      sbt_syn_tcl_s7 <= sbt_syn_tcl_s6;
      sbt_syn_jv_s7 <= sbt_syn_jv_s6;
      sbt_syn_bit_s7 <= sbt_syn_bit_s6;
      sbt_syn_tsel_s7 <= sbt_syn_tsel_s6;
      sbt_syn_bp_push_s7 <= sbt_syn_bp_count_s6;
    end
  end

  always @(posedge clk_core) begin
    sbt_syn_taken_s7 <= sbt_syn_taken_s6;
    sbt_syn_target0_s7 <= sbt_syn_target0_s6;
    sbt_syn_target1_s7 <= sbt_syn_target1_s6;
    sbt_syn_bp_addr_s7 <= sbt_syn_bp_addr_s6;
    sbt_syn_bp_ctx_s7 <= sbt_syn_bp_ctx_s6;
    sbt_syn_bp_jcnt_s7 <= sbt_syn_bp_jcnt_s6;
    sbt_syn_bp_cause_s7 <= sbt_syn_bp_cause_s6;
    sbt_syn_bp_reason_s7 <= sbt_syn_bp_reason_s6;
    sbt_syn_bp_priv_s7 <= sbt_syn_bp_priv_s6;
    sbt_syn_time_s7 <= sbt_syn_time_s6;
  end

  // ===========================================================================
  // STAGE 7 TARGETS AND PACKET COUNT
  // ===========================================================================

  always @(*) begin : p_packet_count
    integer lane;
    sbt_syn_total_s7 = {SBT_GRP_PKT_W{1'b0}};
    sbt_syn_after_s7 = {SBT_GRP_PKT_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_value_s7[lane] = (sbt_syn_tcl_s7[lane*2+:2] == SBT_TCL_RETURN) ?
          sbt_ras_hit_s7[lane] : sbt_syn_taken_s7[lane];

      case (sbt_syn_tcl_s7[lane*2+:2])
        SBT_TCL_ADDR: sbt_syn_tgt_s7[lane*2+:2] = SBT_TGT_ADDR;
        SBT_TCL_INDIRECT: sbt_syn_tgt_s7[lane*2+:2] = SBT_TGT_INDIRECT;
        SBT_TCL_RETURN:
        sbt_syn_tgt_s7[lane*2+:2] = (sbt_ras_full_s7[lane] && sbt_ras_hit_s7[lane]) ?
            SBT_TGT_REF : SBT_TGT_ADDR;
        default: sbt_syn_tgt_s7[lane*2+:2] = SBT_TGT_NONE;
      endcase

      // A reference-only target updates the back end but is not a packet.
      sbt_syn_tpkt_s7 = sbt_syn_tgt_s7[lane*2+:2] == SBT_TGT_ADDR ||
          sbt_syn_tgt_s7[lane*2+:2] == SBT_TGT_INDIRECT;
      sbt_syn_lane_pkt_s7 = {2'b00, sbt_bmp_pmap_valid_s7[lane]} +
          {2'b00, sbt_syn_jv_s7[lane]} +
          {2'b00, sbt_syn_barrier_s7[lane*3+:3] != SBT_BAR_NONE} +
          {2'b00, sbt_bmp_map_valid_s7[lane]} + {2'b00, sbt_syn_tpkt_s7};
      sbt_syn_active_s7[lane] = (sbt_syn_lane_pkt_s7 != {SBT_LANE_PKT_W{1'b0}}) ||
          (sbt_syn_tgt_s7[lane*2+:2] != SBT_TGT_NONE);

      sbt_syn_total_s7 = sbt_syn_total_s7 + {2'b00, sbt_syn_lane_pkt_s7};
      if (sbt_syn_align_s7[lane]) begin
        sbt_syn_after_s7 = {3'b000, sbt_bmp_map_valid_s7[lane]} + {3'b000, sbt_syn_tpkt_s7};
      end else begin
        sbt_syn_after_s7 = sbt_syn_after_s7 + {2'b00, sbt_syn_lane_pkt_s7};
      end

      // Each traced item counts as a packet behind its lane's barrier.
      sbt_syn_total_s7 = sbt_syn_total_s7 +
          {2'b00, sbt_itm_lane_items_s7[lane*SBT_DQ_PUSH_W+:SBT_DQ_PUSH_W]};
      sbt_syn_after_s7 = sbt_syn_after_s7 +
          {2'b00, sbt_itm_lane_items_s7[lane*SBT_DQ_PUSH_W+:SBT_DQ_PUSH_W]};
    end
  end

  // The counter holds the distance to the period (count minus SYNC_PER) and
  // freezes once it reaches zero, because only reaching the period matters.
  always @(*) begin
    if (sbt_syn_aligned_s7) begin
      sbt_syn_dist_s7 = sbt_syn_neg_per_q +
          {{(SBT_PKT_DIST_W - SBT_GRP_PKT_W) {1'b0}}, sbt_syn_after_s7};
    end else if (!sbt_syn_dist_q[SBT_PKT_DIST_W-1]) begin
      sbt_syn_dist_s7 = sbt_syn_dist_q;
    end else begin
      sbt_syn_dist_s7 = sbt_syn_dist_q +
          {{(SBT_PKT_DIST_W - SBT_GRP_PKT_W) {1'b0}}, sbt_syn_total_s7};
    end
    sbt_syn_trig_s7 = ~sbt_syn_dist_s7[SBT_PKT_DIST_W-1] | sbt_syn_jlimit_s7;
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
      if (sbt_syn_hold_s7) begin
        sbt_syn_dist_q <= sbt_syn_dist_s7;
      end
      if (sbt_syn_grp_s7) begin
        sbt_syn_pend_set_q <= sbt_syn_trig_s7 & (sbt_syn_aligned_s7 | ~sbt_syn_pend_q);
        sbt_syn_pend_q <= sbt_syn_aligned_s7 ? sbt_syn_trig_s7 : (sbt_syn_pend_q | sbt_syn_trig_s7);
      end
    end
  end

  // ===========================================================================
  // STAGE 7 MAIN ENTRY
  // ===========================================================================

  // Only the first map packet of an entry can hold bits of earlier groups, so
  // it is the one map the entry carries. Within a lane the PMAP goes first.
  always @(*) begin : p_first_map
    integer lane;
    sbt_syn_map_found_s7 = 1'b0;
    sbt_syn_map_s7 = {SBT_MAP_W{1'b0}};
    sbt_syn_map_count_s7 = {SBT_PMAP_CNT_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (!sbt_syn_map_found_s7 && sbt_bmp_pmap_valid_s7[lane]) begin
        sbt_syn_map_s7 = sbt_bmp_pmap_bits_s7[lane*SBT_MAP_W+:SBT_MAP_W];
        sbt_syn_map_count_s7 = sbt_bmp_pmap_count_s7[lane*SBT_PMAP_CNT_W+:SBT_PMAP_CNT_W];
        sbt_syn_map_found_s7 = 1'b1;
      end
      if (!sbt_syn_map_found_s7 && sbt_bmp_map_valid_s7[lane]) begin
        sbt_syn_map_s7 = sbt_bmp_map_bits_s7[lane*SBT_MAP_W+:SBT_MAP_W];
        sbt_syn_map_found_s7 = 1'b1;
      end
    end
  end

  always @(*) begin : p_entry
    integer lane;
    sbt_syn_me_entry_s7 = {SBT_ME_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_syn_me_entry_s7[SBT_ME_LANES+lane*SBT_ML_W+SBT_ML_BIT] = sbt_syn_bit_s7[lane];
      sbt_syn_me_entry_s7[SBT_ME_LANES+lane*SBT_ML_W+SBT_ML_VALUE] =
          sbt_syn_bit_s7[lane] & sbt_syn_value_s7[lane];
      sbt_syn_me_entry_s7[SBT_ME_LANES+lane*SBT_ML_W+SBT_ML_PMAP] = sbt_bmp_pmap_valid_s7[lane];
      sbt_syn_me_entry_s7[SBT_ME_LANES+lane*SBT_ML_W+SBT_ML_MAP] = sbt_bmp_map_valid_s7[lane];
      sbt_syn_me_entry_s7[SBT_ME_LANES+lane*SBT_ML_W+SBT_ML_BARRIER+:3] =
          sbt_syn_barrier_s7[lane*3+:3];
      sbt_syn_me_entry_s7[SBT_ME_LANES+lane*SBT_ML_W+SBT_ML_TGT+:2] = sbt_syn_tgt_s7[lane*2+:2];
      sbt_syn_me_entry_s7[SBT_ME_LANES+lane*SBT_ML_W+SBT_ML_TSEL] = sbt_syn_tsel_s7[lane];
    end
    sbt_syn_me_entry_s7[SBT_ME_MAP+:SBT_MAP_W] = sbt_syn_map_s7;
    sbt_syn_me_entry_s7[SBT_ME_MAP_COUNT+:SBT_PMAP_CNT_W] = sbt_syn_map_count_s7;
    sbt_syn_me_entry_s7[SBT_ME_TARGET0+:SBT_ADDR_W] = sbt_syn_target0_s7;
    sbt_syn_me_entry_s7[SBT_ME_TARGET1+:SBT_ADDR_W] = sbt_syn_target1_s7;
    sbt_syn_me_entry_s7[SBT_ME_FLUSH] = sbt_syn_flush_s7;
  end

  // Entries that send nothing give their credit back instead of queueing.
  assign sbt_syn_me_push_s7 = sbt_syn_hold_s7 & ((|sbt_syn_active_s7) | sbt_syn_flush_s7);
  assign sbt_syn_release_s7 = sbt_syn_hold_s7 & ~((|sbt_syn_active_s7) | sbt_syn_flush_s7);

  // ===========================================================================
  // STAGE 7 BARRIER PAYLOADS
  // ===========================================================================

  always @(*) begin : p_payload
    integer slot;
    for (slot = 0; slot < SBT_LANES; slot = slot + 1) begin
      sbt_syn_bp_data_s7[slot*SBT_BP_W+SBT_BP_ADDR+:SBT_ADDR_W] =
          sbt_syn_bp_addr_s7[slot*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_syn_bp_data_s7[slot*SBT_BP_W+SBT_BP_TIME+:SBT_TIME_W] = sbt_syn_time_s7;
      sbt_syn_bp_data_s7[slot*SBT_BP_W+SBT_BP_CONTEXT+:SBT_CTX_W] =
          sbt_syn_bp_ctx_s7[slot*SBT_CTX_W+:SBT_CTX_W];
      sbt_syn_bp_data_s7[slot*SBT_BP_W+SBT_BP_JCNT+:SBT_JCNT_W] =
          sbt_syn_bp_jcnt_s7[slot*SBT_JCNT_W+:SBT_JCNT_W];
      sbt_syn_bp_data_s7[slot*SBT_BP_W+SBT_BP_CAUSE+:SBT_CAUSE_W] =
          sbt_syn_bp_cause_s7[slot*SBT_CAUSE_W+:SBT_CAUSE_W];
      sbt_syn_bp_data_s7[slot*SBT_BP_W+SBT_BP_REASON+:4] = sbt_syn_bp_reason_s7[slot*4+:4];
      sbt_syn_bp_data_s7[slot*SBT_BP_W+SBT_BP_PRIV+:SBT_PRIV_W] =
          sbt_syn_bp_priv_s7[slot*SBT_PRIV_W+:SBT_PRIV_W];
    end
  end

  // ===========================================================================
  // OVERFLOW COUNT
  // ===========================================================================

  assign sbt_syn_ovf_sent_s7 = sbt_syn_hold_s7 && sbt_syn_barrier_s7[2:0] == SBT_BAR_OVF;

  always @(*) begin
    sbt_syn_ovf_cnt_next = sbt_syn_ovf_cnt_q + {{(SBT_OVF_CNT_W - 1) {1'b0}}, sbt_syn_ovf_sent_s7};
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
