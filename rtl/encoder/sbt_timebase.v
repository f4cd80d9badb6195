// Gray-coded SoC timebase brought into the core domain as a binary count.

module sbt_timebase (
    clk_core,
    rst_core_n,
    time_gray,
    time_count
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared include, only the time width is used here.
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A narrower count is only built for the proof.
  parameter TIME_W = SBT_TIME_W;

  localparam HALF_W = TIME_W / 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire [TIME_W-1:0] time_gray;
  output wire [TIME_W-1:0] time_count;

  wire [TIME_W-1:0] sbt_tb_gray_s0;
  reg  [HALF_W-1:0] sbt_tb_hi_s0;
  reg  [HALF_W-1:0] sbt_tb_hi_s1;
  reg  [HALF_W-1:0] sbt_tb_gray_lo_s1;
  reg  [HALF_W-1:0] sbt_tb_lo_s1;
  reg  [HALF_W-1:0] sbt_tb_hi_s2;
  reg  [HALF_W-1:0] sbt_tb_lo_s2;

  // SYNCHRONIZER
  sbt_sync_cell #(
      .WIDTH(TIME_W)
  ) u_gray_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (time_gray),
      .q    (sbt_tb_gray_s0)
  );

  // UPPER HALF
  always @(*) begin : p_upper
    integer bit_index;
    sbt_tb_hi_s0[HALF_W-1] = sbt_tb_gray_s0[TIME_W-1];
    for (bit_index = HALF_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      sbt_tb_hi_s0[bit_index] = sbt_tb_hi_s0[bit_index+1] ^ sbt_tb_gray_s0[HALF_W+bit_index];
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_tb_hi_s1 <= {HALF_W{1'b0}};
      sbt_tb_gray_lo_s1 <= {HALF_W{1'b0}};
    end else begin
      sbt_tb_hi_s1 <= sbt_tb_hi_s0;
      sbt_tb_gray_lo_s1 <= sbt_tb_gray_s0[HALF_W-1:0];
    end
  end

  // LOWER HALF
  always @(*) begin : p_lower
    integer bit_index;
    sbt_tb_lo_s1[HALF_W-1] = sbt_tb_hi_s1[0] ^ sbt_tb_gray_lo_s1[HALF_W-1];
    for (bit_index = HALF_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      sbt_tb_lo_s1[bit_index] = sbt_tb_lo_s1[bit_index+1] ^ sbt_tb_gray_lo_s1[bit_index];
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_tb_hi_s2 <= {HALF_W{1'b0}};
      sbt_tb_lo_s2 <= {HALF_W{1'b0}};
    end else begin
      sbt_tb_hi_s2 <= sbt_tb_hi_s1;
      sbt_tb_lo_s2 <= sbt_tb_lo_s1;
    end
  end

  assign time_count = {sbt_tb_hi_s2, sbt_tb_lo_s2};

endmodule
