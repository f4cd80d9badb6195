// Simulation model of the two-clock 128x64 register file macro.

module fakeregfile_128x64 (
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

  localparam ADDR_W = 7;
  localparam DATA_W = 64;
  localparam DEPTH = 128;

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
