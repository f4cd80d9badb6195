// Two-clock 64x64 register file behind one wrapper for the macro.

module sbt_ram_2c (
    wr_clk,
    wr_enable,
    wr_addr,
    wr_data,
    rd_clk,
    rd_enable,
    rd_addr,
    rd_data
);

  localparam ADDR_W = 6;
  localparam DATA_W = 64;

  input wire wr_clk;
  input wire wr_enable;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [DATA_W-1:0] wr_data;
  input wire rd_clk;
  input wire rd_enable;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [DATA_W-1:0] rd_data;  // registered in the macro, held until the next read

  wire [ADDR_W-1:0] sbt_ram_wr_addr;
  wire [DATA_W-1:0] sbt_ram_wr_data;

  // WRITE GATING
  // As in the single-clock wrapper, the gate between the writer's flops and
  // the macro pins covers the macro's 50 ps hold at the fast corner.
  assign sbt_ram_wr_addr = wr_addr & {ADDR_W{wr_enable}};
  assign sbt_ram_wr_data = wr_data & {DATA_W{wr_enable}};

  fakeregfile_64x64 u_macro (
      .rclk     (rd_clk),
      .ren_in   (rd_enable),
      .raddr_in (rd_addr),
      .rdata_out(rd_data),
      .wclk     (wr_clk),
      .wen_in   (wr_enable),
      .waddr_in (sbt_ram_wr_addr),
      .wdata_in (sbt_ram_wr_data),
      .wmask_in ({DATA_W{1'b1}})
  );

endmodule
