module sbt_tb_buffer_monitor (
    input logic       clk,
    input logic       enable,
    input logic       write,
    input logic [7:0] address
);

  import sbt_tb_pkg::*;

  // Only the APB window reads the buffer and only the funnel writes it, so a
  // read and a write of one word in neighbouring cycles are a read that met a
  // funnel write on the port.
  localparam longint unsigned NEAR_CYCLES = 1;

  longint unsigned cycle;
  longint unsigned last_read [256];
  longint unsigned last_write[256];

  always @(posedge clk) begin
    cycle++;
    if (enable === 1'b1 && write === 1'b0) begin
      if (last_write[address] != 0 && cycle - last_write[address] <= NEAR_CYCLES) buffer_meetings++;
      last_read[address] = cycle;
    end
    if (enable === 1'b1 && write === 1'b1) begin
      if (last_read[address] != 0 && cycle - last_read[address] <= NEAR_CYCLES) buffer_meetings++;
      last_write[address] = cycle;
    end
  end

endmodule

bind sbt_ram_1p sbt_tb_buffer_monitor u_tb_buffer_monitor (
    .clk    (clk),
    .enable (ram_enable),
    .write  (ram_write),
    .address(ram_addr)
);
