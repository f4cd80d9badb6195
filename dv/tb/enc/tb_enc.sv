module tb_enc;

  import sbt_tb_pkg::*;

  localparam int CORE_HALF_PS = 833;

  // CLOCK AND RESET
  logic clk_core = 1'b0;
  logic rst_core_n;
  logic fabric_reset;

  always #(CORE_HALF_PS) clk_core = ~clk_core;

  always @(posedge clk_core) core_cycle++;

  // RETIRE LANES
  sbt_tb_retire_if rif (.clk(clk_core));

  logic [  3:0] rt_valid;
  logic [255:0] rt_start;
  logic [ 15:0] rt_count;
  logic [ 23:0] rt_size;
  logic [ 15:0] rt_kind;
  logic [  3:0] rt_taken;
  logic [255:0] rt_target;
  logic [  7:0] rt_priv;
  logic [127:0] rt_context;
  logic [ 27:0] rt_cause;
  logic [  3:0] mr_valid;
  logic [  7:0] mr_block;
  logic [ 19:0] mr_offset;
  logic [  3:0] mr_store;
  logic [255:0] mr_addr;

  assign rt_valid = rif.valid;
  assign rt_start = rif.start;
  assign rt_count = rif.count;
  assign rt_size = rif.size;
  assign rt_kind = rif.kind;
  assign rt_taken = rif.taken;
  assign rt_target = rif.target;
  assign rt_priv = rif.priv;
  assign rt_context = rif.context_id;
  assign rt_cause = rif.cause;
  assign mr_valid = rif.mr_valid;
  assign mr_block = rif.mr_block;
  assign mr_offset = rif.mr_offset;
  assign mr_store = rif.mr_store;
  assign mr_addr = rif.mr_addr;

  // ENCODER
  logic         stall;
  logic         trigger;
  logic [ 63:0] time_count;
  logic [ 28:0] cfg_hart;
  logic [  6:0] cfg_data;
  logic [ 16:0] cfg_sync_per;
  logic [ 15:0] cfg_stall_limit;
  logic [  7:0] cfg_ovf_space;
  logic [255:0] cfg_cmp_addr;
  logic [ 63:0] cfg_ctx_value;
  logic [ 63:0] cfg_ctx_mask;
  logic [ 15:0] cfg_cmp_ctrl;
  logic         hart_enable;
  logic [  7:0] fifo_free;
  logic         fifo_wr_valid;
  logic [ 63:0] fifo_wr_data;
  logic         fifo_wr_entry;
  logic         enc_idle;
  logic         enc_idle_front;
  logic         back_idle;
  logic [ 31:0] ovf_count_gray;
  logic         fifo_clear;

  assign rif.stall = stall;

  sbt_encoder dut (.*);

  sbt_tb_enc_fifo fifo (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .clear    (fifo_clear),
      .wr_valid (fifo_wr_valid),
      .wr_data  (fifo_wr_data),
      .wr_entry (fifo_wr_entry),
      .back_idle(back_idle),
      .free     (fifo_free)
  );

  sbt_tb_watchdog watchdog (.clk(clk_core));

  // TIMEBASE
  // The encoder takes the converted count, which steps at most once every
  // two core cycles.
  sbt_tb_timebase_check timebase_check (
      .clk_core (clk_core),
      .time_gray(time_count ^ (time_count >> 1))
  );

  initial begin
    time_count = {1'b0, 31'($urandom), 32'hffff_f000};
    timebase_count = time_count;
    forever begin
      repeat (2 + $urandom % 2) @(posedge clk_core);
      time_count <= time_count + 64'd1;
      timebase_count <= time_count + 64'd1;
    end
  end

  // SESSION CONFIGURATION
  // The values driven when the enable last rose. The checks below hold the
  // encoder to them, because the cfg_* ports may already show the register
  // file's reset values while the hart is still enabled.
  logic [28:0] session_hart = '0;
  logic [15:0] session_stall_limit = '1;
  logic [15:0] session_cmp_ctrl = '0;

  function automatic bit has_trigger(logic [15:0] ctrl);
    for (int i = 0; i < 6; i++) if (ctrl[2*i+:2] == 2'd3) return 1'b1;
    return 1'b0;
  endfunction

  // OUTPUT CHECKS
  int stall_run;
  int longest_stall_run;
  int stall_limit_hits;

  always @(posedge clk_core) begin
    if (rst_core_n === 1'b1) begin
      if (trigger !== 1'b0 && !has_trigger(session_cmp_ctrl))
        fail("trigger pulsed with no trigger comparator programmed");
      if ($isunknown({stall, fifo_wr_valid, enc_idle, back_idle, trigger}))
        fail("unknown encoder control output");
      if (stall === 1'b1) begin
        stall_run++;
        if (stall_run > longest_stall_run) longest_stall_run = stall_run;
        if (session_hart[28] !== 1'b1) fail("stall raised with STALL_EN clear");
        if (stall_run > int'(session_stall_limit))
          fail($sformatf("stall high for %0d cycles, limit %0d", stall_run, session_stall_limit));
        if (fabric_reset) fail("stall raised during the fabric reset");
      end else begin
        if (stall_run == int'(session_stall_limit)) stall_limit_hits++;
        stall_run = 0;
      end
    end else begin
      stall_run = 0;
    end
  end

  // TRIGGER PULSES
  // The falling edge holds the value that the next rising edge samples, so a
  // pulse seen there belongs to cycle core_cycle + 1.
  longint unsigned trigger_cycles[$];
  int trigger_session;

  always @(negedge clk_core) begin
    if (rst_core_n === 1'b1 && trigger === 1'b1) begin
      if (trigger_session != session) begin
        trigger_cycles.delete();
        trigger_session = session;
      end
      trigger_cycles.push_back(core_cycle + 1);
    end
  end

  function automatic string write_triggers();
    string path = $sformatf("%shart0.%0d.trg", out_dir, session);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return "";
    end
    if (trigger_session == session)
      foreach (trigger_cycles[i]) $fwrite(fd, "%0d\n", trigger_cycles[i]);
    $fclose(fd);
    return path;
  endfunction

  // IDLE AFTER A DISABLE
  // From the fifth cycle of a disable, a high enc_idle means that the STOP
  // and its padding are already in the FIFO, so no word may follow it until
  // the hart is enabled again.
  int disabled_cycles;
  bit idle_seen;

  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1 || fabric_reset !== 1'b0 || hart_enable !== 1'b0) begin
      disabled_cycles = 0;
      idle_seen = 1'b0;
    end else begin
      if (idle_seen && fifo_wr_valid === 1'b1)
        fail("FIFO write after enc_idle rose with the hart disabled");
      if (disabled_cycles < 4) disabled_cycles++;
      else if (enc_idle === 1'b1) idle_seen = 1'b1;
    end
  end

  // TEST STATE
  core_model core;
  rand_source rng;
  synth_stream synth;
  int seed = 1;
  int max_records;
  string retire_path;
  string elf_path;
  string commits_path;
  string cfg_json;

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk_core);
  endtask

  task automatic set_enable(bit value);
    @(negedge clk_core);
    hart_enable = value;
    if (value) begin
      session_hart = cfg_hart;
      session_stall_limit = cfg_stall_limit;
      session_cmp_ctrl = cfg_cmp_ctrl;
    end
  endtask

  // Disable the hart, let the stop marker and padding out, and write the
  // sink image.
  task automatic drain_and_close();
    int waited = 0;
    core.hold = 1'b1;
    wait_cycles(4);
    set_enable(1'b0);
    fifo.hold = 1'b0;
    fifo.drain_percent = 100;
    wait_cycles(4);
    while (!(enc_idle === 1'b1 && fifo.empty()) && waited < 20000) begin
      @(posedge clk_core);
      waited++;
    end
    if (enc_idle !== 1'b1) fail("enc_idle not raised after the disable");
    wait_cycles(8);
    if (fifo_wr_valid === 1'b1 || enc_idle !== 1'b1) fail("encoder active after enc_idle");
    core.close_log();

    note($sformatf(
         "hart 0: %0d groups, %0d records, %0d instructions, %0d words, %0d drops",
         core.groups_driven,
         core.records_driven,
         core.instructions_driven,
         fifo.words.size(),
         drops[0]
         ));
    void'(fifo.write_image({out_dir, "sink.bin"}));
    check_all_decided(1);
  endtask

  task automatic finish_run(bit decode);
    drain_and_close();
    if (decode)
      add_hart_checks(0, cfg_json, "", elf_path, commits_path, 0,
                      drops[0] == 0 ? COVER_EXACT : COVER_LAST);
    else add_hart_checks(0, cfg_json, "");
  endtask

  // Besides the compare and the decode, every run of the storage tests is
  // held to its decoded PC count, the PC after each overflow, the blocks its
  // SYNCs land on, where its drops begin, and the fewest groups of the
  // situations it was written for.
  task automatic finish_checked(bit synthetic, bit filtered, string needs);
    string records = $sformatf("%shart0.%0d.rec", out_dir, session);
    string decisions = $sformatf("%shart0.%0d.dec", out_dir, session);
    string trace = {out_dir, "sink.bin"};
    string listing = {out_dir, "listing0.log"};
    drain_and_close();
    if (synthetic) begin
      elf_path = {out_dir, "synth.elf"};
      commits_path = {out_dir, "synth.commits"};
      add_check("image0", $sformatf(
                "dv/scripts/synth_image.py --records %s --elf %s --commits %s",
                records,
                elf_path,
                commits_path
                ));
    end

    // A filtered trace leaves the untraced PCs of the window undecoded, so
    // the count check below takes the place of the cover check.
    add_hart_checks(0, cfg_json, "", elf_path, commits_path, 0,
                    filtered ? COVER_NONE : (drops[0] == 0 ? COVER_EXACT : COVER_LAST));
    if (filtered)
      add_check("listing0", $sformatf(
                "model/sbt_model.py decode --elf %s --trace %s --hart 0", elf_path, trace));
    add_check("checks0", $sformatf(
              "dv/scripts/enc_checks.py --records %s --decisions %s --cfg %s --trace %s --listing %s%s",
              records,
              decisions,
              cfg_json,
              trace,
              listing,
              needs == "" ? "" : {" --need ", needs}
              ));
  endtask

  // SYNTHETIC HELPERS
  function automatic record_queue_t branches(int count, int lanes_left = 4);
    record_queue_t group;
    for (int i = 0; i < count && i < lanes_left; i++) begin
      group.push_back(synth.block(KIND_BRANCH, 1, rng.chance(50)));
    end
    return group;
  endfunction

  function automatic void filler_group();
    core.push_group(random_group(synth, rng));
  endfunction

  task automatic wait_drops(longint unsigned previous, int limit);
    int waited = 0;
    while (drops[0] == previous && waited < limit) begin
      if (core.group_plan.size() < 4) filler_group();
      @(posedge clk_core);
      waited++;
    end
    if (drops[0] == previous) fail($sformatf("no group dropped within %0d cycles", limit));
  endtask

  task automatic wait_ovf_marker(longint unsigned previous, int limit);
    int waited = 0;
    while (ovf_marks[0] == previous && waited < limit) begin
      @(posedge clk_core);
      waited++;
    end
    if (ovf_marks[0] == previous) fail($sformatf("no overflow marker within %0d cycles", limit));
  endtask

  task automatic wait_plan_empty();
    while (core.group_plan.size() > 0) @(posedge clk_core);
  endtask

  // TESTS
  task automatic test_replay();
    void'(core.load_retire(retire_path, max_records));
    wait_cycles(rng.between(0, 40));
    set_enable(1'b1);
    while (!core.finished()) begin
      if (rng.chance(2)) fifo.drain_percent = rng.between(20, 100);
      @(posedge clk_core);
    end
    finish_run(1'b1);
  endtask

  // One overflow episode, then the given group as the first one after it.
  task automatic overflow_then(record_queue_t group);
    longint unsigned drops_before = drops[0];
    longint unsigned marks_before = ovf_marks[0];
    fifo.hold = 1'b1;
    wait_drops(drops_before, 4000);
    core.hold = 1'b1;
    wait_cycles(4);
    core.group_plan.delete();
    core.records.delete();
    fifo.hold = 1'b0;
    wait_ovf_marker(marks_before, 4000);
    core.push_group(group);
    core.hold = 1'b0;
    wait_plan_empty();
  endtask

  task automatic test_largest_group();
    set_enable(1'b1);
    repeat (20) filler_group();
    wait_plan_empty();

    // Each variant first as the group that recovers from an overflow
    for (int variant = 0; variant < 3; variant++) begin
      overflow_then(largest_group(synth, variant));
      repeat (10) filler_group();
      wait_plan_empty();
    end

    // Then after enough jumps for a long count, without the overflow
    for (int variant = 0; variant < 3; variant++) begin
      record_queue_t group;
      for (int i = 0; i < 8; i++) begin
        group.delete();
        repeat (4) group.push_back(synth.block(KIND_JUMP, 1));
        core.push_group(group);
      end
      core.push_group(largest_group(synth, variant));
      repeat (10) filler_group();
    end
    wait_plan_empty();
    finish_run(1'b0);
  endtask

  // Trap pairs: a branch and a trap, then the handler's block and xret
  function automatic void push_trap_pairs(int count);
    record_queue_t group;
    repeat (count) begin
      group.delete();
      group.push_back(synth.block(KIND_BRANCH, 1, rng.chance(50)));
      group.push_back(synth.trap(8, 3));
      core.push_group(group);
      group.delete();
      group.push_back(synth.block(KIND_NONE, 2));
      group.push_back(synth.block(KIND_XRET, 1));
      core.push_group(group);
    end
  endfunction

  task automatic test_stall_limit();
    int limit = int'(cfg_stall_limit);
    longint unsigned drops_before;
    if (cfg_hart[28] !== 1'b1) fail("stall test needs STALL_EN in the configuration");
    fifo.drain_percent = 100;
    set_enable(1'b1);
    repeat (10) filler_group();
    wait_plan_empty();

    // TRAP BURST, FIFO FULL BELOW THE LIMIT
    fifo.hold = 1'b1;
    push_trap_pairs(3 * limit);
    wait_cycles(limit / 2);
    fifo.hold = 1'b0;
    wait_plan_empty();
    wait_cycles(200);
    if (drops[0] != 0) fail($sformatf("%0d groups dropped while the stall held", drops[0]));
    if (longest_stall_run == 0) fail("stall never rose with the FIFO held full");

    // FIFO FULL BEYOND THE LIMIT
    drops_before = drops[0];
    fifo.hold = 1'b1;
    push_trap_pairs(6 * limit);
    wait_cycles(3 * limit);
    fifo.hold = 1'b0;
    wait_plan_empty();
    wait_cycles(200);
    if (stall_limit_hits == 0) fail("stall never reached STALL_LIMIT");
    if (drops[0] == drops_before) fail("no drop after the stall limit");
    if (ovf_marks[0] == 0) fail("no overflow marker after the drops");
    finish_run(1'b0);
  endtask

  task automatic test_overflow_open_map();
    record_queue_t   group;
    longint unsigned marks_before;
    set_enable(1'b1);
    for (int round = 0; round < 4; round++) begin
      repeat (10) filler_group();
      wait_plan_empty();

      // Open bits and queued targets, then drops
      fifo.hold = 1'b1;
      for (int i = 0; i < 5; i++) begin
        group = branches(3);
        if (i == 1 || i == 3) group.push_back(synth.block(KIND_IJUMP, 1));
        else group.push_back(synth.block(KIND_BRANCH, 1, 1'b1));
        core.push_group(group);
      end
      marks_before = ovf_marks[0];
      wait_drops(drops[0], 4000);
      repeat (6) filler_group();
      wait_plan_empty();
      fifo.hold = 1'b0;
      repeat (20) filler_group();
      wait_ovf_marker(marks_before, 4000);
      wait_plan_empty();
    end
    finish_run(1'b0);
  endtask

  task automatic test_bmap_straddle();
    if (cfg_hart[12:7] != 6'd32)
      fail($sformatf("straddle test expects BMAP 32, got %0d", cfg_hart[12:7]));
    if (cfg_sync_per < 17'd1024) fail("straddle test expects SYNC_PER of 1024 or more");
    set_enable(1'b1);
    plan_bmap_straddle(core, synth, rng, 9);
    wait_plan_empty();
    finish_run(1'b0);
  endtask

  // SYNTHETIC PROGRAM
  // No two blocks share an address, so the program image and commit log can
  // be rebuilt from the drive log for the decode check. Code runs forward
  // through regions of its own. A far transfer or a trap opens a new region,
  // and a return or xret resumes the region it left, which nothing else
  // enters.
  localparam logic [63:0] LOW_BASE = 64'h0000_0000_8000_0000;
  localparam logic [63:0] HIGH_BASE = 64'hffff_ffff_c000_0000;
  localparam int REGION_BYTES = 1024;
  localparam int HANDLER_BYTES = 256;
  localparam int GROUP_BYTES = 160;  // room for any one group, gaps included
  localparam logic [63:0] JAL_REACH = 64'h000f_0000;  // 1 MB less a margin
  localparam int FRAMES = 64;

  class program_walk;
    rand_source source;
    logic [63:0] pc;
    logic [63:0] limit;
    logic [63:0] low_next;
    logic [63:0] high_next;
    int priv;
    logic [31:0] context_id;
    int far_percent = 30;

    // Resume points of calls and traps, with the end of their region
    logic [63:0] return_pc[$];
    logic [63:0] return_limit[$];
    logic [63:0] trap_pc[$];
    logic [63:0] trap_limit[$];
    int trap_priv[$];
    logic [31:0] trap_context[$];

    function new(rand_source source, int priv, logic [31:0] context_id);
      this.source = source;
      this.priv = priv;
      this.context_id = context_id;
      low_next = LOW_BASE;
      high_next = HIGH_BASE;
      void'(enter(1'b0));
    endfunction

    // REGIONS
    function logic [63:0] enter(bit high);
      if (high) begin
        pc = high_next;
        limit = pc + 64'(HANDLER_BYTES);
        high_next = limit;
      end else begin
        pc = low_next;
        limit = pc + 64'(REGION_BYTES);
        low_next = limit;
      end
      return pc;
    endfunction

    function int room();
      return int'(limit - pc);
    endfunction

    function logic [63:0] near();
      pc = pc + 64'(4 * source.between(1, 4));
      if (pc + 64'd4 > limit) fail("synthetic region overrun by a near target");
      return pc;
    endfunction

    // A JAL reaches the next low region only from nearby low code.
    function bit call_reaches();
      return low_next - pc < JAL_REACH;
    endfunction

    function void push_return(logic [63:0] address);
      return_pc.push_back(address);
      return_limit.push_back(limit);
      if (return_pc.size() > FRAMES) begin
        void'(return_pc.pop_front());
        void'(return_limit.pop_front());
      end
    endfunction

    // BLOCKS
    function record_t block(int kind, int count = 0, bit taken = 0);
      record_t r;
      logic [63:0] fall;
      if (count == 0) count = source.between(1, 2);
      r = make_record(pc, count, kind, 0, 0, priv, context_id);
      fall = pc + 64'(r.size);
      if (fall > limit) fail("synthetic region overrun by a block");
      pc = fall;
      case (kind)
        KIND_BRANCH: begin
          r.taken = taken;
          if (taken) r.target = near();
        end
        KIND_JUMP: r.target = near();
        KIND_CALL: begin
          if (!call_reaches()) fail("direct call out of reach");
          push_return(fall);
          r.target = enter(1'b0);
        end
        KIND_IJUMP: r.target = source.chance(far_percent) ? enter(1'b0) : near();
        KIND_ICALL: begin
          push_return(fall);
          r.target = enter(1'b0);
        end
        KIND_RETURN: r.target = resume_call(1'b1);
        KIND_XRET: r.target = resume_trap();
        default: ;
      endcase
      return r;
    endfunction

    function record_t call_block(int count = 0);
      return block(call_reaches() && source.chance(50) ? KIND_CALL : KIND_ICALL, count);
    endfunction

    // A miss leaves the call unresumed and goes to new code.
    function record_t return_block(bit hit, int count = 0);
      record_t r;
      if (count == 0) count = source.between(1, 2);
      r = make_record(pc, count, KIND_RETURN, 0, 0, priv, context_id);
      if (pc + 64'(r.size) > limit) fail("synthetic region overrun by a block");
      pc = pc + 64'(r.size);
      r.target = resume_call(hit);
      return r;
    endfunction

    function logic [63:0] resume_call(bit hit);
      if (return_pc.size() == 0) return enter(1'b0);
      if (!hit) begin
        void'(return_pc.pop_back());
        void'(return_limit.pop_back());
        return enter(1'b0);
      end
      pc = return_pc.pop_back();
      limit = return_limit.pop_back();
      return pc;
    endfunction

    function record_t bridge();
      record_t r;
      r = make_record(pc, 1, KIND_IJUMP, 0, 0, priv, context_id);
      r.target = enter(1'b0);
      return r;
    endfunction

    // TRAPS
    function record_t trap(int cause, int handler_priv, logic [31:0] handler_context);
      logic [63:0] epc;
      logic [63:0] handler;
      epc = pc;
      trap_pc.push_back(pc);
      trap_limit.push_back(limit);
      trap_priv.push_back(priv);
      trap_context.push_back(context_id);
      if (trap_pc.size() > FRAMES) begin
        void'(trap_pc.pop_front());
        void'(trap_limit.pop_front());
        void'(trap_priv.pop_front());
        void'(trap_context.pop_front());
      end
      handler = enter(1'b1);
      priv = handler_priv;
      context_id = handler_context;
      return make_record(epc, 0, KIND_TRAP, handler, 0, handler_priv, handler_context, cause);
    endfunction

    function logic [63:0] resume_trap();
      if (trap_pc.size() == 0) return enter(1'b0);
      pc = trap_pc.pop_back();
      limit = trap_limit.pop_back();
      priv = trap_priv.pop_back();
      context_id = trap_context.pop_back();
      return pc;
    endfunction

    // An xret to new code at another privilege, as a handler that switches
    // tasks does. The trapped code is not resumed.
    function record_t xret_away(int to_priv, int count = 0);
      record_t r;
      if (count == 0) count = source.between(1, 2);
      r = make_record(pc, count, KIND_XRET, 0, 0, priv, context_id);
      if (pc + 64'(r.size) > limit) fail("synthetic region overrun by a block");
      if (trap_pc.size() > 0) begin
        void'(trap_pc.pop_back());
        void'(trap_limit.pop_back());
        void'(trap_priv.pop_back());
        void'(trap_context.pop_back());
      end
      r.target = enter(1'b0);
      priv = to_priv;
      return r;
    endfunction
  endclass

  program_walk walk;
  logic [31:0] next_context = 32'h0000_0100;

  function automatic logic [31:0] new_context();
    next_context = next_context + 32'h0001_0001;
    return next_context;
  endfunction

  function automatic int random_cause();
    int pick = int'(rng.below(4));
    case (pick)
      0: return 8;
      1: return 11;
      2: return 32'h47;  // machine timer interrupt
      default: return 3;
    endcase
  endfunction

  // DIRECTED GROUPS
  function automatic void push_walk(record_queue_t group);
    core.push_group(group);
    if (rng.chance(5)) core.push_idle(rng.between(1, 4));
  endfunction

  // Bridge to a new region when the next group might not fit.
  function automatic void make_room();
    record_queue_t group;
    if (walk.room() >= GROUP_BYTES) return;
    group.push_back(walk.bridge());
    core.push_group(group);
  endfunction

  function automatic record_queue_t walk_filler();
    record_queue_t group;
    int lanes = rng.between(1, 4);
    int budget = GROUP_INSTRUCTIONS;
    int uninferable = 0;
    make_room();
    for (int i = 0; i < lanes; i++) begin
      int count = rng.between(1, 2);
      int pick = int'(rng.below(12));
      if (count > budget - (lanes - 1 - i)) count = 1;
      budget -= count;
      if (pick < 5) group.push_back(walk.block(KIND_BRANCH, count, rng.chance(50)));
      else if (pick < 6) group.push_back(walk.block(KIND_JUMP, count));
      else if (pick < 7 || uninferable == 2) group.push_back(walk.block(KIND_NONE, count));
      else begin
        uninferable++;
        if (pick < 9) group.push_back(walk.block(KIND_IJUMP, count));
        else if (pick < 10 || walk.return_pc.size() == 0) group.push_back(walk.call_block(count));
        else group.push_back(walk.return_block(rng.chance(85), count));
      end
    end
    return group;
  endfunction

  // A trap in the middle of a group, and the handler's xret in the next one
  function automatic void push_trap_round(int handler_priv);
    record_queue_t group;
    logic [31:0] handler_context;
    make_room();
    group.push_back(walk.block(rng.chance(50) ? KIND_BRANCH : KIND_NONE, 0, rng.chance(30)));
    handler_context = rng.chance(30) ? new_context() : walk.context_id;
    group.push_back(walk.trap(random_cause(), handler_priv, handler_context));
    group.push_back(walk.block(KIND_NONE));
    push_walk(group);
    group.delete();
    group.push_back(walk.block(KIND_BRANCH, 1, rng.chance(50)));
    group.push_back(walk.block(KIND_XRET));
    group.push_back(walk.block(KIND_NONE));
    push_walk(group);
  endfunction

  // Two trap records, the second one in the first handler
  function automatic record_queue_t two_trap_group();
    record_queue_t group;
    group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_JUMP));
    group.push_back(walk.trap(random_cause(), 3, walk.context_id));
    group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_BRANCH, 0, rng.chance(50)));
    group.push_back(walk.trap(random_cause(), 3, rng.chance(20) ? new_context() : walk.context_id));
    return group;
  endfunction

  // Four barriers a group, from context changes and traps
  function automatic record_queue_t barrier_group();
    record_queue_t group;
    int pick = int'(rng.below(3));
    make_room();
    case (pick)
      0: begin
        for (int i = 0; i < 4; i++) begin
          walk.context_id = new_context();
          group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_BRANCH, 0, rng.chance(50)));
        end
      end
      1: begin
        walk.context_id = new_context();
        group.push_back(walk.block(KIND_NONE));
        group.push_back(walk.trap(random_cause(), 3, new_context()));
        walk.context_id = new_context();
        group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_JUMP));
        group.push_back(walk.trap(random_cause(), 3, new_context()));
      end
      default: begin
        walk.context_id = new_context();
        group.push_back(walk.block(KIND_BRANCH, 0, rng.chance(50)));
        group.push_back(walk.trap(random_cause(), 3, new_context()));
        walk.context_id = new_context();
        group.push_back(walk.block(KIND_NONE));
        walk.context_id = new_context();
        group.push_back(walk.block(KIND_NONE));
      end
    endcase
    return group;
  endfunction

  // TRAFFIC
  localparam int TRAFFIC_TRAPS = 1;
  localparam int TRAFFIC_TWO_TRAPS = 2;
  localparam int TRAFFIC_BARRIERS = 3;

  function automatic void push_traffic(int mode);
    case (mode)
      TRAFFIC_TRAPS: begin
        int pick = int'(rng.below(10));
        if (pick < 4) push_trap_round(3);
        else if (pick < 5) begin
          walk.context_id = new_context();
          push_walk(walk_filler());
        end else push_walk(walk_filler());
      end
      TRAFFIC_TWO_TRAPS: core.push_group(two_trap_group());
      TRAFFIC_BARRIERS: begin
        push_walk(rng.chance(80) ? barrier_group() : walk_filler());
        core.push_idle(rng.between(8, 14));
      end
      default: push_walk(walk_filler());
    endcase
  endfunction

  task automatic run_traffic(int cycles, int mode);
    repeat (cycles) begin
      while (core.group_plan.size() < 4) push_traffic(mode);
      @(posedge clk_core);
    end
  endtask

  // Traffic until the drop count moves, or the marker count with marker set
  task automatic traffic_until(bit marker, int mode, int limit);
    longint unsigned previous = marker ? ovf_marks[0] : drops[0];
    int waited = 0;
    while ((marker ? ovf_marks[0] : drops[0]) == previous && waited < limit) begin
      run_traffic(1, mode);
      waited++;
    end
    if ((marker ? ovf_marks[0] : drops[0]) == previous)
      fail(marker ? $sformatf("no overflow marker within %0d cycles", limit) : $sformatf(
           "no group dropped within %0d cycles", limit));
  endtask

  task automatic traffic_until_drop(int mode, int limit);
    traffic_until(1'b0, mode, limit);
  endtask

  task automatic traffic_until_marker(int mode, int limit);
    traffic_until(1'b1, mode, limit);
  endtask

  // End on admitted groups, so that the last overflow gap closes with a SYNC
  // rather than with the STOP of the disable.
  task automatic settle(int mode);
    fifo.hold = 1'b0;
    fifo.drain_percent = 100;
    if (in_drop[0]) traffic_until_marker(mode, 4000);
    wait_plan_empty();
    repeat (40) begin
      push_walk(walk_filler());
      core.push_idle(4);
    end
    wait_plan_empty();
  endtask

  // STORAGE TESTS
  // A periodic SYNC falls at lane 0 of a group, on a block reached by
  // fall-through, and an indirect target follows in the same group.
  task automatic test_periodic_target();
    record_queue_t group;
    if (cfg_sync_per != 17'd16) fail("periodic test expects SYNC_PER 16");
    fifo.drain_percent = rng.between(80, 100);
    set_enable(1'b1);
    for (int i = 0; i < 700; i++) begin
      make_room();
      group.delete();
      group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_BRANCH));
      if (rng.chance(70) || walk.return_pc.size() == 0) group.push_back(walk.block(KIND_IJUMP));
      else if (rng.chance(50)) group.push_back(walk.return_block(rng.chance(70)));
      else group.push_back(walk.block(KIND_ICALL));
      group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_BRANCH));
      if (rng.chance(40)) group.push_back(walk.block(KIND_BRANCH, 1));
      push_walk(group);
      if (core.group_plan.size() > 16) wait_plan_empty();
      if (rng.chance(30)) core.push_idle(1);
      if (rng.chance(3)) fifo.drain_percent = rng.between(80, 100);
    end
    wait_plan_empty();
    finish_checked(1'b1, 1'b0, "periodic_target=30");
  endtask

  // A return that hits the return stack, then a trap record in the same
  // group, at the return address or one block after it.
  task automatic test_return_trap();
    record_queue_t group;
    logic [31:0] handler_context;
    int bodies;
    fifo.drain_percent = rng.between(80, 100);
    set_enable(1'b1);
    for (int round = 0; round < 200; round++) begin
      make_room();
      group.delete();
      group.push_back(walk.block(KIND_BRANCH, 0, rng.chance(50)));
      group.push_back(walk.call_block());
      push_walk(group);
      bodies = rng.between(0, 2);
      repeat (bodies) begin
        group.delete();
        repeat (rng.between(1, 3)) group.push_back(walk.block(KIND_BRANCH, 1, rng.chance(50)));
        push_walk(group);
      end

      group.delete();
      group.push_back(walk.return_block(!rng.chance(10)));
      if (rng.chance(40)) group.push_back(walk.block(KIND_NONE, 1));
      handler_context = rng.chance(30) ? new_context() : walk.context_id;
      group.push_back(walk.trap(random_cause(), 3, handler_context));
      group.push_back(walk.block(KIND_NONE, 1));
      push_walk(group);

      group.delete();
      group.push_back(walk.block(KIND_BRANCH, 1, rng.chance(50)));
      group.push_back(walk.block(KIND_XRET));
      group.push_back(walk.block(KIND_NONE));
      push_walk(group);
      if (rng.chance(30)) push_walk(walk_filler());
      core.push_idle(rng.between(2, 8));
      if (core.group_plan.size() > 16) wait_plan_empty();
    end
    wait_plan_empty();
    finish_checked(1'b1, 1'b0, "return_trap=100");
  endtask

  // Overflow episodes of one traffic mode, each held into the drop for a
  // while and let go at a drawn drain rate.
  task automatic overflow_episodes(int mode, int warm_up, int episodes, int held_most,
                                   int drain_least, int after_least, int after_most);
    set_enable(1'b1);
    run_traffic(warm_up, mode);
    for (int episode = 0; episode < episodes; episode++) begin
      fifo.hold = 1'b1;
      traffic_until_drop(mode, 4000);
      run_traffic(rng.between(0, held_most), mode);
      fifo.hold = 1'b0;
      fifo.drain_percent = rng.between(drain_least, 100);
      traffic_until_marker(mode, 4000);
      run_traffic(rng.between(after_least, after_most), mode);
    end
    settle(mode);
  endtask

  // Tens of overflows with traps and context changes around every recovery
  task automatic test_overflow_recovery();
    overflow_episodes(TRAFFIC_TRAPS, 50, 40, 40, 50, 0, 150);
    note($sformatf("%0d overflow markers", ovf_marks[0]));
    finish_checked(1'b1, 1'b0, "overflow_sync=40");
  endtask

  // Stall mode with two trap records in every group. A drop is legal only
  // after the stall fell at STALL_LIMIT.
  bit check_stall_drops;
  int limit_hits_seen;
  longint unsigned drops_seen;
  longint unsigned marks_seen;
  int stall_drop_errors;

  always @(negedge clk_core) begin
    if (check_stall_drops) begin
      if (drops[0] != drops_seen && limit_hits_seen == stall_limit_hits && stall_drop_errors < 5) begin
        fail($sformatf(
             "group dropped while the stall held (stall run %0d of %0d cycles)",
             stall_run,
             cfg_stall_limit
             ));
        stall_drop_errors++;
      end
      drops_seen = drops[0];
      if (ovf_marks[0] != marks_seen) limit_hits_seen = stall_limit_hits;
      marks_seen = ovf_marks[0];
    end
  end

  task automatic test_stall_two_traps();
    int limit = int'(cfg_stall_limit);
    if (cfg_hart[28] !== 1'b1) fail("stall test needs STALL_EN in the configuration");
    fifo.drain_percent = 100;
    set_enable(1'b1);
    run_traffic(20, TRAFFIC_TWO_TRAPS);
    check_stall_drops = 1'b1;

    // Held below the limit
    for (int round = 0; round < 6; round++) begin
      fifo.hold = 1'b1;
      run_traffic(rng.between(limit / 4, limit * 3 / 4), TRAFFIC_TWO_TRAPS);
      fifo.hold = 1'b0;
      run_traffic(rng.between(20, 200), TRAFFIC_TWO_TRAPS);
    end
    note($sformatf("longest stall %0d cycles while held below the limit", longest_stall_run));
    if (longest_stall_run == 0) fail("stall never rose with the FIFO held full");
    if (drops[0] != 0) fail($sformatf("%0d groups dropped while the stall held", drops[0]));

    // Held past the limit
    for (int round = 0; round < 3; round++) begin
      fifo.hold = 1'b1;
      run_traffic(3 * limit, TRAFFIC_TWO_TRAPS);
      fifo.hold = 1'b0;
      traffic_until_marker(TRAFFIC_TWO_TRAPS, 4000);
      run_traffic(rng.between(20, 200), TRAFFIC_TWO_TRAPS);
    end
    wait_plan_empty();
    wait_cycles(100);
    check_stall_drops = 1'b0;
    note($sformatf(
         "longest stall %0d cycles, %0d stalls at the limit, %0d drops, %0d markers",
         longest_stall_run,
         stall_limit_hits,
         drops[0],
         ovf_marks[0]
         ));
    if (stall_limit_hits < 3) fail("stall did not reach STALL_LIMIT in every long hold");
    finish_checked(1'b1, 1'b0, "overflow_sync=3");
  endtask

  // Groups of four barriers each with the FIFO held, so the barrier payloads
  // outrun the main entries.
  task automatic test_barrier_full();
    overflow_episodes(TRAFFIC_BARRIERS, 30, 10, 30, 40, 20, 200);
    finish_checked(1'b1, 1'b0, "four_barriers=200 overflow_sync=10");
  endtask

  // Groups with three compressions or three barriers. Only machine mode is
  // traced, so an xret into user code ends its group with a STOP.
  task automatic test_multi_pass();
    record_queue_t group;
    if (cfg_hart[27:24] != 4'b1000) fail("multi-pass test expects the machine-only filter");
    walk.priv = 3;
    fifo.drain_percent = rng.between(80, 100);
    set_enable(1'b1);
    repeat (10) push_walk(walk_filler());
    for (int round = 0; round < 240; round++) begin
      make_room();
      group.delete();
      case (round % 4)
        // Trap, handler xret into user code, user block
        0: begin
          if (rng.chance(50)) walk.context_id = new_context();
          group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_BRANCH));
          group.push_back(walk.trap(random_cause(), 3, walk.context_id));
          group.push_back(walk.xret_away(0));
          group.push_back(walk.block(KIND_NONE));
          push_walk(group);
          repeat (rng.between(0, 2)) push_walk(walk_filler());
          make_room();
          group.delete();
          group.push_back(walk.block(KIND_NONE));
          group.push_back(walk.trap(8, 3, walk.context_id));
          group.push_back(walk.block(KIND_NONE));
          push_walk(group);
        end
        // Returns that miss around one or two context changes
        1: begin
          group.push_back(walk.block(KIND_NONE));
          group.push_back(walk.block(KIND_ICALL));
          push_walk(group);
          group.delete();
          group.push_back(walk.return_block(1'b0));
          if (rng.chance(50)) begin
            walk.context_id = new_context();
            group.push_back(walk.block(KIND_NONE, 1));
          end
          walk.context_id = new_context();
          group.push_back(walk.block(KIND_BRANCH, 1, rng.chance(50)));
          group.push_back(walk.return_block(1'b0));
          push_walk(group);
        end
        // Two traps with a context change between them
        2: begin
          group.push_back(walk.block(KIND_NONE));
          group.push_back(walk.trap(random_cause(), 3, walk.context_id));
          walk.context_id = new_context();
          group.push_back(walk.block(rng.chance(50) ? KIND_NONE : KIND_JUMP));
          group.push_back(walk.trap(random_cause(), 3, walk.context_id));
          push_walk(group);
        end
        // New context, trap, handler block ending in an indirect jump
        default: begin
          walk.context_id = new_context();
          group.push_back(walk.block(KIND_NONE));
          group.push_back(walk.trap(random_cause(), 3, walk.context_id));
          group.push_back(walk.block(rng.chance(50) ? KIND_IJUMP : KIND_ICALL));
          push_walk(group);
        end
      endcase
      repeat (rng.between(0, 2)) push_walk(walk_filler());
      core.push_idle(rng.between(3, 8));
      if (core.group_plan.size() > 16) wait_plan_empty();
    end
    repeat (5) push_walk(walk_filler());
    wait_plan_empty();
    finish_checked(1'b1, 1'b1, "three_compressions=40 three_barriers=60 four_items=40");
  endtask

  // The syscall loop traced in user mode only. In most stretches the FIFO
  // is kept nearly full in user code and held through the kernel, so the
  // groups that trace nothing meet a full back end. From every third stretch
  // on, the FIFO is held through user and kernel code until groups have been
  // dropped, and let go inside the kernel, so the recovery falls where
  // nothing is traced.
  task automatic test_filter_syscall();
    int kernel_stretches = 0;
    int full_stretches = 0;
    int kernel_recoveries = 0;
    int kernel_cycles = 0;
    bit in_kernel = 1'b0;
    bit overrun = 1'b0;
    longint unsigned drops_armed = 0;
    longint unsigned markers_seen = 0;
    if (cfg_hart[27:24] != 4'b0001) fail("filter test expects the user-only filter");
    if (cfg_sync_per != 17'd16) fail("filter test expects SYNC_PER 16");
    void'(core.load_retire(retire_path, max_records));
    core.bubble_percent = 0;
    fifo.drain_percent  = 100;
    set_enable(1'b1);
    while (!core.finished()) begin
      bit kernel = core.records.size() > 0 && !cfg_hart[24+core.records[0].priv];
      if (kernel && !in_kernel) begin
        kernel_stretches++;
        kernel_cycles = 0;
      end
      if (!kernel && in_kernel) begin
        if (!overrun && fifo_free == 8'd0) full_stretches++;
        if (overrun && drops[0] != drops_armed) overrun = 1'b0;
        else if (!overrun && kernel_stretches % 3 == 2) begin
          overrun = 1'b1;
          drops_armed = drops[0];
        end
      end
      if (kernel) kernel_cycles++;
      if (ovf_marks[0] != markers_seen && kernel) kernel_recoveries++;
      markers_seen = ovf_marks[0];
      in_kernel = kernel;

      if (overrun) fifo.hold = !(kernel && kernel_cycles > 4 && drops[0] != drops_armed);
      else fifo.hold = kernel || fifo_free > 8'd2;
      @(posedge clk_core);
    end
    note($sformatf(
         "%0d kernel stretches, %0d held with the FIFO full, %0d recoveries in the kernel",
         kernel_stretches,
         full_stretches,
         kernel_recoveries
         ));
    if (full_stretches < 10) fail("fewer than 10 kernel stretches met a full FIFO");
    if (kernel_recoveries < 3) fail("fewer than 3 overflow recoveries fell in the kernel");
    finish_checked(1'b0, 1'b1, "");
  endtask

  // MAIN
  string test = "enc_replay";
  logic [31:0] hart_cfg = 32'h0f00_1040;
  int sync_per = 4096;
  int stall_limit = 1024;
  int ovf_space = 32;
  // Comparators stay off unless a test's plusargs set them
  logic [255:0] cmp_addr = '0;
  logic [63:0] ctx_value = '0;
  logic [63:0] ctx_mask = '0;
  logic [15:0] cmp_ctrl = '0;
  logic [6:0] data_cfg = '0;

  // Comparator k of hart 0 sits in bits 64k and up of cfg_cmp_addr, and
  // context comparator k in bits 32k and up of the context ports.
  function automatic void read_comparators();
    logic [63:0] address;
    logic [31:0] word;
    for (int k = 0; k < 4; k++)
    if ($value$plusargs($sformatf("cmp_addr0_%0d=%%h", k), address)) cmp_addr[64*k+:64] = address;
    for (int k = 0; k < 2; k++) begin
      if ($value$plusargs($sformatf("ctx_value0_%0d=%%h", k), word)) ctx_value[32*k+:32] = word;
      if ($value$plusargs($sformatf("ctx_mask0_%0d=%%h", k), word)) ctx_mask[32*k+:32] = word;
    end
    void'($value$plusargs("cmp_ctrl0=%h", cmp_ctrl));
  endfunction

  // CONFIGURATION HELD THROUGH A FABRIC RESET
  // A fabric reset clears the register file at once, while the encoder sees
  // fabric_reset and its enable fall only after their synchronizers. The
  // cfg_* ports therefore show reset values to an enabled encoder for as
  // long as an enable change may take, 4 fabric cycles and then 32 core
  // cycles, counted here at the nominal fabric clock.
  localparam int FABRIC_HALF_PS = 1250;
  localparam int CROSSING_CYCLES = (8 * FABRIC_HALF_PS + 2 * CORE_HALF_PS - 1) /
      (2 * CORE_HALF_PS) + 32;
  localparam int QUIET_CYCLES = 8;  // last group's trigger pulse ahead of the reset
  localparam logic [28:0] HART_CFG_RESET = 29'h0f00_1040;
  localparam int SYNC_ENABLE = 'h15;
  localparam int SYNC_RESTART = 'h55;

  task automatic clear_registers();
    @(negedge clk_core);
    cfg_hart = HART_CFG_RESET;
    cfg_data = '0;
    cfg_sync_per = 17'd4096;
    cfg_stall_limit = 16'd1024;
    cfg_ovf_space = 8'd32;
    cfg_cmp_addr = '0;
    cfg_ctx_value = '0;
    cfg_ctx_mask = '0;
    cfg_cmp_ctrl = '0;
  endtask

  // One register a transfer, two fabric cycles apart
  task automatic next_transfer();
    repeat (3) @(negedge clk_core);
  endtask

  task automatic write_registers(logic [255:0] addresses);
    next_transfer();
    cfg_hart = hart_cfg[28:0];
    next_transfer();
    cfg_data = data_cfg;
    next_transfer();
    cfg_sync_per = 17'(sync_per);
    next_transfer();
    cfg_stall_limit = 16'(stall_limit);
    next_transfer();
    cfg_ovf_space = 8'(ovf_space);
    for (int half = 0; half < 8; half++) begin
      next_transfer();
      cfg_cmp_addr[32*half+:32] = addresses[32*half+:32];
    end
    for (int k = 0; k < 2; k++) begin
      next_transfer();
      cfg_ctx_value[32*k+:32] = ctx_value[32*k+:32];
      next_transfer();
      cfg_ctx_mask[32*k+:32] = ctx_mask[32*k+:32];
    end
    next_transfer();
    cfg_cmp_ctrl = cmp_ctrl;
  endtask

  // The model's configuration of a session, from the values on the ports
  function automatic string write_model_cfg(int number);
    string path = $sformatf("%scfg.%0d.json", out_dir, number);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return "";
    end
    $fwrite(fd, "{\"va\": %0d, \"bmap\": %0d, \"jtc\": %0d, \"ras\": %0d, \"sync_per\": %0d",
            cfg_hart[6:0], cfg_hart[12:7], cfg_hart[17:13], cfg_hart[23:18], cfg_sync_per);
    $fwrite(fd, ", \"priv\": %0d, \"data_mode\": %0d, \"data_table\": %0d", cfg_hart[27:24],
            cfg_data[1:0], cfg_data[6:2]);
    $fwrite(fd, ", \"cmp_addr\": [%0d, %0d, %0d, %0d]", cfg_cmp_addr[63:0], cfg_cmp_addr[127:64],
            cfg_cmp_addr[191:128], cfg_cmp_addr[255:192]);
    $fwrite(fd, ", \"cmp_action\": [%0d, %0d, %0d, %0d]", cfg_cmp_ctrl[1:0], cfg_cmp_ctrl[3:2],
            cfg_cmp_ctrl[5:4], cfg_cmp_ctrl[7:6]);
    $fwrite(fd, ", \"ctx_value\": [%0d, %0d], \"ctx_mask\": [%0d, %0d]", cfg_ctx_value[31:0],
            cfg_ctx_value[63:32], cfg_ctx_mask[31:0], cfg_ctx_mask[63:32]);
    $fwrite(fd, ", \"ctx_action\": [%0d, %0d], \"range_mode\": [%0d, %0d]}\n", cfg_cmp_ctrl[9:8],
            cfg_cmp_ctrl[11:10], cfg_cmp_ctrl[13:12], cfg_cmp_ctrl[15:14]);
    $fclose(fd);
    return path;
  endfunction

  // First byte of the captured stream that is not PAD
  function automatic int first_header();
    foreach (fifo.words[w]) begin
      for (int b = 0; b < 8; b++) begin
        if (fifo.words[w][8*b+:8] != 8'h00) return int'(fifo.words[w][8*b+:8]);
      end
    end
    return -1;
  endfunction

  // The ingress logs no restart for a session that a fabric reset opened.
  // When the restart SYNC of the last core reset is still owed, the model
  // gets a copy of the log with the restart ahead of every line. The
  // session number moves on first, so that the monitor closes the log.
  task automatic owed_restart_log(input longint unsigned cycle, output string path);
    int number = session;
    string source_path = $sformatf("%shart0.%0d.dec", out_dir, number);
    string line;
    int source;
    int fd;
    path = $sformatf("%shart0.%0d.restart.dec", out_dir, number);
    session++;
    wait_cycles(2);
    source = $fopen(source_path, "r");
    fd = $fopen(path, "w");
    if (source == 0 || fd == 0) begin
      fail($sformatf("cannot copy %s to %s", source_path, path));
      return;
    end
    $fwrite(fd, "%0d R\n", cycle);
    while ($fgets(line, source) > 0) $fwrite(fd, "%s", line);
    $fclose(source);
    $fclose(fd);
  endtask

  // A session with a non-default configuration is cut by a fabric reset
  // while busy, and a second one is started after it. With empty set, pair
  // 0 holds its range backwards in the first session, so nothing is traced
  // and the restart SYNC of the core reset is still owed to the second one.
  task automatic test_cfg_hold(bit empty);
    logic [255:0] first_addresses = cmp_addr;
    longint unsigned drops_before;
    longint unsigned restart_cycle;
    int reset_cycle;
    string first_cfg;
    string second_cfg;
    string decisions;
    string triggers;
    int first_cycles;
    bit backlog;
    int lead;
    int enable_cycle;
    int waited;
    int first_words;
    int header;
    if (cmp_ctrl[13:12] != 2'd2 || !has_trigger(cmp_ctrl))
      fail("hold test expects an include range on pair 0 and a trigger comparator");
    if (empty) begin
      first_addresses[63:0]   = cmp_addr[127:64];
      first_addresses[127:64] = cmp_addr[63:0];
    end
    @(negedge clk_core);
    cfg_cmp_addr = first_addresses;
    first_cfg = write_model_cfg(0);
    void'(core.load_retire(retire_path, max_records));

    // The load stays below the drain rate, because a drop still open at the
    // fabric reset would leave the next session's first SYNC unspecified.
    core.bubble_percent = rng.between(30, 50);
    fifo.drain_percent  = rng.between(80, 100);
    set_enable(1'b1);
    first_cycles = rng.between(1000, 1600);
    repeat (first_cycles) begin
      if (rng.chance(2)) fifo.drain_percent = rng.between(80, 100);
      @(posedge clk_core);
    end
    if (core.finished()) fail("program ended before the fabric reset");
    fifo.drain_percent = 100;
    while (in_drop[0] && !core.finished()) @(posedge clk_core);
    drops_before = drops[0];

    // BACKLOG
    // In half of the traced seeds the FIFO is held full for a while, so
    // that the back end and the data unit still work through groups of the
    // session after the registers clear. In the others the queues are
    // nearly empty, so that a stop marker can drain before the fabric reset.
    backlog = !empty && rng.chance(50);
    if (backlog) begin
      fifo.hold = 1'b1;
      waited = 0;
      while (fifo_free != 8'd0 && waited < 2000) begin
        @(posedge clk_core);
        waited++;
      end
      if (fifo_free != 8'd0) fail("FIFO not full after 2000 cycles held");
      wait_cycles(rng.between(10, 20));
    end

    // REGISTER RESET
    // The two levels cross on their own synchronizers, so either can reach
    // the encoder first. The later one arrives CROSSING_CYCLES after the
    // registers clear. With the enable up to 16 cycles ahead, the encoder
    // drains its stop marker under the reset values.
    lead = rng.between(-2, 16);
    enable_cycle = lead > 0 ? CROSSING_CYCLES - lead : CROSSING_CYCLES;
    reset_cycle = lead < 0 ? CROSSING_CYCLES + lead : CROSSING_CYCLES;
    clear_registers();
    fifo.hold = 1'b0;
    note($sformatf(
         "registers at reset values from cycle %0d, %0d words written, %s, enable falls %0d cycles and fabric_reset rises %0d cycles later",
         core_cycle,
         fifo.words.size(),
         backlog ? "FIFO held full" : "queues nearly empty",
         enable_cycle,
         reset_cycle
         ));
    for (int cycle = 1; cycle <= CROSSING_CYCLES; cycle++) begin
      @(negedge clk_core);
      if (cycle == (enable_cycle < reset_cycle ? enable_cycle : reset_cycle) - QUIET_CYCLES)
        core.hold = 1'b1;
      if (cycle == enable_cycle) hart_enable = 1'b0;
      if (cycle == reset_cycle) begin
        fabric_reset = 1'b1;
        fabric_in_reset = 1'b1;
        fifo_clear = 1'b1;
        first_words = fifo.words.size() - fifo.words.size() % 2;
        if (drops[0] != drops_before) fail("groups dropped while the registers read reset values");
      end
    end
    restart_cycle = core_cycle;
    wait_cycles(rng.between(8, 30));

    // FIRST SESSION, UP TO THE RESET
    header = first_header();
    note($sformatf(
         "%0d words before the fabric reset, %0d words offered during it",
         first_words,
         fifo.cleared_writes
         ));
    if (empty && first_words != 0)
      fail($sformatf("%0d words written while the include range was empty", first_words));
    if (!empty && header != SYNC_RESTART)
      fail($sformatf("first session opens with 0x%02h, expected a restart SYNC", header));
    if (presented_cycles[0].size() != 0) fail("groups left undecided at the fabric reset");
    void'(fifo.write_image({out_dir, "sink.0.bin"}, first_words));
    add_check("compare_before_reset", $sformatf(
              "model/sbt_model.py compare --records %shart0.0.rec --decisions %shart0.0.dec --cfg %s --trace %ssink.0.bin --hart 0 --full --triggers %s",
              out_dir,
              out_dir,
              first_cfg,
              out_dir,
              write_triggers()
              ));
    fifo.discard();
    session++;

    // SECOND SESSION
    @(negedge clk_core);
    fabric_reset = 1'b0;
    fabric_in_reset = 1'b0;
    wait_cycles(20);
    @(negedge clk_core);
    fifo_clear = 1'b0;
    write_registers(cmp_addr);
    second_cfg = write_model_cfg(1);
    set_enable(1'b1);
    core.hold = 1'b0;
    while (!core.finished()) begin
      if (rng.chance(2)) fifo.drain_percent = rng.between(80, 100);
      @(posedge clk_core);
    end
    drain_and_close();
    header = first_header();
    if (header != (empty ? SYNC_RESTART : SYNC_ENABLE))
      fail($sformatf(
           "second session opens with 0x%02h, expected a SYNC of reason %s",
           header,
           empty ? "restart" : "enable"
           ));
    add_hart_checks(0, second_cfg, "", elf_path, commits_path, core.session_skip, COVER_NONE, 1'b0);
    triggers  = write_triggers();
    decisions = $sformatf("%shart0.1.dec", out_dir);
    if (empty) owed_restart_log(restart_cycle, decisions);
    add_check("compare_after_reset", $sformatf(
              "model/sbt_model.py compare --records %shart0.1.rec --decisions %s --cfg %s --trace %ssink.bin --hart 0 --triggers %s",
              out_dir,
              decisions,
              second_cfg,
              out_dir,
              triggers
              ));
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out_dir=%s", out_dir));
    void'($value$plusargs("cfg_hart0=%h", hart_cfg));
    void'($value$plusargs("sync_per=%d", sync_per));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("ovf_space=%d", ovf_space));
    read_comparators();
    void'($value$plusargs("max_records=%d", max_records));
    void'($value$plusargs("retire0=%s", retire_path));
    void'($value$plusargs("elf0=%s", elf_path));
    void'($value$plusargs("commits0=%s", commits_path));
    void'($value$plusargs("cfg_json0=%s", cfg_json));
    test_name = test;
    rng = new(64'(seed));
    synth = new(rng, 64'h0000_0000_8000_0000, 0, 32'h0000_0011);
    core = new(0, rif, 32'(seed));
    walk = new(rng, 0, 32'h0000_0011);
    core.bubble_percent = rng.between(0, 30);
    fifo.drain_percent = rng.between(30, 67);
    if (cfg_json == "") fail("no +cfg_json0 for the model check");

    core.hold = 1'b1;
    fork
      core.run();
    join_none

    // RESET
    // The reset falls at 1 ps, so that the asynchronous resets see an edge.
    rst_core_n = 1'b1;
    #1;
    rst_core_n = 1'b0;
    fabric_reset = 1'b1;
    hart_enable = 1'b0;
    fifo_clear = 1'b0;
    cfg_hart = hart_cfg[28:0];
    void'($value$plusargs("cfg_data0=%h", data_cfg));
    cfg_data = data_cfg;
    cfg_sync_per = 17'(sync_per);
    cfg_stall_limit = 16'(stall_limit);
    cfg_ovf_space = 8'(ovf_space);
    cfg_cmp_addr = cmp_addr;
    cfg_ctx_value = ctx_value;
    cfg_ctx_mask = ctx_mask;
    cfg_cmp_ctrl = cmp_ctrl;
    wait_cycles(5);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    wait_cycles(3);
    @(negedge clk_core);
    fabric_reset = 1'b0;
    wait_cycles(4);
    core.hold = 1'b0;

    case (test)
      "enc_replay", "enc_recursion": test_replay();
      "enc_sync_per_max": begin
        test_replay();
        add_check("periodic0", $sformatf(
                  "dv/tb/common/cover_check.py --trace %ssink.bin --cfg %s --periodic 2",
                  out_dir,
                  cfg_json
                  ));
      end
      "enc_largest_group": test_largest_group();
      "enc_stall_limit": test_stall_limit();
      "enc_overflow_open_map": test_overflow_open_map();
      "enc_bmap_straddle": test_bmap_straddle();
      "enc_periodic_target": test_periodic_target();
      "enc_return_trap": test_return_trap();
      "enc_overflow_recovery": test_overflow_recovery();
      "enc_stall_two_traps": test_stall_two_traps();
      "enc_barrier_full": test_barrier_full();
      "enc_multi_pass": test_multi_pass();
      "enc_filter_syscall": test_filter_syscall();
      "enc_cfg_hold": test_cfg_hold(1'b0);
      "enc_cfg_hold_empty": test_cfg_hold(1'b1);
      default: fail($sformatf("unknown test %s", test));
    endcase

    timebase_check.report();
    close_checks();
    report_and_finish();
  end

endmodule
