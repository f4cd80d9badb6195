// Jump-target cache with two in-order lookups a pass.

module sbt_jtc (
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
    op_hit_s3,
    op_index_s3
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
  input wire [1:0] cfg_jtc_code;
  input wire [SBT_BE_LANES-1:0] op_valid_s1;
  input wire [SBT_BE_LANES-1:0] op_lookup_s1;  // indirect target, a lookup
  input wire [SBT_BE_LANES-1:0] op_clear_s1;  // SYNC or TRAP just ahead of the op
  input wire [SBT_BE_LANES*SBT_ADDR_W-1:0] op_target_s1;
  input wire pass_clear_s1;  // SYNC or TRAP after the last op of the pass
  output reg [SBT_BE_LANES-1:0] op_hit_s3;
  output reg [SBT_BE_LANES*SBT_BE_JTC_IDX_W-1:0] op_index_s3;

  localparam N = SBT_BE_JTC_ENTRIES;
  localparam IW = SBT_BE_JTC_IDX_W;

  function [IW-1:0] encode_hit;
    input [N-1:0] match;
    integer i;
    begin
      encode_hit = {IW{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (match[i]) encode_hit = encode_hit | i[IW-1:0];
      end
    end
  endfunction

  // CACHE STATE
  reg [SBT_ADDR_W-1:0] sbt_jtc_entry_q[0:N-1];
  reg [N-1:0] sbt_jtc_valid_q;
  reg [IW-1:0] sbt_jtc_ptr_q;
  reg [SBT_BE_LANES-1:0] sbt_jtc_prev_write_q;  // previous pass inserted, by op
  reg [SBT_BE_LANES*IW-1:0] sbt_jtc_prev_index_q;

  reg [IW-1:0] sbt_jtc_size_mask;

  always @(*) begin
    case (cfg_jtc_code)
      SBT_BE_JTC_SIZE_4: sbt_jtc_size_mask = 4'd3;
      SBT_BE_JTC_SIZE_8: sbt_jtc_size_mask = 4'd7;
      SBT_BE_JTC_SIZE_16: sbt_jtc_size_mask = 4'd15;
      default: sbt_jtc_size_mask = 4'd0;
    endcase
  end

  wire sbt_jtc_enabled = cfg_jtc_code != SBT_BE_JTC_SIZE_0;

  // COMPARE, ONE STAGE AHEAD
  // Entries are compared before the pass in s2 has inserted, and s2
  // corrects the result with that pass's writes.
  reg [SBT_BE_LANES-1:0] sbt_jtc_valid_s2;
  reg [SBT_BE_LANES-1:0] sbt_jtc_lookup_s2;
  reg [SBT_BE_LANES-1:0] sbt_jtc_clear_s2;
  reg sbt_jtc_pass_clear_s2;
  reg [SBT_BE_LANES*SBT_ADDR_W-1:0] sbt_jtc_target_s2;
  reg [N-1:0] sbt_jtc_eq_entry_s2[0:SBT_BE_LANES-1];
  reg [SBT_BE_LANES-1:0] sbt_jtc_eq_prev_s2[0:SBT_BE_LANES-1];
  reg sbt_jtc_eq_pair_s2;

  reg [N-1:0] sbt_jtc_eq_entry_s1[0:SBT_BE_LANES-1];
  reg [SBT_BE_LANES-1:0] sbt_jtc_eq_prev_s1[0:SBT_BE_LANES-1];
  integer l;
  integer j;
  integer e;

  always @(*) begin
    for (l = 0; l < SBT_BE_LANES; l = l + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        sbt_jtc_eq_entry_s1[l][e] = op_target_s1[l*SBT_ADDR_W+:SBT_ADDR_W] == sbt_jtc_entry_q[e];
      end
      for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
        sbt_jtc_eq_prev_s1[l][j] = op_target_s1[l*SBT_ADDR_W+:SBT_ADDR_W] == sbt_jtc_target_s2[j*SBT_ADDR_W+:SBT_ADDR_W];
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_jtc_valid_s2 <= {SBT_BE_LANES{1'b0}};
      sbt_jtc_pass_clear_s2 <= 1'b0;
    end else if (be_clear) begin
      sbt_jtc_valid_s2 <= {SBT_BE_LANES{1'b0}};
      sbt_jtc_pass_clear_s2 <= 1'b0;
    end else if (be_advance) begin
      sbt_jtc_valid_s2 <= op_valid_s1;
      sbt_jtc_pass_clear_s2 <= pass_clear_s1;
    end
  end

  always @(posedge clk_core) begin
    if (be_advance) begin
      sbt_jtc_lookup_s2  <= op_lookup_s1;
      sbt_jtc_clear_s2   <= op_clear_s1;
      sbt_jtc_target_s2  <= op_target_s1;
      sbt_jtc_eq_pair_s2 <= op_target_s1[SBT_ADDR_W+:SBT_ADDR_W] == op_target_s1[0+:SBT_ADDR_W];
      for (l = 0; l < SBT_BE_LANES; l = l + 1) begin
        sbt_jtc_eq_entry_s2[l] <= sbt_jtc_eq_entry_s1[l];
        sbt_jtc_eq_prev_s2[l]  <= sbt_jtc_eq_prev_s1[l];
      end
    end
  end

  // INSERT LOOP
  reg [N-1:0] sbt_jtc_valid_mid;
  reg [N-1:0] sbt_jtc_valid_next;
  reg [IW-1:0] sbt_jtc_ptr_mid;
  reg [IW-1:0] sbt_jtc_ptr_next;
  reg [N-1:0] sbt_jtc_match[0:SBT_BE_LANES-1];
  reg [SBT_BE_LANES-1:0] sbt_jtc_hit_s2;
  reg [SBT_BE_LANES-1:0] sbt_jtc_insert_s2;
  reg [SBT_BE_LANES*IW-1:0] sbt_jtc_slot_s2;
  reg [SBT_BE_LANES*IW-1:0] sbt_jtc_index_s2;

  always @(*) begin
    sbt_jtc_valid_mid = sbt_jtc_valid_q;
    sbt_jtc_ptr_mid = sbt_jtc_ptr_q;
    sbt_jtc_hit_s2 = {SBT_BE_LANES{1'b0}};
    sbt_jtc_insert_s2 = {SBT_BE_LANES{1'b0}};
    sbt_jtc_slot_s2 = {SBT_BE_LANES * IW{1'b0}};
    sbt_jtc_index_s2 = {SBT_BE_LANES * IW{1'b0}};
    for (l = 0; l < SBT_BE_LANES; l = l + 1) begin
      sbt_jtc_match[l] = {N{1'b0}};
      if (sbt_jtc_valid_s2[l]) begin
        if (sbt_jtc_clear_s2[l]) begin
          sbt_jtc_valid_mid = {N{1'b0}};
          sbt_jtc_ptr_mid   = {IW{1'b0}};
        end

        // Correct the early compare, latest write first
        for (e = 0; e < N; e = e + 1) begin
          sbt_jtc_match[l][e] = sbt_jtc_eq_entry_s2[l][e];
          for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
            if (sbt_jtc_prev_write_q[j] && sbt_jtc_prev_index_q[j*IW+:IW] == e[IW-1:0]) begin
              sbt_jtc_match[l][e] = sbt_jtc_eq_prev_s2[l][j];
            end
          end
          if (l == 1 && sbt_jtc_insert_s2[0] && sbt_jtc_slot_s2[0+:IW] == e[IW-1:0]) begin
            sbt_jtc_match[l][e] = sbt_jtc_eq_pair_s2;
          end
        end
        sbt_jtc_match[l] = sbt_jtc_match[l] & sbt_jtc_valid_mid;

        if (sbt_jtc_lookup_s2[l] && sbt_jtc_enabled) begin
          sbt_jtc_hit_s2[l] = |sbt_jtc_match[l];
          sbt_jtc_index_s2[l*IW+:IW] = encode_hit(sbt_jtc_match[l]);
          if (!sbt_jtc_hit_s2[l]) begin
            sbt_jtc_insert_s2[l] = 1'b1;
            sbt_jtc_slot_s2[l*IW+:IW] = sbt_jtc_ptr_mid;
            sbt_jtc_valid_mid[sbt_jtc_ptr_mid] = 1'b1;
            sbt_jtc_ptr_mid = (sbt_jtc_ptr_mid + 1'b1) & sbt_jtc_size_mask;
          end
        end
      end
    end
    sbt_jtc_valid_next = sbt_jtc_pass_clear_s2 ? {N{1'b0}} : sbt_jtc_valid_mid;
    sbt_jtc_ptr_next   = sbt_jtc_pass_clear_s2 ? {IW{1'b0}} : sbt_jtc_ptr_mid;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_jtc_valid_q <= {N{1'b0}};
      sbt_jtc_ptr_q <= {IW{1'b0}};
      sbt_jtc_prev_write_q <= {SBT_BE_LANES{1'b0}};
      sbt_jtc_prev_index_q <= {SBT_BE_LANES * IW{1'b0}};
      op_hit_s3 <= {SBT_BE_LANES{1'b0}};
      op_index_s3 <= {SBT_BE_LANES * IW{1'b0}};
    end else if (be_clear) begin
      sbt_jtc_valid_q <= {N{1'b0}};
      sbt_jtc_ptr_q <= {IW{1'b0}};
      sbt_jtc_prev_write_q <= {SBT_BE_LANES{1'b0}};
      sbt_jtc_prev_index_q <= {SBT_BE_LANES * IW{1'b0}};
      op_hit_s3 <= {SBT_BE_LANES{1'b0}};
      op_index_s3 <= {SBT_BE_LANES * IW{1'b0}};
    end else if (be_advance) begin
      sbt_jtc_valid_q <= sbt_jtc_valid_next;
      sbt_jtc_ptr_q <= sbt_jtc_ptr_next;
      sbt_jtc_prev_write_q <= sbt_jtc_insert_s2;
      sbt_jtc_prev_index_q <= sbt_jtc_slot_s2;
      op_hit_s3 <= sbt_jtc_hit_s2;
      op_index_s3 <= sbt_jtc_index_s2;
    end
  end

  // Op 1 is written last, so it wins when a clear put both on slot 0.
  always @(posedge clk_core) begin
    if (be_advance && !be_clear) begin
      for (l = 0; l < SBT_BE_LANES; l = l + 1) begin
        if (sbt_jtc_insert_s2[l]) begin
          sbt_jtc_entry_q[sbt_jtc_slot_s2[l*IW+:IW]] <= sbt_jtc_target_s2[l*SBT_ADDR_W+:SBT_ADDR_W];
        end
      end
    end
  end

endmodule
