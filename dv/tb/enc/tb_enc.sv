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

  // ENCODER
  logic        stall;
  logic        trigger;
  logic [63:0] time_count;
  logic [28:0] cfg_hart;
  logic [16:0] cfg_sync_per;
  logic [15:0] cfg_stall_limit;
  logic [ 7:0] cfg_ovf_space;
  logic        hart_enable;
  logic [ 7:0] fifo_free;
  logic        fifo_wr_valid;
  logic [63:0] fifo_wr_data;
  logic        fifo_wr_entry;
  logic        enc_idle;
  logic [31:0] ovf_count_gray;
  logic        fifo_clear;

  assign rif.stall = stall;

  sbt_encoder dut (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .rt_valid       (rt_valid),
      .rt_start       (rt_start),
      .rt_count       (rt_count),
      .rt_size        (rt_size),
      .rt_kind        (rt_kind),
      .rt_taken       (rt_taken),
      .rt_target      (rt_target),
      .rt_priv        (rt_priv),
      .rt_context     (rt_context),
      .rt_cause       (rt_cause),
      .stall          (stall),
      .trigger        (trigger),
      .time_count     (time_count),
      .cfg_hart       (cfg_hart),
      .cfg_sync_per   (cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space  (cfg_ovf_space),
      .hart_enable    (hart_enable),
      .fabric_reset   (fabric_reset),
      .fifo_free      (fifo_free),
      .fifo_wr_valid  (fifo_wr_valid),
      .fifo_wr_data   (fifo_wr_data),
      .fifo_wr_entry  (fifo_wr_entry),
      .enc_idle       (enc_idle),
      .ovf_count_gray (ovf_count_gray)
  );

  sbt_tb_enc_fifo fifo (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .clear   (fifo_clear),
      .wr_valid(fifo_wr_valid),
      .wr_data (fifo_wr_data),
      .wr_entry(fifo_wr_entry),
      .free    (fifo_free)
  );

  sbt_tb_watchdog watchdog (.clk(clk_core));

  // TIMEBASE
  // The encoder takes the converted count, which steps at most once every
  // two core cycles.
  initial begin
    time_count = {1'b0, 31'($urandom), 32'hffff_f000};
    timebase_count = time_count;
    forever begin
      repeat (2 + $urandom % 2) @(posedge clk_core);
      time_count <= time_count + 64'd1;
      timebase_count <= time_count + 64'd1;
    end
  end

  // OUTPUT CHECKS
  int stall_run;
  int longest_stall_run;
  int stall_limit_hits;

  always @(posedge clk_core) begin
    if (rst_core_n === 1'b1) begin
      if (trigger !== 1'b0) fail("trigger is not low");
      if ($isunknown({stall, fifo_wr_valid, enc_idle})) fail("unknown encoder control output");
      if (stall === 1'b1) begin
        stall_run++;
        if (stall_run > longest_stall_run) longest_stall_run = stall_run;
        if (cfg_hart[28] !== 1'b1) fail("stall raised with STALL_EN clear");
        if (stall_run > int'(cfg_stall_limit)) fail($sformatf("stall high for %0d cycles, limit %0d",
                                                              stall_run, cfg_stall_limit));
        if (fabric_reset) fail("stall raised during the fabric reset");
      end else begin
        if (stall_run == int'(cfg_stall_limit)) stall_limit_hits++;
        stall_run = 0;
      end
    end else begin
      stall_run = 0;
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
  endtask

  // Disable the hart, let the stop marker and padding out, and write the
  // sink image and the model checks.
  task automatic finish_run(bit decode);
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

    note($sformatf("hart 0: %0d groups, %0d records, %0d instructions, %0d words, %0d drops",
                   core.groups_driven, core.records_driven, core.instructions_driven,
                   fifo.words.size(), drops[0]));
    void'(fifo.write_image({out_dir, "sink.bin"}));
    check_all_decided(1);
    if (decode)
      add_hart_checks(0, cfg_json, "", elf_path, commits_path, 0,
                      drops[0] == 0 ? COVER_EXACT : COVER_LAST);
    else add_hart_checks(0, cfg_json, "");
  endtask

  // SYNTHETIC HELPERS
  function automatic record_queue_t branches(int count, int lanes_left = 4);
    record_queue_t group;
    for (int i = 0; i < count && i < lanes_left; i++)
      group.push_back(synth.block(KIND_BRANCH, 1, rng.chance(50)));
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

  task automatic test_stall_limit();
    record_queue_t group;
    int limit = int'(cfg_stall_limit);
    longint unsigned drops_before;
    if (cfg_hart[28] !== 1'b1) fail("stall test needs STALL_EN in the configuration");
    fifo.drain_percent = 100;
    set_enable(1'b1);
    repeat (10) filler_group();
    wait_plan_empty();

    // TRAP BURST, FIFO FULL BELOW THE LIMIT
    fifo.hold = 1'b1;
    for (int i = 0; i < 3 * limit; i++) begin
      group.delete();
      group.push_back(synth.block(KIND_BRANCH, 1, rng.chance(50)));
      group.push_back(synth.trap(8, 3));
      core.push_group(group);
      group.delete();
      group.push_back(synth.block(KIND_NONE, 2));
      group.push_back(synth.block(KIND_XRET, 1));
      core.push_group(group);
    end
    wait_cycles(limit / 2);
    fifo.hold = 1'b0;
    wait_plan_empty();
    wait_cycles(200);
    if (drops[0] != 0) fail($sformatf("%0d groups dropped while the stall held", drops[0]));
    if (longest_stall_run == 0) fail("stall never rose with the FIFO held full");

    // FIFO FULL BEYOND THE LIMIT
    drops_before = drops[0];
    fifo.hold = 1'b1;
    for (int i = 0; i < 6 * limit; i++) begin
      group.delete();
      group.push_back(synth.block(KIND_BRANCH, 1, rng.chance(50)));
      group.push_back(synth.trap(8, 3));
      core.push_group(group);
      group.delete();
      group.push_back(synth.block(KIND_NONE, 2));
      group.push_back(synth.block(KIND_XRET, 1));
      core.push_group(group);
    end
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
    record_queue_t group;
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
    if (cfg_hart[12:7] != 6'd32) fail($sformatf("straddle test expects BMAP 32, got %0d", cfg_hart[12:7]));
    if (cfg_sync_per < 17'd1024) fail("straddle test expects SYNC_PER of 1024 or more");
    set_enable(1'b1);
    plan_bmap_straddle(core, synth, rng, 9);
    wait_plan_empty();
    finish_run(1'b0);
  endtask

  // MAIN
  string test = "enc_replay";
  logic [31:0] hart_cfg = 32'h0f00_1040;
  int sync_per = 4096;
  int stall_limit = 1024;
  int ovf_space = 32;

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out_dir=%s", out_dir));
    void'($value$plusargs("cfg_hart0=%h", hart_cfg));
    void'($value$plusargs("sync_per=%d", sync_per));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("ovf_space=%d", ovf_space));
    void'($value$plusargs("max_records=%d", max_records));
    void'($value$plusargs("retire0=%s", retire_path));
    void'($value$plusargs("elf0=%s", elf_path));
    void'($value$plusargs("commits0=%s", commits_path));
    void'($value$plusargs("cfg_json0=%s", cfg_json));
    test_name = test;
    rng = new(64'(seed));
    synth = new(rng, 64'h0000_0000_8000_0000, 0, 32'h0000_0011);
    core = new(0, rif, 32'(seed));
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
    cfg_sync_per = 17'(sync_per);
    cfg_stall_limit = 16'(stall_limit);
    cfg_ovf_space = 8'(ovf_space);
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
      "enc_largest_group": test_largest_group();
      "enc_stall_limit": test_stall_limit();
      "enc_overflow_open_map": test_overflow_open_map();
      "enc_bmap_straddle": test_bmap_straddle();
      default: fail($sformatf("unknown test %s", test));
    endcase

    close_checks();
    report_and_finish();
  end

endmodule
