// One-port 256x128 RAM behind one wrapper for the macro.

module sbt_ram_1p (
    clk,
    ram_enable,
    ram_write,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  localparam ADDR_W = 8;
  localparam DATA_W = 128;

  input wire clk;
  input wire ram_enable;
  input wire ram_write;
  input wire [ADDR_W-1:0] ram_addr;
  input wire [DATA_W-1:0] ram_wdata;
  output wire [DATA_W-1:0] ram_rdata;

  fakeram_256x128 u_macro (
      .clk    (clk),
      .ce_in  (ram_enable),
      .we_in  (ram_write),
      .addr_in(ram_addr),
      .wd_in  (ram_wdata),
      .rd_out (ram_rdata)
  );

endmodule
