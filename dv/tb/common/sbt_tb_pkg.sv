package sbt_tb_pkg;

  // RECORD KINDS
  localparam int KIND_NONE = 0;
  localparam int KIND_BRANCH = 1;
  localparam int KIND_JUMP = 2;
  localparam int KIND_CALL = 3;
  localparam int KIND_IJUMP = 4;
  localparam int KIND_ICALL = 5;
  localparam int KIND_RETURN = 6;
  localparam int KIND_SWAP = 7;
  localparam int KIND_XRET = 8;
  localparam int KIND_TRAP = 9;

  localparam int LANES = 4;
  localparam int MAX_HARTS = 8;
  localparam int GROUP_INSTRUCTIONS = 8;
  localparam int GROUP_UNINFERABLE = 2;
  localparam int MEMORY_LANES = 4;
  localparam int BLOCK_MEMORY = 8;  // one per instruction at most

  typedef struct {
    logic [63:0] start;
    int          count;
    int          size;
    int          kind;
    bit          taken;
    logic [63:0] target;
    int          priv;
    logic [31:0] context_id;
    int          cause;
    int          mem_count;
    int          mem_offset[BLOCK_MEMORY];
    bit          mem_store[BLOCK_MEMORY];
    logic [63:0] mem_addr[BLOCK_MEMORY];
  } record_t;

  typedef record_t record_queue_t[$];

  // SHARED STATE
  longint unsigned core_cycle;  // posedges of clk_core so far
  logic [63:0] timebase_count;  // binary count behind time_gray
  int session;  // bumped when a fabric reset discards the sink
  bit fabric_in_reset;
  int error_count;
  int warning_count;
  string test_name = "none";
  string out_dir = "";  // run folder, with a trailing slash

  // Ingress decisions per hart, kept by the bound monitors
  longint unsigned admits[MAX_HARTS];
  longint unsigned drops[MAX_HARTS];
  longint unsigned present_groups[MAX_HARTS];
  longint unsigned ovf_marks[MAX_HARTS];
  longint unsigned stop_marks[MAX_HARTS];
  longint unsigned restarts[MAX_HARTS];
  bit in_drop[MAX_HARTS];
  longint unsigned presented_cycles[MAX_HARTS][$];  // groups not yet decided
  longint unsigned expect_admit_cycle[MAX_HARTS];  // group that must be admitted
  longint unsigned latency_low[MAX_HARTS] = '{default: '1};
  longint unsigned latency_high[MAX_HARTS];
  longint unsigned decided_cycle[MAX_HARTS];  // logged cycle of the last decided group
  longint unsigned stop_mark_cycle[MAX_HARTS];  // logged cycle of the last stop marker

  // Memory record cases, counted by the core models as they drive
  longint unsigned memory_loads[MAX_HARTS];
  longint unsigned memory_stores[MAX_HARTS];
  longint unsigned memory_four_one_pc[MAX_HARTS];  // four records of one instruction
  longint unsigned memory_around_trap[MAX_HARTS];  // records before and after a trap record
  longint unsigned memory_split_blocks[MAX_HARTS];

  // Hart enables as the bench's own APB writes set them
  bit enable_known;  // set by a bench that tracks them
  bit enable_expected[MAX_HARTS];
  bit enable_window[MAX_HARTS];  // a change may still be on its way

  // Buffer port, kept by the bound buffer monitor
  longint unsigned buffer_meetings;  // window reads next to a funnel write of the word

  function automatic void fail(string message);
    error_count++;
    $display("[%0t] ERROR: %s", $time, message);
  endfunction

  function automatic void note(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  function automatic bit is_uninferable(int kind);
    return kind >= KIND_IJUMP && kind <= KIND_TRAP;
  endfunction

  function automatic string format_record(record_t r);
    return $sformatf(
        "R %016h %0d %0d %0d %0d %016h %0d %08h %02h",
        r.start,
        r.count,
        r.size,
        r.kind,
        r.taken,
        r.target,
        r.priv,
        r.context_id,
        r.cause[6:0]
    );
  endfunction

  function automatic string format_memory(int block, record_t r, int index);
    return $sformatf("M %0d %0d %0d %016h", block, r.mem_offset[index], r.mem_store[index],
                     r.mem_addr[index]);
  endfunction

  // Retire trace form, without the block: M <offset> <store> <addr>
  function automatic bit parse_memory(string line, inout record_t r);
    int fields;
    int offset;
    int store;
    logic [63:0] addr;
    fields = $sscanf(line, "M %d %d %h", offset, store, addr);
    if (fields != 3 || r.mem_count >= BLOCK_MEMORY || offset < 0 || offset >= r.size) return 1'b0;
    r.mem_offset[r.mem_count] = offset;
    r.mem_store[r.mem_count]  = store[0];
    r.mem_addr[r.mem_count]   = addr;
    r.mem_count++;
    return 1'b1;
  endfunction

  function automatic void add_memory(inout record_t r, input int offset, input bit store,
                                     input logic [63:0] addr);
    if (r.mem_count >= BLOCK_MEMORY) begin
      fail("synthetic block with more than 8 memory records");
      return;
    end
    r.mem_offset[r.mem_count] = offset;
    r.mem_store[r.mem_count]  = store;
    r.mem_addr[r.mem_count]   = addr;
    r.mem_count++;
  endfunction

  // A block is cut before its memory record number head_memory, for example
  // before the fifth when it holds more than a group takes. The instruction
  // count of each part is only an estimate from the sizes, which is enough
  // because no packet carries it.
  function automatic bit can_split(record_t r, int head_memory);
    return r.count >= 2 && head_memory < r.mem_count && r.mem_offset[head_memory] > 0;
  endfunction

  function automatic void split_block(record_t r, int head_memory, output record_t head,
                                      output record_t tail);
    int cut = r.mem_offset[head_memory];
    int tail_size = r.size - cut;
    int head_count = (cut + 3) / 4;
    if (r.count - head_count > tail_size / 2) head_count = r.count - tail_size / 2;
    if (head_count > cut / 2) head_count = cut / 2;
    if (head_count < 1) head_count = 1;
    if (head_count > r.count - 1) head_count = r.count - 1;
    head = r;
    head.count = head_count;
    head.size = cut;
    head.kind = KIND_NONE;
    head.taken = 1'b0;
    head.target = '0;
    head.mem_count = head_memory;
    tail = r;
    tail.start = r.start + 64'(cut);
    tail.count = r.count - head_count;
    tail.size = tail_size;
    tail.mem_count = r.mem_count - head_memory;
    for (int i = 0; i < tail.mem_count; i++) begin
      tail.mem_offset[i] = r.mem_offset[head_memory+i] - cut;
      tail.mem_store[i]  = r.mem_store[head_memory+i];
      tail.mem_addr[i]   = r.mem_addr[head_memory+i];
    end
  endfunction

  function automatic bit parse_record(string line, output record_t r);
    int fields;
    int taken;
    int cause;
    fields = $sscanf(
        line,
        "R %h %d %d %d %d %h %d %h %h",
        r.start,
        r.count,
        r.size,
        r.kind,
        taken,
        r.target,
        r.priv,
        r.context_id,
        cause
    );
    r.taken = taken[0];
    r.cause = cause;
    r.mem_count = 0;
    return fields == 9;
  endfunction

  function automatic record_t make_record(logic [63:0] start, int count, int kind,
                                          logic [63:0] target = 0, bit taken = 0, int priv = 3,
                                          logic [31:0] context_id = 0, int cause = 0);
    record_t r;
    r.start = start;
    r.count = count;
    r.size = (kind == KIND_TRAP) ? 0 : 4 * count;
    r.kind = kind;
    r.taken = taken;
    r.target = target;
    r.priv = priv;
    r.context_id = context_id;
    r.cause = cause;
    r.mem_count = 0;
    return r;
  endfunction

  // MODEL CHECKS
  // One line a check, its name and then the script and arguments, for the
  // runner in tests.mk.
  localparam int COVER_NONE = 0;
  localparam int COVER_LAST = 1;
  localparam int COVER_EXACT = 2;

  int check_fd;
  string compare_options;  // added to every compare, such as the timebase edge log
  string compare_earlier[MAX_HARTS];  // logs of the hart's sessions before the checked one

  function automatic void add_check(string name, string command);
    if (check_fd == 0) check_fd = $fopen({out_dir, "checks.txt"}, "w");
    if (check_fd == 0) fail("cannot write checks.txt");
    else $fwrite(check_fd, "%s %s\n", name, command);
  endfunction

  function automatic void add_hart_checks(
      int hart, string cfg_json, string wptr_arg, string elf = "", string commits = "",
      longint unsigned skip = 0, int coverage = COVER_NONE, bit compare_bytes = 1'b1,
      string triggers = "", string trace_name = "sink.bin");
    string records = $sformatf("%shart%0d.%0d.rec", out_dir, hart, session);
    string decisions = $sformatf("%shart%0d.%0d.dec", out_dir, hart, session);
    string window = $sformatf("%shart%0d.window", out_dir, hart);
    string trace = {out_dir, trace_name};
    string trigger_arg = (triggers == "") ? "" : {" --triggers ", triggers};
    if (compare_bytes)
      add_check($sformatf("compare%0d", hart), $sformatf(
                "model/sbt_model.py compare --records %s --decisions %s --cfg %s --trace %s --hart %0d%s%s%s%s",
                records,
                decisions,
                cfg_json,
                trace,
                hart,
                wptr_arg,
                trigger_arg,
                compare_options,
                compare_earlier[hart]
                ));
    if (elf == "") return;
    add_check($sformatf("window%0d", hart), $sformatf(
              "dv/tb/common/trim_commits.py --records %s --decisions %s --commits %s --skip %0d -o %s",
              records,
              decisions,
              commits,
              skip,
              window
              ));
    // The configuration bounds each overflow gap by SYNC_PER packets.
    add_check($sformatf("decode%0d", hart), $sformatf(
              "model/sbt_model.py decode --elf %s --trace %s --check %s --hart %0d --cfg %s%s",
              elf,
              trace,
              window,
              hart,
              cfg_json,
              wptr_arg
              ));
    if (coverage == COVER_NONE) return;
    add_check(
        $sformatf("listing%0d", hart), $sformatf(
        "model/sbt_model.py decode --elf %s --trace %s --hart %0d%s", elf, trace, hart, wptr_arg));
    add_check($sformatf("cover%0d", hart), $sformatf(
              "dv/tb/common/cover_check.py --listing %slisting%0d.log --window %s%s",
              out_dir,
              hart,
              window,
              coverage == COVER_EXACT ? " --exact" : ""
              ));
  endfunction

  function automatic void close_checks();
    if (check_fd != 0) $fclose(check_fd);
    else fail("no model check written");
    check_fd = 0;
  endfunction

  function automatic void check_all_decided(int harts);
    for (int h = 0; h < harts; h++) begin
      note($sformatf(
           "hart %0d: decided %0d to %0d cycles after presentation",
           h,
           latency_low[h],
           latency_high[h]
           ));
      if (presented_cycles[h].size() != 0)
        fail($sformatf("hart %0d: %0d presented groups never decided", h, presented_cycles[h].size()
             ));
      if (expect_admit_cycle[h] != 0)
        fail($sformatf(
             "hart %0d: no admitted group after the reset of cycle %0d", h, expect_admit_cycle[h]));
    end
  endfunction

  // Whole run verdict, printed once by the testbench top
  function automatic void report_and_finish();
    if (error_count == 0) begin
      $display("PASS: %s simulation", test_name);
      $finish;
    end else begin
      $display("FAIL: %s simulation, %0d errors", test_name, error_count);
      $fatal(1, "%0d errors", error_count);
    end
  endfunction

  `include "dv/tb/common/sbt_tb_rand_source.svh"

  // Consistent synthetic blocks for directed groups. Addresses stay
  // canonical for every VA, with handlers in the upper half.
  class synth_stream;
    rand_source rng;
    logic [63:0] pc;
    int priv;
    logic [31:0] context_id;
    logic [63:0] call_stack[$];
    logic [63:0] trap_return;
    int trap_priv;
    logic [63:0] data_address = 64'h0000_0000_9000_0000;

    function new(rand_source rng, logic [63:0] pc, int priv = 0, logic [31:0] context_id = 1);
      this.rng = rng;
      this.pc = pc;
      this.priv = priv;
      this.context_id = context_id;
    endfunction

    function logic [63:0] near_target();
      return (pc & ~64'hfff) + 64'(rng.below(1024) * 4);
    endfunction

    function logic [63:0] far_target();
      return 64'h0000_0000_8000_0000 + 64'(rng.below(32'h0010_0000) * 4);
    endfunction

    function record_t block(int kind, int count = 0, bit taken = 0);
      record_t r;
      logic [63:0] next;
      logic [63:0] fall_through;
      if (count == 0) count = rng.between(1, 2);
      r = make_record(pc, count, kind, 0, 0, priv, context_id);
      fall_through = pc + 64'(r.size);
      next = fall_through;
      case (kind)
        KIND_BRANCH: begin
          r.taken = taken;
          if (taken) next = near_target();
        end
        KIND_JUMP: next = near_target();
        KIND_CALL: begin
          next = far_target();
          call_stack.push_back(fall_through);
        end
        KIND_IJUMP: next = far_target();
        KIND_ICALL: begin
          next = far_target();
          call_stack.push_back(fall_through);
        end
        KIND_RETURN: next = (call_stack.size() > 0) ? call_stack.pop_back() : far_target();
        KIND_XRET: begin
          next = trap_return;
          priv = trap_priv;
        end
        default: ;
      endcase
      if (kind != KIND_NONE && !(kind == KIND_BRANCH && !taken)) r.target = next;
      pc = next;
      return r;
    endfunction

    function record_t trap(int cause = 8, int handler_priv = 3);
      record_t r;
      logic [63:0] handler;
      handler = 64'hffff_ffff_c000_0000 + 64'(rng.below(256) * 64);
      r = make_record(pc, 0, KIND_TRAP, handler, 0, handler_priv, context_id, cause);
      trap_return = pc + 4;
      trap_priv = priv;
      priv = handler_priv;
      pc = handler;
      return r;
    endfunction

    // Loads then stores on the first instructions of the block, walking a
    // buffer with a stride and an occasional jump.
    function void accesses(inout record_t r, input int loads, input int stores = 0);
      for (int i = 0; i < loads + stores && i < r.count; i++) begin
        if (rng.chance(10)) data_address = far_target() + 64'h1000_0000;
        add_memory(r, 4 * i, i >= loads, data_address);
        data_address += 64'(8 * rng.between(1, 2));
      end
    endfunction

    function void switch_context(logic [31:0] context_id);
      this.context_id = context_id;
    endfunction
  endclass

  // APB4 debugger. Outputs change after the rising edge through nonblocking
  // assignments, so the design samples the previous values at that edge.
  class apb_master;
    virtual sbt_tb_apb_if vif;
    int ready_timeout = 4000;
    longint unsigned transfers;
    longint unsigned wait_cycles;

    function new(virtual sbt_tb_apb_if vif);
      this.vif = vif;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    task transfer(input bit write, input logic [16:0] address, input logic [31:0] data,
                  input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
      int waited = 0;
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= write ? data : $urandom;
      vif.pstrb <= write ? strobe : 4'b0000;
      vif.pprot <= 3'($urandom);
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited == ready_timeout) begin
          fail($sformatf(
               "APB %s 0x%05h: PREADY low for %0d cycles", write ? "write" : "read", address, waited
               ));
          break;
        end
      end
      read_data = vif.prdata;
      error = (vif.pslverr === 1'b1);
      if (vif.pready === 1'b1 && !write && $isunknown(vif.prdata))
        fail($sformatf("APB read 0x%05h returned unknown data", address));
      if (vif.pready === 1'b1 && $isunknown(vif.pslverr))
        fail($sformatf("APB 0x%05h: PSLVERR unknown", address));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      transfers++;
      wait_cycles += 64'(waited);
    endtask

    task write(input logic [16:0] address, input logic [31:0] data);
      logic [31:0] unused;
      bit error;
      transfer(1'b1, address, data, 4'hf, unused, error);
      if (error) fail($sformatf("APB write 0x%05h = 0x%08h refused", address, data));
    endtask

    task read(input logic [16:0] address, output logic [31:0] data);
      bit error;
      transfer(1'b0, address, '0, 4'h0, data, error);
      if (error) fail($sformatf("APB read 0x%05h refused", address));
    endtask

    task check(input logic [16:0] address, input logic [31:0] expected,
               input logic [31:0] mask = 32'hffff_ffff);
      logic [31:0] data;
      read(address, data);
      if ((data & mask) !== (expected & mask))
        fail($sformatf(
             "APB read 0x%05h = 0x%08h, expected 0x%08h under mask 0x%08h",
             address,
             data,
             expected,
             mask
             ));
    endtask

    // EXPECTED ERRORS
    task write_refused(input logic [16:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hf);
      logic [31:0] unused;
      bit error;
      transfer(1'b1, address, data, strobe, unused, error);
      if (!error)
        fail($sformatf(
             "APB write 0x%05h = 0x%08h strobe %b accepted, expected PSLVERR", address, data, strobe
             ));
    endtask

    task read_refused(input logic [16:0] address);
      logic [31:0] data;
      bit error;
      transfer(1'b0, address, '0, 4'h0, data, error);
      if (!error) fail($sformatf("APB read 0x%05h accepted, expected PSLVERR", address));
      else if (data !== 32'h0)
        fail($sformatf("refused APB read 0x%05h returned 0x%08h", address, data));
    endtask

    task poll(input logic [16:0] address, input logic [31:0] mask, input logic [31:0] expected,
              input int tries, output bit matched);
      logic [31:0] data;
      matched = 1'b0;
      for (int i = 0; i < tries; i++) begin
        read(address, data);
        if ((data & mask) == (expected & mask)) begin
          matched = 1'b1;
          break;
        end
        repeat (8) @(posedge vif.clk);
      end
      if (!matched)
        fail($sformatf(
             "APB poll 0x%05h: 0x%08h under mask 0x%08h not seen in %0d reads",
             address,
             expected,
             mask,
             tries
             ));
    endtask
  endclass

  typedef class core_model;

  // DIRECTED GROUPS
  // The largest groups of the format: a branch, a new context ending in a
  // branch, a trap and a handler block ending in an indirect transfer. The
  // variants put a jump count ahead of the context sync.
  function automatic record_queue_t largest_group(synth_stream synth, int variant);
    record_queue_t group;
    logic [31:0] next_context;
    next_context = synth.context_id + 32'h0101_0101;
    if (variant == 0) group.push_back(synth.block(KIND_BRANCH, 2, 1'b1));
    else group.push_back(synth.block(KIND_JUMP, 2));
    synth.switch_context(next_context);
    group.push_back(synth.block(KIND_BRANCH, 3, variant != 0));
    group.push_back(synth.trap(variant == 0 ? 8 : 11, 3));
    group.push_back(synth.block(variant == 2 ? KIND_ICALL : KIND_IJUMP, 3));
    return group;
  endfunction

  function automatic record_queue_t random_group(synth_stream synth, rand_source rng);
    record_queue_t group;
    int lanes = rng.between(1, 4);
    int uninferable = 0;
    for (int i = 0; i < lanes; i++) begin
      int pick = int'(rng.below(10));
      if (pick < 5) group.push_back(synth.block(KIND_BRANCH, 0, rng.chance(50)));
      else if (pick < 7 && uninferable < 2) begin
        group.push_back(synth.block(KIND_IJUMP, 1));
        uninferable++;
      end else if (pick < 8) group.push_back(synth.block(KIND_JUMP, 1));
      else group.push_back(synth.block(KIND_NONE, 1));
    end
    return group;
  endfunction

  // The 32nd outcome of a BMAP=32 map lands at lane 0, 1 or 2 of a group that
  // also holds an indirect jump, and at lanes 0 and 1 a trap follows in the
  // same group. Every trap clears the map, so each case starts from zero.
  function automatic void plan_bmap_straddle(core_model core, synth_stream synth, rand_source rng,
                                             int rounds);
    record_queue_t group;
    for (int round = 0; round < rounds; round++) begin
      int lane = round % 3;
      int open_bits = 0;
      while (open_bits < 31 - lane) begin
        int lanes = (31 - lane - open_bits < 4) ? 31 - lane - open_bits : rng.between(1, 4);
        group.delete();
        for (int i = 0; i < lanes; i++)
        group.push_back(synth.block(KIND_BRANCH, 1, rng.chance(50)));
        core.push_group(group);
        open_bits += lanes;
        if (rng.chance(20)) core.push_idle(rng.between(1, 3));
      end
      group.delete();
      for (int i = 0; i < lane; i++) group.push_back(synth.block(KIND_BRANCH, 1, rng.chance(50)));
      group.push_back(synth.block(KIND_BRANCH, 1, 1'b1));
      group.push_back(synth.block(KIND_IJUMP, 2));
      if (lane < 2) group.push_back(synth.trap(8 + lane, 3));
      core.push_group(group);
      group.delete();
      if (lane == 2) group.push_back(synth.trap(8, 3));
      group.push_back(synth.block(KIND_NONE, 2));
      group.push_back(synth.block(KIND_XRET, 1));
      core.push_group(group);
    end
  endfunction

  // One hart's retire stream. Records come from a retire trace (regrouped
  // here) or from a test that gives the groups explicitly.
  class core_model;
    int hart;
    virtual sbt_tb_retire_if vif;
    rand_source rng;

    record_t records[$];
    int group_plan[$];  // records per group, 0 is an idle cycle
    bit planned;

    int bubble_percent = 15;
    int min_instructions = 1;
    bit cut_at_traps;  // split the blocks on both sides of each trap
    bit hold;
    bit logging = 1;
    bit log_closed;
    int log_session = -1;
    int log_fd;
    string log_prefix = "hart";

    int stall_grace;
    int stall_age;
    longint unsigned groups_driven;
    longint unsigned records_driven;
    longint unsigned instructions_driven;
    longint unsigned stalled_cycles;
    longint unsigned session_skip;  // instructions driven before this session's log
    bit no_bubble_once;

    function new(int hart, virtual sbt_tb_retire_if vif, int unsigned seed);
      this.hart = hart;
      this.vif = vif;
      rng = new({32'(seed), 32'(hart + 1)});
    endfunction

    // RECORD SOURCES
    function int load_retire(string path, int max_records = 0);
      int fd;
      string line;
      record_t r;
      int loaded = 0;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("hart %0d: cannot open retire trace %s", hart, path));
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() >= 2 && line[0] == "M" && loaded > 0) begin
          r = records[$];
          if (parse_memory(line, r)) begin
            records[$] = r;
          end else begin
            fail($sformatf("hart %0d: bad memory line in %s: %s", hart, path, line));
            break;
          end
          continue;
        end
        if (line.len() < 2 || line[0] != "R") continue;
        if (max_records > 0 && loaded >= max_records) break;
        if (!parse_record(line, r)) begin
          fail($sformatf("hart %0d: bad record line in %s: %s", hart, path, line));
          break;
        end
        records.push_back(r);
        loaded++;
      end
      $fclose(fd);
      split_memory_blocks();
      if (cut_at_traps) split_around_traps();
      if (loaded == 0) fail($sformatf("hart %0d: no records in %s", hart, path));
      return loaded;
    endfunction

    function void split_memory_blocks();
      record_t head;
      record_t tail;
      for (int i = 0; i < records.size(); i++) begin
        if (records[i].mem_count <= MEMORY_LANES) continue;
        split_block(records[i], MEMORY_LANES, head, tail);
        records[i] = head;
        records.insert(i + 1, tail);
        memory_split_blocks[hart]++;
      end
    endfunction

    // The block ahead of a trap keeps only its last memory instruction and
    // the handler block only its first, so that the three records fit one
    // group of eight instructions and four memory records.
    function void split_around_traps();
      record_t head;
      record_t tail;
      for (int i = 1; i + 1 < records.size(); i++) begin
        if (records[i].kind != KIND_TRAP || records[i-1].mem_count == 0 ||
            records[i+1].mem_count == 0)
          continue;
        if (can_split(records[i+1], 1)) begin
          split_block(records[i+1], 1, head, tail);
          records[i+1] = head;
          records.insert(i + 2, tail);
          memory_split_blocks[hart]++;
        end
        if (can_split(records[i-1], records[i-1].mem_count - 1)) begin
          split_block(records[i-1], records[i-1].mem_count - 1, head, tail);
          records[i-1] = head;
          records.insert(i, tail);
          memory_split_blocks[hart]++;
          i++;
        end
      end
    endfunction

    function void push_group(record_queue_t group);
      int memory = 0;
      foreach (group[i]) memory += group[i].mem_count;
      if (group.size() > LANES || memory > MEMORY_LANES)
        fail($sformatf(
             "hart %0d: synthetic group of %0d records and %0d memory records",
             hart,
             group.size(),
             memory
             ));
      foreach (group[i]) records.push_back(group[i]);
      group_plan.push_back(group.size());
      planned = 1;
    endfunction

    function void push_idle(int cycles);
      repeat (cycles) group_plan.push_back(0);
      planned = 1;
    endfunction

    function bit finished();
      return records.size() == 0 && group_plan.size() == 0;
    endfunction

    // DRIVE LOG
    function void open_log();
      if (!logging || log_closed || log_session == session) return;
      if (log_fd != 0) $fclose(log_fd);
      log_session = session;
      session_skip = instructions_driven;
      log_fd = $fopen($sformatf("%s%s%0d.%0d.rec", out_dir, log_prefix, hart, session), "w");
      if (log_fd == 0) fail($sformatf("hart %0d: cannot write drive log", hart));
    endfunction

    function void write_group_header();
      open_log();
      if (log_fd != 0) $fwrite(log_fd, "G %0d %016h\n", core_cycle + 1, timebase_count);
    endfunction

    // The log stays closed, and later groups are driven without it.
    function void close_log();
      if (log_fd != 0) $fclose(log_fd);
      log_fd = 0;
      log_closed = 1'b1;
    endfunction

    // GROUPING
    function void take_group(output record_t group[$]);
      int target_instructions;
      int instructions;
      int uninferable;
      int memory;
      group.delete();

      if (planned) begin
        int size;
        if (group_plan.size() == 0) return;
        size = group_plan.pop_front();
        for (int i = 0; i < size && records.size() > 0; i++) group.push_back(records.pop_front());
        return;
      end

      if (records.size() == 0) return;
      target_instructions = rng.between(min_instructions, GROUP_INSTRUCTIONS);
      instructions = 0;
      uninferable = 0;
      memory = 0;
      while (records.size() > 0 && group.size() < LANES) begin
        record_t r = records[0];
        int extra = is_uninferable(r.kind) ? 1 : 0;
        if (group.size() > 0 && (instructions >= target_instructions ||
                                 instructions + r.count > GROUP_INSTRUCTIONS ||
                                 uninferable + extra > GROUP_UNINFERABLE ||
                                 memory + r.mem_count > MEMORY_LANES))
          break;
        group.push_back(records.pop_front());
        instructions += r.count;
        uninferable += extra;
        memory += r.mem_count;
      end
    endfunction

    function void clear_lanes();
      vif.valid = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        vif.start[lane] = {$urandom, $urandom};
        vif.count[lane] = '0;
        vif.size[lane] = '0;
        vif.kind[lane] = '0;
        vif.taken[lane] = '0;
        vif.target[lane] = {$urandom, $urandom};
        vif.priv[lane] = '0;
        vif.context_id[lane] = '0;
        vif.cause[lane] = '0;
        vif.mr_block[lane] = 2'($urandom);
        vif.mr_offset[lane] = 5'($urandom);
        vif.mr_store[lane] = 1'($urandom);
        vif.mr_addr[lane] = {$urandom, $urandom};
      end
      vif.mr_valid = '0;
    endfunction

    function void drive_memory(record_t group[$]);
      int lane = 0;
      int trap_lane = -1;
      bit before_trap = 1'b0;
      bit after_trap = 1'b0;
      logic [63:0] pc[MEMORY_LANES];
      foreach (group[block]) begin
        if (group[block].kind == KIND_TRAP && trap_lane < 0) trap_lane = block;
        for (int i = 0; i < group[block].mem_count && lane < MEMORY_LANES; i++) begin
          vif.mr_valid[lane] = 1'b1;
          vif.mr_block[lane] = 2'(block);
          vif.mr_offset[lane] = 5'(group[block].mem_offset[i]);
          vif.mr_store[lane] = group[block].mem_store[i];
          vif.mr_addr[lane] = group[block].mem_addr[i];
          pc[lane] = group[block].start + 64'(group[block].mem_offset[i]);
          if (group[block].mem_store[i]) memory_stores[hart]++;
          else memory_loads[hart]++;
          if (trap_lane < 0) before_trap = 1'b1;
          else after_trap = 1'b1;
          lane++;
        end
      end
      if (lane == MEMORY_LANES && pc[0] == pc[1] && pc[0] == pc[2] && pc[0] == pc[3])
        memory_four_one_pc[hart]++;
      if (before_trap && after_trap) memory_around_trap[hart]++;
    endfunction

    function void drive_group(record_t group[$]);
      foreach (group[lane]) begin
        vif.valid[lane] = 1'b1;
        vif.start[lane] = group[lane].start;
        vif.count[lane] = 4'(group[lane].count);
        vif.size[lane] = 6'(group[lane].size);
        vif.kind[lane] = 4'(group[lane].kind);
        vif.taken[lane] = group[lane].taken;
        vif.target[lane] = group[lane].target;
        vif.priv[lane] = 2'(group[lane].priv);
        vif.context_id[lane] = group[lane].context_id;
        vif.cause[lane] = 7'(group[lane].cause);
      end
      drive_memory(group);
      presented_cycles[hart].push_back(core_cycle + 1);
      if (logging && !log_closed) begin
        write_group_header();
        foreach (group[lane]) $fwrite(log_fd, "%s\n", format_record(group[lane]));
        foreach (group[block])
        for (int i = 0; i < group[block].mem_count; i++)
        $fwrite(log_fd, "%s\n", format_memory(block, group[block], i));
      end
      groups_driven++;
      records_driven += 64'(group.size());
      foreach (group[lane]) instructions_driven += 64'(group[lane].count);
    endfunction

    // Inputs change at the falling edge, half a cycle from the sampling edge.
    task run();
      record_t group[$];
      bit blocked;
      clear_lanes();
      forever begin
        @(negedge vif.clk);
        clear_lanes();
        open_log();

        // Stall is honoured after 0, 1 or 2 more presentations
        if (vif.stall === 1'b1) begin
          if (stall_age == 0) stall_grace = rng.between(0, 2);
          stall_age++;
        end else begin
          stall_age = 0;
        end
        blocked = hold || (stall_age > stall_grace);
        if (stall_age > stall_grace) stalled_cycles++;
        if (blocked || finished()) continue;

        if (!planned && !no_bubble_once && rng.chance(32'(bubble_percent))) continue;
        no_bubble_once = 1'b0;
        take_group(group);
        if (group.size() > 0) drive_group(group);
      end
    endtask
  endclass

endpackage
