module sbt_pulse_formal (
    input wire core_tick,
    input wire fabric_tick,
    input wire rst_core_in_n,
    input wire rst_fabric_in_n,
    input wire trigger,
    input wire env_mark
);

  // The source half's reset synchronizer samples a constant, so the proof
  // never releases it a cycle late as silicon can. CARRY_AFTER is one edge
  // above the 17 that passes here to allow for that, and a late release
  // only delays the loss that DROP_LAST bounds.
  localparam CARRY_AFTER = 5'd18;  // core edges after a fabric reset that can still drop a pulse
  localparam DROP_LAST = 5'd11;  // last core edge after a fabric reset that never carries
  localparam [3:0] DELIVERY = 4'd5;  // fabric cycles from a pulse to its output
  localparam [2:0] OWED_CAP = 3'd7;

`ifdef SPACED
  localparam [3:0] SPACING = 4'd5;  // core cycles from one pulse to the next
`endif

  wire step_clock = 1'b1;
  wire rst_core_n;
  wire rst_fabric_n;
  wire pulse_dst;

  // CLOCK ENABLES
  // A step is an edge of either clock, as in the FIFO proof, and the same
  // two monitors hold the fabric to core ratio between 2/5 and 5/2.
  always @(*) begin
    assume (core_tick || fabric_tick);
  end

  sbt_tick_ratio #(
      .WINDOW(2),
      .LIMIT (5)
  ) u_fabric_in_core (
      .step_clock    (step_clock),
      .reference_tick(core_tick),
      .other_tick    (fabric_tick)
  );

  sbt_tick_ratio #(
      .WINDOW(2),
      .LIMIT (5)
  ) u_core_in_fabric (
      .step_clock    (step_clock),
      .reference_tick(fabric_tick),
      .other_tick    (core_tick)
  );

  // Both domains start in reset, and either can be reset at any time.
  reg step_zero = 1'b1;

  always @(posedge step_clock) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    if (step_zero) assume (!rst_core_in_n && !rst_fabric_in_n);
  end

  // DESIGN
  sbt_reset_sync u_core_reset (
      .clk      (core_tick),
      .rst_in_n (rst_core_in_n),
      .rst_out_n(rst_core_n)
  );

  sbt_reset_sync u_fabric_reset (
      .clk      (fabric_tick),
      .rst_in_n (rst_fabric_in_n),
      .rst_out_n(rst_fabric_n)
  );

  sbt_pulse_sync #(
      .WIDTH(1)
  ) u_pulse_sync (
      .clk_src  (core_tick),
      .rst_src_n(rst_core_n),
      .pulse_src(trigger),
      .clk_dst  (fabric_tick),
      .rst_dst_n(rst_fabric_n),
      .pulse_dst(pulse_dst)
  );

  // ENVIRONMENT
  // The trigger is low while the core domain is in reset.
  wire pulse_step = core_tick && trigger;
  wire pulse_out = fabric_tick && rst_fabric_n && pulse_dst;
  reg [4:0] core_since_fabric_reset;

  always @(*) begin
    if (!rst_core_n) assume (!trigger);
  end

  always @(posedge step_clock) begin
    if (!rst_fabric_n) begin
      core_since_fabric_reset <= 5'd0;
    end else if (core_tick && core_since_fabric_reset != CARRY_AFTER) begin
      core_since_fabric_reset <= core_since_fabric_reset + 1'b1;
    end
  end

  // The counter holds the number of the core edge before this step, so a
  // pulse on edge k sees k - 1.
  wire carried = rst_fabric_n && core_since_fabric_reset == CARRY_AFTER;
  wire counted = rst_fabric_n && core_since_fabric_reset >= DROP_LAST;

`ifdef SPACED
  // Pulses come at least SPACING core cycles apart, and none in the first
  // CARRY_AFTER core cycles after a fabric reset.
  reg [3:0] core_since_pulse = 4'd0;
  reg [3:0] fabric_since_pulse = 4'd0;

  always @(posedge step_clock) begin
    if (pulse_step) begin
      core_since_pulse <= 4'd1;
    end else if (core_tick && core_since_pulse != 4'd0 && core_since_pulse != SPACING) begin
      core_since_pulse <= core_since_pulse + 1'b1;
    end

    if (pulse_step) begin
      fabric_since_pulse <= 4'd0;
    end else if (fabric_tick && fabric_since_pulse != DELIVERY) begin
      fabric_since_pulse <= fabric_since_pulse + 1'b1;
    end
  end

  always @(*) begin
    if (pulse_step) assume (core_since_pulse == 4'd0 || core_since_pulse == SPACING);
    if (pulse_step) assume (carried);
  end
`endif

  // PULSES OWED
  // Pulses after core edge DROP_LAST since the last fabric reset, less
  // pulses delivered. Earlier pulses are not counted, so an output that
  // only they could explain fails the proof. The count stops at OWED_CAP,
  // which only ever lowers it.
  reg [2:0] owed = 3'd0;

  always @(posedge step_clock) begin
    if (!rst_fabric_n) begin
      owed <= 3'd0;
    end else if (pulse_step && counted && !pulse_out) begin
      if (owed != OWED_CAP) owed <= owed + 1'b1;
    end else if (!(pulse_step && counted) && pulse_out) begin
      owed <= owed - 1'b1;
    end
  end

  // WATCHED PULSE
  // The solver picks any carried pulse, which must come out within
  // DELIVERY fabric cycles unless a fabric reset comes first. A core reset
  // does not excuse it.
  reg       watching = 1'b0;
  reg [3:0] watch_wait;

  always @(posedge step_clock) begin
    if (!rst_fabric_n) begin
      watching <= 1'b0;
    end else if (!watching) begin
      watching   <= pulse_step && carried && env_mark;
      watch_wait <= 4'd0;
    end else if (pulse_out) begin
      watching <= 1'b0;
    end else if (fabric_tick) begin
      watch_wait <= watch_wait + 1'b1;
    end
  end

  // PROPERTIES
  always @(*) begin
    // Nothing comes out that did not go in after the hold, so a reset of
    // either side raises no pulse, no pulse is repeated and no pulse on the
    // first DROP_LAST core edges after a fabric reset is carried.
    if (pulse_out) assert (owed != 3'd0);

    // Every carried pulse comes out in time.
    if (watching) assert (watch_wait < DELIVERY);

`ifdef SPACED
    // Spaced pulses come out one for one, so none is owed once the last
    // has had time to come out.
    if (fabric_since_pulse == DELIVERY) assert (owed == 3'd0);
`endif
  end

  // REACHABILITY
  always @(*) begin
    cover (pulse_out && !rst_core_n);
    cover (watching && pulse_out && watch_wait == DELIVERY - 1);
  end

endmodule
