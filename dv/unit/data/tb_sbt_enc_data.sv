`timescale 1ns / 1ps

module tb_sbt_enc_data;

  localparam int DE_W = 75;
  localparam int DP_W = 77;
  localparam int DQ_DEPTH = 64;
  localparam int DP_DEPTH = 16;
  localparam int MAP_BITS = 28;

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic [28:0] cfg_hart = '0;
  logic [6:0] cfg_data = '0;
  logic hart_enable = 1'b0;
  logic fabric_reset = 1'b0;
  logic [2:0] dq_push = '0;
  logic [4*DE_W-1:0] dq_data = '0;
  wire [2:0] dq_take;
  wire [2:0] dp_push;
  wire [4*DP_W-1:0] dp_data;
  logic [2:0] dp_take = '0;
  wire data_idle;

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
    int slot;
    bit hit;
    out_t entry;
    a = canon(raw);
    slot = table_size == 0 ? 0 : int'(index) % table_size;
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
    for (int n = 0; n < e.bar_before; n++) ref_barrier();
    if (e.item) ref_item(e.addr, e.index);
    for (int n = 0; n < e.bar_after; n++) ref_barrier();
  endtask

  // FRONT END MODEL
  int credits;
  int queued;  // output entries held by the back end model
  int drain_percent;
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

  always @(posedge clk_core) begin
    cycle++;
    if (rst_core_n) begin
      if (dq_push != 0 && data_idle && idle_push_cycle < 0) idle_push_cycle = cycle;
      if (dp_push != 0 && idle_push_cycle >= 0) begin
        // A hit sends nothing and credits may be out, so only the fastest
        // case must meet the figure, and none may beat it.
        if (cycle - idle_push_cycle < FIRST_ENTRY_CYCLES) begin
          $display("FAIL first entry %0d cycles after the push, want %0d", cycle - idle_push_cycle,
                   FIRST_ENTRY_CYCLES);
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
          $display("FAIL unexpected entry len %0d token %0d data %h", got.len, got.token, got.data);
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
    end
  end

  always @(negedge clk_core) begin
    int t;
    t = 0;
    if (!fabric_reset && queued > 0 && $urandom_range(99) < drain_percent) begin
      t = $urandom_range(4, 1);
      if (t > queued) t = queued;
    end
    queued -= t;
    dp_take <= 3'(t);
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

  function automatic logic [63:0] next_addr(input int slot);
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
          int slot;
          slot = $urandom_range(99) < 80 ? $urandom_range(5) : $urandom_range(15);
          group.push_back(
              item(next_addr(slot), 4'(slot), $urandom_range(99) < 4 ? $urandom_range(2, 1) : 0, 0
              ));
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

    if (errors == 0 && checked > 1000 && hits > 100 && tokens > 50 && dmaps > 0 && dpmaps > 0 &&
        latency_checked > 0)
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
