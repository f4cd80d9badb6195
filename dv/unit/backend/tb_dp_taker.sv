`timescale 1ns / 1ps

module sbt_backend (
    input logic clk_core,
    input logic rst_core_n,
    input logic [28:0] cfg_hart,
    input logic [6:0] cfg_data,
    input logic hart_enable,
    input logic fabric_reset,
    input logic evq_valid,
    input logic [205:0] evq_entry,
    output logic evq_pop,
    input logic bq_valid,
    input logic [188:0] bq_payload,
    output logic bq_pop,
    input logic [7:0] fifo_free,
    output logic fifo_wr_valid,
    output logic [63:0] fifo_wr_data,
    output logic fifo_wr_entry,
    input logic [2:0] dp_valid,
    input logic [230:0] dp_head,
    output logic [1:0] dp_take,
    output logic be_idle
);

  // The output queue bench plays the former's data side only. It takes the
  // number of heads the bench asks for, at most those present, and nothing
  // while the back end is cleared, as the former does.
  assign evq_pop = 1'b0;
  assign bq_pop = 1'b0;
  assign fifo_wr_valid = 1'b0;
  assign fifo_wr_data = '0;
  assign fifo_wr_entry = 1'b0;
  assign be_idle = 1'b1;

  always_comb begin
    dp_take = 2'd0;
    if (!fabric_reset) begin
      for (int head = 0; head < 3; head++) begin
        if (head < int'(tb_sbt_dp_queue.take_want) && dp_valid[head]) dp_take = 2'(head + 1);
      end
    end
  end

endmodule
