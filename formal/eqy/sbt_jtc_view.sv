// Jump-target cache outputs as the back end passes them to the former.

module sbt_jtc_view #(
    parameter VIEW_INDEX = 0  // 0 shows the hits, 1 the indices under their hits
) (
    clk_core,
    rst_core_n,
    be_clear,
    be_advance,
    cfg_jtc_code,
    op_valid_s1,
    op_lookup_s1,
    op_clear_s1,
    op_target_s1,
    pass_clear_s1,
    view_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IW = SBT_BE_JTC_IDX_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire be_clear;
  input wire be_advance;
  input wire [1:0] cfg_jtc_code;
  input wire [SBT_BE_LANES-1:0] op_valid_s1;
  input wire [SBT_BE_LANES-1:0] op_lookup_s1;
  input wire [SBT_BE_LANES-1:0] op_clear_s1;
  input wire [SBT_BE_LANES*SBT_ADDR_W-1:0] op_target_s1;
  input wire pass_clear_s1;
  output wire [SBT_BE_LANES*IW-1:0] view_s3;

  wire [SBT_BE_LANES-1:0] jtc_hit_s3;
  wire [SBT_BE_LANES*IW-1:0] jtc_index_s3;
  wire [SBT_BE_LANES*IW-1:0] jtc_hit_index_s3;

  sbt_jtc u_jtc (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .be_clear     (be_clear),
      .be_advance   (be_advance),
      .cfg_jtc_code (cfg_jtc_code),
      .op_valid_s1  (op_valid_s1),
      .op_lookup_s1 (op_lookup_s1),
      .op_clear_s1  (op_clear_s1),
      .op_target_s1 (op_target_s1),
      .pass_clear_s1(pass_clear_s1),
      .op_hit_s3    (jtc_hit_s3),
      .op_index_s3  (jtc_index_s3)
  );

  // The back end moves each index to the former together with its hit, and
  // the former reads the index only on a hit, so only those bits are compared.
  // The hits go out on their own, because eqy cuts the design at every output.
  genvar lane;
  generate
    for (lane = 0; lane < SBT_BE_LANES; lane = lane + 1) begin : g_lane
      assign jtc_hit_index_s3[lane*IW+:IW] = jtc_index_s3[lane*IW+:IW] & {IW{jtc_hit_s3[lane]}};
    end
  endgenerate

  assign view_s3 = VIEW_INDEX ? jtc_hit_index_s3 : {{(SBT_BE_LANES * (IW - 1)) {1'b0}}, jtc_hit_s3};

endmodule
