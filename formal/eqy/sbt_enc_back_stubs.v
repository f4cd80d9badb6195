// Port shells of the units that the back-end miters remove.

module sbt_evq (
    clk_core,
    rst_core_n,
    clear,
    push,
    push_entry,
    pop,
    head_valid,
    head_entry,
    take,
    empty
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire clear;
  input wire push;
  input wire [SBT_ME_W-1:0] push_entry;
  input wire pop;
  output wire head_valid;
  output wire [SBT_ME_W-1:0] head_entry;
  output wire take;
  output wire empty;

endmodule

module sbt_bq (
    clk_core,
    rst_core_n,
    clear,
    push,
    push_data,
    pop,
    head_valid,
    head_payload,
    take,
    empty
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire clear;
  input wire [SBT_BQ_PUSH_W-1:0] push;
  input wire [SBT_LANES*SBT_BP_W-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output wire [SBT_BP_W-1:0] head_payload;
  output wire take;
  output wire empty;

endmodule

module sbt_backend (
    clk_core,
    rst_core_n,
    cfg_hart,
    cfg_data,
    hart_enable,
    fabric_reset,
    evq_valid,
    evq_entry,
    evq_pop,
    bq_valid,
    bq_payload,
    bq_pop,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    dp_valid,
    dp_head,
    dp_take,
    be_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  input wire hart_enable;
  input wire fabric_reset;
  input wire evq_valid;
  input wire [SBT_ME_W-1:0] evq_entry;
  output wire evq_pop;
  input wire bq_valid;
  input wire [SBT_BP_W-1:0] bq_payload;
  output wire bq_pop;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  output wire fifo_wr_valid;
  output wire [SBT_WORD_W-1:0] fifo_wr_data;
  input wire [SBT_BE_DP_HEADS-1:0] dp_valid;
  input wire [SBT_BE_DP_HEADS*SBT_DP_W-1:0] dp_head;
  output wire [SBT_BE_DP_TAKE_W-1:0] dp_take;
  output wire fifo_wr_entry;
  output wire be_idle;

  assign dp_take = {SBT_BE_DP_TAKE_W{1'b0}};

endmodule
