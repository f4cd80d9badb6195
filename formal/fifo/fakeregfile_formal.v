module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:1];

  // The proof builds the FIFO with two address bits, one in each bank.
  always @(*) begin
    if (wen_in) assert (waddr_in[5:1] == 5'd0);
    if (ren_in) assert (raddr_in[5:1] == 5'd0);
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in[0]] <= (mem[waddr_in[0]] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in[0]];
    end
  end

endmodule
