// =============================================================================
// INGRESS DECISIONS, CREDITS AND STALL
// =============================================================================

module sbt_ingress_sva (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        fabric_reset,
    input logic [ 3:0] rt_valid,
    input logic [15:0] rt_kind,
    input logic        stall,
    input logic        sbt_ing_present_s1,
    input logic        sbt_ing_admit_s1,
    input logic        sbt_ing_drop_s1,
    input logic        sbt_ing_mark_ovf_s1,
    input logic        sbt_ing_mark_stop_s1,
    input logic        sbt_ing_restart_s1,
    input logic        sbt_ing_en_rise_s1,
    input logic [ 5:0] sbt_ing_credits,
    input logic        sbt_ing_session_q,
    input logic        sbt_ing_drop_q,
    input logic        sbt_ing_stall_en,
    input logic        sbt_ing_stall_block_q,
    input logic [15:0] sbt_ing_stall_run_q,
    input logic [15:0] sbt_ing_stall_limit,
    input logic [ 7:0] fifo_free,
    input logic [ 7:0] sbt_ing_ovf_space
);

  `include "sbt_defs.vh"

  logic stall_excused;
  int   uninferable;

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset);

  // Stall mode keeps every group, unless the limit expired or the session
  // began with the queue already near full.
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      stall_excused <= 1'b0;
    end else if (fabric_reset) begin
      stall_excused <= 1'b0;
    end else if (sbt_ing_stall_block_q ||
                 (sbt_ing_en_rise_s1 && sbt_ing_credits <= SBT_STALL_LATENCY + 1)) begin
      stall_excused <= 1'b1;
    end
  end

  always_comb begin
    uninferable = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (rt_valid[lane] && rt_kind[lane*4+:4] >= 4'd4) begin
        uninferable++;
      end
    end
  end

  // DECISIONS
  a_admit_drop_exclusive :
  assert property (!(sbt_ing_admit_s1 && sbt_ing_drop_s1));
  a_marker_not_with_admit :
  assert property (sbt_ing_admit_s1 |-> !sbt_ing_mark_ovf_s1 && !sbt_ing_mark_stop_s1);
  a_markers_exclusive :
  assert property (!(sbt_ing_mark_ovf_s1 && sbt_ing_mark_stop_s1));
  a_decision_needs_group :
  assert property (sbt_ing_admit_s1 || sbt_ing_drop_s1 |-> sbt_ing_present_s1);
  a_undecided_is_disabled :
  assert property (sbt_ing_present_s1 && !sbt_ing_admit_s1 && !sbt_ing_drop_s1 |->
                   !sbt_ing_session_q);
  a_restart_single :
  assert property (sbt_ing_restart_s1 |=> !sbt_ing_restart_s1);

  // CREDITS
  a_credits_range :
  assert property (sbt_ing_credits <= SBT_EVQ_DEPTH);
  a_admit_has_credit :
  assert property (sbt_ing_admit_s1 |-> sbt_ing_credits != 0);
  a_stop_marker_has_credit :
  assert property (sbt_ing_mark_stop_s1 |-> sbt_ing_credits != 0 && !sbt_ing_drop_q);
  a_ovf_marker_rule :
  assert property (sbt_ing_mark_ovf_s1 |->
                   sbt_ing_drop_q && sbt_ing_credits >= 2 && fifo_free >= sbt_ing_ovf_space);

  // DROP STATE
  a_drop_starts_without_credit :
  assert property (sbt_ing_drop_s1 && !sbt_ing_drop_q |-> sbt_ing_credits == 0);
  a_drop_holds_until_marker :
  assert property (sbt_ing_drop_q && !sbt_ing_mark_ovf_s1 |=> sbt_ing_drop_q);
  a_drop_ends_at_marker :
  assert property (sbt_ing_mark_ovf_s1 |=> !sbt_ing_drop_q);
  a_no_admit_while_dropping :
  assert property (sbt_ing_drop_q |-> !sbt_ing_admit_s1);

  // STALL
  a_stall_needs_mode :
  assert property (stall |-> sbt_ing_stall_en);
  a_stall_within_limit :
  assert property (stall |-> sbt_ing_stall_run_q != 0 &&
                   sbt_ing_stall_run_q <= sbt_ing_stall_limit);
  a_stall_mode_no_drop :
  assert property (sbt_ing_drop_s1 && sbt_ing_stall_en |-> stall_excused);

  // RETIRE CONTRACT
  a_retire_packed :
  assert property (rt_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});
  a_retire_uninferable :
  assert property (uninferable <= 2);
  a_retire_honours_stall :
  assert property (stall ##1 stall ##1 stall |-> rt_valid == 4'b0000);

  c_drop :
  cover property (sbt_ing_drop_s1);
  c_ovf_marker :
  cover property (sbt_ing_mark_ovf_s1);
  c_stop_marker :
  cover property (sbt_ing_mark_stop_s1);
  c_stall_limit :
  cover property (sbt_ing_stall_block_q);

endmodule

// =============================================================================
// SYNC CONTROL AND PERIODIC SCHEDULE
// =============================================================================

module sbt_sync_sva (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        fabric_reset,
    input logic        sbt_syn_pend_set_q,
    input logic [ 1:0] sbt_syn_per_state_q,
    input logic [15:0] sbt_syn_jcnt_q,
    input logic        sbt_syn_hold_s5,
    input logic        sbt_syn_push_s5,
    input logic        sbt_syn_release_s5
);

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset);

  // A new pending sync only arrives once the last one was placed or dropped.
  a_pend_set_when_idle :
  assert property (sbt_syn_pend_set_q |-> sbt_syn_per_state_q == 2'd0);
  a_jcount_below_max :
  assert property (sbt_syn_jcnt_q != 16'hffff);
  a_push_or_release :
  assert property (sbt_syn_hold_s5 |-> sbt_syn_push_s5 != sbt_syn_release_s5);
  a_no_push_without_entry :
  assert property (!sbt_syn_hold_s5 |-> !sbt_syn_push_s5 && !sbt_syn_release_s5);

  c_periodic_armed :
  cover property (sbt_syn_per_state_q == 2'd2);

endmodule

// =============================================================================
// EVENT QUEUE
// =============================================================================

module sbt_evq_sva #(
    parameter int EntryW = 1
) (
    input logic              clk_core,
    input logic              rst_core_n,
    input logic              fabric_reset,
    input logic              sbt_syn_push_s5,
    input logic              evq_pop,
    input logic              evq_valid,
    input logic [EntryW-1:0] evq_entry,
    input logic [       5:0] sbt_evq_count
);

  `include "sbt_defs.vh"

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset); a_count_range :
  assert property (sbt_evq_count <= SBT_EVQ_DEPTH);
  a_no_push_when_full :
  assert property (sbt_syn_push_s5 |-> sbt_evq_count != SBT_EVQ_DEPTH);
  a_pop_needs_valid :
  assert property (evq_pop |-> evq_valid);
  a_valid_matches_count :
  assert property (evq_valid == (sbt_evq_count != 0));
  a_head_stable :
  assert property (evq_valid && !evq_pop |=> evq_valid && $stable(evq_entry));

  c_full :
  cover property (sbt_evq_count == SBT_EVQ_DEPTH);

