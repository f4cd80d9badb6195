// Event queue between the front end and the back end, one array per field group.

module sbt_evq (
    clk_core,
    rst_core_n,
    fabric_reset,
    sbt_syn_push_s5,
    sbt_syn_entry_s5,
    evq_pop,
    evq_valid,
    evq_entry,
    sbt_evq_take,
    sbt_evq_count
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire sbt_syn_push_s5;
  input wire [SBT_EV_W-1:0] sbt_syn_entry_s5;
  input wire evq_pop;
  output wire evq_valid;
  output wire [SBT_EV_W-1:0] evq_entry;
  output wire sbt_evq_take;
  output wire [SBT_CREDIT_W-1:0] sbt_evq_count;

  reg  [  SBT_EVQ_PTR_W:0] sbt_evq_wr_ptr;
  reg  [  SBT_EVQ_PTR_W:0] sbt_evq_rd_ptr;
  wire [SBT_EVQ_PTR_W-1:0] sbt_evq_wr_index;
  wire [SBT_EVQ_PTR_W-1:0] sbt_evq_rd_index;

  // POINTERS
  assign sbt_evq_wr_index = sbt_evq_wr_ptr[SBT_EVQ_PTR_W-1:0];
  assign sbt_evq_rd_index = sbt_evq_rd_ptr[SBT_EVQ_PTR_W-1:0];
  assign sbt_evq_count = sbt_evq_wr_ptr - sbt_evq_rd_ptr;
  assign evq_valid = sbt_evq_wr_ptr != sbt_evq_rd_ptr;
  assign sbt_evq_take = evq_pop & evq_valid;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_evq_wr_ptr <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_rd_ptr <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
    end else if (fabric_reset) begin
      sbt_evq_wr_ptr <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_rd_ptr <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
    end else begin
      if (sbt_syn_push_s5) begin
        sbt_evq_wr_ptr <= sbt_evq_wr_ptr + 1'b1;
      end
      if (sbt_evq_take) begin
        sbt_evq_rd_ptr <= sbt_evq_rd_ptr + 1'b1;
      end
    end
  end

  // LANE FIELD ARRAYS
  // Every array stays at or below 4,096 bits so it is built from flops.
  genvar lane;
  generate
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin : g_lane
      reg [SBT_EVQ_CTRL_W-1:0] ctrl_mem[0:SBT_EVQ_DEPTH-1];
      reg [SBT_EVQ_ADDR_W-1:0] addr_mem[0:SBT_EVQ_DEPTH-1];
      reg [ SBT_EVQ_CTX_W-1:0] ctx_mem [0:SBT_EVQ_DEPTH-1];

      always @(posedge clk_core) begin
        if (sbt_syn_push_s5) begin
          ctrl_mem[sbt_evq_wr_index] <=
              sbt_syn_entry_s5[lane*SBT_LN_W+SBT_EVQ_CTRL_LSB+:SBT_EVQ_CTRL_W];
          addr_mem[sbt_evq_wr_index] <=
              sbt_syn_entry_s5[lane*SBT_LN_W+SBT_EVQ_ADDR_LSB+:SBT_EVQ_ADDR_W];
          ctx_mem[sbt_evq_wr_index] <=
              sbt_syn_entry_s5[lane*SBT_LN_W+SBT_EVQ_CTX_LSB+:SBT_EVQ_CTX_W];
        end
      end

      assign evq_entry[lane*SBT_LN_W+SBT_EVQ_CTRL_LSB+:SBT_EVQ_CTRL_W] = ctrl_mem[sbt_evq_rd_index];
      assign evq_entry[lane*SBT_LN_W+SBT_EVQ_ADDR_LSB+:SBT_EVQ_ADDR_W] = addr_mem[sbt_evq_rd_index];
      assign evq_entry[lane*SBT_LN_W+SBT_EVQ_CTX_LSB+:SBT_EVQ_CTX_W] = ctx_mem[sbt_evq_rd_index];
    end
  endgenerate

  // TIME AND FLUSH ARRAY
  reg [SBT_EVQ_TAIL_W-1:0] sbt_evq_tail_mem[0:SBT_EVQ_DEPTH-1];

  always @(posedge clk_core) begin
    if (sbt_syn_push_s5) begin
      sbt_evq_tail_mem[sbt_evq_wr_index] <= sbt_syn_entry_s5[SBT_EVQ_TAIL_LSB+:SBT_EVQ_TAIL_W];
    end
  end

  assign evq_entry[SBT_EVQ_TAIL_LSB+:SBT_EVQ_TAIL_W] = sbt_evq_tail_mem[sbt_evq_rd_index];

endmodule
