// Address compressor holding the trace reference, with two trim lanes.

module sbt_addr (
    clk_core,
    rst_core_n,
    be_clear,
    be_advance,
    cfg_va_code,
    slot_valid_s1,
    slot_barrier_s1,
    slot_tgt_s1,
    slot_target_s1,
    slot_point_s1,
    lane_valid_s1,
    lane_op_s1,
    entry_done_s1,
    lane_valid_s4,
    lane_value_s4,
    lane_length_s4,
    lane_form_s4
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
  input wire [SBT_LANES-1:0] slot_valid_s1;
  input wire [SBT_LANES*3-1:0] slot_barrier_s1;
  input wire [SBT_LANES*2-1:0] slot_tgt_s1;
  input wire [SBT_LANES*SBT_ADDR_W-1:0] slot_target_s1;
  input wire [SBT_LANES*SBT_ADDR_W-1:0] slot_point_s1;
  input wire [SBT_BE_LANES-1:0] lane_valid_s1;
  input wire [SBT_BE_LANES*SBT_BE_OP_W-1:0] lane_op_s1;
  input wire entry_done_s1;
  output wire [SBT_BE_LANES-1:0] lane_valid_s4;
  output wire [SBT_BE_LANES*SBT_ADDR_W-1:0] lane_value_s4;
  output wire [SBT_BE_LANES*SBT_BE_ALEN_W-1:0] lane_length_s4;
  output wire [SBT_BE_LANES-1:0] lane_form_s4;

  `include "sbt_canonical.vh"

  // Whole-byte trim, after Posit Decoder analysis, sections 2(2) and 2(3).
  // The value is inverted on its sign, the sign position is shifted out,
  // and the leading zero run is counted in bytes, which is all the length
  // needs.
  function [SBT_BE_ALEN_W-1:0] trim_length;
    input [SBT_ADDR_W-1:0] value;
    reg [SBT_ADDR_W-1:0] run;
    reg [SBT_BE_ADDR_BYTES-1:0] byte_zero;
    integer b;
    begin
      run = {value[SBT_ADDR_W-2:0], 1'b0} ^ {value[SBT_ADDR_W-1] ? {(SBT_ADDR_W - 1) {1'b1}} : {(SBT_ADDR_W - 1) {1'b0}}, 1'b0};
      for (b = 0; b < SBT_BE_ADDR_BYTES; b = b + 1) begin
        byte_zero[b] = ~|run[b*8+:8];
      end
      casez (byte_zero)
        8'b0???????: trim_length = 4'd8;
        8'b10??????: trim_length = 4'd7;
        8'b110?????: trim_length = 4'd6;
        8'b1110????: trim_length = 4'd5;
        8'b11110???: trim_length = 4'd4;
        8'b111110??: trim_length = 4'd3;
        8'b1111110?: trim_length = 4'd2;
        default: trim_length = 4'd1;
      endcase
    end
  endfunction

  // REFERENCE CHAIN
  reg [SBT_ADDR_W-1:0] sbt_addr_ref_q;
  reg [SBT_ADDR_W-1:0] sbt_addr_chain_s1[0:SBT_LANES];
  reg [SBT_ADDR_W-1:0] sbt_addr_op_value_s1[0:SBT_BE_OPS-1];
  reg [SBT_ADDR_W-1:0] sbt_addr_op_ref_s1[0:SBT_BE_OPS-1];
  integer s;

  always @(*) begin
    sbt_addr_chain_s1[0] = sbt_addr_ref_q;
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_addr_op_value_s1[s*2+SBT_BE_OP_POINT] = slot_point_s1[s*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_addr_op_value_s1[s*2+SBT_BE_OP_TARGET] = slot_target_s1[s*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_addr_op_ref_s1[s*2+SBT_BE_OP_POINT] = sbt_addr_chain_s1[s];
      sbt_addr_op_ref_s1[s*2+SBT_BE_OP_TARGET] = sbt_addr_chain_s1[s];
      sbt_addr_chain_s1[s+1] = sbt_addr_chain_s1[s];
      if (slot_valid_s1[s]) begin
        if (slot_barrier_s1[s*3+:3] == SBT_BAR_SYNC) begin
          sbt_addr_op_ref_s1[s*2+SBT_BE_OP_TARGET] = slot_point_s1[s*SBT_ADDR_W+:SBT_ADDR_W];
          sbt_addr_chain_s1[s+1] = slot_point_s1[s*SBT_ADDR_W+:SBT_ADDR_W];
        end
        if (slot_barrier_s1[s*3+:3] == SBT_BAR_TRAP) begin
          sbt_addr_op_ref_s1[s*2+SBT_BE_OP_TARGET] = slot_target_s1[s*SBT_ADDR_W+:SBT_ADDR_W];
          sbt_addr_chain_s1[s+1] = slot_target_s1[s*SBT_ADDR_W+:SBT_ADDR_W];
        end
        if (slot_tgt_s1[s*2+:2] != SBT_TGT_NONE) begin
          sbt_addr_chain_s1[s+1] = slot_target_s1[s*SBT_ADDR_W+:SBT_ADDR_W];
        end
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_addr_ref_q <= {SBT_ADDR_W{1'b0}};
    end else if (be_clear) begin
      sbt_addr_ref_q <= {SBT_ADDR_W{1'b0}};
    end else if (be_advance && entry_done_s1) begin
      sbt_addr_ref_q <= sbt_addr_chain_s1[SBT_LANES];
    end
  end

  // LANES
  genvar l;
  generate
    for (l = 0; l < SBT_BE_LANES; l = l + 1) begin : g_lane
      wire [SBT_BE_OP_W-1:0] sbt_addr_op_s1;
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

      assign sbt_addr_op_s1 = lane_op_s1[l*SBT_BE_OP_W+:SBT_BE_OP_W];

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
          sbt_addr_valid_s2 <= lane_valid_s1[l];
          sbt_addr_valid_s3 <= sbt_addr_valid_s2;
          sbt_addr_valid_s4 <= sbt_addr_valid_s3;
        end
      end

      always @(posedge clk_core) begin
        if (be_advance) begin
          sbt_addr_target_s2 <= sbt_addr_op_value_s1[sbt_addr_op_s1];
          sbt_addr_ref_s2 <= sbt_addr_op_ref_s1[sbt_addr_op_s1];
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
      assign sbt_addr_delta_len_s4 = trim_length(sbt_addr_delta_s4);
      assign sbt_addr_xor_len_s4 = trim_length(sbt_addr_xor_s4);
      assign sbt_addr_use_xor_s4 = sbt_addr_xor_len_s4 < sbt_addr_delta_len_s4;

      assign lane_valid_s4[l] = sbt_addr_valid_s4;
      assign lane_value_s4[l*SBT_ADDR_W+:SBT_ADDR_W] = sbt_addr_use_xor_s4 ? sbt_addr_xor_s4 : sbt_addr_delta_s4;
      assign lane_length_s4[l*SBT_BE_ALEN_W+:SBT_BE_ALEN_W] = sbt_addr_use_xor_s4 ? sbt_addr_xor_len_s4 : sbt_addr_delta_len_s4;
      assign lane_form_s4[l] = sbt_addr_use_xor_s4;
    end
  endgenerate

endmodule
