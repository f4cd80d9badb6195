module sbt_tb_timebase (
    input  logic        run,           // core_half_ps is final
    input  int          core_half_ps,
    output logic [63:0] time_gray,
    output logic [63:0] time_binary
);

  // A tick lasts three core periods plus a drift of up to an eighth of a half
  // period, drawn per seed. The specification asks for at least two core
  // periods while clk_core runs, and the drift slides the tick across every
  // phase of clk_core. The count runs on while clk_core is stopped, as an SoC
  // timebase does, so a restart meets the count at any phase.
  localparam int TICK_HALVES = 6;

  longint unsigned tick_ps;
  int drift_ps;

  // COUNT
  // The count starts high so that carries into the upper half are exercised.
  initial begin
    time_binary = {1'b0, 31'($urandom), 32'($urandom)} | 64'h0000_00ff_ffff_f000;
    time_gray = time_binary ^ (time_binary >> 1);
    sbt_tb_pkg::timebase_count = time_binary;

    wait (run);
    drift_ps = 1 + int'($urandom % 32'(core_half_ps / 8 + 1));
    tick_ps  = TICK_HALVES * longint'(core_half_ps) + longint'(drift_ps);
    sbt_tb_pkg::note($sformatf("timebase: tick %0d ps", tick_ps));
    #(1 + {32'd0, $urandom} % tick_ps);

    forever begin
      time_binary <= time_binary + 64'd1;
      time_gray <= (time_binary + 64'd1) ^ ((time_binary + 64'd1) >> 1);
      sbt_tb_pkg::timebase_count <= time_binary + 64'd1;
      #(tick_ps);
    end
  end

endmodule
