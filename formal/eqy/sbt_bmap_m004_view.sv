// Branch map merger outputs with each partial map under its valid bit.

module sbt_bmap_m004_view (
    clk_core,
    rst_core_n,
    fabric_reset,
    sbt_ing_bmap,
    sbt_syn_bar_s4,
    sbt_syn_bit_s4,
    sbt_syn_value_s5,
    sbt_bmp_pmap_valid_s5,
    sbt_bmp_pmap_count_s5,
    view_pmap_bits_s5,
    sbt_bmp_map_valid_s5,
    sbt_bmp_map_bits_s5,
    sbt_bmp_empty
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_MAP_W = SBT_LANES * SBT_MAP_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire [SBT_CFG_BMAP_W-1:0] sbt_ing_bmap;
  input wire [SBT_LANES-1:0] sbt_syn_bar_s4;
  input wire [SBT_LANES-1:0] sbt_syn_bit_s4;
  input wire [SBT_LANES-1:0] sbt_syn_value_s5;
  output wire [SBT_LANES-1:0] sbt_bmp_pmap_valid_s5;
  output wire [SBT_LANES*SBT_PMAP_CNT_W-1:0] sbt_bmp_pmap_count_s5;
  output wire [LANE_MAP_W-1:0] view_pmap_bits_s5;
  output wire [SBT_LANES-1:0] sbt_bmp_map_valid_s5;
  output wire [LANE_MAP_W-1:0] sbt_bmp_map_bits_s5;
  output wire sbt_bmp_empty;

  wire [LANE_MAP_W-1:0] bmap_pmap_bits_s5;

  sbt_bmap u_bmap (
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .fabric_reset         (fabric_reset),
      .sbt_ing_bmap         (sbt_ing_bmap),
      .sbt_syn_bar_s4       (sbt_syn_bar_s4),
      .sbt_syn_bit_s4       (sbt_syn_bit_s4),
      .sbt_syn_value_s5     (sbt_syn_value_s5),
      .sbt_bmp_pmap_valid_s5(sbt_bmp_pmap_valid_s5),
      .sbt_bmp_pmap_count_s5(sbt_bmp_pmap_count_s5),
      .sbt_bmp_pmap_bits_s5 (bmap_pmap_bits_s5),
      .sbt_bmp_map_valid_s5 (sbt_bmp_map_valid_s5),
      .sbt_bmp_map_bits_s5  (sbt_bmp_map_bits_s5),
      .sbt_bmp_empty        (sbt_bmp_empty)
  );

  // PARTIAL MAPS UNDER VALID
  // The sync counter takes a lane's partial map only when that lane's valid
  // bit is set, so the bits of the other lanes are not compared.
  genvar lane;
  generate
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin : g_lane
      assign view_pmap_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W] =
          bmap_pmap_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W] & {SBT_MAP_W{sbt_bmp_pmap_valid_s5[lane]}};
    end
  endgenerate

endmodule
