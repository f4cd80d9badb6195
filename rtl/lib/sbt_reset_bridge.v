// One side of the reset handshake between the two halves of a crossing.

module sbt_reset_bridge (
    clk,
    rst_n,
    peer_up,
    peer_seen,
    bridge_up,
    bridge_seen,
    bridge_peer_up,
    bridge_active
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire peer_up;  // other domain, asynchronous
  input wire peer_seen;  // other domain, asynchronous
  output reg bridge_up;
  output reg bridge_seen;
  output wire bridge_peer_up;
  output wire bridge_active;

  wire                      peer_seen_sync;
  reg  [SBT_FAB_HOLD_W-1:0] hold_count;

  // SYNCHRONIZERS
  sbt_sync_cell #(
      .WIDTH(2)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({peer_seen, peer_up}),
      .q    ({peer_seen_sync, bridge_peer_up})
  );

  // PEER STATE
  // The half is held clear while bridge_peer_up is low, so bridge_seen only
  // falls once the cleared state is launched.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_seen <= 1'b0;
    end else begin
      bridge_seen <= bridge_peer_up;
    end
  end

  // OWN STATE
  // A side comes up only after a run of consecutive samples of a cleared
  // peer. The run covers the reset value of the synchronizer, and it outlasts
  // the acknowledgement of an earlier up that a reset cut short, provided
  // neither clock runs more than about 2.5 times faster than the other.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= {SBT_FAB_HOLD_W{1'b0}};
      bridge_up  <= 1'b0;
    end else if (!bridge_up) begin
      if (peer_seen_sync) begin
        hold_count <= {SBT_FAB_HOLD_W{1'b0}};
      end else if (hold_count == SBT_FAB_HOLD_CYCLES) begin
        bridge_up <= 1'b1;
      end else begin
        hold_count <= hold_count + 1'b1;
      end
    end
  end

  // The port waits until the peer has also seen this side up, so nothing
  // moves in an epoch that the peer might miss.
  assign bridge_active = bridge_up & bridge_seen & bridge_peer_up & peer_seen_sync;

endmodule
