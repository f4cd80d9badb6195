// Simulation model of the one-port 256x128 RAM macro.

module fakeram_256x128 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam ADDR_W = 8;
  localparam DATA_W = 128;
  localparam DEPTH = 256;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [DATA_W-1:0] wd_in;
  output reg [DATA_W-1:0] rd_out;

  reg [DATA_W-1:0] mem[0:DEPTH-1];

  // The output holds across writes and idle cycles. Callers must only use it
  // in the cycle after a read.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
