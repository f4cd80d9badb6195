// Reset bridge and its mutated copy side by side, with the peer free.

module sbt_bridge_m094_miter (
    input wire clk,
    input wire rst_n,
    input wire peer_up,
    input wire peer_seen
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // GOLD AND GATE
  wire gold_up;
  wire gold_seen;
  wire gold_peer_up;
  wire gold_active;
  wire gate_up;
  wire gate_seen;
  wire gate_peer_up;
  wire gate_active;

  sbt_reset_bridge u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .peer_up       (peer_up),
      .peer_seen     (peer_seen),
      .bridge_up     (gold_up),
      .bridge_seen   (gold_seen),
      .bridge_peer_up(gold_peer_up),
      .bridge_active (gold_active)
  );

  sbt_reset_bridge_gate u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .peer_up       (peer_up),
      .peer_seen     (peer_seen),
      .bridge_up     (gate_up),
      .bridge_seen   (gate_seen),
      .bridge_peer_up(gate_peer_up),
      .bridge_active (gate_active)
  );

  wire peer_seen_sync = u_gold.peer_seen_sync;

  // HISTORY SINCE RESET
  reg step_zero = 1'b1;
  reg peer_cleared_run;  // peer_seen_sync low at every cycle since reset
  reg gold_up_last;
  reg quiet_since_up;  // peer_seen_sync low at every cycle since gold came up

  always @(posedge clk) begin
    step_zero <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_cleared_run <= 1'b1;
      gold_up_last <= 1'b0;
      quiet_since_up <= 1'b1;
    end else begin
      if (peer_seen_sync) peer_cleared_run <= 1'b0;
      gold_up_last <= gold_up;
      if (!gold_up) quiet_since_up <= 1'b1;
      else if (peer_seen_sync) quiet_since_up <= 1'b0;
    end
  end

  always @(*) begin
    if (step_zero) assume (!rst_n);
  end

  // LAG
  // The gate never comes up before gold. While the peer has shown nothing
  // since reset the two match exactly, and otherwise the gate comes up one
  // cycle after gold unless the peer shows its seen flag again in between.
  always @(*) begin
    if (!step_zero) begin
      assert (gate_seen == gold_seen);
      assert (gate_peer_up == gold_peer_up);
      assert (u_gate.peer_seen_sync == u_gold.peer_seen_sync);
      assert (u_gate.u_sync.sync_meta == u_gold.u_sync.sync_meta);
      assert (!gate_up || gold_up);
      assert (!gate_active || gold_active);
      if (peer_cleared_run) begin
        assert (gate_up == gold_up);
        assert (u_gate.hold_count == u_gold.hold_count);
      end
      if (!gold_up) begin
        assert (u_gate.hold_count == u_gold.hold_count ||
                u_gate.hold_count + 1'b1 == u_gold.hold_count);
        assert (u_gold.hold_count <= SBT_FAB_HOLD_CYCLES);
        assert (u_gate.hold_count <= SBT_FAB_HOLD_CYCLES ||
                u_gate.hold_count == {SBT_FAB_HOLD_W{1'b1}});
      end
      if (gold_up && !gate_up && quiet_since_up) begin
        assert (!gold_up_last && u_gate.hold_count == SBT_FAB_HOLD_CYCLES);
      end
    end
  end

  // DIFFERENCE
  // Reached when the peer's seen flag is still high from the session
  // before the reset, so the gate takes one more cleared sample than gold.
  always @(*) begin
    if (!step_zero) cover (gold_up && !gate_up);
  end

endmodule
