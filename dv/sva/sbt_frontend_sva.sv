// =============================================================================
// ADMISSION, CREDITS AND STALL
// =============================================================================

module sbt_ingress_sva (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        fabric_reset,
    input logic [ 3:0] rt_valid,
    input logic [15:0] rt_kind,
    input logic        stall,
    input logic [ 3:0] sbt_ing_valid_s4,
    input logic [ 3:0] sbt_flt_trace_s4,
    input logic        sbt_ing_present_s4,
    input logic        sbt_ing_admit_s4,
    input logic        sbt_ing_drop_s4,
    input logic        sbt_ing_mark_ovf_s4,
    input logic        sbt_ing_mark_stop_s4,
    input logic        sbt_ing_ovf_stop_s4,
    input logic        sbt_ing_restart_s1,
    input logic        sbt_ing_en_rise_s4,
    input logic        sbt_ing_untraced_s4,
    input logic        sbt_ing_grp_s4,
    input logic        sbt_ing_charge_s4,
    input logic [ 2:0] sbt_ing_bq_charge_s4,
    input logic [11:0] sbt_ing_bar_s4,
    input logic [ 2:0] sbt_ing_bq_demand_s4,
    input logic        sbt_ing_open_q,
    input logic [ 5:0] sbt_ing_credits,
    input logic [ 6:0] sbt_ing_bq_credits,
    input logic        sbt_evq_take,
    input logic        sbt_bq_take,
    input logic        sbt_syn_release_s7,
    input logic        sbt_syn_per_charge_s5,
    input logic        sbt_ing_session_q,
    input logic        sbt_ing_drop_q,
    input logic        sbt_ing_stall_en,
    input logic        sbt_ing_stall_block_q,
    input logic [15:0] sbt_ing_stall_held_q,
    input logic [15:0] sbt_ing_stall_last,
    input logic [ 7:0] fifo_free,
    input logic [ 7:0] sbt_ing_ovf_space,
    input logic        sbt_ing_dq_on,
    input logic [ 6:0] sbt_ing_dq_credits,
    input logic [ 2:0] sbt_ing_dq_demand_s4,
    input logic [ 2:0] sbt_ing_dq_charge_s4,
    input logic [ 2:0] sbt_dq_take,
    input logic        sbt_syn_dq_charge_s5
);

  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"

  // A drop in stall mode is legal only this many cycles after the stall
  // limit expired or a session started short of credit: the groups of the
  // three stages ahead of admission and the three the core presents after
  // stall, one more for the registered stall and one for the decision.
  localparam int StallSettle = 8;

  int   excuse_age;
  int   uninferable;
  int   barrier_lanes;
  logic drop_start;

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset);

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      excuse_age <= StallSettle;
    end else if (fabric_reset || sbt_ing_stall_block_q ||
                 (sbt_ing_en_rise_s4 &&
                  (int'(sbt_ing_credits) < SBT_STALL_MAIN_BASE + 3 ||
                   int'(sbt_ing_bq_credits) < SBT_STALL_BQ_BASE + 3 * SBT_LANES))) begin
      excuse_age <= 0;
    end else if (excuse_age < StallSettle) begin
      excuse_age <= excuse_age + 1;
    end
  end

  always_comb begin
    uninferable   = 0;
    barrier_lanes = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (rt_valid[lane] && rt_kind[lane*4+:4] >= 4'd4) uninferable++;
      if (sbt_ing_bar_s4[lane*3+:3] != SBT_BAR_NONE) barrier_lanes++;
    end
  end

  assign drop_start = sbt_ing_drop_s4 && !sbt_ing_drop_q;

  // DECISIONS
  a_admit_drop_exclusive :
  assert property (!(sbt_ing_admit_s4 && sbt_ing_drop_s4));
  a_marker_not_with_admit :
  assert property (sbt_ing_admit_s4 |-> !sbt_ing_mark_ovf_s4 && !sbt_ing_mark_stop_s4);
  a_markers_exclusive :
  assert property (!(sbt_ing_mark_ovf_s4 && sbt_ing_mark_stop_s4));
  a_decision_needs_group :
  assert property (sbt_ing_admit_s4 || sbt_ing_drop_s4 |-> sbt_ing_present_s4);
  a_undecided_is_disabled :
  assert property (sbt_ing_present_s4 && !sbt_ing_admit_s4 && !sbt_ing_drop_s4 |->
                   !sbt_ing_session_q);
  a_restart_single :
  assert property (sbt_ing_restart_s1 |=> !sbt_ing_restart_s1);

  // UNTRACED GROUPS
  // A group with no traced record meeting a closed trace has nothing to send.
  a_untraced_by_filter :
  assert property (sbt_ing_present_s4 && !sbt_ing_open_q &&
                   (sbt_ing_valid_s4 & sbt_flt_trace_s4) == 4'b0000 |-> sbt_ing_untraced_s4);
  a_untraced_never_dropped :
  assert property (sbt_ing_present_s4 && sbt_ing_untraced_s4 |-> !sbt_ing_drop_s4);
  a_untraced_no_credit :
  assert property (sbt_ing_untraced_s4 |-> !sbt_ing_grp_s4);
  a_untraced_needs_closed :
  assert property (sbt_ing_present_s4 && sbt_ing_open_q |-> !sbt_ing_untraced_s4);

  // CREDITS
  // The barrier charge is the barrier count the walk hands to stage 5.
  a_credits_range :
  assert property (sbt_ing_credits <= SBT_EVQ_DEPTH);
  a_bq_credits_range :
  assert property (sbt_ing_bq_credits <= SBT_BQ_DEPTH);
  a_bq_charge_is_barriers :
  assert property (int'(sbt_ing_bq_charge_s4) == barrier_lanes);
  a_group_demand :
  assert property (sbt_ing_grp_s4 |-> sbt_ing_bq_charge_s4 == sbt_ing_bq_demand_s4);
  a_group_has_credit :
  assert property (sbt_ing_grp_s4 |->
                   sbt_ing_credits != 0 &&
                   int'(sbt_ing_bq_credits) >= int'(sbt_ing_bq_demand_s4) + SBT_BQ_HOLD);
  a_main_no_underflow :
  assert property (int'(sbt_ing_credits) + int'(sbt_evq_take) + int'(sbt_syn_release_s7) >=
                   int'(sbt_ing_charge_s4));
  a_bq_no_underflow :
  assert property (int'(sbt_ing_bq_credits) + int'(sbt_bq_take) >=
                   int'(sbt_ing_bq_charge_s4) + int'(sbt_syn_per_charge_s5));
  a_stop_marker_rule :
  assert property (sbt_ing_mark_stop_s4 |->
                   sbt_ing_credits != 0 && int'(sbt_ing_bq_credits) > SBT_BQ_HOLD &&
                   !sbt_ing_drop_q);
  a_ovf_marker_rule :
  assert property (sbt_ing_mark_ovf_s4 |->
                   sbt_ing_drop_q && sbt_ing_credits >= SBT_OVF_CREDITS &&
                   sbt_ing_bq_credits >= SBT_BQ_OVF_CREDITS && $past(
      fifo_free, 2
  ) >= sbt_ing_ovf_space);
  a_marker_demand :
  assert property (sbt_ing_mark_ovf_s4 || sbt_ing_mark_stop_s4 |->
                   int'(sbt_ing_bq_charge_s4) ==
                   int'(sbt_ing_open_q) + int'(sbt_ing_ovf_stop_s4));
  // A STOP owed at an overflow marker follows its OVF in lane 1.
  a_ovf_stop_lane :
  assert property (sbt_ing_ovf_stop_s4 |->
                   sbt_ing_mark_ovf_s4 && sbt_ing_open_q && sbt_ing_bar_s4[5:0] == {
                     SBT_BAR_STOP, SBT_BAR_OVF
                   });

  // DATA CREDITS
  a_dq_credits_range :
  assert property (sbt_ing_dq_credits <= SBT_DQ_DEPTH);
  a_dq_group_has_credit :
  assert property (sbt_ing_grp_s4 && sbt_ing_dq_on |->
                   int'(sbt_ing_dq_credits) >= int'(sbt_ing_dq_demand_s4) + SBT_DQ_HOLD);
  a_dq_no_underflow :
  assert property (int'(sbt_ing_dq_credits) + int'(sbt_dq_take) >=
                   int'(sbt_ing_dq_charge_s4) + int'(sbt_syn_dq_charge_s5));
  a_dq_ovf_marker_rule :
  assert property (sbt_ing_mark_ovf_s4 && sbt_ing_dq_on |->
                   sbt_ing_dq_credits >= SBT_DQ_OVF_CREDITS);
  a_dq_off_no_charge :
  assert property (!sbt_ing_dq_on |-> sbt_ing_dq_charge_s4 == 0);
  a_dq_take_range :
  assert property (sbt_dq_take <= SBT_DQ_BANKS);

  // DROP STATE
  a_drop_starts_without_credit :
  assert property (drop_start |->
                   sbt_ing_credits == 0 ||
                   int'(sbt_ing_bq_credits) < int'(sbt_ing_bq_demand_s4) + SBT_BQ_HOLD ||
                   (sbt_ing_dq_on &&
                    int'(sbt_ing_dq_credits) < int'(sbt_ing_dq_demand_s4) + SBT_DQ_HOLD));
  a_drop_holds_until_marker :
  assert property (sbt_ing_drop_q && !sbt_ing_mark_ovf_s4 |=> sbt_ing_drop_q);
  a_drop_ends_at_marker :
  assert property (sbt_ing_mark_ovf_s4 |=> !sbt_ing_drop_q);
  a_no_charge_while_dropping :
  assert property (sbt_ing_drop_q |-> !sbt_ing_grp_s4);

  // STALL
  a_stall_needs_mode :
  assert property (stall |-> sbt_ing_stall_en);
  a_stall_within_limit :
  assert property (stall |-> sbt_ing_stall_held_q <= sbt_ing_stall_last);
  a_stall_mode_no_drop :
  assert property (drop_start && sbt_ing_stall_en |-> excuse_age < StallSettle);

  // RETIRE CONTRACT
  a_retire_packed :
  assert property (rt_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});
  a_retire_uninferable :
  assert property (uninferable <= 2);
  a_retire_honours_stall :
  assert property (stall ##1 stall ##1 stall |-> rt_valid == 4'b0000);

  c_drop :
  cover property (sbt_ing_drop_s4);
  c_ovf_marker :
  cover property (sbt_ing_mark_ovf_s4);
  c_ovf_marker_closed :
  cover property (sbt_ing_mark_ovf_s4 && !sbt_ing_open_q);
  c_ovf_stop :
  cover property (sbt_ing_ovf_stop_s4);
  c_stop_marker :
  cover property (sbt_ing_mark_stop_s4);
  c_untraced_while_dropping :
  cover property (sbt_ing_admit_s4 && sbt_ing_drop_q);
  c_stall_limit :
  cover property (sbt_ing_stall_block_q);

endmodule

// =============================================================================
// SYNC CONTROL AND PERIODIC SCHEDULE
// =============================================================================

module sbt_sync_sva (
    input logic       clk_core,
    input logic       rst_core_n,
    input logic       fabric_reset,
    input logic       sbt_syn_pend_set_q,
    input logic [1:0] sbt_syn_per_state_q,
    input logic       sbt_syn_per_charge_s5
);

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset);

  // A new pending sync only arrives once the last one was placed or dropped.
  a_pend_set_when_idle :
  assert property (sbt_syn_pend_set_q |-> sbt_syn_per_state_q == 2'd0);

  // Admission holds back one payload, which covers the periodic sync of the
  // group it admits only if the group before cannot take one in the next
  // cycle.
  a_periodic_not_back_to_back :
  assert property (sbt_syn_per_charge_s5 |=> !sbt_syn_per_charge_s5);

  c_periodic_armed :
  cover property (sbt_syn_per_state_q == 2'd2);
  c_periodic_charge :
  cover property (sbt_syn_per_charge_s5);

endmodule

// =============================================================================
// JUMP COUNTER, TARGET SLOTS AND CREDIT RETURN
// =============================================================================

module sbt_sync_count_sva (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        fabric_reset,
    input logic [15:0] sbt_syn_jcnt_q,
    input logic        sbt_syn_hold_s6,
    input logic [ 3:0] sbt_syn_need_s6,
    input logic        sbt_syn_hold_s7,
    input logic        sbt_syn_me_push_s7,
    input logic        sbt_syn_release_s7,
    input logic [ 2:0] sbt_syn_bp_push_s7
);

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset); a_jcount_below_max :
  assert property (sbt_syn_jcnt_q != 16'hffff);
  a_two_target_slots :
  assert property (sbt_syn_hold_s6 |-> $countones(sbt_syn_need_s6) <= 2);
  a_push_or_release :
  assert property (sbt_syn_hold_s7 |-> sbt_syn_me_push_s7 != sbt_syn_release_s7);
  a_no_push_without_entry :
  assert property (!sbt_syn_hold_s7 |->
                   !sbt_syn_me_push_s7 && !sbt_syn_release_s7 && sbt_syn_bp_push_s7 == 0);

  c_two_target_slots :
  cover property (sbt_syn_hold_s6 && $countones(sbt_syn_need_s6) == 2);
  c_main_release :
  cover property (sbt_syn_release_s7);

endmodule

// =============================================================================
// FRONT-END BOUNDARY, ENTRY RULES AND QUEUE CREDITS
// =============================================================================

module sbt_frontend_sva #(
    parameter int EntryW   = 1,
    parameter int PayloadW = 1,
    parameter int DataW    = 1
) (
    input logic                  clk_core,
    input logic                  rst_core_n,
    input logic                  fabric_reset,
    input logic                  me_push,
    input logic [    EntryW-1:0] me_entry,
    input logic [           2:0] bp_push,
    input logic [4*PayloadW-1:0] bp_data,
    input logic                  evq_take,
    input logic                  bq_take,
    input logic                  fe_idle,
    input logic                  fe_idle_pipe,
    input logic [          31:0] ovf_count_gray,
    input logic                  sbt_ing_grp_s4,
    input logic                  sbt_ing_ovf_s4,
    input logic                  sbt_ing_stop_s4,
    input logic [          11:0] sbt_ing_bar_s4,
    input logic [           5:0] sbt_ing_credits,
    input logic [           6:0] sbt_ing_bq_credits,
    input logic [           1:0] sbt_ing_va,
    input logic [           5:0] sbt_ing_bmap,
    input logic                  sbt_syn_per_charge_s5,
    input logic                  sbt_syn_hold_s7,
    input logic                  sbt_syn_release_s7,
    input logic                  sbt_fe_reset_q,
    input logic                  sbt_fe_me_push_s7,
    input logic [           2:0] sbt_fe_bp_push_s7,
    input logic [           2:0] dq_push,
    input logic [   4*DataW-1:0] dq_data,
    input logic [           2:0] dq_take,
    input logic [           6:0] sbt_ing_dq_credits,
    input logic [           1:0] sbt_ing_dmode,
    input logic [           2:0] sbt_ing_dq_charge_s4,
    input logic                  sbt_syn_dq_charge_s5
);

  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"

  localparam int Stages = 3;  // from admission to stage 7, registered out in stage 8

  logic              any_reset;
  logic              fabric_reset_q;
  logic              push_due;
  int                payloads_due;
  logic [Stages-1:0] charge_valid;
  int                bq_charge      [Stages];
  logic [       1:0] per_charge;
  int                bq_admitted;
  int                me_charged;
  int                bq_charged;
  int                me_count;
  int                bq_count;
  logic              entry_ok;
  logic              payload_ok;
  int                target_lanes;
  int                barrier_lanes;
  logic              map_first_pmap;
  logic              map_seen;
  int                dq_count;
  int                dq_owed;
  int                dq_barriers;
  logic [       3:0] dq_on_age;

  default clocking cb @(posedge clk_core);
  endclocking
  // The front end clears a cycle after the port's fabric reset, so the
  // shadow is held clear through both.
  assign any_reset = fabric_reset | sbt_fe_reset_q;

  default disable iff (!rst_core_n || any_reset || fabric_reset_q);

  function automatic logic canonical(input logic [63:0] addr, input logic [1:0] va);
    int width;
    width = (va == 2'd0) ? 39 : (va == 2'd1) ? 48 : (va == 2'd2) ? 57 : 64;
    for (int bit_index = width; bit_index < 64; bit_index++) begin
      if (addr[bit_index] != addr[width-1]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [SBT_ML_W-1:0] lane_ctrl(input int lane);
    return me_entry[SBT_ME_LANES+lane*SBT_ML_W+:SBT_ML_W];
  endfunction

  always_comb begin
    bq_admitted = 0;
    for (int lane = 0; lane < SBT_LANES; lane++) begin
      if (sbt_ing_bar_s4[lane*3+:3] != SBT_BAR_NONE) bq_admitted++;
    end
  end

  // CREDIT SHADOW
  // Every admitted group or marker that sends something reaches stage 7
  // exactly three cycles later, and a periodic sync placed in stage 5 two
  // cycles later. Stage 8 writes the queues a cycle after that. The shadow counts
  // what is charged, what is written and what comes back, so the admission
  // counters can be checked against it.
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fabric_reset_q <= 1'b0;
      charge_valid <= '0;
      bq_charge <= '{default: 0};
      per_charge <= '0;
      me_count <= 0;
      bq_count <= 0;
      push_due <= 1'b0;
      payloads_due <= 0;
    end else begin
      fabric_reset_q <= any_reset;
      push_due <= charge_valid[Stages-1] & ~sbt_syn_release_s7;
      payloads_due <= bq_charge[Stages-1] + int'(per_charge[1]);
      if (any_reset) begin
        charge_valid <= '0;
        bq_charge <= '{default: 0};
        per_charge <= '0;
        me_count <= 0;
        bq_count <= 0;
      end else begin
        charge_valid <= {
          charge_valid[Stages-2:0], sbt_ing_grp_s4 | sbt_ing_ovf_s4 | sbt_ing_stop_s4
        };
        for (int stage = Stages - 1; stage > 0; stage--) bq_charge[stage] <= bq_charge[stage-1];
        bq_charge[0] <= bq_admitted;
        per_charge <= {per_charge[0], sbt_syn_per_charge_s5};
        me_count <= me_count + int'(me_push) - int'(evq_take);
        bq_count <= bq_count + int'(bp_push) - int'(bq_take);
      end
    end
  end

  always_comb begin
    me_charged = 0;
    bq_charged = int'(per_charge[0]) + int'(per_charge[1]);
    for (int stage = 0; stage < Stages; stage++) begin
      if (charge_valid[stage]) me_charged++;
      bq_charged += bq_charge[stage];
    end
  end

  // DATA SHADOW
  // Entries charged but not yet written, entries held by the data queue, and
  // the data mode of the group now in stage 8, which left admission four
  // cycles ago.
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      dq_count  <= 0;
      dq_owed   <= 0;
      dq_on_age <= '0;
    end else begin
      dq_on_age <= {dq_on_age[2:0], sbt_ing_dmode != 2'd0};
      if (any_reset) begin
        dq_count <= 0;
        dq_owed  <= 0;
      end else begin
        dq_count <= dq_count + int'(dq_push) - int'(dq_take);
        dq_owed <= dq_owed + int'(sbt_ing_dq_charge_s4) + int'(sbt_syn_dq_charge_s5) -
            int'(dq_push);
      end
    end
  end

  always_comb begin
    dq_barriers = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (slot < int'(dq_push)) begin
        dq_barriers += int'(dq_data[slot*DataW+SBT_DE_BEFORE+:3]);
        dq_barriers += int'(dq_data[slot*DataW+SBT_DE_AFTER+:3]);
      end
    end
  end

  // ENTRY RULES
  always_comb begin
    entry_ok = 1'b1;
    target_lanes = 0;
    barrier_lanes = 0;
    map_first_pmap = 1'b0;
    map_seen = 1'b0;
    for (int lane = 0; lane < SBT_LANES; lane++) begin
      logic [SBT_ML_W-1:0] ctrl;
      logic [2:0] barrier;
      logic [1:0] target_kind;
      logic needs_slot;
      ctrl = lane_ctrl(lane);
      barrier = ctrl[SBT_ML_BARRIER+:3];
      target_kind = ctrl[SBT_ML_TGT+:2];
      needs_slot = target_kind != SBT_TGT_NONE || barrier == SBT_BAR_TRAP;
      if (ctrl[SBT_ML_PMAP] && barrier == SBT_BAR_NONE) entry_ok = 1'b0;
      if (ctrl[SBT_ML_MAP] && !ctrl[SBT_ML_BIT]) entry_ok = 1'b0;
      if (ctrl[SBT_ML_VALUE] && !ctrl[SBT_ML_BIT]) entry_ok = 1'b0;
      if (barrier > SBT_BAR_OVF) entry_ok = 1'b0;
      if (barrier == SBT_BAR_OVF && lane != 0) entry_ok = 1'b0;
      if (needs_slot) begin
        if (ctrl[SBT_ML_TSEL] != (target_lanes != 0)) entry_ok = 1'b0;
        target_lanes++;
      end else if (ctrl[SBT_ML_TSEL]) begin
        entry_ok = 1'b0;
      end
      if (barrier != SBT_BAR_NONE) barrier_lanes++;
      if (!map_seen && (ctrl[SBT_ML_PMAP] || ctrl[SBT_ML_MAP])) begin
        map_first_pmap = ctrl[SBT_ML_PMAP];
        map_seen = 1'b1;
      end
    end
    if (target_lanes > 0 && !canonical(me_entry[SBT_ME_TARGET0+:SBT_ADDR_W], sbt_ing_va)) begin
      entry_ok = 1'b0;
    end
    if (target_lanes > 1 && !canonical(me_entry[SBT_ME_TARGET1+:SBT_ADDR_W], sbt_ing_va)) begin
      entry_ok = 1'b0;
    end
    if (map_first_pmap) begin
      if (me_entry[SBT_ME_MAP_COUNT+:5] == 5'd0 ||
          {1'b0, me_entry[SBT_ME_MAP_COUNT+:5]} >= sbt_ing_bmap ||
          (me_entry[SBT_ME_MAP+:SBT_MAP_W] >> me_entry[SBT_ME_MAP_COUNT+:5]) != '0) begin
        entry_ok = 1'b0;
      end
    end else begin
      if (me_entry[SBT_ME_MAP_COUNT+:5] != 5'd0) entry_ok = 1'b0;
      if (!map_seen && me_entry[SBT_ME_MAP+:SBT_MAP_W] != '0) entry_ok = 1'b0;
    end
  end

  // PAYLOAD RULES
  // Payload n belongs to the n-th barrier lane of the entry written with it.
  always_comb begin
    int slot;
    payload_ok = 1'b1;
    slot = 0;
    for (int lane = 0; lane < SBT_LANES; lane++) begin
      logic [SBT_ML_W-1:0] ctrl;
      logic [2:0] barrier;
      logic [PayloadW-1:0] payload;
      ctrl = lane_ctrl(lane);
      barrier = ctrl[SBT_ML_BARRIER+:3];
      payload = bp_data[(slot%SBT_LANES)*PayloadW+:PayloadW];
      if (barrier != SBT_BAR_NONE) begin
        if (!canonical(payload[SBT_BP_ADDR+:SBT_ADDR_W], sbt_ing_va)) payload_ok = 1'b0;
        if (barrier == SBT_BAR_SYNC) begin
          if (!(payload[SBT_BP_REASON+:4] inside {[SBT_REASON_ENABLE : SBT_REASON_CONTEXT]})) begin
            payload_ok = 1'b0;
          end
        end else if (payload[SBT_BP_REASON+:4] != 4'd0) begin
          payload_ok = 1'b0;
        end
        slot++;
      end
    end
  end

  a_entry_not_empty :
  assert property (me_push |-> me_entry[SBT_ME_LANES+:SBT_LANES*SBT_ML_W] != '0 ||
                   me_entry[SBT_ME_FLUSH]);
  a_entry_fields :
  assert property (me_push |-> entry_ok);
  a_two_target_lanes :
  assert property (me_push |-> target_lanes <= 2);
  a_marker_lane_zero :
  assert property (me_push && me_entry[SBT_ME_FLUSH] |->
                   me_entry[SBT_ME_LANES+SBT_ML_W+:(SBT_LANES-1)*SBT_ML_W] == '0);
  a_payload_count :
  assert property (me_push |-> int'(bp_push) == barrier_lanes);
  a_payload_needs_entry :
  assert property (bp_push != 0 |-> me_push);
  a_payload_fields :
  assert property (me_push |-> payload_ok);

  // CREDITS
  // Each queue writes exactly what admission charged for the group, plus the
  // periodic sync charged in stage 5, and never more than its credits.
  a_stage7_matches_charge :
  assert property (sbt_syn_hold_s7 == charge_valid[Stages-1]);
  a_main_balance :
  assert property (int'(sbt_ing_credits) + me_count + me_charged + int'(me_push) == SBT_EVQ_DEPTH);
  a_barrier_balance :
  assert property (int'(sbt_ing_bq_credits) + bq_count + bq_charged + int'(bp_push) ==
                   SBT_BQ_DEPTH);
  a_main_written_charged :
  assert property (sbt_fe_me_push_s7 |-> charge_valid[Stages-1]);
  a_main_release_or_push :
  assert property (charge_valid[Stages-1] |->
                   int'(sbt_fe_me_push_s7) + int'(sbt_syn_release_s7) == 1);
  a_main_written_next :
  assert property (me_push == push_due);
  a_barrier_written_charged :
  assert property (int'(sbt_fe_bp_push_s7) == bq_charge[Stages-1] + int'(per_charge[1]));
  a_barrier_written_next :
  assert property (int'(bp_push) == payloads_due);
  a_main_within_depth :
  assert property (me_count <= SBT_EVQ_DEPTH);
  a_barrier_within_depth :
  assert property (bq_count <= SBT_BQ_DEPTH);
  a_main_take_held :
  assert property (evq_take |-> me_count > 0);
  a_barrier_take_held :
  assert property (bq_take |-> bq_count > 0);
  a_idle_means_empty :
  assert property (fe_idle |-> me_count == 0 && bq_count == 0 &&
                   sbt_ing_credits == SBT_EVQ_DEPTH && sbt_ing_bq_credits == SBT_BQ_DEPTH);
  a_idle_within_pipe :
  assert property (fe_idle |-> fe_idle_pipe);
  a_idle_pipe_nothing_out :
  assert property (fe_idle_pipe |-> !me_push && bp_push == 0 && dq_push == 0 && !sbt_syn_hold_s7);
  // DATA ENTRIES
  a_dq_push_max :
  assert property (dq_push <= 3'd4);
  a_dq_written_charged :
  assert property (dq_owed >= 0);
  a_dq_balance :
  assert property (int'(sbt_ing_dq_credits) + dq_count + dq_owed == SBT_DQ_DEPTH);
  a_dq_barrier_counts :
  assert property (dq_push != 0 |-> dq_barriers == int'(bp_push));
  a_dq_every_barrier :
  assert property (dq_on_age[3] && bp_push != 0 |-> dq_push != 0);
  a_dq_none_while_off :
  assert property (!dq_on_age[3] |-> dq_push == 0);
  a_dq_after_on_last :
  assert property (dq_push > 1 |-> dq_data[SBT_DE_AFTER+:3] == 3'd0);
  a_dq_take_held :
  assert property (int'(dq_take) <= dq_count);
  a_dq_idle_empty :
  assert property (fe_idle |-> dq_count == 0 && dq_owed == 0 && sbt_ing_dq_credits == SBT_DQ_DEPTH);

  a_ovf_count_gray_step :
  assert property ($countones(ovf_count_gray ^ $past(ovf_count_gray)) <= 1);

  c_flush_only :
  cover property (me_push && me_entry[SBT_ME_FLUSH] &&
                  me_entry[SBT_ME_LANES+:SBT_LANES*SBT_ML_W] == '0);
  c_first_map_pmap :
  cover property (me_push && map_first_pmap);
  c_four_payloads :
  cover property (bp_push == 3'd4);
  c_barrier_queue_low :
  cover property (sbt_ing_bq_credits < SBT_LANES + SBT_BQ_HOLD);

endmodule

// =============================================================================
// BINDINGS
// =============================================================================

bind sbt_ingress sbt_ingress_sva u_ingress_sva (
    .clk_core             (clk_core),
    .rst_core_n           (rst_core_n),
    .fabric_reset         (fabric_reset),
    .rt_valid             (rt_valid),
    .rt_kind              (rt_kind),
    .stall                (stall),
    .sbt_ing_valid_s4     (sbt_ing_valid_s4),
    .sbt_flt_trace_s4     (sbt_flt_trace_s4),
    .sbt_ing_present_s4   (sbt_ing_present_s4),
    .sbt_ing_admit_s4     (sbt_ing_admit_s4),
    .sbt_ing_drop_s4      (sbt_ing_drop_s4),
    .sbt_ing_mark_ovf_s4  (sbt_ing_mark_ovf_s4),
    .sbt_ing_mark_stop_s4 (sbt_ing_mark_stop_s4),
    .sbt_ing_ovf_stop_s4  (sbt_ing_ovf_stop_s4),
    .sbt_ing_restart_s1   (sbt_ing_restart_s1),
    .sbt_ing_en_rise_s4   (sbt_ing_en_rise_s4),
    .sbt_ing_untraced_s4  (sbt_ing_untraced_s4),
    .sbt_ing_grp_s4       (sbt_ing_grp_s4),
    .sbt_ing_charge_s4    (sbt_ing_charge_s4),
    .sbt_ing_bq_charge_s4 (sbt_ing_bq_charge_s4),
    .sbt_ing_bar_s4       (sbt_ing_bar_s4),
    .sbt_ing_bq_demand_s4 (sbt_ing_bq_demand_s4),
    .sbt_ing_open_q       (sbt_ing_open_q),
    .sbt_ing_credits      (sbt_ing_credits),
    .sbt_ing_bq_credits   (sbt_ing_bq_credits),
    .sbt_evq_take         (sbt_evq_take),
    .sbt_bq_take          (sbt_bq_take),
    .sbt_syn_release_s7   (sbt_syn_release_s7),
    .sbt_syn_per_charge_s5(sbt_syn_per_charge_s5),
    .sbt_ing_session_q    (sbt_ing_session_q),
    .sbt_ing_drop_q       (sbt_ing_drop_q),
    .sbt_ing_stall_en     (sbt_ing_stall_en),
    .sbt_ing_stall_block_q(sbt_ing_stall_block_q),
    .sbt_ing_stall_held_q (sbt_ing_stall_held_q),
    .sbt_ing_stall_last   (sbt_ing_stall_last),
    .fifo_free            (fifo_free),
    .sbt_ing_ovf_space    (sbt_ing_ovf_space),
    .sbt_ing_dq_on        (sbt_ing_dq_on),
    .sbt_ing_dq_credits   (sbt_ing_dq_credits),
    .sbt_ing_dq_demand_s4 (sbt_ing_dq_demand_s4),
    .sbt_ing_dq_charge_s4 (sbt_ing_dq_charge_s4),
    .sbt_dq_take          (sbt_dq_take),
    .sbt_syn_dq_charge_s5 (sbt_syn_dq_charge_s5)
);

bind sbt_sync sbt_sync_sva u_sync_sva (
    .clk_core             (clk_core),
    .rst_core_n           (rst_core_n),
    .fabric_reset         (fabric_reset),
    .sbt_syn_pend_set_q   (sbt_syn_pend_set_q),
    .sbt_syn_per_state_q  (sbt_syn_per_state_q),
    .sbt_syn_per_charge_s5(sbt_syn_per_charge_s5)
);

bind sbt_sync_count sbt_sync_count_sva u_sync_count_sva (
    .clk_core          (clk_core),
    .rst_core_n        (rst_core_n),
    .fabric_reset      (fabric_reset),
    .sbt_syn_jcnt_q    (sbt_syn_jcnt_q),
    .sbt_syn_hold_s6   (sbt_syn_hold_s6),
    .sbt_syn_need_s6   (sbt_syn_need_s6),
    .sbt_syn_hold_s7   (sbt_syn_hold_s7),
    .sbt_syn_me_push_s7(sbt_syn_me_push_s7),
    .sbt_syn_release_s7(sbt_syn_release_s7),
    .sbt_syn_bp_push_s7(sbt_syn_bp_push_s7)
);

bind sbt_frontend sbt_frontend_sva #(
    .EntryW  (SBT_ME_W),
    .PayloadW(SBT_BP_W),
    .DataW   (SBT_DE_W)
) u_frontend_sva (
    .clk_core             (clk_core),
    .rst_core_n           (rst_core_n),
    .fabric_reset         (fabric_reset),
    .me_push              (me_push),
    .me_entry             (me_entry),
    .bp_push              (bp_push),
    .bp_data              (bp_data),
    .evq_take             (evq_take),
    .bq_take              (bq_take),
    .fe_idle              (fe_idle),
    .fe_idle_pipe         (fe_idle_pipe),
    .ovf_count_gray       (ovf_count_gray),
    .sbt_ing_grp_s4       (sbt_ing_grp_s4),
    .sbt_ing_ovf_s4       (sbt_ing_ovf_s4),
    .sbt_ing_stop_s4      (sbt_ing_stop_s4),
    .sbt_ing_bar_s4       (sbt_ing_bar_s4),
    .sbt_ing_credits      (sbt_ing_credits),
    .sbt_ing_bq_credits   (sbt_ing_bq_credits),
    .sbt_ing_va           (sbt_ing_va),
    .sbt_ing_bmap         (sbt_ing_bmap),
    .sbt_syn_per_charge_s5(sbt_syn_per_charge_s5),
    .sbt_syn_hold_s7      (sbt_syn_hold_s7),
    .sbt_syn_release_s7   (sbt_syn_release_s7),
    .sbt_fe_reset_q       (sbt_fe_reset_q),
    .sbt_fe_me_push_s7    (sbt_fe_me_push_s7),
    .sbt_fe_bp_push_s7    (sbt_fe_bp_push_s7),
    .dq_push              (dq_push),
    .dq_data              (dq_data),
    .dq_take              (dq_take),
    .sbt_ing_dq_credits   (sbt_ing_dq_credits),
    .sbt_ing_dmode        (sbt_ing_dmode),
    .sbt_ing_dq_charge_s4 (u_ingress.sbt_ing_dq_charge_s4),
    .sbt_syn_dq_charge_s5 (sbt_syn_dq_charge_s5)
);
