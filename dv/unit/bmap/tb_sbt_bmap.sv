`timescale 1ns / 1ps

module tb_sbt_bmap;

  /* verilator lint_off UNUSEDPARAM */
  // Shared include, only the lane count and map width are used here.
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Lanes = SBT_LANES;
  localparam int CyclesPerPhase = 3000;

  logic clk_core;
  logic rst_core_n = 1'b0;
  logic fabric_reset = 1'b0;
  logic [5:0] sbt_ing_bmap = 6'd32;
  logic [Lanes-1:0] sbt_syn_bar_s4 = '0;
  logic [Lanes-1:0] sbt_syn_bit_s4 = '0;
  logic [Lanes-1:0] sbt_syn_value_s5 = '0;
  logic [Lanes-1:0] sbt_bmp_pmap_valid_s5;
  logic [Lanes*5-1:0] sbt_bmp_pmap_count_s5;
  logic [Lanes*SBT_MAP_W-1:0] sbt_bmp_pmap_bits_s5;
  logic [Lanes-1:0] sbt_bmp_map_valid_s5;
  logic [Lanes*SBT_MAP_W-1:0] sbt_bmp_map_bits_s5;
  logic sbt_bmp_empty;

  initial clk_core = 1'b0;
  always #1 clk_core = ~clk_core;

  sbt_bmap u_dut (
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .fabric_reset         (fabric_reset),
      .sbt_ing_bmap         (sbt_ing_bmap),
      .sbt_syn_bar_s4       (sbt_syn_bar_s4),
      .sbt_syn_bit_s4       (sbt_syn_bit_s4),
      .sbt_syn_value_s5     (sbt_syn_value_s5),
      .sbt_bmp_pmap_valid_s5(sbt_bmp_pmap_valid_s5),
      .sbt_bmp_pmap_count_s5(sbt_bmp_pmap_count_s5),
      .sbt_bmp_pmap_bits_s5 (sbt_bmp_pmap_bits_s5),
      .sbt_bmp_map_valid_s5 (sbt_bmp_map_valid_s5),
      .sbt_bmp_map_bits_s5  (sbt_bmp_map_bits_s5),
      .sbt_bmp_empty        (sbt_bmp_empty)
  );

  // REFERENCE MAP
  // Outcomes are kept as a list in arrival order and packed only when a
  // packet is due, which is a different construction from the design.
  typedef struct {
    bit [Lanes-1:0] pmap_valid;
    int pmap_count[Lanes];
    bit [SBT_MAP_W-1:0] pmap_bits[Lanes];
    bit [Lanes-1:0] map_valid;
    bit [SBT_MAP_W-1:0] map_bits[Lanes];
    bit [Lanes-1:0] values;
    bit empty;
  } expect_t;

  bit ref_bits[$];
  int bmap_length;
  expect_t pending;
  bit pending_valid;
  int checks;
  int errors;
  int phase_errors;
  int passed;
  int failed;

  function automatic bit [SBT_MAP_W-1:0] pack_bits();
    bit [SBT_MAP_W-1:0] word = '0;
    foreach (ref_bits[index]) word[index] = ref_bits[index];
    return word;
  endfunction

  function automatic expect_t ref_group(bit [Lanes-1:0] bar, bit [Lanes-1:0] outcome,
                                        bit [Lanes-1:0] values);
    expect_t result;
    result.pmap_valid = '0;
    result.map_valid = '0;
    result.values = values;
    for (int lane = 0; lane < Lanes; lane++) begin
      result.pmap_count[lane] = 0;
      result.pmap_bits[lane]  = '0;
      result.map_bits[lane]   = '0;
      if (bar[lane] && ref_bits.size() != 0) begin
        result.pmap_valid[lane] = 1'b1;
        result.pmap_count[lane] = ref_bits.size();
        result.pmap_bits[lane]  = pack_bits();
        ref_bits.delete();
      end
      if (outcome[lane]) begin
        ref_bits.push_back(values[lane]);
        if (ref_bits.size() == bmap_length) begin
          result.map_valid[lane] = 1'b1;
          result.map_bits[lane]  = pack_bits();
          ref_bits.delete();
        end
      end
    end
    result.empty = ref_bits.size() == 0;
    return result;
  endfunction

  task automatic check_field(string what, int lane, logic [SBT_MAP_W-1:0] expected,
                             logic [SBT_MAP_W-1:0] observed);
    checks++;
    if (observed !== expected) begin
      errors++;
      phase_errors++;
      if (errors <= 20) begin
        $display("MISMATCH t=%0t bmap=%0d lane=%0d %s expected=%h observed=%h", $time, bmap_length,
                 lane, what, expected, observed);
      end
    end
  endtask

  task automatic check_outputs();
    if (!pending_valid) begin
      return;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      check_field("pmap_valid", lane, SBT_MAP_W'(pending.pmap_valid[lane]),
                  SBT_MAP_W'(sbt_bmp_pmap_valid_s5[lane]));
      if (pending.pmap_valid[lane]) begin
        check_field("pmap_count", lane, SBT_MAP_W'(pending.pmap_count[lane]),
                    SBT_MAP_W'(sbt_bmp_pmap_count_s5[lane*5+:5]));
        check_field("pmap_bits", lane, pending.pmap_bits[lane],
                    sbt_bmp_pmap_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W]);
      end
      check_field("map_valid", lane, SBT_MAP_W'(pending.map_valid[lane]),
                  SBT_MAP_W'(sbt_bmp_map_valid_s5[lane]));
      if (pending.map_valid[lane]) begin
        check_field("map_bits", lane, pending.map_bits[lane],
                    sbt_bmp_map_bits_s5[lane*SBT_MAP_W+:SBT_MAP_W]);
      end
    end
    check_field("empty", 0, SBT_MAP_W'(pending.empty), SBT_MAP_W'(sbt_bmp_empty));
  endtask

  // One cycle: check the group now in stage 5, then drive the next group.
  task automatic step(bit [Lanes-1:0] bar, bit [Lanes-1:0] outcome, bit [Lanes-1:0] values);
    @(negedge clk_core);
    sbt_syn_value_s5 = pending_valid ? pending.values : '0;
    #0.1;
    check_outputs();
    sbt_syn_bar_s4 = bar;
    sbt_syn_bit_s4 = outcome;
    pending = ref_group(bar, outcome, values);
    pending_valid = 1'b1;
  endtask

  task automatic clear_map(int length);
    @(negedge clk_core);
    fabric_reset   = 1'b1;
    sbt_syn_bar_s4 = '0;
    sbt_syn_bit_s4 = '0;
    @(negedge clk_core);
    sbt_ing_bmap = length[5:0];
    bmap_length  = length;
    ref_bits.delete();
    pending_valid = 1'b0;
    @(negedge clk_core);
    fabric_reset = 1'b0;
  endtask

  task automatic random_phase(int length, int bar_pct, int bit_pct);
    clear_map(length);
    phase_errors = 0;
    for (int cycle = 0; cycle < CyclesPerPhase; cycle++) begin
      bit [Lanes-1:0] bar = '0;
      bit [Lanes-1:0] outcome = '0;
      bit [Lanes-1:0] values = Lanes'($urandom);
      int width = $urandom_range(0, Lanes);
      for (int lane = 0; lane < width; lane++) begin
        bar[lane] = $urandom_range(99) < bar_pct;
        outcome[lane] = $urandom_range(99) < bit_pct;
      end
      step(bar, outcome, values);
    end
    step('0, '0, '0);
    step('0, '0, '0);
    if (phase_errors == 0) passed++;
    else failed++;
  endtask

  // The 32nd outcome lands in lane 1, then lane 3 carries a barrier.
  task automatic straddle_phase();
    clear_map(32);
    phase_errors = 0;
    for (int group = 0; group < 10; group++) begin
      step('0, 4'b0111, Lanes'($urandom));
    end
    step(4'b1000, 4'b0011, 4'b0010);
    step(4'b0001, 4'b0001, 4'b0001);
    step(4'b1000, 4'b0111, 4'b0101);
    step('0, '0, '0);
    step('0, '0, '0);
    if (phase_errors == 0) passed++;
    else failed++;
  endtask

  // Core reset in mid-traffic: every valid output must drop at once and stay
  // low while the reset is held, and the map must restart empty.
  task automatic reset_phase(int length);
    random_phase(length, 60, 90);
    for (int cycle = 0; cycle < 40; cycle++) begin
      step(4'b1111, 4'b1111, Lanes'($urandom));
    end
    #0.3;
    rst_core_n   = 1'b0;
    phase_errors = 0;
    repeat (3) begin
      @(negedge clk_core);
      checks++;
      if (sbt_bmp_pmap_valid_s5 != '0 || sbt_bmp_map_valid_s5 != '0) begin
        $display("MISMATCH reset: pmap_valid %b map_valid %b while in reset",
                 sbt_bmp_pmap_valid_s5, sbt_bmp_map_valid_s5);
        errors++;
        phase_errors++;
      end
    end
    sbt_syn_bar_s4 = '0;
    sbt_syn_bit_s4 = '0;
    pending_valid  = 1'b0;
    @(negedge clk_core);
    rst_core_n = 1'b1;
    if (phase_errors == 0) passed++;
    else failed++;
    random_phase(length, 15, 60);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;

    straddle_phase();
    reset_phase(7);
    for (int length = 1; length <= SBT_MAP_W; length++) begin
      random_phase(length, 15, 60);
    end
    random_phase(1, 40, 90);
    random_phase(2, 5, 95);
    random_phase(3, 30, 50);
    random_phase(32, 2, 90);

    $display("bmap unit: seed %0d, %0d checks, %0d mismatches", seed, checks, errors);
    $display("bmap: %0d passed, %0d failed", passed, failed);
    if (errors != 0 || passed == 0) begin
      $fatal(1, "bmap unit test failed");
    end
    $finish;
  end

endmodule
