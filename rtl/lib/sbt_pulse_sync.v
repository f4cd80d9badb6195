// Pulse crossing through a twisted-ring toggle and an edge detect on the far side.

module sbt_pulse_sync #(
    parameter WIDTH = 1
) (
    input  wire             clk_src,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             rst_src_n,  // unused, see SOURCE RESET
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] pulse_src,
    input  wire             clk_dst,
    input  wire             rst_dst_n,
    output wire [WIDTH-1:0] pulse_dst
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RING_W = SBT_FAB_RING_W;
  localparam RINGS_W = RING_W * WIDTH;

  wire                           pulse_src_rst_n;
  reg  [SBT_FAB_RING_HOLD_W-1:0] pulse_src_hold;
  reg                            pulse_src_up;
  reg  [            RINGS_W-1:0] pulse_src_ring;
  wire                           pulse_dst_up;
  wire [            RINGS_W-1:0] pulse_dst_ring_s2;
  reg  [            RINGS_W-1:0] pulse_dst_ring_s3;
  reg  [            RINGS_W-1:0] pulse_dst_ring_s4;
  reg  [   SBT_FAB_RING_ARM-1:0] pulse_dst_arm;

  // SOURCE RESET
  // The source half is cleared by the far side's reset, released on clk_src,
  // and not by rst_src_n. A source reset would clear a ring step that the
  // far side has not sampled yet and lose the pulse. The far side is the
  // only reader of the rings and is in reset whenever they are cleared, so
  // the asynchronous clear is never sampled. A synchronizer cell that
  // samples a constant high does the release.
  sbt_sync_cell u_src_reset (
      .clk  (clk_src),
      .rst_n(rst_dst_n),
      .d    (1'b1),
      .q    (pulse_src_rst_n)
  );

  // SOURCE UP LEVEL
  // The up level stays low for SBT_FAB_RING_HOLD cycles after a reset, so
  // the far side's copies have settled before any step is compared, at a
  // clk_dst to clk_src ratio down to 0.4. A pulse in that window is not
  // carried, and the encoders cannot raise one that early because the
  // fabric reset disables every hart.
  always @(posedge clk_src or negedge pulse_src_rst_n) begin
    if (!pulse_src_rst_n) begin
      pulse_src_hold <= {SBT_FAB_RING_HOLD_W{1'b0}};
      pulse_src_up   <= 1'b0;
    end else if (pulse_src_hold == SBT_FAB_RING_HOLD) begin
      pulse_src_up <= 1'b1;
    end else begin
      pulse_src_hold <= pulse_src_hold + 1'b1;
    end
  end

  // SOURCE RINGS
  // Every cycle with the pulse high steps the ring once. A step changes one
  // bit, as a toggle does, but a code comes back only after six steps, so
  // pulses in consecutive cycles are never undone before the far side samples
  // them.
  always @(posedge clk_src or negedge pulse_src_rst_n) begin : p_ring
    integer index;
    if (!pulse_src_rst_n) begin
      pulse_src_ring <= {RINGS_W{1'b0}};
    end else begin
      for (index = 0; index < WIDTH; index = index + 1) begin
        if (pulse_src[index]) begin
          pulse_src_ring[index*RING_W+:RING_W] <= {
            pulse_src_ring[index*RING_W+:RING_W-1], ~pulse_src_ring[index*RING_W+RING_W-1]
          };
        end
      end
    end
  end

  // SYNCHRONIZER
  sbt_sync_cell #(
      .WIDTH(RINGS_W + 1)
  ) u_sync (
      .clk  (clk_dst),
      .rst_n(rst_dst_n),
      .d    ({pulse_src_up, pulse_src_ring}),
      .q    ({pulse_dst_up, pulse_dst_ring_s2})
  );

  // EDGE DETECT
  // The rings take one stage more than the up level, so a source reset is
  // masked no later than the ring change it causes. After a far-side reset
  // the compare waits until both copies hold synchronized values.
  always @(posedge clk_dst or negedge rst_dst_n) begin
    if (!rst_dst_n) begin
      pulse_dst_ring_s3 <= {RINGS_W{1'b0}};
      pulse_dst_ring_s4 <= {RINGS_W{1'b0}};
      pulse_dst_arm     <= {SBT_FAB_RING_ARM{1'b0}};
    end else begin
      pulse_dst_ring_s3 <= pulse_dst_ring_s2;
      pulse_dst_ring_s4 <= pulse_dst_ring_s3;
      pulse_dst_arm     <= {pulse_dst_arm[SBT_FAB_RING_ARM-2:0], 1'b1};
    end
  end

  // Steps that fall between two far-side samples give one output pulse,
  // which is all a sticky status bit needs.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_detect
      assign pulse_dst[bit_index] = pulse_dst_arm[SBT_FAB_RING_ARM-1] & pulse_dst_up &
          (pulse_dst_ring_s3[bit_index*RING_W+:RING_W] !=
           pulse_dst_ring_s4[bit_index*RING_W+:RING_W]);
    end
  endgenerate

endmodule
