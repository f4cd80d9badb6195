// Data trace layout unit: data queue and compressor between the front end and the back end.

module sbt_enc_data (
    clk_core,
    rst_core_n,
    cfg_hart,
    cfg_data,
    hart_enable,
    fabric_reset,
    dq_push,
    dq_data,
    dq_take,
    dp_push,
    dp_data,
    dp_take,
    data_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_de_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  // Only the VA field is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hart_enable;
  input wire fabric_reset;
  input wire [SBT_DQ_PUSH_W-1:0] dq_push;
  input wire [SBT_DQ_BANKS*SBT_DE_W-1:0] dq_data;
  output wire [SBT_DQ_PUSH_W-1:0] dq_take;
  output wire [SBT_DP_PUSH_W-1:0] dp_push;
  output wire [SBT_DP_LANES*SBT_DP_W-1:0] dp_data;
  input wire [SBT_DP_PUSH_W-1:0] dp_take;
  output reg data_idle;

  reg sbt_ed_enable_q;
  reg [1:0] sbt_ed_va_code;
  reg [1:0] sbt_ed_table_code;
  reg sbt_ed_clear_q;  // fabric reset, a cycle late
  wire [SBT_DQ_PUSH_W-1:0] sbt_ed_dq_count;
  wire [SBT_DQ_BANKS*SBT_DE_W-1:0] sbt_ed_dq_head;
  wire [SBT_DQ_PUSH_W-1:0] sbt_ed_dq_pop;
  wire sbt_ed_dq_empty;
  wire sbt_ed_dcmp_idle;

  wire [SBT_HART_CFG_VA_WIDTH-1:0] sbt_ed_cfg_va = cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH];
  wire [SBT_CFG_DTABLE_W-1:0] sbt_ed_cfg_table = cfg_data[SBT_CFG_DTABLE_LSB+:SBT_CFG_DTABLE_W];

  // CONFIGURATION
  // Sampled when the enable rises, as in the back end. The register file
  // may take a new value once the hart is disabled, while this unit still
  // drains the entries written under the old one.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ed_enable_q <= 1'b0;
      sbt_ed_va_code <= SBT_VA_64;
      sbt_ed_table_code <= SBT_DC_TABLE_0;
    end else begin
      sbt_ed_enable_q <= hart_enable;
      if (hart_enable && !sbt_ed_enable_q) begin
        case (sbt_ed_cfg_va)
          SBT_DC_VA39[SBT_HART_CFG_VA_WIDTH-1:0]: sbt_ed_va_code <= SBT_VA_39;
          SBT_DC_VA48[SBT_HART_CFG_VA_WIDTH-1:0]: sbt_ed_va_code <= SBT_VA_48;
          SBT_DC_VA57[SBT_HART_CFG_VA_WIDTH-1:0]: sbt_ed_va_code <= SBT_VA_57;
          default: sbt_ed_va_code <= SBT_VA_64;
        endcase
        case (sbt_ed_cfg_table)
          5'd4: sbt_ed_table_code <= SBT_DC_TABLE_4;
          5'd8: sbt_ed_table_code <= SBT_DC_TABLE_8;
          5'd16: sbt_ed_table_code <= SBT_DC_TABLE_16;
          default: sbt_ed_table_code <= SBT_DC_TABLE_0;
        endcase
      end
    end
  end

  // FABRIC RESET
  // The unit's state is cleared from the registered copy, a cycle after the
  // reset cycle, so the late reset input reaches only a few flops. The raw
  // input drops the queue write and zeroes dq_take and dp_push in the reset
  // cycle, and the registered clear does the same in the cycle after it, so
  // no credit and no entry leaves the unit from before the reset. A queue
  // write in that second cycle is kept, because the front end may push
  // again then.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ed_clear_q <= 1'b0;
    end else begin
      sbt_ed_clear_q <= fabric_reset;
    end
  end

  // DATA QUEUE
  sbt_dq u_dq (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clear     (sbt_ed_clear_q),
      .clear_port(fabric_reset),
      .push      (dq_push),
      .push_data (dq_data),
      .take      (sbt_ed_dq_pop),
      .head_count(sbt_ed_dq_count),
      .head_data (sbt_ed_dq_head),
      .take_count(dq_take),
      .empty     (sbt_ed_dq_empty)
  );

  // COMPRESSOR
  sbt_dcmp u_dcmp (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .clear         (sbt_ed_clear_q),
      .clear_port    (fabric_reset),
      .cfg_va_code   (sbt_ed_va_code),
      .cfg_table_code(sbt_ed_table_code),
      .head_count    (sbt_ed_dq_count),
      .head_data     (sbt_ed_dq_head),
      .take          (sbt_ed_dq_pop),
      .dp_push       (dp_push),
      .dp_data       (dp_data),
      .dp_take       (dp_take),
      .idle          (sbt_ed_dcmp_idle)
  );

  // IDLE
  // The registered clear empties the unit at the same edge.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      data_idle <= 1'b1;
    end else begin
      data_idle <= dq_push == {SBT_DQ_PUSH_W{1'b0}} &&
          (sbt_ed_clear_q || sbt_ed_dq_empty && sbt_ed_dcmp_idle);
    end
  end

endmodule
