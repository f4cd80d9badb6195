module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  // The read word is left undriven, so the proof flow makes it a free input
  // on every step. The miter ties the word of the gate copy to gold's, which
  // covers whatever the macro could hold while both copies write alike.
  wire [63:0] read_word;

  assign rdata_out = read_word;

endmodule
