module sbt_tb_timebase #(
    parameter int TICK_PS = 4000
) (
    output logic [63:0] time_gray,
    output logic [63:0] time_binary
);

  logic tick_clk = 1'b0;

  // The count starts high so that carries into the upper half are exercised.
  initial begin
    time_binary = {1'b0, 31'($urandom), 32'($urandom)} | 64'h0000_00ff_ffff_f000;
    time_gray = time_binary ^ (time_binary >> 1);
    sbt_tb_pkg::timebase_count = time_binary;
    forever begin
      #(TICK_PS / 2) tick_clk = ~tick_clk;
    end
  end

  always @(posedge tick_clk) begin
    time_binary <= time_binary + 64'd1;
    time_gray <= (time_binary + 64'd1) ^ ((time_binary + 64'd1) >> 1);
    sbt_tb_pkg::timebase_count <= time_binary + 64'd1;
  end

endmodule
