// Wide burst counter whose increment is prepared a cycle ahead in two halves.

module sbt_axi_count (
    clk_fabric,
    rst_fabric_n,
    count_load,
    count_base,
    count_step,
    count_value
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_axi_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter WIDTH = SBT_AXI_IDX_W;
  parameter LO_W = SBT_AXI_HALF_W;

  localparam HI_W = WIDTH - LO_W;

  input wire clk_fabric;
  input wire rst_fabric_n;
  input wire count_load;  // wins over count_step
  input wire [WIDTH-1:0] count_base;
  input wire count_step;  // never in the cycle after a load or a step
  output reg [WIDTH-1:0] count_value;

  reg [LO_W-1:0] sbt_cnt_lo_next;
  reg            sbt_cnt_carry;
  reg [HI_W-1:0] sbt_cnt_hi_next;

  // INCREMENT AHEAD
  // Both halves and the carry between them are registered, so a step only
  // selects. The reset values are the increment of zero.
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_cnt_lo_next <= {{(LO_W - 1) {1'b0}}, 1'b1};
      sbt_cnt_carry   <= 1'b0;
      sbt_cnt_hi_next <= {{(HI_W - 1) {1'b0}}, 1'b1};
    end else begin
      sbt_cnt_lo_next <= count_value[LO_W-1:0] + 1'b1;
      sbt_cnt_carry   <= &count_value[LO_W-1:0];
      sbt_cnt_hi_next <= count_value[WIDTH-1:LO_W] + 1'b1;
    end
  end

  // VALUE
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      count_value <= {WIDTH{1'b0}};
    end else if (count_load) begin
      count_value <= count_base;
    end else if (count_step) begin
      count_value[LO_W-1:0] <= sbt_cnt_lo_next;
      if (sbt_cnt_carry) begin
        count_value[WIDTH-1:LO_W] <= sbt_cnt_hi_next;
      end
    end
  end

endmodule
