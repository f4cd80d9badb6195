// Reset synchronizer with asynchronous assertion and synchronous release.

module sbt_reset_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // The output stage is the domain's asynchronous reset and the chain also
  // shifts synchronously, which Verilator reports as mixed use. It is intended.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] reset_stages;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      reset_stages <= 2'b00;
    end else begin
      reset_stages <= {reset_stages[0], 1'b1};
    end
  end

  assign rst_out_n = reset_stages[1];

endmodule
