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
  // ticks up to and including the next, and a window is WINDOW consecutive
  // intervals. The monitor allows at most LIMIT ticks of the other clock in
  // any window, the open one included, and at least FLOOR in every window
  // that a reference tick closes.
  //
  // A clock at a fixed ratio r to the reference puts between
  // floor(WINDOW * r) and ceil(WINDOW * r) ticks into every such window, at
  // any phase. So every ratio from FLOOR / WINDOW to LIMIT / WINDOW passes.
  // A ratio above LIMIT / WINDOW averages more than LIMIT ticks a window,
  // and one below FLOOR / WINDOW fewer than FLOOR, so some window breaks
  // the bound and the trace is refused. Over k windows the bounds add up to
  // exactly ceil(k * WINDOW * r) and floor(k * WINDOW * r) at the range
  // ends, so jitter passes only where a clock at some ratio in the range
  // could have placed the same ticks over every run of whole windows.
  localparam CAP = (LIMIT > FLOOR ? LIMIT : FLOOR) + 1;
  localparam COUNT_W = $clog2(CAP + 1);
  localparam SUM_W = $clog2(WINDOW * CAP + 1);
  localparam CLOSED_W = COUNT_W * (WINDOW - 1);
  localparam [COUNT_W-1:0] COUNT_CAP = CAP;

  reg  [COUNT_W-1:0] open_count = {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] open_now;
  reg  [  SUM_W-1:0] window_count;

  // The count stops at CAP, which is past both bounds.
  assign open_now = (other_tick && open_count != COUNT_CAP) ? open_count + 1'b1 : open_count;

  generate
    if (WINDOW > 1) begin : g_window
      reg [CLOSED_W-1:0] closed_counts = {CLOSED_W{1'b0}};  // newest in the low bits
      integer index;

      always @(*) begin
        window_count = {{(SUM_W - COUNT_W) {1'b0}}, open_now};
        for (index = 0; index < WINDOW - 1; index = index + 1) begin
          window_count = window_count +
              {{(SUM_W - COUNT_W) {1'b0}}, closed_counts[index*COUNT_W+:COUNT_W]};
        end
      end

      if (WINDOW > 2) begin : g_shift
        always @(posedge step_clock) begin
          if (reference_tick) closed_counts <= {closed_counts[CLOSED_W-COUNT_W-1:0], open_now};
        end
      end else begin : g_single
        always @(posedge step_clock) begin
          if (reference_tick) closed_counts <= open_now;
        end
      end
    end else begin : g_interval
      always @(*) begin
        window_count = {{(SUM_W - COUNT_W) {1'b0}}, open_now};
      end
    end
  endgenerate

  // The first window after the start is not held to the floor, because its
  // ticks before the start are not counted.
  reg [$clog2(WINDOW + 1)-1:0] closed_intervals = 0;

  always @(posedge step_clock) begin
    if (reference_tick) begin
      open_count <= {COUNT_W{1'b0}};
      if (closed_intervals != WINDOW) closed_intervals <= closed_intervals + 1'b1;
    end else begin
      open_count <= open_now;
    end
  end

  always @(*) begin
    if (LIMIT != 0) assume (window_count <= LIMIT);
    if (reference_tick && closed_intervals == WINDOW) assume (window_count >= FLOOR);
  end

endmodule
