// Two caches whose lookups differ only in ops that are not valid, from reset.

module sbt_jtc_lookup_miter (
    clk_core,
    rst_core_n,
    be_clear,
    be_advance,
    cfg_jtc_code,
    op_valid_s1,
    op_clear_s1,
    pass_clear_s1,
    gold_lookup_s1,
    gold_target_s1,
    gate_lookup_s1,
    gate_target_s1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OPS = SBT_BE_LANES;
  localparam IW = SBT_BE_JTC_IDX_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire be_clear;
  input wire be_advance;
  input wire [1:0] cfg_jtc_code;
  input wire [OPS-1:0] op_valid_s1;
  input wire [OPS-1:0] op_clear_s1;
  input wire pass_clear_s1;
  input wire [OPS-1:0] gold_lookup_s1;
  input wire [OPS*SBT_ADDR_W-1:0] gold_target_s1;
  input wire [OPS-1:0] gate_lookup_s1;
  input wire [OPS*SBT_ADDR_W-1:0] gate_target_s1;

  wire [OPS-1:0] gold_hit_s3;
  wire [OPS*IW-1:0] gold_index_s3;
  wire [OPS-1:0] gate_hit_s3;
  wire [OPS*IW-1:0] gate_index_s3;

  sbt_jtc u_gold (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .be_clear     (be_clear),
      .be_advance   (be_advance),
      .cfg_jtc_code (cfg_jtc_code),
      .op_valid_s1  (op_valid_s1),
      .op_lookup_s1 (gold_lookup_s1),
      .op_clear_s1  (op_clear_s1),
      .op_target_s1 (gold_target_s1),
      .pass_clear_s1(pass_clear_s1),
      .op_hit_s3    (gold_hit_s3),
      .op_index_s3  (gold_index_s3)
  );

  sbt_jtc u_gate (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .be_clear     (be_clear),
      .be_advance   (be_advance),
      .cfg_jtc_code (cfg_jtc_code),
      .op_valid_s1  (op_valid_s1),
      .op_lookup_s1 (gate_lookup_s1),
      .op_clear_s1  (op_clear_s1),
      .op_target_s1 (gate_target_s1),
      .pass_clear_s1(pass_clear_s1),
      .op_hit_s3    (gate_hit_s3),
      .op_index_s3  (gate_index_s3)
  );

`define CACHE(name) (u_gold.name == u_gate.name)

  // CACHE STATE
  // The entries, pointer and valid bits change only on a valid lookup, so
  // they stay equal. A compare against an entry written by the previous
  // pass is read only when that pass's op inserted.
  wire same_state = `CACHE(sbt_jtc_valid_s2) && `CACHE(sbt_jtc_pass_clear_s2) &&
      `CACHE(sbt_jtc_clear_s2) && `CACHE(sbt_jtc_valid_q) && `CACHE(sbt_jtc_ptr_q) &&
      `CACHE(sbt_jtc_prev_write_q) && `CACHE(sbt_jtc_prev_index_q) && `CACHE(op_hit_s3) &&
      `CACHE(op_index_s3);
  wire same_pair = !(u_gold.sbt_jtc_valid_s2[0] && u_gold.sbt_jtc_valid_s2[1]) ||
      `CACHE(sbt_jtc_eq_pair_s2);

  reg same_entries;
  reg same_lookup;
  reg same_prev;
  reg same_start;
  integer entry;
  integer lookup;
  integer writer;

  always @(*) begin
    same_entries = 1'b1;
    for (entry = 0; entry < SBT_BE_JTC_ENTRIES; entry = entry + 1) begin
      same_entries = same_entries && `CACHE(sbt_jtc_entry_q[entry]);
    end

    same_lookup = 1'b1;
    same_prev = 1'b1;
    same_start = `CACHE(sbt_jtc_lookup_s2) && `CACHE(sbt_jtc_clear_s2) && `CACHE(sbt_jtc_target_s2) &&
        `CACHE(sbt_jtc_eq_pair_s2);
    for (lookup = 0; lookup < OPS; lookup = lookup + 1) begin
      if (u_gold.sbt_jtc_valid_s2[lookup]) begin
        same_lookup = same_lookup && `CACHE(sbt_jtc_lookup_s2[lookup]) &&
            `CACHE(sbt_jtc_target_s2[lookup*SBT_ADDR_W+:SBT_ADDR_W]) &&
            `CACHE(sbt_jtc_eq_entry_s2[lookup]);
      end
      for (writer = 0; writer < OPS; writer = writer + 1) begin
        if (u_gold.sbt_jtc_valid_s2[lookup] && u_gold.sbt_jtc_prev_write_q[writer]) begin
          same_prev = same_prev &&
              (u_gold.sbt_jtc_eq_prev_s2[lookup][writer] == u_gate.sbt_jtc_eq_prev_s2[lookup][writer]);
        end
      end
      same_start = same_start && `CACHE(sbt_jtc_eq_entry_s2[lookup]) && `CACHE(sbt_jtc_eq_prev_s2[lookup]);
    end
  end

`undef CACHE

  // RESET, START STATE AND INPUTS
  // Both copies leave one core reset together, and flops without a reset
  // power up alike in both. The lookup and target of a valid op are the same
  // in both, as the back end drives them.
  reg step_zero = 1'b1;

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  integer op;

  always @(*) begin
    if (step_zero) begin
      assume (!rst_core_n);
      assume (same_start && same_entries);
    end
    for (op = 0; op < OPS; op = op + 1) begin
      if (op_valid_s1[op]) begin
        assume (gold_lookup_s1[op] == gate_lookup_s1[op]);
        assume (gold_target_s1[op*SBT_ADDR_W+:SBT_ADDR_W] == gate_target_s1[op*SBT_ADDR_W+:SBT_ADDR_W]);
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    assert (gold_hit_s3 == gate_hit_s3 && gold_index_s3 == gate_index_s3);
    assert (same_state && same_entries && same_pair);
    assert (same_lookup && same_prev);
  end

endmodule
