module sbt_tick_ratio #(
    parameter WINDOW = 2,  // reference intervals in a window
    parameter LIMIT  = 5,  // most ticks of the other clock in a window, 0 for none
    parameter FLOOR  = 0   // fewest ticks of the other clock in a closed window
) (
    input wire step_clock,
    input wire reference_tick,
    input wire other_tick
);

  // An interval of the reference clock runs from just after one of its
  // ticks up to and including the next. A clock at a fixed ratio r to the
  // reference puts between floor(k * r) and ceil(k * r) ticks into any k
  // consecutive intervals, at any phase. The monitor applies those bounds
  // for every k from 1 to WINDOW, with r at LIMIT / WINDOW for the most
  // ticks (the open interval included) and at FLOOR / WINDOW for the fewest
  // (in intervals that a reference tick closes). Longer runs are sums of
  // whole windows and shorter runs, so their bounds follow, and every clock
  // whose ratio lies between FLOOR / WINDOW and LIMIT / WINDOW passes. A
  // faster clock averages more than LIMIT ticks a window, and a slower one
  // fewer than FLOOR, so some window breaks a bound and the trace is
  // refused. LIMIT 0 sets no upper bound.
  localparam CAP = (LIMIT > FLOOR ? LIMIT : FLOOR) + 1;
  localparam COUNT_W = $clog2(CAP + 1);
  localparam SUM_W = $clog2(WINDOW * CAP + 1);
  localparam HISTORY_W = COUNT_W * WINDOW;
  localparam [COUNT_W-1:0] COUNT_CAP = CAP;

  reg     [           COUNT_W-1:0] open_count = {COUNT_W{1'b0}};
  wire    [           COUNT_W-1:0] open_now;
  reg     [         HISTORY_W-1:0] closed_counts = {HISTORY_W{1'b0}};  // newest in the low bits
  reg     [$clog2(WINDOW + 1)-1:0] closed_intervals = 0;
  reg     [             SUM_W-1:0] run_count;

  integer                          run;

  // The count stops at CAP, which is past both bounds.
  assign open_now = (other_tick && open_count != COUNT_CAP) ? open_count + 1'b1 : open_count;

  // Runs that start before the first reference tick are partly uncounted,
  // so they are not held to the floor.
  always @(*) begin
    run_count = {{(SUM_W - COUNT_W) {1'b0}}, open_now};
    for (run = 1; run <= WINDOW; run = run + 1) begin
      if (LIMIT != 0) assume (run_count <= (run * LIMIT + WINDOW - 1) / WINDOW);
      if (reference_tick && closed_intervals >= run) assume (run_count >= (run * FLOOR) / WINDOW);
      run_count = run_count + {{(SUM_W - COUNT_W) {1'b0}}, closed_counts[(run-1)*COUNT_W+:COUNT_W]};
    end
  end

  // CLOSE AN INTERVAL
  always @(posedge step_clock) begin
    if (reference_tick) begin
      open_count <= {COUNT_W{1'b0}};
      closed_counts <= (closed_counts << COUNT_W) | {{(HISTORY_W - COUNT_W) {1'b0}}, open_now};
      if (closed_intervals != WINDOW) closed_intervals <= closed_intervals + 1'b1;
    end else begin
      open_count <= open_now;
    end
  end

endmodule
