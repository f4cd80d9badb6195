`timescale 1ns / 1ps

module tb_sbt_ras;

  localparam int Lanes = 4;
  localparam int MaxDepth = 32;
  localparam int MaxPops = 2;  // uninferable records a group

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic fabric_reset = 1'b0;
  logic [5:0] depth = '0;
  logic [Lanes-1:0] clear_s3 = '0;
  logic [Lanes-1:0] push_s3 = '0;
  logic [Lanes-1:0] pop_s3 = '0;
  logic [Lanes*64-1:0] fall_s3 = '0;
  logic [Lanes*64-1:0] target_s4 = '0;
  wire [Lanes-1:0] full_s4;
  wire [Lanes-1:0] full_s5;
  wire [Lanes-1:0] hit_s5;

  always #1 clk_core = ~clk_core;

  sbt_ras dut (
      .clk_core         (clk_core),
      .rst_core_n       (rst_core_n),
      .fabric_reset     (fabric_reset),
      .sbt_ing_ras      (depth),
      .sbt_syn_clear_s3 (clear_s3),
      .sbt_syn_push_s3  (push_s3),
      .sbt_syn_pop_s3   (pop_s3),
      .sbt_syn_fall_s3  (fall_s3),
      .sbt_syn_target_s4(target_s4),
      .sbt_ras_full_s4  (full_s4),
      .sbt_ras_full_s5  (full_s5),
      .sbt_ras_hit_s5   (hit_s5)
  );

  // REFERENCE STACK
  // The newest entry is at the back. A push on a full stack drops the
  // oldest, a sync empties it, and every lane sees the lanes before it.
  logic [63:0] stack[$];
  logic [Lanes-1:0] ref_full_s4;
  logic [Lanes*64-1:0] ref_popped_s4;
  logic [Lanes-1:0] ref_full_s5;
  logic [Lanes-1:0] ref_hit_s5;
  logic [Lanes-1:0] next_full;
  logic [Lanes*64-1:0] next_popped;

  int unsigned errors;
  int unsigned cycles_checked;
  int unsigned seen_hits;
  int unsigned seen_misses;
  int unsigned seen_empty_pops;
  int unsigned seen_overwrites;
  int unsigned seen_forwards;
  int unsigned seen_two_pops;
  int unsigned seen_swaps;
  int unsigned seen_group_clears;
  int unsigned seen_reset_pops[2];  // empty pops before any push, after a fabric or core reset
  int unsigned seen_clear_pops;  // empty pops after a sync emptied the stack in the same group
  int fresh_reset;  // reset whose empty stack no push or clear has touched yet, or -1
  int unsigned seen_deep_pops[MaxDepth+1];  // pops that emptied a full stack, by depth

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endfunction

  task automatic walk_group();
    int pops = 0;
    int written = 0;  // pushes earlier in this group
    bit emptied = 1'b0;  // a sync in this group emptied a filled stack
    next_full   = '0;
    next_popped = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (clear_s3[lane]) begin
        if (lane != 0 && stack.size() != 0) seen_group_clears++;
        if (stack.size() != 0) emptied = 1'b1;
        stack.delete();
        fresh_reset = -1;
      end
      if (pop_s3[lane]) pops++;
      if (pop_s3[lane] && depth != 0 && fresh_reset >= 0) seen_reset_pops[fresh_reset]++;
      if (pop_s3[lane] && depth != 0) begin
        if (stack.size() != 0) begin
          if (stack.size() == int'(depth) && depth > 1) seen_deep_pops[depth]++;
          next_full[lane] = 1'b1;
          next_popped[lane*64+:64] = stack.pop_back();
          if (written != 0) seen_forwards++;
        end else begin
          seen_empty_pops++;
          if (emptied) seen_clear_pops++;
        end
      end
      if (push_s3[lane] && depth != 0) begin
        if (pop_s3[lane]) seen_swaps++;
        stack.push_back(fall_s3[lane*64+:64]);
        written++;
        fresh_reset = -1;
        if (stack.size() > int'(depth)) begin
          void'(stack.pop_front());
          seen_overwrites++;
        end
      end
    end
    if (pops == MaxPops) seen_two_pops++;
  endtask

  // CHECK AND ADVANCE
  // Outputs are compared before the edge, then the reference steps with the
  // group at stage 3 and the targets at stage 4.
  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      stack.delete();
      fresh_reset = 1;
      ref_full_s4 <= '0;
      ref_full_s5 <= '0;
      ref_hit_s5  <= '0;
    end else begin
      cycles_checked++;
      if (full_s4 !== ref_full_s4) fail($sformatf("full_s4 %b, expected %b", full_s4, ref_full_s4));
      if (full_s5 !== ref_full_s5) fail($sformatf("full_s5 %b, expected %b", full_s5, ref_full_s5));
      if (hit_s5 !== ref_hit_s5) fail($sformatf("hit_s5 %b, expected %b", hit_s5, ref_hit_s5));
      for (int lane = 0; lane < Lanes; lane++) begin
        if (ref_full_s4[lane]) begin
          if (ref_popped_s4[lane*64+:64] == target_s4[lane*64+:64]) seen_hits++;
          else seen_misses++;
        end
      end
      if (fabric_reset) begin
        stack.delete();
        fresh_reset = 0;
        ref_full_s4 <= '0;
        ref_full_s5 <= '0;
        ref_hit_s5  <= '0;
      end else begin
        walk_group();
        for (int lane = 0; lane < Lanes; lane++) begin
          ref_hit_s5[lane] <= ref_full_s4[lane] &&
              ref_popped_s4[lane*64+:64] == target_s4[lane*64+:64];
        end
        ref_full_s5   <= ref_full_s4;
        ref_full_s4   <= next_full;
        ref_popped_s4 <= next_popped;
      end
    end
  end

  // STIMULUS
  int push_percent;
  int pop_percent;
  int swap_percent;
  int clear_per_mille;
  int hit_percent;
  longint stamp;

  // Fall-through addresses are mostly unique, with a few shared values so
  // that a wrong entry can also hit by chance.
  function automatic logic [63:0] next_address();
    stamp++;
    if ($urandom_range(7) == 0) return 64'h0000_0040_0000_1000 + 64'($urandom_range(3) * 4);
    return {32'($urandom), 32'(stamp)};
  endfunction

  // Targets at stage 4 follow the pops of the group now in stage 4.
  task automatic drive_targets();
    for (int lane = 0; lane < Lanes; lane++) begin
      if (ref_full_s4[lane] && $urandom_range(99) < hit_percent)
        target_s4[lane*64+:64] = ref_popped_s4[lane*64+:64];
      else if ($urandom_range(1) == 0) target_s4[lane*64+:64] = next_address();
      else target_s4[lane*64+:64] = 64'h0000_0040_0000_1000 + 64'($urandom_range(3) * 4);
    end
  endtask

  task automatic drive_group();
    int pops = 0;
    clear_s3 = '0;
    push_s3  = '0;
    pop_s3   = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      int roll = $urandom_range(99);
      if ($urandom_range(999) < clear_per_mille) clear_s3[lane] = 1'b1;
      if (roll < swap_percent && pops < MaxPops) begin
        push_s3[lane] = 1'b1;
        pop_s3[lane]  = 1'b1;
        pops++;
      end else if (roll < swap_percent + pop_percent && pops < MaxPops) begin
        pop_s3[lane] = 1'b1;
        pops++;
      end else if (roll < swap_percent + pop_percent + push_percent) begin
        push_s3[lane] = 1'b1;
      end
      fall_s3[lane*64+:64] = next_address();
    end
  endtask

  task automatic step();
    @(negedge clk_core);
    fabric_reset = 1'b0;
    drive_targets();
    drive_group();
  endtask

  // A session starts with a sync on lane 0, which is also where a new
  // depth takes effect.
  task automatic session(input int new_depth, input int groups);
    step();
    depth = 6'(new_depth);
    clear_s3[0] = 1'b1;
    for (int group = 0; group < groups; group++) begin
      if (group % 64 == 0) begin
        push_percent = $urandom_range(10, 90);
        pop_percent = $urandom_range(0, 60);
        swap_percent = $urandom_range(3) == 0 ? $urandom_range(20) : 0;
        clear_per_mille = $urandom_range(3) == 0 ? $urandom_range(30) : 0;
        hit_percent = $urandom_range(50, 95);
      end
      step();
    end
  endtask

  // Groups of pops with no push and no sync, so the stack must stay empty
  task automatic pop_only(input int groups);
    repeat (groups) begin
      step();
      clear_s3 = '0;
      push_s3  = '0;
      pop_s3   = 4'b1010;
    end
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stamp = 0;
    fresh_reset = -1;
    push_percent = 0;
    pop_percent = 0;
    swap_percent = 0;
    clear_per_mille = 0;
    hit_percent = 80;
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;

    // Fill past full at every depth, then pop back through the oldest
    for (int d = 0; d <= MaxDepth; d++) begin
      step();
      depth = 6'(d);
      clear_s3[0] = 1'b1;
      repeat (d / 2 + 12) begin
        step();
        push_s3 = '1;
        pop_s3  = '0;
      end
      repeat (d / 2 + 12) begin
        step();
        push_s3 = '0;
        pop_s3  = 4'b0101;
      end
    end

    // Random sessions at every depth
    for (int round = 0; round < 3; round++) begin
      for (int d = 0; d <= MaxDepth; d++) session(d, 1500);
    end

    // A sync in lane 1 ahead of a pop in lane 2, with the stack filled
    session(32, 100);
    repeat (8) begin
      step();
      clear_s3 = '0;
      push_s3  = '1;
      pop_s3   = '0;
    end
    step();
    clear_s3 = 4'b0010;
    push_s3  = '0;
    pop_s3   = 4'b0101;
    pop_only(2);

    // Fabric reset and core reset in mid-traffic. The first groups after
    // each reset pop without a sync, so they see the count the reset left.
    session(32, 300);
    @(negedge clk_core);
    fabric_reset = 1'b1;
    drive_group();
    pop_only(3);
    session(32, 300);
    @(negedge clk_core);
    rst_core_n = 1'b0;
    clear_s3   = '0;
    push_s3    = '0;
    pop_s3     = '0;
    @(negedge clk_core);
    rst_core_n = 1'b1;
    pop_only(3);
    session(16, 300);
    repeat (4) step();
    finish();
  end

  task automatic finish();
    if (seen_hits == 0 || seen_misses == 0) fail("hits or misses never seen");
    if (seen_empty_pops == 0) fail("no pop of an empty stack");
    if (seen_overwrites == 0) fail("no push on a full stack");
    if (seen_forwards == 0) fail("no pop of a push in the same group");
    if (seen_two_pops == 0) fail("no group with two pops");
    if (seen_swaps == 0) fail("no swap");
    if (seen_group_clears == 0) fail("no sync inside a group");
    if (seen_clear_pops == 0) fail("no pop after a sync inside a group");
    if (seen_reset_pops[0] == 0) fail("no pop after a fabric reset");
    if (seen_reset_pops[1] == 0) fail("no pop after a core reset");
    for (int d = 2; d <= MaxDepth; d++) begin
      if (seen_deep_pops[d] == 0) fail($sformatf("stack of depth %0d never popped from full", d));
    end
    if (errors == 0 && cycles_checked > 0)
      $display(
          "PASS sbt_ras seed %0d: %0d cycles, %0d hits, %0d misses, %0d overwrites",
          seed,
          cycles_checked,
          seen_hits,
          seen_misses,
          seen_overwrites
      );
    else $fatal(1, "FAIL sbt_ras seed %0d: %0d errors", seed, errors);
    $finish;
  endtask

  initial begin
    #2000000;
    $fatal(1, "FAIL sbt_ras: time-out");
  end

endmodule
