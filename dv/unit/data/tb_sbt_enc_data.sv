`timescale 1ns / 1ps

module tb_sbt_enc_data;

  localparam int DE_W = 75;
  localparam int DP_W = 77;
  localparam int DQ_DEPTH = 64;
  localparam int DP_DEPTH = 16;
  localparam int MAP_BITS = 28;

  logic clk_core;
  // The bound checker disables its properties on this reset, which the unit
  // takes asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_core_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic [28:0] cfg_hart = '0;
  logic [6:0] cfg_data = '0;
  logic hart_enable = 1'b0;
  logic fabric_reset = 1'b0;
  logic [2:0] dq_push = '0;
  logic [4*DE_W-1:0] dq_data = '0;
  wire [2:0] dq_take;
  wire [2:0] dp_push;
  wire [4*DP_W-1:0] dp_data;
  logic [2:0] dp_take;
  wire data_idle;

  initial clk_core = 1'b0;
  always #1 clk_core = ~clk_core;

  sbt_enc_data dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart(cfg_hart),
      .cfg_data(cfg_data),
      .hart_enable(hart_enable),
      .fabric_reset(fabric_reset),
      .dq_push(dq_push),
      .dq_data(dq_data),
      .dq_take(dq_take),
      .dp_push(dp_push),
      .dp_data(dp_data),
      .dp_take(dp_take),
      .data_idle(data_idle)
  );

  // REFERENCE
  // Written from the packet format's data trace rules, item by item.
  typedef struct {
    int len;
    bit token;
    logic [71:0] data;
  } out_t;

  typedef struct {
    logic [63:0] addr;
    logic [3:0] index;
    bit item;
    int bar_before;
    int bar_after;
  } entry_t;

  out_t expect_q[$];
  int va;
  int table_size;
  bit ref_valid[16];
  logic [63:0] ref_last[16];
  logic [15:0] ref_stride[16];
  logic [63:0] ref_prev;
  logic [27:0] ref_map;
  int ref_count;

  int unsigned errors;
  int unsigned checked;
  int unsigned hits;
  int unsigned misses;
  int unsigned tokens;
  int unsigned dmaps;
  int unsigned dpmaps;
  int unsigned resets;

  // READ-SET PLAN
  // The stream is cut into read sets as the compressor reads it from a full
  // window. A set holds up to four entries, ends before an entry with BEFORE
  // set unless that entry is first, and ends after an entry with AFTER set.
  // The packet stage spends one cycle on a set, one more for each barrier
  // run, and two more when its items need more than four output entries.
  typedef struct {
    int last_entry;
    int out_begin;
    int out_end;
    int take_due;
    int out_due;
  } read_set_t;

  bit rate_plan;
  read_set_t plan_sets[$];
  int plan_entries;
  int plan_count;
  bit plan_before;
  bit plan_after;
  int plan_item_out;
  int plan_out_begin;
  int plan_cycles;  // packet-stage cycles of the sets closed so far

  task automatic plan_close();
    read_set_t set;
    int cost;
    cost = 1 + int'(plan_before) + int'(plan_after) + (plan_item_out > 4 ? 2 : 0);
    set.last_entry = plan_entries - 1;
    set.out_begin = plan_out_begin;
    set.out_end = int'(checked) + expect_q.size();
    set.take_due = plan_cycles;
    set.out_due = plan_cycles + cost - 1;
    plan_sets.push_back(set);
    plan_cycles += cost;
    plan_count = 0;
    plan_after = 0;
  endtask

  task automatic plan_start();
    plan_sets.delete();
    plan_entries = 0;
    plan_count = 0;
    plan_before = 0;
    plan_after = 0;
    plan_item_out = 0;
    plan_out_begin = 0;
    plan_cycles = 0;
    rate_plan = 1;
  endtask

  function automatic logic [63:0] canon(input logic [63:0] value);
    logic [63:0] result;
    result = value;
    for (int b = va; b < 64; b++) result[b] = value[va-1];
    return result;
  endfunction

  function automatic int trim(input logic [63:0] value);
    for (int bytes = 1; bytes < 8; bytes++) begin
      logic [63:0] back;
      back = value;
      for (int b = 8 * bytes; b < 64; b++) back[b] = value[8*bytes-1];
      if (back == value) return bytes;
    end
    return 8;
  endfunction

  task automatic ref_clear();
    for (int i = 0; i < 16; i++) ref_valid[i] = 0;
    ref_prev = '0;
  endtask

  task automatic ref_barrier();
    out_t entry;
    if (ref_count > 0) begin
      entry.token = 0;
      entry.data = '0;
      entry.data[7:0] = {ref_map[3:0], 4'hB};
      entry.data[15:8] = {ref_map[6:4], 5'(ref_count)};
      entry.data[71:16] = 56'(ref_map[27:7]);
      entry.len = 2 + (ref_count > 7 ? (ref_count - 7 + 7) / 8 : 0);
      expect_q.push_back(entry);
      dpmaps++;
    end
    ref_map = '0;
    ref_count = 0;
    entry.token = 1;
    entry.len = 0;
    entry.data = '0;
    expect_q.push_back(entry);
    tokens++;
    ref_clear();
  endtask

  task automatic ref_item(input logic [63:0] raw, input logic [3:0] index);
    logic [63:0] a;
    logic [63:0] r;
    logic [63:0] d;
    logic [63:0] diff;
    logic [3:0] slot;
    bit hit;
    out_t entry;
    a = canon(raw);
    slot = table_size == 0 ? 4'd0 : 4'(int'(index) % table_size);
    hit = 0;
    if (table_size != 0 && ref_valid[slot]) begin
      hit = a == canon(ref_last[slot] + {{48{ref_stride[slot][15]}}, ref_stride[slot]});
    end
    r = (table_size != 0 && ref_valid[slot]) ? ref_last[slot] : ref_prev;
    d = canon(a - r);
    if (table_size != 0) begin
      ref_map[ref_count] = hit;
      ref_count++;
      if (ref_count == MAP_BITS) begin
        entry.token = 0;
        entry.len = 4;
        entry.data = '0;
        entry.data[31:0] = {ref_map, 4'hA};
        expect_q.push_back(entry);
        dmaps++;
        ref_map   = '0;
        ref_count = 0;
      end
    end
    if (!hit) begin
      int bytes;
      bytes = trim(d);
      entry.token = 0;
      entry.len = bytes + 1;
      entry.data = '0;
      entry.data[7:0] = {3'(bytes - 1), 1'b0, 4'hC};
      for (int b = 0; b < bytes; b++) entry.data[8+8*b+:8] = d[8*b+:8];
      expect_q.push_back(entry);
      misses++;
    end else begin
      hits++;
    end
    if (table_size != 0) begin
      diff = canon(a - ref_last[slot]);
      if (ref_valid[slot] && ($signed(diff) >= -32768 && $signed(diff) <= 32767)) begin
        ref_stride[slot] = diff[15:0];
      end else begin
        ref_stride[slot] = '0;
      end
      ref_last[slot]  = a;
      ref_valid[slot] = 1;
    end
    ref_prev = a;
  endtask

  task automatic ref_entry(input entry_t e);
    int item_begin;
    if (rate_plan && e.bar_before != 0 && plan_count > 0) plan_close();
    if (rate_plan && plan_count == 0) begin
      plan_before = e.bar_before != 0;
      plan_out_begin = int'(checked) + expect_q.size();
      plan_item_out = 0;
    end
    for (int n = 0; n < e.bar_before; n++) ref_barrier();
    item_begin = expect_q.size();
    if (e.item) ref_item(e.addr, e.index);
    plan_item_out += expect_q.size() - item_begin;
    for (int n = 0; n < e.bar_after; n++) ref_barrier();
    if (rate_plan) begin
      plan_entries++;
      plan_count++;
      plan_after = e.bar_after != 0;
      if (plan_after || plan_count == 4) plan_close();
    end
  endtask

  // FRONT END MODEL
  int credits;
  int queued;  // output entries held by the back end model
  int drain_percent;
  bit drain_prompt;  // take every output entry in the cycle after its push
  bit reset_seen;

  task automatic push_group(input entry_t group[$]);
    logic [4*DE_W-1:0] data;
    while (credits < group.size()) @(negedge clk_core);
    data = '0;
    for (int k = 0; k < group.size(); k++) begin
      data[k*DE_W+:64] = group[k].addr;
      data[k*DE_W+64+:4] = group[k].index;
      data[k*DE_W+68] = group[k].item;
      data[k*DE_W+69+:3] = 3'(group[k].bar_before);
      data[k*DE_W+72+:3] = 3'(group[k].bar_after);
      ref_entry(group[k]);
    end
    credits -= group.size();
    dq_push = 3'(group.size());
    dq_data = data;
    @(negedge clk_core);
    dq_push = '0;
    dq_data = {4 * DE_W{1'bx}};
  endtask

  function automatic entry_t item(input logic [63:0] addr, input logic [3:0] index,
                                  input int bar_before = 0, input int bar_after = 0);
    entry_t e;
    e.addr = addr;
    e.index = index;
    e.item = 1;
    e.bar_before = bar_before;
    e.bar_after = bar_after;
    return e;
  endfunction

  function automatic entry_t count_only(input int bar_after);
    entry_t e;
    e.addr = '0;
    e.index = '0;
    e.item = 0;
    e.bar_before = 0;
    e.bar_after = bar_after;
    return e;
  endfunction

  // CHECKS
  localparam int FIRST_ENTRY_CYCLES = 10;
  int cycle;
  int idle_push_cycle;
  int latency_checked;

  // RATE AND IDLE MONITORS
  // With the output credits returned at once, the packet stage alone sets the
  // pace, so the bound of a run is the sum of its read-set costs. Counted from
  // the run's first take, set k must be taken by the costs of the sets before
  // it, and its last output must leave RATE_OUT_LATENCY cycles after that
  // plus its own cost less one. A run of four-item sets without barriers
  // therefore takes four entries a cycle. The slack does not accumulate, so
  // any lasting loss of rate fails.
  localparam int RATE_OUT_LATENCY = 5;  // take reported a cycle after s0, then s1 to s5
  localparam int RATE_SLACK = 2;
  localparam int IDLE_RISE = 2;  // credit count, then the registered idle

  bit rate_on;
  int rate_t0;
  int rate_last_take;
  int rate_taken;
  int rate_take_next;
  int rate_out_next;
  int rate_take_late;
  int rate_out_late;
  int rate_fails;

  bit idle_watch;
  int idle_outstanding;
  int idle_wait;
  int idle_wait_max;
  int idle_fails;

  task automatic rate_monitor();
    int late;
    if (rate_t0 < 0 && dq_take != 0) rate_t0 = cycle;
    if (dq_take != 0) rate_last_take = cycle;
    rate_taken += int'(dq_take);

    while (rate_take_next < plan_sets.size() && rate_taken > plan_sets[rate_take_next].last_entry) begin
      late = cycle - rate_t0 - plan_sets[rate_take_next].take_due;
      if (late > rate_take_late) rate_take_late = late;
      if (late > RATE_SLACK && rate_fails < 4) begin
        $display("FAIL rate: read set %0d taken %0d cycles after its due cycle %0d",
                 rate_take_next, late, rate_t0 + plan_sets[rate_take_next].take_due);
        rate_fails++;
        errors++;
      end
      rate_take_next++;
    end

    while (rate_out_next < plan_sets.size() && int'(checked) >= plan_sets[rate_out_next].out_end) begin
      if (plan_sets[rate_out_next].out_end > plan_sets[rate_out_next].out_begin) begin
        late = cycle - rate_t0 - RATE_OUT_LATENCY - plan_sets[rate_out_next].out_due;
        if (late > rate_out_late) rate_out_late = late;
        if (late > RATE_SLACK && rate_fails < 4) begin
          $display("FAIL rate: output of read set %0d left %0d cycles after its due cycle %0d",
                   rate_out_next, late,
                   rate_t0 + RATE_OUT_LATENCY + plan_sets[rate_out_next].out_due);
          rate_fails++;
          errors++;
        end
      end
      rate_out_next++;
    end
  endtask

  // The idle output is registered, so in a cycle where it is high every
  // earlier entry must have been taken, every expected output pushed and
  // every output credit returned before this cycle's take.
  task automatic idle_monitor();
    bit empty;
    idle_outstanding -= int'(dq_take);
    empty = idle_outstanding == 0 && expect_q.size() == 0 && queued == 0 && dp_push == 0 &&
        dp_take == 0 && ref_count == 0;
    if (dq_push == 0 && data_idle && !empty && idle_fails < 4) begin
      $display("FAIL idle high with %0d entries in the queue, %0d outputs due, %0d credits out",
               idle_outstanding, expect_q.size(), queued + int'(dp_take));
      idle_fails++;
      errors++;
    end
    if (dq_push == 0 && empty && !data_idle) idle_wait++;
    else idle_wait = 0;
    if (idle_wait > idle_wait_max) idle_wait_max = idle_wait;
    if (idle_wait > IDLE_RISE && idle_fails < 4) begin
      $display("FAIL idle still low %0d cycles after everything left", idle_wait);
      idle_fails++;
      errors++;
    end
    idle_outstanding += int'(dq_push);
  endtask

  // The checks and the back-end model share counts with the stimulus through
  // blocking assignments, so they run as loops on the clock edges rather than
  // as clocked always blocks.
  initial
    forever begin
      @(posedge clk_core);
      cycle++;
      if (rst_core_n) begin
        if (dq_push != 0 && data_idle && idle_push_cycle < 0) idle_push_cycle = cycle;
        if (dp_push != 0 && idle_push_cycle >= 0) begin
          // A hit sends nothing and credits may be out, so only the fastest
          // case must meet the figure, and none may beat it.
          if (cycle - idle_push_cycle < FIRST_ENTRY_CYCLES) begin
            $display("FAIL first entry %0d cycles after the push, want %0d",
                     cycle - idle_push_cycle, FIRST_ENTRY_CYCLES);
            errors++;
          end
          if (cycle - idle_push_cycle == FIRST_ENTRY_CYCLES) latency_checked++;
          idle_push_cycle = -1;
        end
        credits += int'(dq_take);
        if (reset_seen && (dp_push != 0 || dq_take != 0)) begin
          $display("FAIL push %0d or take %0d in the cycle after a fabric reset", dp_push, dq_take);
          errors++;
        end
        for (int k = 0; k < int'(dp_push); k++) begin
          out_t got;
          out_t want;
          got.data  = dp_data[k*DP_W+:72];
          got.len   = int'(dp_data[k*DP_W+72+:4]);
          got.token = dp_data[k*DP_W+76];
          if (expect_q.size() == 0) begin
            $display("FAIL unexpected entry len %0d token %0d data %h", got.len, got.token,
                     got.data);
            errors++;
          end else begin
            logic [71:0] mask;
            want = expect_q.pop_front();
            mask = '0;
            for (int b = 0; b < want.len; b++) mask[8*b+:8] = 8'hff;
            if (got.len != want.len || got.token != want.token || (got.data & mask) != want.data) begin
              $display(
                  "FAIL entry %0d: got len %0d token %0d data %h, want len %0d token %0d data %h",
                  checked, got.len, got.token, got.data, want.len, want.token, want.data);
              errors++;
            end
            checked++;
          end
        end
        queued += int'(dp_push);
        if (queued > DP_DEPTH) begin
          $display("FAIL output queue over-filled: %0d", queued);
          errors++;
        end
        reset_seen = fabric_reset;
        if (fabric_reset) begin
          expect_q.delete();
          queued = 0;
        end
        if (rate_on) rate_monitor();
        if (idle_watch) idle_monitor();
      end
    end

  initial
    forever begin
      int t;
      @(negedge clk_core);
      t = 0;
      if (!fabric_reset && queued > 0 && drain_prompt) begin
        t = queued > 4 ? 4 : queued;
      end else if (!fabric_reset && queued > 0 && $urandom_range(99) < drain_percent) begin
        t = $urandom_range(4, 1);
        if (t > queued) t = queued;
      end
      queued -= t;
      dp_take = 3'(t);
    end

  // CONFIGURATION
  task automatic set_config(input int va_bits, input int size);
    va = va_bits;
    table_size = size;
    cfg_hart = '0;
    cfg_hart[6:0] = 7'(va_bits);
    cfg_data = {5'(size), 2'($urandom_range(3, 1))};
  endtask

  task automatic configure(input int va_bits, input int size);
    repeat (4) @(negedge clk_core);
    hart_enable = 0;
    @(negedge clk_core);
    set_config(va_bits, size);
    hart_enable = 1;
    @(negedge clk_core);
  endtask

  // HART_CFG and HART_DCFG as the register file resets them
  task automatic reset_registers();
    cfg_hart = 29'h0f00_1040;
    cfg_data = '0;
  endtask

  task automatic check_reset_config(input string name);
    if (dut.sbt_ed_va_code !== 2'd3 || dut.sbt_ed_table_code !== 2'd0) begin
      $display("FAIL %s: va code %0d table code %0d out of reset", name, dut.sbt_ed_va_code,
               dut.sbt_ed_table_code);
      errors++;
    end
  endtask

  // Every interval is closed by a barrier, as a disable or flush closes it.
  task automatic wait_idle();
    int guard;
    entry_t group[$];
    group = {};
    group.push_back(count_only(1));
    push_group(group);
    guard = 0;
    while ((expect_q.size() != 0 || !data_idle || dq_push != 0) && guard < 20000) begin
      @(negedge clk_core);
      guard++;
    end
    repeat (3) @(negedge clk_core);
    if (expect_q.size() != 0 || !data_idle) begin
      $display("FAIL not idle: %0d entries missing, data_idle %0d", expect_q.size(), data_idle);
      errors++;
    end
  endtask

  task automatic do_fabric_reset();
    fabric_reset = 1;
    dq_push = '0;
    @(negedge clk_core);
    fabric_reset = 0;
    credits = DQ_DEPTH;
    ref_clear();
    ref_map   = '0;
    ref_count = 0;
    resets++;
    @(negedge clk_core);
  endtask

  // STIMULUS
  logic [63:0] base[16];
  logic [63:0] step[16];

  function automatic logic [63:0] wide_random();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] next_addr(input logic [3:0] slot);
    int pick;
    pick = $urandom_range(99);
    if (pick < 85) begin
      base[slot] = base[slot] + step[slot];
    end else if (pick < 90) begin
      step[slot] = {{48{1'b0}}, 16'($urandom())} - 64'd32768;
      base[slot] = base[slot] + step[slot];
    end else if (pick < 95) begin
      base[slot] = base[slot] + {{32{1'b0}}, $urandom()};
    end else begin
      base[slot] = wide_random();
    end
    return base[slot];
  endfunction

  task automatic random_traffic(input int groups);
    for (int g = 0; g < groups; g++) begin
      entry_t group[$];
      int items;
      int pick;
      group = {};
      pick  = $urandom_range(99);
      if (pick < 4) begin
        group.push_back(count_only($urandom_range(3, 1)));
      end else begin
        items = $urandom_range(4, 1);
        for (int k = 0; k < items; k++) begin
          logic [3:0] slot;
          slot = 4'($urandom_range(99) < 80 ? $urandom_range(5) : $urandom_range(15));
          group.push_back(
              item(next_addr(slot), slot, $urandom_range(99) < 4 ? $urandom_range(2, 1) : 0, 0));
        end
        if ($urandom_range(99) < 5) group[items-1].bar_after = $urandom_range(2, 1);
      end
      push_group(group);
      if ($urandom_range(99) < 30) repeat ($urandom_range(3)) @(negedge clk_core);
    end
  endtask

  task automatic directed();
    entry_t group[$];

    // Four accesses by one instruction in one read
    for (int r = 0; r < 10; r++) begin
      group = {};
      for (int k = 0; k < 4; k++) group.push_back(item(64'h8000_1000 + 64'(r * 32 + k * 8), 4'd5));
      push_group(group);
    end

    // Strided loop with a barrier between two accesses
    for (int r = 0; r < 6; r++) begin
      group = {};
      group.push_back(item(64'h4000 + 64'(r * 32), 4'd3));
      group.push_back(item(64'h4010 + 64'(r * 32), 4'd3, r == 2 ? 1 : 0, 0));
      push_group(group);
    end

    // Back-to-back reads on one entry
    for (int r = 0; r < 12; r++) begin
      group = {};
      group.push_back(item(64'h10_0000 + 64'(r * 24), 4'd7));
      push_group(group);
    end

    // Strides at the ends of the signed 16-bit range
    for (int r = 0; r < 4; r++) begin
      group = {};
      group.push_back(item(64'h2000_0000 + 64'(r) * 64'd32767, 4'd9));
      group.push_back(item(64'h3000_0000 - 64'(r) * 64'd32768, 4'd10));
      group.push_back(item(64'h5000_0000 + 64'(r) * 64'd32768, 4'd11));
      group.push_back(item(64'h6000_0000 - 64'(r) * 64'd32769, 4'd12));
      push_group(group);
    end

    // Back-to-back barriers, empty intervals
    group = {};
    group.push_back(item(64'h7000, 4'd1, 2, 3));
    push_group(group);
    group = {};
    group.push_back(count_only(2));
    push_group(group);
  endtask

  task automatic sv39_upper();
    entry_t group[$];
    for (int r = 0; r < 6; r++) begin
      group = {};
      group.push_back(item(64'h0000_0000_0001_0000 + 64'(r * 8), 4'd2));
      group.push_back(item(64'h1234_5fff_ffff_f000 - 64'(r * 8), 4'd4));
      group.push_back(item(64'hffff_ffc0_0000_0100 + 64'(r * 16), 4'd6));
      push_group(group);
    end
  endtask

  // The compressor must keep sending while four output credits are free, so
  // with the back end taking nothing it stops only once more than twelve
  // entries are out.
  task automatic stalled_back_end();
    entry_t group[$];
    int saved;
    saved = drain_percent;
    drain_percent = 0;
    for (int r = 0; r < 6; r++) begin
      group = {};
      for (int k = 0; k < 4; k++) group.push_back(item(wide_random(), 4'(k)));
      push_group(group);
    end
    repeat (40) @(negedge clk_core);
    if (queued <= DP_DEPTH - 4) begin
      $display("FAIL compressor stalled with %0d output credits free", DP_DEPTH - queued);
      errors++;
    end
    drain_percent = saved;
  endtask

  // SESSION CONFIGURATION
  // The register file resets at once under a busy session, some cycles
  // before the enable falls, and the drain after the fall still belongs to
  // the session.
  task automatic held_config_case();
    configure(57, 8);
    drain_percent = 50;
    random_traffic(40);
    if (data_idle) begin
      $display("FAIL held: the unit was idle when the registers reset");
      errors++;
    end
    reset_registers();
    random_traffic(100);
    hart_enable = 0;
    random_traffic(40);
    wait_idle();
  endtask

  // The first group of a session is pushed in the cycle the enable rises.
  task automatic first_group_case();
    entry_t group[$];
    hart_enable = 0;
    repeat (2) @(negedge clk_core);
    set_config(39, 4);
    group = {};
    for (int k = 0; k < 4; k++) group.push_back(item(64'hffff_ffc0_0000_1000 + 64'(k * 8), 4'(k)));
    hart_enable = 1;
    push_group(group);
    random_traffic(60);
    wait_idle();
  endtask

  // A core reset in mid-traffic with the enable held high, and a push in
  // the first cycle after it. The registers take other values during the
  // reset, which shows that the copy is taken again at the restart rather
  // than kept.
  task automatic restart_case();
    entry_t group[$];
    configure(48, 16);
    drain_percent = 60;
    random_traffic(40);
    rst_core_n = 0;
    dq_push = '0;
    expect_q.delete();
    queued = 0;
    credits = DQ_DEPTH;
    idle_push_cycle = -1;
    ref_clear();
    ref_map   = '0;
    ref_count = 0;
    @(negedge clk_core);
    check_reset_config("core reset");
    set_config(64, 8);
    @(negedge clk_core);
    rst_core_n = 1;
    group = {};
    for (int k = 0; k < 3; k++) group.push_back(item(wide_random(), 4'(k + 5)));
    push_group(group);
    random_traffic(80);
    wait_idle();
  endtask

  // RATE CASES
  int rate_runs;
  int hold_runs;

  function automatic entry_t rate_item(input int size, input int miss_percent, input bit barriers);
    logic [ 3:0] slot;
    logic [63:0] addr;
    slot = 4'(size == 0 ? $urandom_range(15) : $urandom_range(unsigned'(size - 1)));
    if ($urandom_range(99) < miss_percent) begin
      addr = wide_random();
    end else begin
      base[slot] = base[slot] + step[slot];
      addr = base[slot];
    end
    return item(addr, slot, barriers && $urandom_range(99) < 3 ? int'($urandom_range(2, 1)) : 0, 0);
  endfunction

  // A barrier run comes about once in eighteen entries, close to the rate of
  // periodic syncs at the shortest period of 16 packets, every item counted.
  task automatic rate_traffic(input int groups, input int size, input int miss_percent,
                              input bit barriers);
    for (int g = 0; g < groups; g++) begin
      entry_t group[$];
      group = {};
      if (barriers && g > 0 && $urandom_range(99) < 2) begin
        group.push_back(count_only(int'($urandom_range(2, 1))));
      end else begin
        for (int k = 0; k < 4; k++) group.push_back(rate_item(size, miss_percent, barriers));
        if (barriers && $urandom_range(99) < 8) group[3].bar_after = int'($urandom_range(2, 1));
      end
      push_group(group);
    end
  endtask

  task automatic watch_begin(input int va_bits, input int size);
    configure(va_bits, size);
    idle_watch = 1;
    idle_outstanding = 0;
    idle_wait = 0;
    idle_wait_max = 0;
    idle_fails = 0;
  endtask

  task automatic rate_begin(input int va_bits, input int size);
    watch_begin(va_bits, size);
    drain_prompt = 1;
    rate_t0 = -1;
    rate_last_take = -1;
    rate_taken = 0;
    rate_take_next = 0;
    rate_out_next = 0;
    rate_take_late = -1000;
    rate_out_late = -1000;
    rate_fails = 0;
    plan_start();
    rate_on = 1;
  endtask

  task automatic rate_end(input string name);
    int span;
    rate_on = 0;
    rate_plan = 0;
    idle_watch = 0;
    drain_prompt = 0;
    span = rate_last_take - rate_t0 + 1;
    if (rate_t0 < 0 || rate_take_next != plan_sets.size() || rate_out_next != plan_sets.size() ||
        rate_taken != plan_entries) begin
      $display("FAIL rate %s: %0d of %0d entries taken, %0d and %0d of %0d read sets done", name,
               rate_taken, plan_entries, rate_take_next, rate_out_next, plan_sets.size());
      errors++;
    end
    if (span > plan_cycles + RATE_SLACK) begin
      $display("FAIL rate %s: %0d entries took %0d cycles, bound %0d", name, plan_entries, span,
               plan_cycles + RATE_SLACK);
      errors++;
    end
    $display(
        "rate %s: %0d entries in %0d read sets taken in %0d cycles (%0.2f a cycle) against %0d, latest take %0d and output %0d cycles past due, idle after %0d",
        name, plan_entries, plan_sets.size(), span, real'(plan_entries) / real'(span), plan_cycles,
        rate_take_late, rate_out_late, idle_wait_max);
  endtask

  // Every run starts idle and ends with the barrier of wait_idle.
  task automatic rate_case(input string name, input int va_bits, input int size,
                           input int miss_percent, input bit barriers);
    int unsigned errors_at_start;
    errors_at_start = errors;
    rate_begin(va_bits, size);
    rate_traffic(500, size, miss_percent, barriers);
    wait_idle();
    rate_end(name);
    if (errors != errors_at_start)
      $display("FAIL case %s: %0d errors", name, errors - errors_at_start);
    rate_runs++;
  endtask

  // The back end takes nothing until the output queue and then the data
  // queue have filled, then takes slowly, stops again and finally takes
  // everything at once.
  task automatic hold_phase(input int cycles, input int percent, input bit prompt);
    drain_prompt  = prompt;
    drain_percent = percent;
    repeat (cycles) @(negedge clk_core);
  endtask

  task automatic hold_release_case();
    int unsigned errors_at_start;
    int quiet;
    int hold_out;
    int hold_credits;
    errors_at_start = errors;
    watch_begin(57, 16);
    drain_percent = 0;
    fork
      rate_traffic(120, 16, 40, 1);
      begin
        repeat (60) @(negedge clk_core);
        quiet = 0;
        repeat (20) begin
          @(negedge clk_core);
          if (dq_take == 0 && dp_push == 0) quiet++;
        end
        // The unit sends only while four output credits are free and reads
        // only while fewer than six read sets are in flight, so by now it has
        // stopped on both ports with the data queue full.
        hold_out = queued;
        hold_credits = credits;
        if (queued < DP_DEPTH - 3 || quiet != 20 || credits >= 4) begin
          $display("FAIL hold: %0d outputs out, %0d quiet cycles of 20, %0d queue credits free",
                   queued, quiet, credits);
          errors++;
        end
        hold_phase(30, 100, 0);
        hold_phase(40, 0, 0);
        hold_phase(5, 0, 1);
      end
    join
    wait_idle();
    idle_watch = 0;
    drain_prompt = 0;
    drain_percent = 100;
    $display("hold_release: %0d outputs out and %0d queue credits free in the hold, idle after %0d",
             hold_out, hold_credits, idle_wait_max);
    if (errors != errors_at_start)
      $display("FAIL case hold_release: %0d errors", errors - errors_at_start);
    hold_runs++;
  endtask

  initial begin
    int seed;
    static int va_list[4] = '{39, 48, 57, 64};
    static int size_list[4] = '{0, 4, 8, 16};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    credits = DQ_DEPTH;
    queued = 0;
    reset_seen = 0;
    drain_percent = 100;
    cycle = 0;
    idle_push_cycle = -1;
    latency_checked = 0;
    dp_take = '0;
    drain_prompt = 0;
    rate_plan = 0;
    rate_on = 0;
    idle_watch = 0;
    rate_runs = 0;
    hold_runs = 0;
    for (int i = 0; i < 16; i++) begin
      base[i] = wide_random();
      step[i] = 64'(8 * $urandom_range(8, 1));
      ref_stride[i] = '0;
      ref_last[i] = '0;
    end
    ref_clear();
    ref_map   = '0;
    ref_count = 0;
    repeat (3) @(negedge clk_core);
    check_reset_config("power-on");
    rst_core_n = 1;

    // Directed cases at every table size
    foreach (size_list[s]) begin
      configure(48, size_list[s]);
      directed();
      wait_idle();
    end
    configure(39, 16);
    sv39_upper();
    wait_idle();
    configure(39, 0);
    sv39_upper();
    wait_idle();

    // Output queue filled by a stalled back end
    configure(64, 0);
    stalled_back_end();
    wait_idle();

    // Random traffic over VA, table size and back-pressure
    foreach (va_list[v]) begin
      foreach (size_list[s]) begin
        configure(va_list[v], size_list[s]);
        drain_percent = $urandom_range(100, 20);
        random_traffic(150);
        wait_idle();
      end
    end

    // Fabric reset in mid-traffic, then traffic in the first cycle after it
    for (int r = 0; r < 3; r++) begin
      configure(va_list[$urandom_range(3)], size_list[$urandom_range(3, 1)]);
      drain_percent = 40;
      random_traffic(40);
      do_fabric_reset();
      random_traffic(60);
      wait_idle();
    end

    // Configuration held for the session
    held_config_case();
    first_group_case();
    restart_case();

    // Rate at the ports and a held back end
    rate_case("rate_t0", 48, 0, 100, 0);
    rate_case("rate_t16_hits", 64, 16, 10, 0);
    rate_case("rate_t16_misses", 39, 16, 100, 0);
    rate_case("rate_t8_barriers", 57, 8, 30, 1);
    rate_case("rate_t4_barriers", 48, 4, 50, 1);
    rate_case("rate_t0_barriers", 39, 0, 100, 1);
    hold_release_case();

    if (errors == 0 && checked > 1000 && hits > 100 && tokens > 50 && dmaps > 0 && dpmaps > 0 &&
        latency_checked > 0 && rate_runs == 6 && hold_runs == 1)
      $display(
          "PASS sbt_enc_data seed %0d: %0d entries, %0d hits, %0d misses, %0d tokens, %0d DMAP, %0d DPMAP, %0d resets",
          seed,
          checked,
          hits,
          misses,
          tokens,
          dmaps,
          dpmaps,
          resets
      );
    else
      $display(
          "FAIL sbt_enc_data seed %0d: %0d errors, %0d entries, %0d hits, %0d tokens, %0d DMAP, %0d DPMAP",
          seed,
          errors,
          checked,
          hits,
          tokens,
          dmaps,
          dpmaps
      );
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL time-out");
    $finish;
  end

endmodule
