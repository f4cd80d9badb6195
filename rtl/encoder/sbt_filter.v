// Trace filter judging every presented block, stages 1 to 3.

module sbt_filter (
    clk_core,
    rst_core_n,
    cfg_hart,
    sbt_ing_valid_s1,
    sbt_ing_enable_s1,
    sbt_ing_priv_s1,
    sbt_flt_trace_s4
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  // Only the privilege field is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_CFG_W-1:0] cfg_hart;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SBT_LANES-1:0] sbt_ing_valid_s1;
  input wire sbt_ing_enable_s1;
  input wire [SBT_LANES*SBT_PRIV_W-1:0] sbt_ing_priv_s1;
  output reg [SBT_LANES-1:0] sbt_flt_trace_s4;

  reg [SBT_CFG_PRIV_W-1:0] sbt_flt_priv_mask;
  reg [SBT_LANES-1:0] sbt_flt_priv_s1;
  reg [SBT_LANES-1:0] sbt_flt_priv_s2;
  reg [SBT_LANES-1:0] sbt_flt_priv_s3;

  // CONFIGURATION
  // The mask follows HART_CFG while the hart is off and holds from the cycle
  // the enable arrives, which is when the admission stage samples the rest.
  // The register file keeps HART_CFG stable while the hart is enabled, so
  // both see the same value.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_priv_mask <= {SBT_CFG_PRIV_W{1'b1}};
    end else if (!sbt_ing_enable_s1) begin
      sbt_flt_priv_mask <= cfg_hart[SBT_HART_CFG_PRIV_LSB+:SBT_HART_CFG_PRIV_WIDTH];
    end
  end

  // PRIVILEGE FILTER
  always @(*) begin : p_priv_filter
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_flt_priv_s1[lane] = sbt_ing_valid_s1[lane] &
          sbt_flt_priv_mask[sbt_ing_priv_s1[lane*SBT_PRIV_W+:SBT_PRIV_W]];
    end
  end

  // STAGES 2 AND 3
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_priv_s2  <= {SBT_LANES{1'b0}};
      sbt_flt_priv_s3  <= {SBT_LANES{1'b0}};
      sbt_flt_trace_s4 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_flt_priv_s2  <= sbt_flt_priv_s1;
      sbt_flt_priv_s3  <= sbt_flt_priv_s2;
      sbt_flt_trace_s4 <= sbt_flt_priv_s3;
    end
  end

endmodule
