`timescale 1ns / 1ps

module tb_sbt_frontend;

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Lanes = SBT_LANES;
  localparam logic [6:0] Va39 = 7'd39;
  localparam logic [6:0] Va48 = 7'd48;

  // RECORD KINDS, BARRIERS AND TARGETS
  localparam logic [3:0] KindNone = 4'd0;
  localparam logic [3:0] KindBranch = 4'd1;
  localparam logic [3:0] KindJump = 4'd2;
  localparam logic [3:0] KindCall = 4'd3;
  localparam logic [3:0] KindIjump = 4'd4;
  localparam logic [3:0] KindReturn = 4'd6;
  localparam logic [3:0] KindTrap = 4'd9;
  localparam logic [2:0] BarNone = 3'd0;
  localparam logic [2:0] BarSync = 3'd1;
  localparam logic [2:0] BarTrap = 3'd2;
  localparam logic [2:0] BarStop = 3'd3;
  localparam logic [2:0] BarOvf = 3'd4;
  localparam logic [1:0] TgtNone = 2'd0;
  localparam logic [1:0] TgtAddr = 2'd1;
  localparam logic [1:0] TgtIndirect = 2'd2;
  localparam logic [1:0] TgtRef = 2'd3;
  localparam logic [3:0] ReasonEnable = 4'd1;
  localparam logic [3:0] ReasonOverflow = 4'd4;
  localparam logic [3:0] ReasonRestart = 4'd5;
  localparam logic [3:0] ReasonContext = 4'd6;

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic [Lanes-1:0] rt_valid = '0;
  logic [Lanes*64-1:0] rt_start = '0;
  logic [Lanes*4-1:0] rt_count = '0;
  logic [Lanes*6-1:0] rt_size = '0;
  logic [Lanes*4-1:0] rt_kind = '0;
  logic [Lanes-1:0] rt_taken = '0;
  logic [Lanes*64-1:0] rt_target = '0;
  logic [Lanes*2-1:0] rt_priv = '0;
  logic [Lanes*32-1:0] rt_context = '0;
  logic [Lanes*7-1:0] rt_cause = '0;
  logic [63:0] time_count = '0;
  logic [28:0] cfg_hart = '0;
  logic [16:0] cfg_sync_per = 17'd4096;
  logic [15:0] cfg_stall_limit = 16'd1024;
  logic [7:0] cfg_ovf_space = 8'd32;
  logic hart_enable = 1'b0;
  logic fabric_reset = 1'b0;
  logic [7:0] fifo_free = 8'd128;
  logic evq_take = 1'b0;
  logic bq_take = 1'b0;
  logic [3:0] mr_valid = '0;
  logic [7:0] mr_block = '0;
  logic [19:0] mr_offset = '0;
  logic [3:0] mr_store = '0;
  logic [255:0] mr_addr = '0;
  logic [6:0] cfg_data = '0;
  logic [255:0] cfg_cmp_addr = '0;
  logic [63:0] cfg_ctx_value = '0;
  logic [63:0] cfg_ctx_mask = '0;
  logic [15:0] cfg_cmp_ctrl = '0;
  logic [2:0] dq_take = '0;
  wire [2:0] dq_push;
  wire [4*SBT_DE_W-1:0] dq_data;
  wire stall;
  wire trigger;
  wire me_push;
  wire [SBT_ME_W-1:0] me_entry;
  wire [SBT_BQ_PUSH_W-1:0] bp_push;
  wire [Lanes*SBT_BP_W-1:0] bp_data;
  wire fe_idle;
  wire fe_idle_pipe;
  wire [31:0] ovf_count_gray;

  always #1 clk_core = ~clk_core;

  sbt_frontend u_dut (.*);

  // RECORDS
  typedef struct {
    logic [63:0] start;
    logic [5:0]  size;
    logic [3:0]  kind;
    logic        taken;
    logic [63:0] target;
    logic [1:0]  priv;
    logic [31:0] context_id;
    logic [6:0]  cause;
  } record_t;

  typedef struct {
    logic [2:0]  barrier;
    logic [63:0] addr;
    logic [63:0] time_value;
    logic [31:0] context_id;
    logic [15:0] jcnt;
    logic [6:0]  cause;
    logic [3:0]  reason;
    logic [1:0]  priv;
  } payload_t;

  typedef struct {
    logic [1:0]  block;
    logic [4:0]  offset;
    bit          store;
    logic [63:0] addr;
  } item_t;

  function automatic item_t access (logic [1:0] block, logic [4:0] offset, bit store,
                                    logic [63:0] addr);
    item_t result;
    result.block  = block;
    result.offset = offset;
    result.store  = store;
    result.addr   = addr;
    return result;
  endfunction

  function automatic record_t block(logic [63:0] start, logic [5:0] size, logic [3:0] kind,
                                    logic taken, logic [63:0] target, logic [1:0] priv,
                                    logic [31:0] context_id);
    record_t result;
    result.start = start;
    result.size = size;
    result.kind = kind;
    result.taken = taken;
    result.target = target;
    result.priv = priv;
    result.context_id = context_id;
    result.cause = '0;
    return result;
  endfunction

  function automatic record_t trap(logic [63:0] epc, logic [63:0] handler, logic [6:0] cause,
                                   logic [1:0] priv, logic [31:0] context_id);
    record_t result;
    result = block(epc, 6'd0, KindTrap, 1'b0, handler, priv, context_id);
    result.cause = cause;
    return result;
  endfunction

  function automatic logic [SBT_ML_W-1:0] ctl(bit map_bit, bit value, bit pmap, bit map,
                                              logic [2:0] barrier, logic [1:0] tgt, bit tsel);
    logic [SBT_ML_W-1:0] result;
    result = '0;
    result[SBT_ML_BIT] = map_bit;
    result[SBT_ML_VALUE] = value;
    result[SBT_ML_PMAP] = pmap;
    result[SBT_ML_MAP] = map;
    result[SBT_ML_BARRIER+:3] = barrier;
    result[SBT_ML_TGT+:2] = tgt;
    result[SBT_ML_TSEL] = tsel;
    return result;
  endfunction

  function automatic payload_t payload(
      logic [2:0] barrier, logic [63:0] addr, logic [63:0] time_value, logic [31:0] context_id,
      logic [15:0] jcnt, logic [6:0] cause, logic [3:0] reason, logic [1:0] priv);
    payload_t result;
    result.barrier = barrier;
    result.addr = addr;
    result.time_value = time_value;
    result.context_id = context_id;
    result.jcnt = jcnt;
    result.cause = cause;
    result.reason = reason;
    result.priv = priv;
    return result;
  endfunction

  // EXPECTATIONS AND QUEUE MODEL
  logic [SBT_ME_W-1:0] expected_entries[$];
  payload_t expected_payloads[$];
  bit drain = 1'b1;
  int entry_count;
  int payload_count;
  int checks;
  int errors;
  int passed;
  int failed;
  int scenario_errors;
  logic [63:0] group_time;

  task automatic expect_entry(logic [SBT_ML_W-1:0] lane0, logic [SBT_ML_W-1:0] lane1,
                              logic [SBT_ML_W-1:0] lane2, logic [SBT_ML_W-1:0] lane3,
                              logic [31:0] map, logic [4:0] map_count, logic [63:0] target0,
                              logic [63:0] target1, bit flush);
    logic [SBT_ME_W-1:0] entry;
    entry = '0;
    entry[SBT_ME_LANES+0*SBT_ML_W+:SBT_ML_W] = lane0;
    entry[SBT_ME_LANES+1*SBT_ML_W+:SBT_ML_W] = lane1;
    entry[SBT_ME_LANES+2*SBT_ML_W+:SBT_ML_W] = lane2;
    entry[SBT_ME_LANES+3*SBT_ML_W+:SBT_ML_W] = lane3;
    entry[SBT_ME_MAP+:SBT_MAP_W] = map;
    entry[SBT_ME_MAP_COUNT+:5] = map_count;
    entry[SBT_ME_TARGET0+:64] = target0;
    entry[SBT_ME_TARGET1+:64] = target1;
    entry[SBT_ME_FLUSH] = flush;
    expected_entries.push_back(entry);
  endtask

  task automatic fail(string text);
    errors++;
    scenario_errors++;
    if (errors <= 30) $display("MISMATCH t=%0t %s", $time, text);
  endtask

  task automatic check_entry();
    logic [SBT_ME_W-1:0] expected;
    checks++;
    if (expected_entries.size() == 0) begin
      fail($sformatf("unexpected entry %h", me_entry));
      return;
    end
    expected = expected_entries.pop_front();
    if (me_entry !== expected) begin
      fail($sformatf("entry %0d\n  expected %h\n  observed %h", entry_count, expected, me_entry));
    end
    entry_count++;
  endtask

  // Only the fields the payload's packet carries are compared.
  task automatic check_payload(logic [SBT_BP_W-1:0] observed);
    payload_t expected;
    bit carries_sync;
    checks++;
    if (expected_payloads.size() == 0) begin
      fail($sformatf("unexpected payload %h", observed));
      return;
    end
    expected = expected_payloads.pop_front();
    carries_sync = expected.barrier == BarSync || expected.barrier == BarTrap;
    if (observed[SBT_BP_ADDR+:64] !== expected.addr ||
        observed[SBT_BP_JCNT+:16] !== expected.jcnt ||
        observed[SBT_BP_REASON+:4] !== expected.reason ||
        (carries_sync && (observed[SBT_BP_TIME+:64] !== expected.time_value ||
                          observed[SBT_BP_CONTEXT+:32] !== expected.context_id ||
                          observed[SBT_BP_PRIV+:2] !== expected.priv)) ||
        (expected.barrier == BarTrap && observed[SBT_BP_CAUSE+:7] !== expected.cause)) begin
      fail($sformatf(
           "payload %0d: expected addr %h time %0d context_id %h jcnt %0d cause %h reason %0d priv %0d",
           payload_count,
           expected.addr,
           expected.time_value,
           expected.context_id,
           expected.jcnt,
           expected.cause,
           expected.reason,
           expected.priv
           ));
      $display("  observed addr %h time %0d context_id %h jcnt %0d cause %h reason %0d priv %0d",
               observed[SBT_BP_ADDR+:64], observed[SBT_BP_TIME+:64], observed[SBT_BP_CONTEXT+:32],
               observed[SBT_BP_JCNT+:16], observed[SBT_BP_CAUSE+:7], observed[SBT_BP_REASON+:4],
               observed[SBT_BP_PRIV+:2]);
    end
    payload_count++;
  endtask

  // DATA ENTRIES
  // The reference forms the entries from the rules of the data queue: one
  // entry a traced item of a kind the mode selects, in program order. A
  // lane's barrier goes ahead of its items, so an entry counts the barrier
  // lanes after the previous item's block up to its own, and the last entry
  // also counts those behind it. A group with barriers and no item writes
  // one count entry.
  logic [SBT_DE_W-1:0] expected_data[$];
  item_t next_items[$];
  bit loose_data;
  int data_count;
  int loose_data_entries;

  task automatic expect_data(record_t records[$], item_t items[$], logic [3:0] traced,
                             logic [3:0] barriers, logic [1:0] mode);
    logic [SBT_DE_W-1:0] entry;
    logic [63:0] pc;
    int first = 0;
    int written = 0;
    int behind = 0;
    foreach (items[index]) begin
      int ahead = 0;
      if (!traced[items[index].block]) continue;
      if (items[index].store ? !mode[1] : !mode[0]) continue;
      for (int lane = first; lane <= int'(items[index].block); lane++)
      ahead += int'(barriers[lane]);
      pc = records[items[index].block].start + 64'(items[index].offset);
      entry = '0;
      entry[SBT_DE_ADDR+:64] = items[index].addr;
      entry[SBT_DE_INDEX+:4] = pc[4:1];
      entry[SBT_DE_ITEM] = 1'b1;
      entry[SBT_DE_BEFORE+:3] = 3'(ahead);
      expected_data.push_back(entry);
      first = int'(items[index].block) + 1;
      written++;
    end
    for (int lane = first; lane < Lanes; lane++) behind += int'(barriers[lane]);
    if (written == 0 && behind != 0) begin
      entry = '0;
      entry[SBT_DE_AFTER+:3] = 3'(behind);
      expected_data.push_back(entry);
    end else if (written != 0) begin
      expected_data[$][SBT_DE_AFTER+:3] = 3'(behind);
    end
  endtask

  // A marker or a group without records that writes n barriers
  task automatic expect_count_entry(int barriers);
    logic [SBT_DE_W-1:0] entry;
    entry = '0;
    entry[SBT_DE_AFTER+:3] = 3'(barriers);
    expected_data.push_back(entry);
  endtask

  // The address and index of a count entry carry nothing.
  task automatic check_data(logic [SBT_DE_W-1:0] observed);
    logic [SBT_DE_W-1:0] expected;
    logic [SBT_DE_W-1:0] mask;
    checks++;
    if (expected_data.size() == 0) begin
      fail($sformatf("unexpected data entry %h", observed));
      return;
    end
    expected = expected_data.pop_front();
    mask = '1;
    if (!expected[SBT_DE_ITEM]) mask[SBT_DE_INDEX+:4] = '0;
    if (!expected[SBT_DE_ITEM]) mask[SBT_DE_ADDR+:64] = '0;
    if ((observed & mask) !== (expected & mask)) begin
      fail($sformatf(
           "data entry %0d\n  expected item %0d addr %h index %0d before %0d after %0d",
           data_count,
           expected[SBT_DE_ITEM],
           expected[SBT_DE_ADDR+:64],
           expected[SBT_DE_INDEX+:4],
           expected[SBT_DE_BEFORE+:3],
           expected[SBT_DE_AFTER+:3]
           ));
      $display("  observed item %0d addr %h index %0d before %0d after %0d", observed[SBT_DE_ITEM],
               observed[SBT_DE_ADDR+:64], observed[SBT_DE_INDEX+:4], observed[SBT_DE_BEFORE+:3],
               observed[SBT_DE_AFTER+:3]);
    end
    data_count++;
  endtask

  // CYCLE
  // Outputs are read in the middle of the cycle in which the queues write
  // them. A take follows the queue's occupancy, so it never runs ahead of
  // the entries written. With late_takes set, a take reaches the front end
  // a cycle after its pop, as it does through the back-end unit's register.
  // A pop budget below zero is unlimited.
  int main_fill;
  int barrier_fill;
  bit late_takes;
  int main_pops_left = -1;
  int barrier_pops_left = -1;
  bit main_pop;
  bit barrier_pop;
  bit main_pop_late;
  bit barrier_pop_late;
  int idle_while_held;
  bit loose;
  bit stall_mode;
  int loose_entries;
  int loose_payloads;
  bit honour_stall;
  int stall_age;
  int longest_stall;
  int data_fill;
  int data_rate = SBT_DQ_BANKS;
  bit data_drain = 1'b1;
  int data_pop;
  int data_pop_late;

  task automatic step(record_t records[$]);
    @(negedge clk_core);
    // The core may present in the two cycles after it sees stall.
    stall_age = stall ? stall_age + 1 : 0;
    if (stall_age > longest_stall) longest_stall = stall_age;
    if (honour_stall && stall_age > 2) records.delete();
    if (records.size() == 0) next_items.delete();
    if (loose) begin
      loose_entries += int'(me_push);
      loose_payloads += int'(bp_push);
    end else begin
      if (me_push) check_entry();
      for (int slot = 0; slot < int'(bp_push); slot++) begin
        check_payload(bp_data[slot*SBT_BP_W+:SBT_BP_W]);
      end
    end
    if (stall && !stall_mode) fail("stall raised without stall mode");
    checks++;
    if (dq_push > 3'd4) fail($sformatf("%0d data entries in one cycle", dq_push));
    if (loose_data) begin
      loose_data_entries += int'(dq_push);
    end else begin
      for (int slot = 0; slot < int'(dq_push) && slot < SBT_DQ_BANKS; slot++) begin
        check_data(dq_data[slot*SBT_DE_W+:SBT_DE_W]);
      end
    end

    // The front end is idle only once every entry it wrote is taken back.
    if (fe_idle && (main_fill != 0 || barrier_fill != 0 || evq_take || bq_take)) idle_while_held++;
    if (fe_idle && (data_fill != 0 || dq_take != 0)) idle_while_held++;

    main_pop = drain && main_fill > 0 && main_pops_left != 0;
    barrier_pop = drain && barrier_fill > 0 && barrier_pops_left != 0;
    if (main_pop && main_pops_left > 0) main_pops_left--;
    if (barrier_pop && barrier_pops_left > 0) barrier_pops_left--;
    evq_take = late_takes ? main_pop_late : main_pop;
    bq_take = late_takes ? barrier_pop_late : barrier_pop;
    main_pop_late = main_pop;
    barrier_pop_late = barrier_pop;
    main_fill += int'(me_push) - int'(main_pop);
    barrier_fill += int'(bp_push) - int'(barrier_pop);
    checks++;
    if (main_fill > SBT_EVQ_DEPTH) fail($sformatf("main queue holds %0d entries", main_fill));
    if (barrier_fill > SBT_BQ_DEPTH)
      fail($sformatf("barrier queue holds %0d payloads", barrier_fill));

    data_pop = data_drain ? ((data_fill < data_rate) ? data_fill : data_rate) : 0;
    dq_take = 3'(late_takes ? data_pop_late : data_pop);
    data_pop_late = data_pop;
    data_fill += int'(dq_push) - data_pop;
    if (data_fill > SBT_DQ_DEPTH) fail($sformatf("data queue holds %0d entries", data_fill));

    // The timestamp is taken as the group leaves admission, four cycles on.
    time_count = time_count + 1;
    group_time = time_count + 64'd4;
    rt_valid = '0;
    rt_start = '0;
    rt_size = '0;
    rt_kind = '0;
    rt_taken = '0;
    rt_target = '0;
    rt_priv = '0;
    rt_context = '0;
    rt_cause = '0;
    foreach (records[lane]) begin
      rt_valid[lane] = 1'b1;
      rt_start[lane*64+:64] = records[lane].start;
      rt_count[lane*4+:4] = (records[lane].kind == KindTrap) ? 4'd0 : 4'd1;
      rt_size[lane*6+:6] = records[lane].size;
      rt_kind[lane*4+:4] = records[lane].kind;
      rt_taken[lane] = records[lane].taken;
      rt_target[lane*64+:64] = records[lane].target;
      rt_priv[lane*2+:2] = records[lane].priv;
      rt_context[lane*32+:32] = records[lane].context_id;
      rt_cause[lane*7+:7] = records[lane].cause;
    end
    mr_valid  = '0;
    mr_block  = '0;
    mr_offset = '0;
    mr_store  = '0;
    mr_addr   = '0;
    foreach (next_items[index]) begin
      mr_valid[index] = 1'b1;
      mr_block[index*2+:2] = next_items[index].block;
      mr_offset[index*5+:5] = next_items[index].offset;
      mr_store[index] = next_items[index].store;
      mr_addr[index*64+:64] = next_items[index].addr;
    end
    next_items.delete();
  endtask

  task automatic idle(int cycles);
    record_t none[$];
    repeat (cycles) step(none);
  endtask

  task automatic enable(logic [6:0] va, int bmap, int ras, logic [3:0] priv_mask = 4'hf,
                        bit stall_enable = 1'b0, logic [6:0] data_config = '0);
    cfg_data = data_config;
    cfg_hart = '0;
    cfg_hart[6:0] = va;
    cfg_hart[12:7] = 6'(bmap);
    cfg_hart[23:18] = 6'(ras);
    cfg_hart[27:24] = priv_mask;
    cfg_hart[28] = stall_enable;
    hart_enable = 1'b1;
    idle(4);
  endtask

  task automatic disable_hart();
    hart_enable = 1'b0;
    idle(16);
  endtask

  task automatic finish_scenario(string name);
    idle(12);
    if (expected_entries.size() != 0) begin
      fail($sformatf("%s: %0d entries never written", name, expected_entries.size()));
      expected_entries.delete();
    end
    if (expected_payloads.size() != 0) begin
      fail($sformatf("%s: %0d payloads never written", name, expected_payloads.size()));
      expected_payloads.delete();
    end
    if (expected_data.size() != 0) begin
      fail($sformatf("%s: %0d data entries never written", name, expected_data.size()));
      expected_data.delete();
    end
    if (scenario_errors == 0) begin
      passed++;
      $display("frontend: %s ok", name);
    end else begin
      failed++;
      $display("frontend: %s FAILED", name);
    end
    scenario_errors = 0;
  endtask

  // DECISIONS AND CHARGES
  // Read from the admission stage, to check what it decided and charged
  // against what the scenario expects.
  int drops;
  int untraced_admits;
  int untraced_drops;
  int ovf_marks;
  int bq_charged;
  int charges[$];

  always @(posedge clk_core) begin
    if (rst_core_n && !fabric_reset) begin
      if (u_dut.u_ingress.sbt_ing_drop_s4) drops++;
      if (u_dut.u_ingress.sbt_ing_present_s4 && u_dut.u_ingress.sbt_ing_untraced_s4) begin
        if (u_dut.u_ingress.sbt_ing_admit_s4) untraced_admits++;
        if (u_dut.u_ingress.sbt_ing_drop_s4) untraced_drops++;
      end
      if (u_dut.u_ingress.sbt_ing_mark_ovf_s4) ovf_marks++;
      if (u_dut.u_ingress.sbt_ing_bq_charge_s4 != 0) begin
        bq_charged += int'(u_dut.u_ingress.sbt_ing_bq_charge_s4);
        charges.push_back(int'(u_dut.u_ingress.sbt_ing_bq_charge_s4));
      end
    end
  end

  task automatic expect_count(string what, int observed, int expected);
    checks++;
    if (observed != expected) fail($sformatf("%s: %0d, expected %0d", what, observed, expected));
  endtask

  // COMMON GROUPS AND EXPECTATIONS
  typedef record_t record_queue_t[$];

  task automatic expect_sync(logic [63:0] addr, logic [31:0] context_id, logic [3:0] reason,
                             logic [1:0] priv);
    expect_entry(ctl(0, 0, 0, 0, BarSync, TgtNone, 0), '0, '0, '0, '0, '0, '0, '0, 1'b0);
    expected_payloads.push_back(payload(
                                BarSync, addr, group_time, context_id, 16'd0, 7'd0, reason, priv));
  endtask

  task automatic expect_stop(logic [63:0] addr);
    expect_entry(ctl(0, 0, 0, 0, BarStop, TgtNone, 0), '0, '0, '0, '0, '0, '0, '0, 1'b1);
    expected_payloads.push_back(payload(BarStop, addr, '0, '0, 16'd0, 7'd0, 4'd0, 2'd0));
  endtask

  task automatic expect_indirect(logic [63:0] target);
    expect_entry(ctl(0, 0, 0, 0, BarNone, TgtIndirect, 0), '0, '0, '0, '0, '0, target, '0, 1'b0);
  endtask

  // One plain block as a group of its own
  task automatic step_block(logic [63:0] start, logic [5:0] size, logic [1:0] priv,
                            logic [31:0] context_id);
    record_t group[$];
    group = '{block(start, size, KindNone, 1'b0, '0, priv, context_id)};
    step(group);
  endtask

  // A plain block that opens the trace with a SYNC
  task automatic sync_block(logic [63:0] start, logic [5:0] size, logic [1:0] priv,
                            logic [31:0] context_id, logic [3:0] reason);
    step_block(start, size, priv, context_id);
    expect_sync(start, context_id, reason, priv);
  endtask

  // An indirect jump and the direct jump at its target
  function automatic record_queue_t jump_pair(logic [63:0] base, logic [31:0] context_id);
    return
    '{
        block(base, 6'd4, KindIjump, 1'b0, base + 64'h40, 2'd0, context_id),
        block(base + 64'h40, 6'd4, KindJump, 1'b0, base + 64'h100, 2'd0, context_id)
    }
    ;
  endfunction

  // Four blocks that each write a payload, two of them from trap records
  function automatic record_queue_t two_trap_group(logic [63:0] base);
    return
    '{
        block(base, 6'd8, KindBranch, 1'b0, base + 64'h40, 2'd0, 32'h77),
        trap(base + 64'h8, base + 64'h80, 7'h08, 2'd3, 32'h78),
        block(base + 64'h80, 6'd4, KindNone, 1'b0, '0, 2'd3, 32'h79),
        trap(base + 64'h84, base + 64'h90, 7'h09, 2'd3, 32'h78)
    }
    ;
  endfunction

  // LOOSE SESSIONS
  // Entries and payloads are counted rather than checked one by one.
  task automatic start_stall_mode(int limit, bit late);
    cfg_stall_limit = 16'(limit);
    enable(Va48, 8, 0, 4'hf, 1'b1);
    loose = 1'b1;
    stall_mode = 1'b1;
    honour_stall = 1'b1;
    late_takes = late;
    longest_stall = 0;
  endtask

  task automatic start_late_takes();
    enable(Va48, 32, 0);
    loose = 1'b1;
    late_takes = 1'b1;
    drain = 1'b0;
  endtask

  // The take that completes the marker's credits must bring it within a
  // few cycles.
  task automatic expect_marker_after_take(string what, int marks_before);
    int wait_cycles = 0;
    while (ovf_marks == marks_before && wait_cycles < 12) begin
      idle(1);
      wait_cycles++;
    end
    expect_count(what, ovf_marks - marks_before, 1);
    checks++;
    if (wait_cycles > 4) fail($sformatf("marker came %0d cycles after the take", wait_cycles));
  endtask

  // Takes without limit, then the session is closed and left to drain.
  task automatic release_takes();
    main_pops_left = -1;
    barrier_pops_left = -1;
    idle(40);
    disable_hart();
    idle(20);
  endtask

  task automatic finish_loose(string name);
    loose = 1'b0;
    loose_data = 1'b0;
    data_rate = SBT_DQ_BANKS;
    data_drain = 1'b1;
    late_takes = 1'b0;
    stall_mode = 1'b0;
    honour_stall = 1'b0;
    cfg_stall_limit = 16'd1024;
    finish_scenario(name);
  endtask

  // SCENARIOS
  // Expectations come from the packet format and the encoder notes: the
  // packet order in a group, the PMAP and JCOUNT ahead of each barrier, the
  // map fill, the return stack and the entry and payload layouts.
  task automatic empty_session();
    enable(Va48, 32, 8);
    expect_entry('0, '0, '0, '0, '0, '0, '0, '0, 1'b1);
    disable_hart();
    finish_scenario("stop marker with no open trace");
  endtask

  task automatic first_sync();
    enable(Va48, 32, 8);
    sync_block(64'h1000, 6'd8, 2'd3, 32'h11, ReasonRestart);
    finish_scenario("restart sync at the first traced block");
  endtask

  // Branch taken, direct jump, then a trap: PMAP of one bit, JCOUNT of one,
  // and the handler (bit 47 set, so sign-extended) in the first target slot.
  task automatic trap_record();
    record_t group[$];
    group = '{
        block(64'h1008, 6'd4, KindBranch, 1'b1, 64'h1100, 2'd3, 32'h11),
        block(64'h1100, 6'd4, KindJump, 1'b0, 64'h1200, 2'd3, 32'h11),
        trap(64'h1200, 64'h0000_8000_0000_0100, 7'h0b, 2'd3, 32'h11)
    };
    step(group);
    expect_entry(ctl(1, 1, 0, 0, BarNone, TgtNone, 0), '0, ctl(0, 0, 1, 0, BarTrap, TgtNone, 0), '0,
                 32'h1, 5'd1, 64'hffff_8000_0000_0100, '0, 1'b0);
    expected_payloads.push_back(payload(
                                BarTrap, 64'h1200, group_time, 32'h11, 16'd1, 7'h0b, 4'd0, 2'd3));

    // The handler block sends nothing and takes no entry.
    step_block(64'hffff_8000_0000_0100, 6'd16, 2'd3, 32'h11);
    finish_scenario("trap record");
  endtask

  task automatic context_change();
    record_t group[$];
    group = '{
        block(64'hffff_8000_0000_0110, 6'd4, KindBranch, 1'b1, 64'h2000, 2'd3, 32'h11),
        block(64'h2000, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h22)
    };
    step(group);
    expect_entry(ctl(1, 1, 0, 0, BarNone, TgtNone, 0), ctl(0, 0, 1, 0, BarSync, TgtNone, 0), '0, '0,
                 32'h1, 5'd1, '0, '0, 1'b0);
    expected_payloads.push_back(
        payload(BarSync, 64'h2000, group_time, 32'h22, 16'd0, 7'd0, ReasonContext, 2'd0));
    finish_scenario("context change");
  endtask

  // A call and its return in one group hit through the in-group forwarding.
  // The second return meets the empty stack and needs an address, and a
  // later return to the wrong address adds a 0 bit and an address.
  task automatic return_stack();
    record_t group[$];
    group = '{
        block(64'h2008, 6'd8, KindCall, 1'b0, 64'h3000, 2'd0, 32'h22),
        block(64'h3000, 6'd12, KindReturn, 1'b0, 64'h2010, 2'd0, 32'h22),
        block(64'h2010, 6'd4, KindReturn, 1'b0, 64'h4000, 2'd0, 32'h22)
    };
    step(group);
    expect_entry('0, ctl(1, 1, 0, 0, BarNone, TgtRef, 0), ctl(0, 0, 0, 0, BarNone, TgtAddr, 1), '0,
                 '0, '0, 64'h2010, 64'h4000, 1'b0);

    group = '{
        block(64'h4000, 6'd4, KindCall, 1'b0, 64'h5000, 2'd0, 32'h22),
        block(64'h5000, 6'd4, KindReturn, 1'b0, 64'h4444, 2'd0, 32'h22)
    };
    step(group);
    expect_entry('0, ctl(1, 0, 0, 0, BarNone, TgtAddr, 0), '0, '0, '0, '0, 64'h4444, '0, 1'b0);
    finish_scenario("return stack hit and miss");
  endtask

  // The map holds 1 then 0 from the returns, and the two branches add 1
  // and 0, so the PMAP ahead of lane 2 carries four bits, 0101.
  task automatic pmap_lane_two();
    record_t group[$];
    group = '{
        block(64'h4444, 6'd4, KindBranch, 1'b1, 64'h4500, 2'd0, 32'h22),
        block(64'h4500, 6'd4, KindBranch, 1'b0, 64'h4600, 2'd0, 32'h22),
        block(64'h4504, 6'd4, KindNone, 1'b0, '0, 2'd0, 32'h33),
        block(64'h4508, 6'd4, KindBranch, 1'b1, 64'h4600, 2'd0, 32'h33)
    };
    step(group);
    expect_entry(ctl(1, 1, 0, 0, BarNone, TgtNone, 0), ctl(1, 0, 0, 0, BarNone, TgtNone, 0), ctl(
                 0, 0, 1, 0, BarSync, TgtNone, 0), ctl(1, 1, 0, 0, BarNone, TgtNone, 0), 32'h5,
                 5'd4, '0, '0, 1'b0);
    expected_payloads.push_back(
        payload(BarSync, 64'h4504, group_time, 32'h33, 16'd0, 7'd0, ReasonContext, 2'd0));
    finish_scenario("PMAP flushed by a barrier in lane 2");
  endtask

  // An indirect jump takes the first slot, so the trap's handler takes the
  // second. The PMAP holds the one bit left by lane 3 above.
  task automatic trap_second_slot();
    record_t group[$];
    group = '{
        block(64'h4600, 6'd4, KindIjump, 1'b0, 64'h4700, 2'd0, 32'h33),
        trap(64'h4700, 64'h9000, 7'h47, 2'd3, 32'h33)
    };
    step(group);
    expect_entry(ctl(0, 0, 0, 0, BarNone, TgtIndirect, 0), ctl(0, 0, 1, 0, BarTrap, TgtNone, 1), '0,
                 '0, 32'h1, 5'd1, 64'h4700, 64'h9000, 1'b0);
    expected_payloads.push_back(payload(
                                BarTrap, 64'h4700, group_time, 32'h33, 16'd0, 7'h47, 4'd0, 2'd3));
    finish_scenario("trap handler in the second target slot");
  endtask

  // Every lane carries a barrier, so four payloads are written in lane
  // order. The jump after the lane 1 sync is counted for the trap. The next
  // group returns to the old context with a PMAP of lane 3's bit.
  task automatic four_barriers();
    record_t group[$];
    logic [63:0] four_time;
    group = '{
        block(64'h9000, 6'd4, KindNone, 1'b0, '0, 2'd0, 32'h40),
        block(64'h9004, 6'd4, KindJump, 1'b0, 64'h9100, 2'd0, 32'h41),
        trap(64'h9100, 64'ha000, 7'h02, 2'd3, 32'h42),
        block(64'ha000, 6'd4, KindBranch, 1'b1, 64'ha100, 2'd1, 32'h43)
    };
    step(group);
    four_time = group_time;
    expect_entry(ctl(0, 0, 0, 0, BarSync, TgtNone, 0), ctl(0, 0, 0, 0, BarSync, TgtNone, 0), ctl(
                 0, 0, 0, 0, BarTrap, TgtNone, 0), ctl(1, 1, 0, 0, BarSync, TgtNone, 0), '0, '0,
                 64'ha000, '0, 1'b0);
    expected_payloads.push_back(
        payload(BarSync, 64'h9000, four_time, 32'h40, 16'd0, 7'd0, ReasonContext, 2'd0));
    expected_payloads.push_back(
        payload(BarSync, 64'h9004, four_time, 32'h41, 16'd0, 7'd0, ReasonContext, 2'd0));
    expected_payloads.push_back(payload(
                                BarTrap, 64'h9100, four_time, 32'h42, 16'd1, 7'h02, 4'd0, 2'd3));
    expected_payloads.push_back(
        payload(BarSync, 64'ha000, four_time, 32'h43, 16'd0, 7'd0, ReasonContext, 2'd1));

    step_block(64'ha100, 6'd4, 2'd0, 32'h33);
    expect_entry(ctl(0, 0, 1, 0, BarSync, TgtNone, 0), '0, '0, '0, 32'h1, 5'd1, '0, '0, 1'b0);
    expected_payloads.push_back(
        payload(BarSync, 64'ha100, group_time, 32'h33, 16'd0, 7'd0, ReasonContext, 2'd0));
    finish_scenario("four barriers in one group");
  endtask

  // With no takes, the 32 groups that each write an entry use every main
  // credit, and the next ones are dropped. Once takes resume the overflow
  // marker carries the open bit, the jump count of one and the next address
  // of the last admitted group.
  task automatic overflow();
    record_t group[$];
    logic [63:0] base;
    idle(40);
    drain = 1'b0;
    for (int index = 1; index <= SBT_EVQ_DEPTH + 8; index++) begin
      base  = 64'h10000 + 64'(index) * 64'h100;
      group = jump_pair(base, 32'h33);
      if (index == 1) begin
        group.push_front(block(base - 64'h10, 6'd4, KindBranch, 1'b0, 64'h0, 2'd0, 32'h33));
      end
      step(group);
      if (index == 1) begin
        expect_entry(ctl(1, 0, 0, 0, BarNone, TgtNone, 0), ctl(0, 0, 0, 0, BarNone, TgtIndirect, 0),
                     '0, '0, '0, '0, base + 64'h40, '0, 1'b0);
      end else if (index <= SBT_EVQ_DEPTH) begin
        expect_indirect(base + 64'h40);
      end
    end
    idle(8);
    drain = 1'b1;
    expect_entry(ctl(0, 0, 1, 0, BarOvf, TgtNone, 0), '0, '0, '0, 32'h0, 5'd1, '0, '0, 1'b0);
    expected_payloads.push_back(
        payload(
        BarOvf, 64'h10000 + 64'(SBT_EVQ_DEPTH + 1) * 64'h100, '0, '0, 16'd1, 7'd0, 4'd0, 2'd0));
    idle(60);
    if (ovf_count_gray !== 32'd1) fail($sformatf("overflow count %h", ovf_count_gray));

    sync_block(64'h30000, 6'd4, 2'd0, 32'h33, ReasonOverflow);
    finish_scenario("overflow marker after a drop");
  endtask

  // A 0 bit and a direct jump are left open, so the stop marker carries a
  // PMAP of one 0 bit, a JCOUNT of one and the jump's target.
  task automatic flush_open_trace();
    record_t group[$];
    group = '{
        block(64'h30004, 6'd4, KindBranch, 1'b0, 64'h0, 2'd0, 32'h33),
        block(64'h30008, 6'd4, KindJump, 1'b0, 64'h30100, 2'd0, 32'h33)
    };
    step(group);
    expect_entry(ctl(0, 0, 1, 0, BarStop, TgtNone, 0), '0, '0, '0, 32'h0, 5'd1, '0, '0, 1'b1);
    expected_payloads.push_back(payload(BarStop, 64'h30100, '0, '0, 16'd1, 7'd0, 4'd0, 2'd0));
    idle(4);
    disable_hart();
    finish_scenario("flush with an open map and jump count");
  endtask

  // BMAP=1 closes a map at every bit, so all four lanes carry MAP and the
  // entry keeps the first one. VA 39 sign-extends the return's target.
  task automatic bmap_one();
    record_t group[$];
    enable(Va39, 1, 0);
    sync_block(64'h100, 6'd4, 2'd1, 32'h44, ReasonEnable);

    group = '{
        block(64'h104, 6'd4, KindBranch, 1'b1, 64'h200, 2'd1, 32'h44),
        block(64'h200, 6'd4, KindBranch, 1'b0, 64'h300, 2'd1, 32'h44),
        block(64'h204, 6'd4, KindBranch, 1'b1, 64'h300, 2'd1, 32'h44),
        block(64'h300, 6'd4, KindBranch, 1'b1, 64'h400, 2'd1, 32'h44)
    };
    step(group);
    expect_entry(ctl(1, 1, 0, 1, BarNone, TgtNone, 0), ctl(1, 0, 0, 1, BarNone, TgtNone, 0), ctl(
                 1, 1, 0, 1, BarNone, TgtNone, 0), ctl(1, 1, 0, 1, BarNone, TgtNone, 0), 32'h1,
                 5'd0, '0, '0, 1'b0);

    group = '{block(64'h400, 6'd4, KindReturn, 1'b0, 64'h0000_0040_0000_0000, 2'd1, 32'h44)};
    step(group);
    expect_entry(ctl(0, 0, 0, 0, BarNone, TgtAddr, 0), '0, '0, '0, '0, '0, 64'hffff_ffc0_0000_0000,
                 '0, 1'b0);

    expect_stop(64'hffff_ffc0_0000_0000);
    idle(4);
    disable_hart();
    finish_scenario("BMAP=1 with four branches in one group");
  endtask

  // Three recoveries with the trace open. Each one charges the OVF of its
  // marker and the SYNC of reason overflow of the next group, and nothing
  // else, because the first group after the marker carries no other
  // barrier.
  task automatic recoveries();
    logic [63:0] base;
    logic [63:0] last_target;
    logic [63:0] sync_start;
    int charged_before;
    int written_before;
    int drops_before;
    enable(Va48, 32, 0);
    sync_block(64'h60000, 6'd4, 2'd0, 32'h70, ReasonEnable);
    for (int round = 0; round < 3; round++) begin
      idle(40);
      drain = 1'b0;
      drops_before = drops;
      for (int index = 1; index <= SBT_EVQ_DEPTH + 6; index++) begin
        base = 64'h100000 * 64'(round + 1) + 64'(index) * 64'h100;
        step(jump_pair(base, 32'h70));
        if (index <= SBT_EVQ_DEPTH) begin
          expect_indirect(base + 64'h40);
          last_target = base + 64'h100;
        end
      end
      idle(8);
      expect_count("groups dropped in the overflow", drops - drops_before, 6);
      charged_before = bq_charged;
      written_before = payload_count + int'(expected_payloads.size());
      drain = 1'b1;
      expect_entry(ctl(0, 0, 0, 0, BarOvf, TgtNone, 0), '0, '0, '0, '0, '0, '0, '0, 1'b0);
      expected_payloads.push_back(payload(BarOvf, last_target, '0, '0, 16'd1, 7'd0, 4'd0, 2'd0));
      idle(50);
      sync_start = 64'h500000 + 64'(round) * 64'h1000;
      sync_block(sync_start, 6'd4, 2'd0, 32'h70, ReasonOverflow);
      idle(8);
      expect_count("payloads charged for a recovery", bq_charged - charged_before, 2);
      expect_count("payloads expected for a recovery",
                   payload_count + int'(expected_payloads.size()) - written_before, 2);
    end
    expect_stop(sync_start + 64'h4);
    disable_hart();
    finish_scenario("three recoveries each charge OVF and the overflow sync");
  endtask

  // User-only filter. The main queue is filled while user code is traced,
  // and kernel groups then arrive with no credit left. They trace nothing,
  // so they are admitted and never dropped, also during the drop that a
  // user group starts. The marker after a drop with the trace closed sends
  // nothing, and the next user block takes the SYNC of reason overflow.
  task automatic filtered_without_credit();
    record_t group[$];
    record_t kernel[$];
    logic [63:0] base;
    logic [63:0] last_target;
    int drops_before;
    int untraced_before;
    int marks_before;
    enable(Va48, 32, 0, 4'b0001);
    drain = 1'b0;
    drops_before = drops;
    untraced_before = untraced_admits;
    marks_before = ovf_marks;
    sync_block(64'h40000, 6'd8, 2'd0, 32'h55, ReasonEnable);
    for (int index = 1; index <= SBT_EVQ_DEPTH - 2; index++) begin
      base  = 64'h40000 + 64'(index) * 64'h100;
      group = '{block(base, 6'd4, KindIjump, 1'b0, base + 64'h80, 2'd0, 32'h55)};
      step(group);
      expect_indirect(base + 64'h80);
      last_target = base + 64'h80;
    end

    // The first kernel group closes the trace with the last main credit.
    kernel = '{block(64'h80000, 6'd16, KindNone, 1'b0, '0, 2'd1, 32'h55)};
    step(kernel);
    expect_entry(ctl(0, 0, 0, 0, BarStop, TgtNone, 0), '0, '0, '0, '0, '0, '0, '0, 1'b0);
    expected_payloads.push_back(payload(BarStop, last_target, '0, '0, 16'd0, 7'd0, 4'd0, 2'd0));
    repeat (5) step(kernel);
    group = '{block(64'h41000, 6'd4, KindNone, 1'b0, '0, 2'd0, 32'h55)};
    step(group);
    repeat (3) step(kernel);
    step(group);
    step(kernel);
    idle(8);
    expect_count("user groups dropped", drops - drops_before, 2);
    expect_count("kernel groups dropped", untraced_drops, 0);
    expect_count("kernel groups admitted without credit", untraced_admits - untraced_before, 9);

    drain = 1'b1;
    idle(20);
    expect_count("overflow markers", ovf_marks - marks_before, 1);
    sync_block(64'h42000, 6'd4, 2'd0, 32'h55, ReasonOverflow);
    expect_stop(64'h42004);
    idle(4);
    disable_hart();
    finish_scenario("filtered groups admitted without credit and never dropped");
  endtask

  // A context change and a trap in one group charge two payloads. The next
  // groups follow back to back, so lane 0 is judged against the last
  // context the group before left, once equal and once changed.
  task automatic context_and_trap();
    record_t group[$];
    int charges_before;
    enable(Va48, 32, 0);
    charges_before = charges.size();
    sync_block(64'h5000, 6'd8, 2'd0, 32'h60, ReasonEnable);

    group = '{
        block(64'h5008, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h60),
        block(64'h5010, 6'd4, KindBranch, 1'b1, 64'h5100, 2'd0, 32'h61),
        trap(64'h5100, 64'h9000, 7'h08, 2'd3, 32'h62),
        block(64'h9000, 6'd16, KindNone, 1'b0, '0, 2'd3, 32'h62)
    };
    step(group);
    expect_entry('0, ctl(1, 1, 0, 0, BarSync, TgtNone, 0), ctl(0, 0, 1, 0, BarTrap, TgtNone, 0), '0,
                 32'h1, 5'd1, 64'h9000, '0, 1'b0);
    expected_payloads.push_back(
        payload(BarSync, 64'h5010, group_time, 32'h61, 16'd0, 7'd0, ReasonContext, 2'd0));
    expected_payloads.push_back(payload(
                                BarTrap, 64'h5100, group_time, 32'h62, 16'd0, 7'h08, 4'd0, 2'd3));

    step_block(64'h9010, 6'd4, 2'd3, 32'h62);
    sync_block(64'h9014, 6'd4, 2'd3, 32'h63, ReasonContext);
    step_block(64'h9018, 6'd4, 2'd3, 32'h63);
    expect_stop(64'h901c);
    idle(4);
    disable_hart();
    checks++;
    if (charges.size() - charges_before != 4 || charges[charges_before] != 1 ||
        charges[charges_before+1] != 2 || charges[charges_before+2] != 1 ||
        charges[charges_before+3] != 1) begin
      fail("barrier charges of the groups are not 1, 2, 1 and the stop marker's 1");
    end
    finish_scenario("context change and trap in one group");
  endtask

  // Stall mode with two trap records in every group and no takes. Each
  // block changes context, so every lane writes a payload. The core
  // presents in the two cycles after it sees stall, and no group may be
  // dropped before STALL_LIMIT. Held past the limit, groups are dropped.
  task automatic stall_two_traps();
    record_t group[$];
    logic [63:0] base;
    int drops_before;
    start_stall_mode(200, 1'b0);
    drops_before = drops;
    for (int round = 0; round < 2; round++) begin
      drain = 1'b0;
      for (int index = 0; index < 150; index++) begin
        step(two_trap_group(64'h200000 + 64'(index) * 64'h100));
      end
      drain = 1'b1;
      idle(80);
    end
    checks++;
    if (longest_stall == 0) fail("stall never rose with no takes");
    expect_count("groups dropped while the stall held", drops - drops_before, 0);

    drain = 1'b0;
    for (int index = 0; index < 260; index++) begin
      base = 64'h300000 + 64'(index) * 64'h100;
      group = '{
          block(base, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h77),
          trap(base + 64'h8, base + 64'h80, 7'h08, 2'd3, 32'h77)
      };
      step(group);
    end
    checks++;
    if (drops == drops_before) fail("no drop with the stall held past STALL_LIMIT");
    drain = 1'b1;
    idle(80);
    disable_hart();
    idle(20);
    checks++;
    if (loose_payloads == 0 || loose_entries == 0) fail("no entries written in stall mode");
    finish_loose("stall mode with two traps a group drops nothing below the limit");
  endtask

  // DELAYED CREDIT RETURN
  // The queues' takes arrive a cycle after the pops. The expected counts
  // follow the admission rules of the interface specification: a group
  // needs a main credit and a payload credit for each barrier plus one, and
  // the overflow marker needs 2 main credits, 6 payload credits and the
  // FIFO space. A credit comes back once its take has reached the front end.

  // Every group writes one main entry and no payload, so 32 fill the queue.
  task automatic late_takes_main_full();
    record_t group[$];
    logic [63:0] base;
    int drops_before;
    int marks_before;
    start_late_takes();
    drops_before = drops;
    marks_before = ovf_marks;
    for (int index = 0; index < SBT_EVQ_DEPTH + 3; index++) begin
      base  = 64'h60000 + 64'(index) * 64'h100;
      group = '{block(base, 6'd4, KindIjump, 1'b0, base + 64'h80, 2'd0, 32'h66)};
      step(group);
    end
    idle(8);
    // The first group's enable SYNC shares its main entry.
    expect_count("groups dropped at a full main queue", drops - drops_before, 3);
    expect_count("main entries held", main_fill, SBT_EVQ_DEPTH);

    // One take leaves one credit, short of the marker's two.
    main_pops_left = 1;
    drain = 1'b1;
    idle(12);
    expect_count("overflow markers with one main credit back", ovf_marks - marks_before, 0);

    main_pops_left = 1;
    expect_marker_after_take("overflow markers with two main credits back", marks_before);

    release_takes();
    expect_count("main entries left", main_fill, 0);
    finish_loose("late takes at the full end of the main queue");
  endtask

  // Every group changes context in each of its four lanes, so it writes four
  // payloads and needs five payload credits (four and the one held back).
  // Of the 64 payload credits, 15 groups take 60 and the next are dropped.
  task automatic late_takes_barrier_full();
    record_t group[$];
    logic [63:0] base;
    int drops_before;
    int marks_before;
    int held;
    start_late_takes();
    drops_before = drops;
    marks_before = ovf_marks;
    for (int index = 0; index < 20; index++) begin
      base = 64'h70000 + 64'(index) * 64'h100;
      group = '{
          block(base, 6'd4, KindNone, 1'b0, '0, 2'd0, 32'h100 + 32'(4 * index)),
          block(base + 64'h4, 6'd4, KindNone, 1'b0, '0, 2'd0, 32'h101 + 32'(4 * index)),
          block(base + 64'h8, 6'd4, KindNone, 1'b0, '0, 2'd0, 32'h102 + 32'(4 * index)),
          block(base + 64'hc, 6'd4, KindNone, 1'b0, '0, 2'd0, 32'h103 + 32'(4 * index))
      };
      step(group);
    end
    idle(8);
    held = barrier_fill;
    expect_count("payloads held", held, 4 * 15);
    expect_count("groups dropped at a full barrier queue", drops - drops_before, 5);

    // Five payload credits are short of the marker's six.
    barrier_pops_left = 1;
    main_pops_left = 0;
    drain = 1'b1;
    idle(12);
    expect_count("overflow markers with five payload credits back", ovf_marks - marks_before, 0);

    barrier_pops_left = 1;
    expect_marker_after_take("overflow markers with six payload credits back", marks_before);

    release_takes();
    expect_count("payloads left", barrier_fill, 0);
    finish_loose("late takes at the full end of the barrier queue");
  endtask

  // The last entries and payloads of a session are held in the queues for
  // a while and then taken a cycle late, the payloads first. The front end
  // must not report idle before every take has reached it.
  task automatic late_takes_empty_end();
    int idle_before;
    idle_before = idle_while_held;
    start_late_takes();
    step_block(64'h78000, 6'd8, 2'd0, 32'h99);
    disable_hart();
    idle(20);
    checks++;
    if (fe_idle) fail("idle with the session's entries still queued");

    // Payloads first, with the main entries still held
    main_pops_left = 0;
    drain = 1'b1;
    idle(20);
    checks++;
    if (fe_idle) fail("idle with main entries still queued");
    main_pops_left = -1;
    idle(30);
    checks++;
    if (!fe_idle) fail("not idle after the last late take");
    expect_count("cycles idle while an entry was held", idle_while_held - idle_before, 0);
    finish_loose("late takes at the empty end of both queues");
  endtask

  // Stall mode with the FIFO held full: the queues drain one entry and one
  // payload every few cycles, each take a cycle late, and every group holds
  // two trap records. No group may be dropped while STALL_LIMIT holds.
  task automatic late_takes_stall();
    int drops_before;
    start_stall_mode(600, 1'b1);
    drops_before = drops;
    drain = 1'b1;
    for (int index = 0; index < 400; index++) begin
      main_pops_left = (index % 3 == 0) ? 1 : 0;
      barrier_pops_left = (index % 3 == 0) ? 2 : 0;
      step(two_trap_group(64'h400000 + 64'(index) * 64'h100));
    end
    main_pops_left = -1;
    barrier_pops_left = -1;
    checks++;
    if (longest_stall == 0) fail("stall never rose with the queues draining slowly");
    checks++;
    if (longest_stall >= 600) fail("stall reached the limit, so the case proves nothing");
    expect_count("groups dropped while the stall held", drops - drops_before, 0);
    idle(200);
    disable_hart();
    idle(20);
    finish_loose("stall with late takes and two traps a group drops nothing");
  endtask

  // DATA TRACE
  // Main entries and payloads are counted, and every data entry is checked
  // against the reference. The traced blocks and the barrier lanes of each
  // group follow from the filter and the packet order in a group. The table
  // size is 16 throughout, because the front end only passes it on.
  task automatic start_data(logic [1:0] mode, logic [3:0] priv_mask = 4'hf,
                            bit stall_enable = 1'b0);
    enable(Va48, 32, 0, priv_mask, stall_enable, 7'h40 | 7'(mode));
    loose = 1'b1;
  endtask

  task automatic data_step(record_t records[$], item_t items[$], logic [3:0] traced,
                           logic [3:0] barriers, logic [1:0] mode);
    next_items = items;
    step(records);
    expect_data(records, items, traced, barriers, mode);
  endtask

  // The disable's STOP writes one count entry.
  task automatic finish_data(string name);
    expect_count_entry(1);
    disable_hart();
    finish_loose(name);
  endtask

  // A trap record between two blocks with items. The trap record has none,
  // and the handler block's items count the TRAP ahead of them.
  task automatic data_trap();
    record_t group[$];
    item_t   items[$];
    start_data(2'd3);
    group = '{
        block(64'h1000, 6'd16, KindNone, 1'b0, '0, 2'd0, 32'h5),
        trap(64'h1010, 64'h8000, 7'h08, 2'd3, 32'h5),
        block(64'h8000, 6'd8, KindNone, 1'b0, '0, 2'd3, 32'h5)
    };
    items = '{
        access (2'd0, 5'd4, 1'b0, 64'h7000_0010),
        access (2'd0, 5'd10, 1'b1, 64'h7000_0020),
        access (2'd2, 5'd0, 1'b0, 64'hffff_9000_0000_0000),
        access (2'd2, 5'd6, 1'b1, 64'h9000_0008)
    };
    data_step(group, items, 4'b0101, 4'b0011, 2'd3);
    finish_data("data items on both sides of a trap");
  endtask

  // User-only filter. The kernel block ends the trace with a STOP, its items
  // are dropped, and the next user block opens it again with a SYNC.
  task automatic data_untraced();
    record_t group[$];
    item_t   items[$];
    start_data(2'd3, 4'b0001);
    group = '{
        block(64'h2000, 6'd8, KindJump, 1'b0, 64'h3000, 2'd0, 32'h6),
        block(64'h3000, 6'd8, KindReturn, 1'b0, 64'h2008, 2'd1, 32'h6),
        block(64'h2008, 6'd12, KindNone, 1'b0, '0, 2'd0, 32'h6)
    };
    items = '{
        access (2'd0, 5'd2, 1'b0, 64'h1_0000),
        access (2'd1, 5'd0, 1'b0, 64'h2_0000),
        access (2'd1, 5'd4, 1'b1, 64'h3_0000),
        access (2'd2, 5'd8, 1'b1, 64'h4_0000)
    };
    data_step(group, items, 4'b0101, 4'b0111, 2'd3);
    group = '{block(64'h3000, 6'd4, KindNone, 1'b0, '0, 2'd1, 32'h6)};
    items = '{access (2'd0, 5'd0, 1'b0, 64'h5_0000)};
    data_step(group, items, 4'b0000, 4'b0001, 2'd3);
    disable_hart();
    finish_loose("data items of an untraced block are dropped");
  endtask

  // The same groups traced for loads only and for stores only
  task automatic data_kinds(logic [1:0] mode, string name);
    record_t group[$];
    item_t   items[$];
    start_data(mode);
    group = '{block(64'h4000, 6'd16, KindNone, 1'b0, '0, 2'd0, 32'h7)};
    items = '{
        access (2'd0, 5'd0, 1'b0, 64'h100),
        access (2'd0, 5'd4, 1'b1, 64'h200),
        access (2'd0, 5'd8, 1'b0, 64'h300),
        access (2'd0, 5'd12, 1'b1, 64'h400)
    };
    data_step(group, items, 4'b0001, 4'b0001, mode);
    group = '{block(64'h4010, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h7)};
    items = '{access (2'd0, 5'd2, 1'b1, 64'h500)};
    data_step(group, items, 4'b0001, 4'b0000, mode);
    group = '{
        block(64'h4018, 6'd8, KindBranch, 1'b1, 64'h4030, 2'd0, 32'h7),
        block(64'h4030, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h7)
    };
    items = '{
        access (2'd0, 5'd6, 1'b0, 64'h600),
        access (2'd1, 5'd0, 1'b1, 64'h700),
        access (2'd1, 5'd2, 1'b0, 64'h800)
    };
    data_step(group, items, 4'b0011, 4'b0000, mode);
    finish_data(name);
  endtask

  // A context change and a trap record, each in a group with no item,
  // write one count entry.
  task automatic data_bare_barriers();
    record_t group[$];
    item_t   items[$];
    item_t   none [$];
    start_data(2'd3);
    group = '{block(64'h5000, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h10)};
    items = '{access (2'd0, 5'd4, 1'b0, 64'h8_0000)};
    data_step(group, items, 4'b0001, 4'b0001, 2'd3);
    group = '{block(64'h5008, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h11)};
    data_step(group, none, 4'b0001, 4'b0001, 2'd3);
    group = '{trap(64'h5010, 64'h9000, 7'h08, 2'd3, 32'h11)};
    data_step(group, none, 4'b0000, 4'b0001, 2'd3);
    group = '{block(64'h9000, 6'd8, KindNone, 1'b0, '0, 2'd3, 32'h11)};
    items = '{access (2'd0, 5'd2, 1'b1, 64'h8_0040)};
    data_step(group, items, 4'b0001, 4'b0000, 2'd3);
    finish_data("groups with barriers and no item write a count entry");
  endtask

  // The data queue is not drained, so 15 groups of four loads fill it with
  // one credit held back, and the next three are dropped. Once it drains,
  // the overflow marker writes its count entry and the recovery group's
  // loads follow its SYNC.
  task automatic data_overflow();
    record_t group[$];
    item_t items[$];
    logic [63:0] base;
    int drops_before;
    int marks_before;
    start_data(2'd1);
    drops_before = drops;
    marks_before = ovf_marks;
    data_drain   = 1'b0;
    for (int index = 0; index < 18; index++) begin
      base = 64'h10_0000 + 64'(index) * 64'h10;
      group = '{block(base, 6'd16, KindNone, 1'b0, '0, 2'd0, 32'h8)};
      items = '{
          access (2'd0, 5'd0, 1'b0, 64'h20_0000 + 64'(index)),
          access (2'd0, 5'd4, 1'b0, 64'h30_0000 + 64'(index)),
          access (2'd0, 5'd8, 1'b0, 64'h40_0000 + 64'(index)),
          access (2'd0, 5'd12, 1'b0, 64'h50_0000 + 64'(index))
      };
      next_items = items;
      step(group);
      if (index < 15) expect_data(group, items, 4'b0001, (index == 0) ? 4'b0001 : 4'b0000, 2'd1);
    end
    idle(8);
    expect_count("groups dropped at a full data queue", drops - drops_before, 3);
    expect_count("data entries held", data_fill, 60);
    expect_count_entry(1);
    data_drain = 1'b1;
    idle(30);
    expect_count("overflow markers", ovf_marks - marks_before, 1);
    group = '{block(64'h11_0000, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h8)};
    items = '{access (2'd0, 5'd0, 1'b0, 64'h60_0000), access (2'd0, 5'd4, 1'b1, 64'h60_0008)};
    data_step(group, items, 4'b0001, 4'b0001, 2'd1);
    finish_data("data queue overflow and loads in the recovery group");
  endtask

  // Stall mode with a trap record and loads in every group. The main and
  // barrier queues drain a group a cycle, but the data queue takes one entry
  // a cycle against four written, so it is the limit. No group may be
  // dropped before STALL_LIMIT.
  task automatic data_stall();
    record_t group[$];
    logic [63:0] base;
    int drops_before;
    cfg_stall_limit = 16'd600;
    start_data(2'd3, 4'hf, 1'b1);
    stall_mode = 1'b1;
    honour_stall = 1'b1;
    late_takes = 1'b1;
    loose_data = 1'b1;
    longest_stall = 0;
    data_rate = 1;
    drops_before = drops;
    for (int index = 0; index < 300; index++) begin
      base = 64'h80_0000 + 64'(index) * 64'h100;
      group = '{
          block(base, 6'd16, KindNone, 1'b0, '0, 2'd0, 32'h9),
          trap(base + 64'h10, base + 64'h80, 7'h08, 2'd3, 32'h9),
          block(base + 64'h80, 6'd8, KindNone, 1'b0, '0, 2'd3, 32'h9)
      };
      next_items = '{
          access (2'd0, 5'd0, 1'b0, base + 64'h1000),
          access (2'd0, 5'd4, 1'b0, base + 64'h2000),
          access (2'd0, 5'd8, 1'b0, base + 64'h3000),
          access (2'd2, 5'd4, 1'b1, base + 64'h4000)
      };
      step(group);
    end
    checks++;
    if (longest_stall == 0) fail("stall never rose with the data queue as the limit");
    checks++;
    if (longest_stall >= 600) fail("stall reached the limit, so the case proves nothing");
    expect_count("groups dropped while the stall held", drops - drops_before, 0);
    data_rate = SBT_DQ_BANKS;
    idle(120);
    disable_hart();
    idle(20);
    checks++;
    if (loose_data_entries == 0) fail("no data entries written in stall mode");
    finish_loose("stall with the data queue as the limit drops nothing");
  endtask

  // A fabric reset disables the hart and discards its queues, so no data
  // entry may follow a drained group until the hart is enabled again. The
  // next session then starts as after power-on.
  task automatic data_fabric_reset();
    record_t group[$];
    item_t   items[$];
    start_data(2'd3);
    group = '{block(64'h6000, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h12)};
    items = '{access (2'd0, 5'd0, 1'b0, 64'hA_0000), access (2'd0, 5'd4, 1'b1, 64'hA_0008)};
    data_step(group, items, 4'b0001, 4'b0001, 2'd3);
    idle(12);

    fabric_reset = 1'b1;
    hart_enable  = 1'b0;
    idle(4);
    fabric_reset = 1'b0;
    idle(16);

    start_data(2'd3);
    group = '{block(64'h6100, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h12)};
    items = '{access (2'd0, 5'd2, 1'b0, 64'hA_0100)};
    data_step(group, items, 4'b0001, 4'b0001, 2'd3);
    finish_data("no data entry in or after a fabric reset");
  endtask

  // COMPARATOR CONFIGURATION
  // The core reset leaves the queues empty, so the bench's own fill counts
  // start again from zero.
  task automatic core_reset();
    rst_core_n = 1'b0;
    idle(3);
    main_fill = 0;
    barrier_fill = 0;
    data_fill = 0;
    main_pop_late = 1'b0;
    barrier_pop_late = 1'b0;
    data_pop_late = 0;
    evq_take = 1'b0;
    bq_take = 1'b0;
    dq_take = '0;
    rst_core_n = 1'b1;
  endtask

  // The register reset values, as a fabric reset leaves them
  task automatic clear_registers();
    cfg_hart = '0;
    cfg_hart[6:0] = 7'd64;
    cfg_hart[12:7] = 6'd32;
    cfg_hart[27:24] = 4'hf;
    cfg_data = '0;
    cfg_cmp_addr = '0;
    cfg_ctx_value = '0;
    cfg_ctx_mask = '0;
    cfg_cmp_ctrl = '0;
  endtask

  // Comparator 0 triggers inside a three-instruction loop at 0x80000000,
  // which lane 1 presents with junk above VA 39. Its address is written
  // with junk above VA 39 as well. The first group is presented in the
  // cycle after the enable reaches the front end, so it is the first one
  // judged, and each group must raise trigger four cycles later.
  task automatic trigger_run(string what);
    record_t group[$];
    int groups = 12;
    group = '{
        block(64'h8000_0000, 6'd12, KindBranch, 1'b1, 64'h8000_0000, 2'd0, 32'h5),
        block(64'hA5A5_A580_8000_0000, 6'd12, KindBranch, 1'b1, 64'h8000_0000, 2'd0, 32'h5)
    };
    for (int index = 0; index < groups + 6; index++) begin
      if (index < groups) step(group);
      else idle(1);
      checks++;
      if (trigger !== (index >= 4 && index < groups + 4)) begin
        fail($sformatf("%s: trigger %b after group %0d", what, trigger, index - 4));
      end
    end
  endtask

  task automatic load_trigger_comparator();
    cfg_cmp_addr = '0;
    cfg_cmp_addr[63:0] = 64'h5A5A_5A00_8000_0004;
    cfg_cmp_ctrl = 16'h0003;
  endtask

  task automatic trigger_first_group();
    core_reset();
    clear_registers();
    load_trigger_comparator();
    cfg_hart[6:0] = Va39;
    hart_enable = 1'b1;
    loose = 1'b1;
    trigger_run("enable");
    disable_hart();
    finish_loose("comparator canonical at the new VA from the first judged group");
  endtask

  // A core reset while the hart stays enabled starts a restart session,
  // which must sample the comparator and VA again as the enable comes back.
  task automatic trigger_after_core_reset();
    load_trigger_comparator();
    enable(Va39, 32, 0);
    loose = 1'b1;
    core_reset();
    trigger_run("restart");
    disable_hart();
    clear_registers();
    finish_loose("comparator sampled again after a core reset");
  endtask

  // After a core reset the hart runs with an empty include range, so the
  // restart stays pending. The fabric reset clears the registers some
  // cycles before it reaches the encoder, and the hart's enable falls with
  // it or, with a lead, that many cycles ahead of it. The groups judged in
  // those cycles must still see the empty range, so the next session opens
  // with the restart SYNC. A lead of 12 cycles lets the stop marker of the
  // empty trace out ahead of the reset.
  task automatic registers_cleared_before_fabric_reset(int lead, string name);
    record_t group[$];
    core_reset();
    cfg_cmp_addr = '0;
    cfg_cmp_addr[63:0] = 64'h2000;
    cfg_cmp_addr[127:64] = 64'h1000;
    cfg_cmp_ctrl = 16'h2000;
    enable(Va48, 32, 0);
    group = '{block(64'h3000, 6'd8, KindNone, 1'b0, '0, 2'd0, 32'h9)};
    repeat (8) step(group);

    clear_registers();
    repeat (5) step(group);
    hart_enable = 1'b0;
    if (lead >= 12) expect_entry('0, '0, '0, '0, '0, '0, '0, '0, 1'b1);
    repeat (lead) step(group);
    fabric_reset = 1'b1;
    repeat (4) step(group);
    fabric_reset = 1'b0;
    idle(16);

    enable(Va48, 32, 0);
    sync_block(64'h3000, 6'd8, 2'd0, 32'h9, ReasonRestart);
    expect_stop(64'h3008);
    disable_hart();
    finish_scenario(name);
  endtask

  initial begin
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;
    idle(4);

    empty_session();
    first_sync();
    trap_record();
    context_change();
    return_stack();
    pmap_lane_two();
    trap_second_slot();
    four_barriers();
    overflow();
    flush_open_trace();
    bmap_one();
    recoveries();
    filtered_without_credit();
    context_and_trap();
    stall_two_traps();
    late_takes_main_full();
    late_takes_barrier_full();
    late_takes_empty_end();
    late_takes_stall();
    data_trap();
    data_untraced();
    data_kinds(2'd1, "loads only");
    data_kinds(2'd2, "stores only");
    data_bare_barriers();
    data_overflow();
    data_stall();
    data_fabric_reset();
    trigger_first_group();
    trigger_after_core_reset();
    registers_cleared_before_fabric_reset(
        0, "comparators held while the registers clear ahead of a fabric reset");
    registers_cleared_before_fabric_reset(
        12, "comparators held after a disable ahead of a fabric reset");

    idle(40);
    checks++;
    if (!fe_idle) fail("front end not idle after the last flush");

    $display("frontend unit: %0d checks, %0d entries, %0d payloads, %0d mismatches", checks,
             entry_count, payload_count, errors);
    $display("frontend: %0d passed, %0d failed", passed, failed);
    if (errors != 0 || passed == 0) begin
      $fatal(1, "frontend unit test failed");
    end
    $finish;
  end

endmodule