endmodule

// =============================================================================
// FRONT-END BOUNDARY AND ENTRY RULES
// =============================================================================

module sbt_frontend_sva #(
    parameter int EntryW = 1
) (
    input logic              clk_core,
    input logic              rst_core_n,
    input logic              fabric_reset,
    input logic              evq_valid,
    input logic              evq_pop,
    input logic [EntryW-1:0] evq_entry,
    input logic              fe_idle,
    input logic [      31:0] ovf_count_gray,
    input logic [       5:0] sbt_ing_credits,
    input logic [       5:0] sbt_evq_count,
    input logic [       3:0] sbt_syn_hold,
    input logic [       1:0] sbt_ing_va
);

  `include "sbt_defs.vh"

  logic [3:0] slot_valid;
  logic       entry_ok;
  logic       fabric_reset_q;

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset || fabric_reset_q);

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fabric_reset_q <= 1'b0;
    end else begin
      fabric_reset_q <= fabric_reset;
    end
  end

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

  function automatic logic [SBT_ADDR_W-1:0] slot_addr(input logic [SBT_LN_W-1:0] slot,
                                                      input int lsb);
    return slot[lsb+:SBT_ADDR_W];
  endfunction

  // Entry layout rules of the encoder microarchitecture notes
  always_comb begin
    entry_ok = 1'b1;
    for (int lane = 0; lane < SBT_LANES; lane++) begin
      logic [SBT_LN_W-1:0] slot;
      logic [2:0] barrier;
      slot = evq_entry[lane*SBT_LN_W+:SBT_LN_W];
      barrier = slot[SBT_LN_BARRIER+:3];
      slot_valid[lane] = slot[SBT_LN_VALID];
      if (slot[SBT_LN_VALID]) begin
        if (slot[SBT_LN_PMAP_VALID] &&
            (barrier == SBT_BAR_NONE || slot[SBT_LN_PMAP_COUNT+:5] == 5'd0)) begin
          entry_ok = 1'b0;
        end
        if (slot[SBT_LN_JCNT_VALID] &&
            (barrier == SBT_BAR_NONE || slot[SBT_LN_JCNT+:SBT_JCNT_W] == '0)) begin
          entry_ok = 1'b0;
        end
        if (barrier > SBT_BAR_OVF) entry_ok = 1'b0;
        if (barrier == SBT_BAR_SYNC &&
            !(slot[SBT_LN_REASON+:4] inside {[SBT_REASON_ENABLE : SBT_REASON_CONTEXT]})) begin
          entry_ok = 1'b0;
        end
        if (barrier == SBT_BAR_OVF && lane != 0) entry_ok = 1'b0;
        if ((slot[SBT_LN_TGT+:2] != SBT_TGT_NONE || barrier == SBT_BAR_TRAP) && !canonical(
                slot_addr(slot, SBT_LN_TARGET), sbt_ing_va
            )) begin
          entry_ok = 1'b0;
        end
        if (barrier != SBT_BAR_NONE && !canonical(slot_addr(slot, SBT_LN_POINT), sbt_ing_va)) begin
          entry_ok = 1'b0;
        end
      end
    end
  end

  a_entry_not_empty :
  assert property (evq_valid |-> slot_valid != 4'b0000 || evq_entry[SBT_EV_FLUSH]);
  a_entry_fields :
  assert property (evq_valid |-> entry_ok);
  a_marker_slot_zero :
  assert property (evq_valid && evq_entry[SBT_EV_FLUSH] |-> slot_valid[3:1] == 3'b000);
  a_credit_balance :
  assert property (sbt_ing_credits + sbt_evq_count + $countones(sbt_syn_hold) == SBT_EVQ_DEPTH);
  a_idle_means_empty :
  assert property (fe_idle |-> !evq_valid && sbt_ing_credits == SBT_EVQ_DEPTH);
  a_ovf_count_gray_step :
  assert property ($countones(ovf_count_gray ^ $past(ovf_count_gray)) <= 1);

  c_flush_only :
  cover property (evq_valid && evq_entry[SBT_EV_FLUSH] && slot_valid == 4'b0000);
  c_four_slots :
  cover property (evq_valid && slot_valid == 4'b1111);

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
    .sbt_ing_present_s1   (sbt_ing_present_s1),
    .sbt_ing_admit_s1     (sbt_ing_admit_s1),
    .sbt_ing_drop_s1      (sbt_ing_drop_s1),
    .sbt_ing_mark_ovf_s1  (sbt_ing_mark_ovf_s1),
    .sbt_ing_mark_stop_s1 (sbt_ing_mark_stop_s1),
    .sbt_ing_restart_s1   (sbt_ing_restart_s1),
    .sbt_ing_en_rise_s1   (sbt_ing_en_rise_s1),
    .sbt_ing_credits      (sbt_ing_credits),
    .sbt_ing_session_q    (sbt_ing_session_q),
    .sbt_ing_drop_q       (sbt_ing_drop_q),
    .sbt_ing_stall_en     (sbt_ing_stall_en),
    .sbt_ing_stall_block_q(sbt_ing_stall_block_q),
    .sbt_ing_stall_run_q  (sbt_ing_stall_run_q),
    .sbt_ing_stall_limit  (sbt_ing_stall_limit),
    .fifo_free            (fifo_free),
    .sbt_ing_ovf_space    (sbt_ing_ovf_space)
);

bind sbt_sync sbt_sync_sva u_sync_sva (
    .clk_core           (clk_core),
    .rst_core_n         (rst_core_n),
    .fabric_reset       (fabric_reset),
    .sbt_syn_pend_set_q (sbt_syn_pend_set_q),
    .sbt_syn_per_state_q(sbt_syn_per_state_q),
    .sbt_syn_jcnt_q     (sbt_syn_jcnt_q),
    .sbt_syn_hold_s5    (sbt_syn_hold_s5),
    .sbt_syn_push_s5    (sbt_syn_push_s5),
    .sbt_syn_release_s5 (sbt_syn_release_s5)
);

bind sbt_evq sbt_evq_sva #(
    .EntryW(SBT_EV_W)
) u_evq_sva (
    .clk_core       (clk_core),
    .rst_core_n     (rst_core_n),
    .fabric_reset   (fabric_reset),
    .sbt_syn_push_s5(sbt_syn_push_s5),
    .evq_pop        (evq_pop),
    .evq_valid      (evq_valid),
    .evq_entry      (evq_entry),
    .sbt_evq_count  (sbt_evq_count)
);

bind sbt_frontend sbt_frontend_sva #(
    .EntryW(SBT_EV_W)
) u_frontend_sva (
    .clk_core       (clk_core),
    .rst_core_n     (rst_core_n),
    .fabric_reset   (fabric_reset),
    .evq_valid      (evq_valid),
    .evq_pop        (evq_pop),
    .evq_entry      (evq_entry),
    .fe_idle        (fe_idle),
    .ovf_count_gray (ovf_count_gray),
    .sbt_ing_credits(sbt_ing_credits),
    .sbt_evq_count  (sbt_evq_count),
    .sbt_syn_hold   (sbt_syn_hold),
    .sbt_ing_va     (sbt_ing_va)
);
