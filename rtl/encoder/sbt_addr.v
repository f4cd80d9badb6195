// Address compressor holding the trace reference, with two trim lanes.

module sbt_addr (
    clk_core,
    rst_core_n,
    be_clear,
    be_advance,
    cfg_va_code,
    pass_valid_s1,
    pass_lanes_s1,
    lane_barrier_s1,
    lane_tgt_s1,
    lane_tsel_s1,
    slot_target_s1,
    barrier_addr_s1,
    op_valid_s1,
    op_lane_s1,
    op_valid_s4,
    op_value_s4,
    op_length_s4,
    op_form_s4
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire be_clear;
  input wire be_advance;
  input wire [1:0] cfg_va_code;
  input wire pass_valid_s1;  // a pass leaves s1 with be_advance
  input wire [SBT_LANES-1:0] pass_lanes_s1;
  input wire [SBT_LANES*3-1:0] lane_barrier_s1;
  input wire [SBT_LANES*2-1:0] lane_tgt_s1;
  input wire [SBT_LANES-1:0] lane_tsel_s1;
  input wire [2*SBT_ADDR_W-1:0] slot_target_s1;
  input wire [SBT_ADDR_W-1:0] barrier_addr_s1;
  input wire [SBT_BE_LANES-1:0] op_valid_s1;
  input wire [SBT_BE_LANES*SBT_BE_LANE_IDX_W-1:0] op_lane_s1;
  output wire [SBT_BE_LANES-1:0] op_valid_s4;
  output wire [SBT_BE_LANES*SBT_ADDR_W-1:0] op_value_s4;
  output wire [SBT_BE_LANES*SBT_BE_ALEN_W-1:0] op_length_s4;
  output wire [SBT_BE_LANES-1:0] op_form_s4;

  `include "sbt_canonical.vh"

  // One of the four addresses a pass can reference
  function [SBT_ADDR_W-1:0] source_value;
    input [1:0] source;
    input [SBT_ADDR_W-1:0] hold;
    input [SBT_ADDR_W-1:0] barrier_addr;
    input [2*SBT_ADDR_W-1:0] slots;
    begin
      case (source)
        SBT_BE_REF_HOLD: source_value = hold;
        SBT_BE_REF_BARRIER: source_value = barrier_addr;
        SBT_BE_REF_TARGET0: source_value = slots[0+:SBT_ADDR_W];
        default: source_value = slots[SBT_ADDR_W+:SBT_ADDR_W];
      endcase
    end
  endfunction

  // REFERENCE CHAIN
  // The chain runs on source codes, so only the two op references and the
  // pass's final reference are muxed at full width.
  reg [SBT_ADDR_W-1:0] sbt_addr_ref_q;
  reg [1:0] sbt_addr_chain_s1;
  reg [SBT_LANES*2-1:0] sbt_addr_lane_ref_s1;  // source each lane's op is compressed against
  reg [SBT_LANES-1:0] sbt_addr_lane_point_s1;  // the lane compresses its barrier address
  reg [2:0] sbt_addr_barrier;
  integer s;

  always @(*) begin
    sbt_addr_chain_s1 = SBT_BE_REF_HOLD;
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_addr_barrier = lane_barrier_s1[s*3+:3];
      sbt_addr_lane_point_s1[s] = sbt_addr_barrier == SBT_BAR_TRAP || sbt_addr_barrier == SBT_BAR_STOP ||
          sbt_addr_barrier == SBT_BAR_OVF;
      if (pass_lanes_s1[s] && sbt_addr_barrier == SBT_BAR_SYNC) begin
        sbt_addr_chain_s1 = SBT_BE_REF_BARRIER;
      end
      sbt_addr_lane_ref_s1[s*2+:2] = sbt_addr_chain_s1;
      if (pass_lanes_s1[s] && (sbt_addr_barrier == SBT_BAR_TRAP || lane_tgt_s1[s*2+:2] != SBT_TGT_NONE)) begin
        sbt_addr_chain_s1 = {1'b1, lane_tsel_s1[s]};
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_addr_ref_q <= {SBT_ADDR_W{1'b0}};
    end else if (be_clear) begin
      sbt_addr_ref_q <= {SBT_ADDR_W{1'b0}};
    end else if (be_advance && pass_valid_s1) begin
      sbt_addr_ref_q <=
          source_value(sbt_addr_chain_s1, sbt_addr_ref_q, barrier_addr_s1, slot_target_s1);
    end
  end

  // TRIM LANES
  genvar l;
  generate
    for (l = 0; l < SBT_BE_LANES; l = l + 1) begin : g_op
      wire [SBT_BE_LANE_IDX_W-1:0] sbt_addr_lane_s1;
      wire [1:0] sbt_addr_value_src_s1;
      wire [1:0] sbt_addr_ref_src_s1;
      reg sbt_addr_valid_s2;
      reg [SBT_ADDR_W-1:0] sbt_addr_target_s2;
      reg [SBT_ADDR_W-1:0] sbt_addr_ref_s2;
      wire [SBT_BE_HALF_W:0] sbt_addr_low_s2;
      reg sbt_addr_valid_s3;
      reg [SBT_BE_HALF_W-1:0] sbt_addr_low_s3;
      reg sbt_addr_carry_s3;
      reg [SBT_BE_HALF_W-1:0] sbt_addr_target_hi_s3;
      reg [SBT_BE_HALF_W-1:0] sbt_addr_ref_hi_s3;
      reg [SBT_ADDR_W-1:0] sbt_addr_xor_s3;
      wire [SBT_BE_HALF_W-1:0] sbt_addr_high_s3;
      reg sbt_addr_valid_s4;
      reg [SBT_ADDR_W-1:0] sbt_addr_delta_s4;
      reg [SBT_ADDR_W-1:0] sbt_addr_xor_s4;
      wire [SBT_BE_ALEN_W-1:0] sbt_addr_delta_len_s4;
      wire [SBT_BE_ALEN_W-1:0] sbt_addr_xor_len_s4;
      wire sbt_addr_use_xor_s4;

      // Operands of the op
      assign sbt_addr_lane_s1 = op_lane_s1[l*SBT_BE_LANE_IDX_W+:SBT_BE_LANE_IDX_W];
      assign sbt_addr_value_src_s1 = sbt_addr_lane_point_s1[sbt_addr_lane_s1] ? SBT_BE_REF_BARRIER :
          {1'b1, lane_tsel_s1[sbt_addr_lane_s1]};
      assign sbt_addr_ref_src_s1 = sbt_addr_lane_ref_s1[sbt_addr_lane_s1*2+:2];

      // Low half of the subtract
      assign sbt_addr_low_s2 = {1'b0, sbt_addr_target_s2[SBT_BE_HALF_W-1:0]} +
          {1'b0, ~sbt_addr_ref_s2[SBT_BE_HALF_W-1:0]} + {{SBT_BE_HALF_W{1'b0}}, 1'b1};

      // High half with the carry
      assign sbt_addr_high_s3 = sbt_addr_target_hi_s3 + ~sbt_addr_ref_hi_s3 +
          {{(SBT_BE_HALF_W - 1) {1'b0}}, sbt_addr_carry_s3};

      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          sbt_addr_valid_s2 <= 1'b0;
          sbt_addr_valid_s3 <= 1'b0;
          sbt_addr_valid_s4 <= 1'b0;
        end else if (be_clear) begin
          sbt_addr_valid_s2 <= 1'b0;
          sbt_addr_valid_s3 <= 1'b0;
          sbt_addr_valid_s4 <= 1'b0;
        end else if (be_advance) begin
          sbt_addr_valid_s2 <= op_valid_s1[l];
          sbt_addr_valid_s3 <= sbt_addr_valid_s2;
          sbt_addr_valid_s4 <= sbt_addr_valid_s3;
        end
      end

      always @(posedge clk_core) begin
        if (be_advance) begin
          sbt_addr_target_s2 <= source_value(
              sbt_addr_value_src_s1, sbt_addr_ref_q, barrier_addr_s1, slot_target_s1
          );
          sbt_addr_ref_s2 <= source_value(
              sbt_addr_ref_src_s1, sbt_addr_ref_q, barrier_addr_s1, slot_target_s1
          );
          sbt_addr_low_s3 <= sbt_addr_low_s2[SBT_BE_HALF_W-1:0];
          sbt_addr_carry_s3 <= sbt_addr_low_s2[SBT_BE_HALF_W];
          sbt_addr_target_hi_s3 <= sbt_addr_target_s2[SBT_ADDR_W-1:SBT_BE_HALF_W];
          sbt_addr_ref_hi_s3 <= sbt_addr_ref_s2[SBT_ADDR_W-1:SBT_BE_HALF_W];
          sbt_addr_xor_s3 <= sbt_addr_target_s2 ^ sbt_addr_ref_s2;
          sbt_addr_delta_s4 <= sbt_canonical({sbt_addr_high_s3, sbt_addr_low_s3}, cfg_va_code);
          sbt_addr_xor_s4 <= sbt_canonical(sbt_addr_xor_s3, cfg_va_code);
        end
      end

      // Trim and pick the form
      sbt_trim u_delta_trim (
          .value (sbt_addr_delta_s4),
          .length(sbt_addr_delta_len_s4)
      );

      sbt_trim u_xor_trim (
          .value (sbt_addr_xor_s4),
          .length(sbt_addr_xor_len_s4)
      );

      assign sbt_addr_use_xor_s4 = sbt_addr_xor_len_s4 < sbt_addr_delta_len_s4;

      assign op_valid_s4[l] = sbt_addr_valid_s4;
      assign op_value_s4[l*SBT_ADDR_W+:SBT_ADDR_W] = sbt_addr_use_xor_s4 ? sbt_addr_xor_s4 : sbt_addr_delta_s4;
      assign op_length_s4[l*SBT_BE_ALEN_W+:SBT_BE_ALEN_W] = sbt_addr_use_xor_s4 ? sbt_addr_xor_len_s4 : sbt_addr_delta_len_s4;
      assign op_form_s4[l] = sbt_addr_use_xor_s4;
    end
  endgenerate

endmodule
