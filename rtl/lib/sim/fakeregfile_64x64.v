// Simulation model of the two-clock 64x64 register file macro.

module fakeregfile_64x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam ADDR_W = 6;
  localparam DATA_W = 64;
  localparam DEPTH = 64;

  input wire rclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output reg [DATA_W-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [DATA_W-1:0] wdata_in;
  input wire [DATA_W-1:0] wmask_in;

  reg [DATA_W-1:0] mem[0:DEPTH-1];

  // A read of the row written at the same edge returns the old word.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
