module sbt_tb_timebase_check (
    input logic        clk_core,
    input logic [63:0] time_gray
);

  import sbt_tb_pkg::*;

  localparam int MIN_CORE_EDGES = 2;  // per code, from the interface specification

  int edges;  // clk_core rising edges since the last change
  int fewest_edges = -1;
  longint unsigned changes;
  longint unsigned judged;
  longint unsigned stopped_codes;  // codes that lived through a stopped clk_core
  longint unsigned stops;
  longint unsigned edge_count;
  realtime last_change;
  realtime last_edge = -1.0;
  realtime core_period = -1.0;  // shortest seen
  realtime shortest_tick = -1.0;
  logic [63:0] last_gray = 'x;
  bit code_stopped;  // clk_core stopped while the present code was held

  function automatic logic [63:0] gray_to_binary(logic [63:0] gray);
    logic [63:0] binary;
    for (int b = 0; b < 64; b++) binary[b] = ^(gray >> b);
    return binary;
  endfunction

  // A stopped clk_core holds its level for at least one more half period,
  // so the gap between rising edges is then at least one and a half periods.
  function automatic bit stopped_since(realtime edge_time);
    return core_period > 0.0 && $realtime - edge_time > 1.25 * core_period;
  endfunction

  // EDGE LOG
  // For the timestamp check, the count that time_gray held at each rising
  // edge of clk_core, one line whenever it differs from the previous edge's.
  // Edges are numbered as core_cycle numbers them.
  int edge_fd;
  logic [63:0] logged_gray;

  function automatic void log_edges(string path);
    edge_fd = $fopen(path, "w");
    if (edge_fd == 0) fail($sformatf("timebase: cannot write %s", path));
    logged_gray = 'x;
  endfunction

  function automatic void close_edges();
    if (edge_fd != 0) $fclose(edge_fd);
    edge_fd = 0;
  endfunction

  // CORE EDGES
  always @(posedge clk_core) begin
    edge_count++;
    if (last_edge >= 0.0 && stopped_since(last_edge)) begin
      code_stopped = 1'b1;
      stops++;
    end
    if (last_edge >= 0.0 && (core_period < 0.0 || $realtime - last_edge < core_period))
      core_period = $realtime - last_edge;
    last_edge = $realtime;
    if (edges < MIN_CORE_EDGES) edges++;
    if (edge_fd != 0 && time_gray !== logged_gray) begin
      $fwrite(edge_fd, "%0d %016h\n", edge_count, gray_to_binary(time_gray));
      logged_gray = time_gray;
    end
  end

  // CODE CHANGES
  // Whatever time_gray holds at time 0 is its start value, which the random
  // initial state can precede. The first change ends a code of unknown age,
  // so the tick is judged from the second change on. The tick limit holds
  // only while clk_core runs, so a code that was held across a stop, or
  // changes while the clock is stopped, is not judged. Every change must
  // still be to the next code.
  always @(time_gray) begin
    if ($realtime > 0.0 && !$isunknown(last_gray) && !$isunknown(time_gray)) begin
      a_one_code :
      assert (gray_to_binary(time_gray) == gray_to_binary(last_gray) + 64'd1)
      else
        fail($sformatf(
             "timebase: time_gray went from %h to %h, not to the next code", last_gray, time_gray));

      if (code_stopped || (last_edge >= 0.0 && stopped_since(last_edge))) begin
        stopped_codes++;
      end else if (changes > 0) begin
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
        judged++;
        if (fewest_edges < 0 || edges < fewest_edges) fewest_edges = edges;
        if (shortest_tick < 0.0 || tick < shortest_tick) shortest_tick = tick;
      end
      changes++;
      last_change = $realtime;
      edges = 0;
      code_stopped = 1'b0;
    end
    last_gray = time_gray;
  end

  // A run that judged no tick has not checked the limit.
  function automatic void report();
    close_edges();
    if (judged == 0) begin
      fail($sformatf("timebase: %0d changes of time_gray, so no tick was judged", changes));
      return;
    end
    note($sformatf(
         "timebase: %0d ticks judged, the shortest %0.0f ps against a clk_core period of %0.0f ps",
         judged,
         shortest_tick,
         core_period
         ));
    if (stops != 0)
      note($sformatf(
           "timebase: %0d codes held while clk_core was stopped, over %0d stops, not judged",
           stopped_codes,
           stops
           ));
  endfunction

endmodule
