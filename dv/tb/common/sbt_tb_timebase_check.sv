module sbt_tb_timebase_check (
    input logic        clk_core,
    input logic [63:0] time_gray
);

  import sbt_tb_pkg::*;

  localparam int MIN_CORE_EDGES = 2;  // per code, from the interface specification

  int edges;  // clk_core rising edges since the last change
  int fewest_edges = -1;
  longint unsigned changes;
  realtime last_change;
  realtime last_edge = -1.0;
  realtime core_period = -1.0;  // shortest seen
  realtime shortest_tick = -1.0;
  logic [63:0] last_gray = 'x;

  function automatic logic [63:0] gray_to_binary(logic [63:0] gray);
    logic [63:0] binary;
    for (int b = 0; b < 64; b++) binary[b] = ^(gray >> b);
    return binary;
  endfunction

  // CORE EDGES
  always @(posedge clk_core) begin
    if (last_edge >= 0.0 && (core_period < 0.0 || $realtime - last_edge < core_period))
      core_period = $realtime - last_edge;
    last_edge = $realtime;
    if (edges < MIN_CORE_EDGES) edges++;
  end

  // CODE CHANGES
  // Whatever time_gray holds at time 0 is its start value, which the random
  // initial state can precede. The first change ends a code of unknown age,
  // so the tick is judged from the second change on. A stopped clk_core
  // leaves the edge count at 0.
  always @(time_gray) begin
    if ($realtime > 0.0 && !$isunknown(last_gray) && !$isunknown(time_gray)) begin
      a_one_code :
      assert (gray_to_binary(time_gray) == gray_to_binary(last_gray) + 64'd1)
      else
        fail($sformatf(
             "timebase: time_gray went from %h to %h, not to the next code", last_gray, time_gray));

      if (changes > 0) begin
        realtime tick;
        tick = $realtime - last_change;
        a_tick_edges :
        assert (edges >= MIN_CORE_EDGES)
        else
          fail($sformatf(
               "timebase: time_gray changed after %0d clk_core edges, the limit is %0d",
               edges,
               MIN_CORE_EDGES
               ));
        a_tick_time :
        assert (core_period < 0.0 || tick >= MIN_CORE_EDGES * core_period)
        else
          fail($sformatf(
               "timebase: a tick of %0.0f ps against a clk_core period of %0.0f ps",
               tick,
               core_period
               ));
        if (fewest_edges < 0 || edges < fewest_edges) fewest_edges = edges;
        if (shortest_tick < 0.0 || tick < shortest_tick) shortest_tick = tick;
      end
      changes++;
      last_change = $realtime;
      edges = 0;
    end
    last_gray = time_gray;
  end

  // A run that saw fewer than two ticks has not checked the limit.
  function automatic void report();
    if (changes < 2) begin
      fail($sformatf("timebase: %0d changes of time_gray, so no tick was judged", changes));
      return;
    end
    note($sformatf(
         "timebase: %0d ticks judged, the shortest %0.0f ps against a clk_core period of %0.0f ps",
         changes - 1,
         shortest_tick,
         core_period
         ));
  endfunction

endmodule
