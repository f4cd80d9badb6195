`timescale 1ns / 1ps

module tb_sbt_addr;

  localparam SLOTS = 4;
  localparam LANES = 2;
  localparam logic [2:0] BAR_NONE = 3'd0;
  localparam logic [2:0] BAR_SYNC = 3'd1;
  localparam logic [2:0] BAR_TRAP = 3'd2;
  localparam logic [2:0] BAR_STOP = 3'd3;
  localparam logic [2:0] BAR_OVF = 3'd4;
  localparam logic [1:0] TGT_NONE = 2'd0;
  localparam logic [1:0] TGT_ADDR = 2'd1;
  localparam logic [1:0] TGT_INDIRECT = 2'd2;
  localparam logic [1:0] TGT_REF = 2'd3;

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic be_clear = 1'b0;
  logic be_advance = 1'b0;
  logic [1:0] cfg_va_code = 2'd3;
  logic pass_valid_s1 = 1'b0;
  logic [SLOTS-1:0] pass_lanes_s1 = '0;
  logic [SLOTS*3-1:0] lane_barrier_s1 = '0;
  logic [SLOTS*2-1:0] lane_tgt_s1 = '0;
  logic [SLOTS-1:0] lane_tsel_s1 = '0;
  logic [2*64-1:0] slot_target_s1 = '0;
  logic [63:0] barrier_addr_s1 = '0;
  logic [LANES-1:0] op_valid_s1 = '0;
  logic [LANES*2-1:0] op_lane_s1 = '0;
  wire [LANES-1:0] op_valid_s4;
  wire [LANES*64-1:0] op_value_s4;
  wire [LANES*4-1:0] op_length_s4;
  wire [LANES-1:0] op_form_s4;

  always #1 clk_core = ~clk_core;

  sbt_addr dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(be_clear),
      .be_advance(be_advance),
      .cfg_va_code(cfg_va_code),
      .pass_valid_s1(pass_valid_s1),
      .pass_lanes_s1(pass_lanes_s1),
      .lane_barrier_s1(lane_barrier_s1),
      .lane_tgt_s1(lane_tgt_s1),
      .lane_tsel_s1(lane_tsel_s1),
      .slot_target_s1(slot_target_s1),
      .barrier_addr_s1(barrier_addr_s1),
      .op_valid_s1(op_valid_s1),
      .op_lane_s1(op_lane_s1),
      .op_valid_s4(op_valid_s4),
      .op_value_s4(op_value_s4),
      .op_length_s4(op_length_s4),
      .op_form_s4(op_form_s4)
  );

  // REFERENCE
  typedef struct {
    logic [63:0] value;
    int length;
    bit form;
  } result_t;

  result_t expect_q[$];
  logic [63:0] ref_reference;
  int unsigned errors;
  int unsigned checked;
  int unsigned xor_count;
  int length_seen[9];

  function automatic int va_bits(input logic [1:0] code);
    case (code)
      2'd0: return 39;
      2'd1: return 48;
      2'd2: return 57;
      default: return 64;
    endcase
  endfunction

  function automatic logic [63:0] canonical(input logic [63:0] value, input int bits);
    logic [63:0] result = value;
    for (int i = bits; i < 64; i++) result[i] = value[bits-1];
    return result;
  endfunction

  // Fewest bytes whose sign extension gives the value back
  function automatic int fewest_bytes(input logic [63:0] value);
    for (int bytes = 1; bytes < 8; bytes++) begin
      if (canonical(value, bytes * 8) == value) return bytes;
    end
    return 8;
  endfunction

  function automatic result_t compress(input logic [63:0] target, input logic [63:0] reference,
                                       input int bits);
    result_t result;
    logic [63:0] delta = canonical(target - reference, bits);
    logic [63:0] flip = canonical(target ^ reference, bits);
    int delta_len = fewest_bytes(delta);
    int flip_len = fewest_bytes(flip);
    if (flip_len < delta_len) begin
      result.value  = flip;
      result.length = flip_len;
      result.form   = 1'b1;
    end else begin
      result.value  = delta;
      result.length = delta_len;
      result.form   = 1'b0;
    end
    return result;
  endfunction

  // One entry in program order, results queued in op order. A lane with
  // a TRAP, STOP or OVF has no target, and a TRAP's handler sits in the
  // target slot TSEL.
  typedef struct {
    logic [2:0] barrier[SLOTS];
    logic [1:0] tgt[SLOTS];
    bit tsel[SLOTS];
    logic [63:0] point[SLOTS];  // barrier address of the lane
    logic [63:0] target[2];
  } entry_t;

  function automatic bit is_point(input logic [2:0] barrier);
    return barrier == BAR_TRAP || barrier == BAR_STOP || barrier == BAR_OVF;
  endfunction

  function automatic bit compresses(input entry_t entry, input int s);
    return is_point(entry.barrier[s]) || entry.tgt[s] == TGT_ADDR || entry.tgt[s] == TGT_INDIRECT;
  endfunction

  function automatic void reference_entry(input entry_t entry, input int bits);
    for (int s = 0; s < SLOTS; s++) begin
      logic [63:0] target = entry.target[entry.tsel[s]];
      if (entry.barrier[s] == BAR_SYNC) ref_reference = entry.point[s];
      if (is_point(entry.barrier[s]))
        expect_q.push_back(compress(entry.point[s], ref_reference, bits));
      if (entry.barrier[s] == BAR_TRAP) ref_reference = target;
      if (!is_point(entry.barrier[s]) && entry.tgt[s] != TGT_NONE) begin
        if (entry.tgt[s] != TGT_REF) expect_q.push_back(compress(target, ref_reference, bits));
        ref_reference = target;
      end
    end
  endfunction

  // OUTPUT CHECK
  always @(posedge clk_core) begin
    if (rst_core_n && be_advance && !be_clear) begin
      for (int l = 0; l < LANES; l++) begin
        if (op_valid_s4[l]) begin
          result_t want;
          if (expect_q.size() == 0) begin
            $error("lane %0d result with nothing expected", l);
            errors++;
          end else begin
            want = expect_q.pop_front();
            if (op_value_s4[l*64+:64] !== want.value || op_length_s4[l*4+:4] !== 4'(want.length) ||
                op_form_s4[l] !== want.form) begin
              $error("lane %0d: got %h len %0d form %0b, expected %h len %0d form %0b", l,
                     op_value_s4[l*64+:64], op_length_s4[l*4+:4], op_form_s4[l], want.value,
                     want.length, want.form);
              errors++;
            end
            checked++;
            length_seen[want.length]++;
            if (want.form) xor_count++;
          end
        end
      end
    end
  end

  // STIMULUS
  logic [63:0] walk;  // recent address the generator steers around
  int stall_percent;

  function automatic logic [63:0] near_address(input int bits);
    logic [63:0] value;
    int span = $urandom_range(bits);
    case ($urandom_range(
        5
    ))
      0: value = {$urandom, $urandom};
      1: value = walk + (64'({$urandom, $urandom}) >> (64 - span));
      2: value = walk - (64'({$urandom, $urandom}) >> (64 - span));
      3: value = walk ^ (64'({$urandom, $urandom}) >> (64 - span));
      4: value = walk;
      default: value = walk ^ (64'd1 << (bits - 1));  // other canonical half
    endcase
    value = canonical(value, bits);
    walk  = value;
    return value;
  endfunction

  function automatic entry_t random_entry(input int bits);
    entry_t entry;
    entry.target[0] = near_address(bits);
    entry.target[1] = near_address(bits);
    for (int s = 0; s < SLOTS; s++) begin
      case ($urandom_range(
          9
      ))
        0: entry.barrier[s] = BAR_SYNC;
        1: entry.barrier[s] = BAR_TRAP;
        2: entry.barrier[s] = BAR_STOP;
        3: entry.barrier[s] = BAR_OVF;
        default: entry.barrier[s] = BAR_NONE;
      endcase
      entry.tgt[s]   = is_point(entry.barrier[s]) ? TGT_NONE : 2'($urandom_range(3));
      entry.tsel[s]  = 1'($urandom);
      entry.point[s] = near_address(bits);
    end
    return entry;
  endfunction

  task automatic step();
    be_advance = $urandom_range(99) >= stall_percent;
    @(posedge clk_core);
    while (!be_advance) begin
      @(negedge clk_core);
      be_advance = $urandom_range(99) >= stall_percent;
      @(posedge clk_core);
    end
    @(negedge clk_core);
  endtask

  // Passes take lanes in order, up to two compressions and one barrier,
  // and sometimes stop short, as the back end may split them
  task automatic send_entry(input entry_t entry, input int bits);
    int start = 0;
    for (int s = 0; s < SLOTS; s++) begin
      lane_barrier_s1[s*3+:3] = entry.barrier[s];
      lane_tgt_s1[s*2+:2] = entry.tgt[s];
      lane_tsel_s1[s] = entry.tsel[s];
    end
    slot_target_s1 = {entry.target[1], entry.target[0]};
    reference_entry(entry, bits);
    while (start < SLOTS) begin
      int ops = 0;
      bit barrier = 1'b0;
      pass_lanes_s1 = '0;
      op_valid_s1 = '0;
      op_lane_s1 = 4'($urandom);
      barrier_addr_s1 = {$urandom, $urandom};
      for (int s = start; s < SLOTS; s++) begin
        if ((compresses(entry, s) && ops == 2) || (entry.barrier[s] != BAR_NONE && barrier)) break;
        if (s > start && $urandom_range(4) == 0) break;
        pass_lanes_s1[s] = 1'b1;
        if (compresses(entry, s)) begin
          op_valid_s1[ops] = 1'b1;
          op_lane_s1[ops*2+:2] = 2'(s);
          ops++;
        end
        if (entry.barrier[s] != BAR_NONE) begin
          barrier = 1'b1;
          barrier_addr_s1 = entry.point[s];
        end
        start = s + 1;
      end
      pass_valid_s1 = 1'b1;
      step();
    end
    pass_valid_s1 = 1'b0;
    pass_lanes_s1 = '0;
    op_valid_s1   = '0;
  endtask

  task automatic flush_pipe();
    pass_valid_s1 = 1'b0;
    op_valid_s1   = '0;
    repeat (4) step();
    if (expect_q.size() != 0) begin
      $error("%0d results never came out", expect_q.size());
      errors++;
      expect_q.delete();
    end
  endtask

  task automatic directed(input logic [1:0] code, input logic [63:0] from, input logic [63:0] to);
    entry_t entry;
    int bits = va_bits(code);
    cfg_va_code = code;
    for (int s = 0; s < SLOTS; s++) begin
      entry.barrier[s] = BAR_NONE;
      entry.tgt[s] = TGT_NONE;
      entry.tsel[s] = 1'b0;
      entry.point[s] = '0;
    end
    entry.target[0] = '0;
    entry.target[1] = canonical(to, bits);
    entry.barrier[0] = BAR_SYNC;
    entry.point[0] = canonical(from, bits);
    entry.tgt[1] = TGT_ADDR;
    entry.tsel[1] = 1'b1;
    entry.barrier[2] = BAR_STOP;
    entry.point[2] = canonical(from, bits);
    send_entry(entry, bits);
    flush_pipe();
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stall_percent = 0;
    walk = 64'h0000_0000_8000_1000;
    ref_reference = '0;
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;
    @(negedge clk_core);

    // Directed: equal targets, ties, XOR wins, half changes and wrap
    directed(2'd3, 64'h0000_0000_8000_1000, 64'h0000_0000_8000_1000);
    directed(2'd3, 64'h0000_0000_8000_1000, 64'h0000_0000_8000_107f);
    directed(2'd3, 64'h0000_0000_8000_1000, 64'h0000_0000_8000_1080);
    directed(2'd3, 64'h0000_0000_8000_10ff, 64'h0000_0000_8000_1100);
    directed(2'd3, 64'h0000_0000_ffff_ffff, 64'h0000_0001_0000_0000);
    directed(2'd3, 64'h7fff_ffff_ffff_fff0, 64'h8000_0000_0000_0010);
    directed(2'd3, 64'h0000_0000_0000_0000, 64'hffff_ffff_ffff_ffff);
    directed(2'd0, 64'h0000_0000_0001_0000, 64'hffff_ffc0_0000_1000);
    directed(2'd0, 64'h0000_003f_ffff_fff8, 64'hffff_ffc0_0000_0008);
    directed(2'd1, 64'h0000_7fff_ffff_fff0, 64'hffff_8000_0000_0000);
    directed(2'd2, 64'h00ff_ffff_ffff_0000, 64'hff00_0000_0000_0000);

    // Random, every VA width, with and without stalls
    for (int phase = 0; phase < 8; phase++) begin
      int bits;
      cfg_va_code = 2'(phase);
      bits = va_bits(cfg_va_code);
      stall_percent = phase >= 4 ? 30 : 0;
      walk = canonical({$urandom, $urandom}, bits);
      for (int n = 0; n < 1500; n++) send_entry(random_entry(bits), bits);
      flush_pipe();
    end

    // Clear in mid-traffic resets the reference
    stall_percent = 10;
    for (int n = 0; n < 50; n++) send_entry(random_entry(64), 64);
    be_clear = 1'b1;
    @(negedge clk_core);
    be_clear = 1'b0;
    expect_q.delete();
    ref_reference = '0;
    for (int n = 0; n < 200; n++) send_entry(random_entry(64), 64);
    flush_pipe();

    for (int n = 1; n <= 8; n++) begin
      if (length_seen[n] == 0) begin
        $error("no result of %0d bytes", n);
        errors++;
      end
    end
    if (xor_count == 0) begin
      $error("XOR form never chosen");
      errors++;
    end
    if (errors == 0 && checked > 0)
      $display("PASS sbt_addr seed %0d: %0d results, %0d XOR", seed, checked, xor_count);
    else $fatal(1, "FAIL sbt_addr seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #5000000;
    $fatal(1, "FAIL sbt_addr: time-out");
  end

endmodule
