module sbt_tb_timebase (
    input  logic        run,           // core_half_ps is final
    input  int          core_half_ps,
    input  logic        core_stopped,  // clk_core held low
    output logic [63:0] time_gray,
    output logic [63:0] time_binary
);

  // A tick lasts three core periods plus a drift of up to an eighth of a half
  // period, drawn per seed. The specification asks for at least two core
  // periods, and the drift slides the tick across every phase of clk_core.
  localparam int TICK_HALVES = 6;

  longint unsigned core_period_ps;
  longint unsigned tick_ps;
  int drift_ps;

  // PAUSE WHILE STOPPED
  // The timebase stands still while clk_core is stopped, and the pause is
  // stretched to whole core periods, so the ticks keep the phase against
  // clk_core that they had before the stop.
  task automatic sit_out_stop();
    realtime stopped_at = $realtime;
    while (core_stopped) begin
      longint unsigned stretch;
      wait (!core_stopped);
      stretch = (core_period_ps - longint'($realtime - stopped_at) % core_period_ps) % core_period_ps;
      if (stretch != 0) #(stretch);
    end
  endtask

  // A stop inside a tick starts the tick again once the clock runs, so
  // every tick spans a whole stretch of running clock. A fork per tick with
  // a wait on core_stopped would leave one waiter behind at every tick in
  // the simulator, which slows a long run more and more.
  bit stop_seen;

  always @(posedge core_stopped) stop_seen = 1'b1;

  task automatic run_for(longint unsigned active_ps);
    do begin
      if (core_stopped) sit_out_stop();
      stop_seen = 1'b0;
      #(active_ps);
    end while (stop_seen || core_stopped);
  endtask

  // COUNT
  // The count starts high so that carries into the upper half are exercised.
  initial begin
    time_binary = {1'b0, 31'($urandom), 32'($urandom)} | 64'h0000_00ff_ffff_f000;
    time_gray = time_binary ^ (time_binary >> 1);
    sbt_tb_pkg::timebase_count = time_binary;

    wait (run);
    core_period_ps = 2 * longint'(core_half_ps);
    drift_ps = 1 + int'($urandom % 32'(core_half_ps / 8 + 1));
    tick_ps = TICK_HALVES * longint'(core_half_ps) + longint'(drift_ps);
    sbt_tb_pkg::note($sformatf("timebase: tick %0d ps", tick_ps));
    run_for(1 + {32'd0, $urandom} % tick_ps);

    forever begin
      time_binary <= time_binary + 64'd1;
      time_gray <= (time_binary + 64'd1) ^ ((time_binary + 64'd1) >> 1);
      sbt_tb_pkg::timebase_count <= time_binary + 64'd1;
      run_for(tick_ps);
    end
  end

endmodule
