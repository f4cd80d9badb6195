// Branch map merger folding up to four outcomes a cycle into BMAP-bit maps.

module sbt_bmap (
    clk_core,
    rst_core_n,
    fabric_reset,
    sbt_ing_bmap,
    sbt_syn_bar_s4,
    sbt_syn_bit_s4,
    sbt_syn_value_s5,
    sbt_bmp_pmap_valid_s5,
    sbt_bmp_pmap_count_s5,
    sbt_bmp_pmap_bits_s5,
    sbt_bmp_map_valid_s5,
    sbt_bmp_map_bits_s5,
    sbt_bmp_empty
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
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
  output reg [SBT_LANES-1:0] sbt_bmp_pmap_valid_s5;
  output reg [SBT_LANES*SBT_PMAP_CNT_W-1:0] sbt_bmp_pmap_count_s5;
  output reg [LANE_MAP_W-1:0] sbt_bmp_pmap_bits_s5;
  output reg [SBT_LANES-1:0] sbt_bmp_map_valid_s5;
  output reg [LANE_MAP_W-1:0] sbt_bmp_map_bits_s5;
  output wire sbt_bmp_empty;

  reg [SBT_MAP_CNT_W-1:0] sbt_bmp_fill_q;
  reg [SBT_MAP_CNT_W-1:0] sbt_bmp_last_q;  // BMAP minus one
  reg sbt_bmp_close;
  reg [SBT_MAP_CNT_W-1:0] sbt_bmp_fill_s4;
  reg [SBT_LANES-1:0] sbt_bmp_pmap_valid_s4;
  reg [SBT_LANES*SBT_PMAP_CNT_W-1:0] sbt_bmp_pmap_count_s4;
  reg [SBT_LANES*SBT_MAP_POS_W-1:0] sbt_bmp_pos_s4;
  reg [SBT_LANES-1:0] sbt_bmp_map_valid_s4;
  reg [SBT_LANES-1:0] sbt_bmp_bit_s5;
  reg [SBT_LANES*SBT_MAP_POS_W-1:0] sbt_bmp_pos_s5;
  reg [SBT_MAP_W-1:0] sbt_bmp_map_q;
  reg [SBT_MAP_W-1:0] sbt_bmp_map_s5;

  // FILL COUNT
  always @(*) begin : p_fill_count
    integer lane;
    sbt_bmp_fill_s4 = sbt_bmp_fill_q;
    sbt_bmp_pmap_valid_s4 = {SBT_LANES{1'b0}};
    sbt_bmp_pmap_count_s4 = {SBT_LANES * SBT_PMAP_CNT_W{1'b0}};
    sbt_bmp_pos_s4 = {SBT_LANES * SBT_MAP_POS_W{1'b0}};
    sbt_bmp_map_valid_s4 = {SBT_LANES{1'b0}};
    sbt_bmp_close = 1'b0;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (sbt_syn_bar_s4[lane]) begin
        sbt_bmp_pmap_valid_s4[lane] = sbt_bmp_fill_s4 != {SBT_MAP_CNT_W{1'b0}};
        sbt_bmp_pmap_count_s4[lane*SBT_PMAP_CNT_W+:SBT_PMAP_CNT_W] =
            sbt_bmp_fill_s4[SBT_PMAP_CNT_W-1:0];
        sbt_bmp_fill_s4 = {SBT_MAP_CNT_W{1'b0}};
      end
      // The close compare runs beside the increment, not after it.
      if (sbt_syn_bit_s4[lane]) begin
        sbt_bmp_pos_s4[lane*SBT_MAP_POS_W+:SBT_MAP_POS_W] = sbt_bmp_fill_s4[SBT_MAP_POS_W-1:0];
        sbt_bmp_close = sbt_bmp_fill_s4 == sbt_bmp_last_q;
        sbt_bmp_map_valid_s4[lane] = sbt_bmp_close;
        sbt_bmp_fill_s4 = sbt_bmp_close ? {SBT_MAP_CNT_W{1'b0}} : sbt_bmp_fill_s4 + 1'b1;
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_bmp_fill_q <= {SBT_MAP_CNT_W{1'b0}};
      sbt_bmp_pmap_valid_s5 <= {SBT_LANES{1'b0}};
      sbt_bmp_map_valid_s5 <= {SBT_LANES{1'b0}};
      sbt_bmp_bit_s5 <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_bmp_fill_q <= {SBT_MAP_CNT_W{1'b0}};
      sbt_bmp_pmap_valid_s5 <= {SBT_LANES{1'b0}};
      sbt_bmp_map_valid_s5 <= {SBT_LANES{1'b0}};
      sbt_bmp_bit_s5 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_bmp_fill_q <= sbt_bmp_fill_s4;
      sbt_bmp_pmap_valid_s5 <= sbt_bmp_pmap_valid_s4;
      sbt_bmp_map_valid_s5 <= sbt_bmp_map_valid_s4;
      sbt_bmp_bit_s5 <= sbt_syn_bit_s4;
    end
  end

  // BMAP is quasi-static and sampled well before the first group arrives.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_bmp_last_q <= SBT_MAP_W[SBT_MAP_CNT_W-1:0] - 1'b1;
    end else begin
      sbt_bmp_last_q <= sbt_ing_bmap[SBT_MAP_CNT_W-1:0] - 1'b1;
    end
  end

  always @(posedge clk_core) begin
    sbt_bmp_pmap_count_s5 <= sbt_bmp_pmap_count_s4;
    sbt_bmp_pos_s5 <= sbt_bmp_pos_s4;
  end

  assign sbt_bmp_empty = sbt_bmp_fill_q == {SBT_MAP_CNT_W{1'b0}};

  // MAP BITS
  // Bits above the fill count are kept at zero, so a flush can copy the
  // map as it stands and the map restarts from zero.
  always @(*) begin : p_map_bits
    integer lane;
    sbt_bmp_map_s5 = sbt_bmp_map_q;
    sbt_bmp_pmap_bits_s5 = {LANE_MAP_W{1'b0}};
    sbt_bmp_map_bits_s5 = {LANE_MAP_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (sbt_bmp_pmap_valid_s5[lane]) begin
        sbt_bmp_pmap_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W] = sbt_bmp_map_s5;
        sbt_bmp_map_s5 = {SBT_MAP_W{1'b0}};
      end
      if (sbt_bmp_bit_s5[lane] && sbt_syn_value_s5[lane]) begin
        sbt_bmp_map_s5[sbt_bmp_pos_s5[lane*SBT_MAP_POS_W+:SBT_MAP_POS_W]] = 1'b1;
      end
      if (sbt_bmp_map_valid_s5[lane]) begin
        sbt_bmp_map_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W] = sbt_bmp_map_s5;
        sbt_bmp_map_s5 = {SBT_MAP_W{1'b0}};
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_bmp_map_q <= {SBT_MAP_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_bmp_map_q <= {SBT_MAP_W{1'b0}};
    end else begin
      sbt_bmp_map_q <= sbt_bmp_map_s5;
    end
  end

endmodule
