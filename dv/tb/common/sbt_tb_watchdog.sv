module sbt_tb_watchdog #(
    parameter longint unsigned DEFAULT_LIMIT = 200000
) (
    input logic clk
);

  longint unsigned limit = DEFAULT_LIMIT;
  longint unsigned cycles;

  initial void'($value$plusargs("max_cycles=%d", limit));

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == limit) begin
      sbt_tb_pkg::fail($sformatf("watchdog: no end after %0d cycles", limit));
      sbt_tb_pkg::report_and_finish();
    end
  end

endmodule
