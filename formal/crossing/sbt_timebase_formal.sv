module sbt_timebase_formal (
    input wire core_tick,
    input wire time_tick,
    input wire rst_core_in_n,
    input wire time_advance
);

  localparam TIME_W = 8;
  localparam LAG = 5;  // core cycles from a source value to the core-side time
  localparam FILL = 3'd6;  // core cycles after reset before the checks start
  localparam HISTORY_W = TIME_W * LAG;

  wire              step_clock = 1'b1;
  wire              rst_core_n;
  wire [TIME_W-1:0] time_count;

  // CLOCK ENABLES
  // A step is an edge of either clock. Every timebase tick is at least two
  // core cycles long, which admits every timebase clock up to half the
  // core clock at any phase, and a stopped one.
  always @(*) begin
    assume (core_tick || time_tick);
  end

  sbt_tick_ratio #(
      .WINDOW(1),
      .LIMIT (0),
      .FLOOR (2)
  ) u_core_in_time (
      .step_clock    (step_clock),
      .reference_tick(time_tick),
      .other_tick    (core_tick)
  );

  // The core domain starts in reset and can be reset again at any time.
  reg step_zero = 1'b1;

  always @(posedge step_clock) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    if (step_zero) assume (!rst_core_in_n);
  end

  // SOURCE
  // The count starts anywhere and moves by at most one code a tick.
  reg  [TIME_W-1:0] source_count;
  wire [TIME_W-1:0] source_gray = source_count ^ (source_count >> 1);

  always @(posedge time_tick) begin
    if (time_advance) source_count <= source_count + 1'b1;
  end

  // DESIGN
  sbt_reset_sync u_core_reset (
      .clk      (core_tick),
      .rst_in_n (rst_core_in_n),
      .rst_out_n(rst_core_n)
  );

  sbt_timebase #(
      .TIME_W(TIME_W)
  ) u_timebase (
      .clk_core  (core_tick),
      .rst_core_n(rst_core_n),
      .time_gray (source_gray),
      .time_count(time_count)
  );

  // HISTORY
  // The source value at each of the last LAG core edges, newest first.
  reg [HISTORY_W-1:0] source_history;
  reg [   TIME_W-1:0] time_last;
  reg [          2:0] core_cycles;

  always @(posedge core_tick) begin
    source_history <= {source_history[HISTORY_W-TIME_W-1:0], source_count};
    time_last      <= time_count;
  end

  always @(posedge core_tick or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_cycles <= 3'd0;
    end else if (core_cycles != FILL) begin
      core_cycles <= core_cycles + 1'b1;
    end
  end

  wire              checking = rst_core_n && core_cycles == FILL;
  wire [TIME_W-1:0] oldest = source_history[HISTORY_W-TIME_W+:TIME_W];
  wire [TIME_W-1:0] time_step = time_count - time_last;
  wire [TIME_W-1:0] time_behind = source_count - time_count;
  wire [TIME_W-1:0] oldest_behind = source_count - oldest;

  // PROPERTIES
  // Differences are taken modulo the count width, so a count that wraps is
  // still in order.
  always @(*) begin
    if (checking) begin
      // The core-side time moves by at most one count a core cycle.
      assert (time_step <= 1);

      // It is a value that the source held within the last LAG core edges,
      // so it is never ahead of the source.
      assert (time_behind <= oldest_behind);
    end
  end

  // REACHABILITY
  always @(*) begin
    cover (checking && time_count != time_last);
    cover (checking && time_behind == 2);
  end

endmodule
