// Single-clock 64x64 register file behind one wrapper for the macro.

module sbt_ram_rf (
    clk,
    wr_enable,
    wr_addr,
    wr_data,
    rd_enable,
    rd_addr,
    rd_data
);

  localparam ADDR_W = 6;
  localparam DATA_W = 64;

  input wire clk;
  input wire wr_enable;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [DATA_W-1:0] wr_data;
  input wire rd_enable;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [DATA_W-1:0] rd_data;  // registered in the macro

  fakeregfile_64x64 u_macro (
      .rclk     (clk),
      .ren_in   (rd_enable),
      .raddr_in (rd_addr),
      .rdata_out(rd_data),
      .wclk     (clk),
      .wen_in   (wr_enable),
      .waddr_in (wr_addr),
      .wdata_in (wr_data),
      .wmask_in ({DATA_W{1'b1}})
  );

endmodule
