module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  // The read word is free on every step and the same in both copies of the
  // miter, which covers whatever the macro could hold.
  assign rdata_out = sbt_fifo_reset_lemma.ram_word;

endmodule
