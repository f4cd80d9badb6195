
module tb_top;

  import sbt_tb_pkg::*;

  localparam int HARTS = 8;
  localparam int BUF_BYTES = 65536;
  localparam int SEGMENT_BYTES = 512;

  // REGISTER OFFSETS
  localparam logic [16:0] REG_ID = 17'h000;
  localparam logic [16:0] REG_CTRL = 17'h004;
  localparam logic [16:0] REG_STATUS = 17'h008;
  localparam logic [16:0] REG_HART_EN = 17'h00c;
  localparam logic [16:0] REG_SYNC_PER = 17'h010;
  localparam logic [16:0] REG_STALL_LIMIT = 17'h014;
  localparam logic [16:0] REG_OVF_SPACE = 17'h018;
  localparam logic [16:0] REG_FUNNEL_WEIGHT = 17'h01c;
  localparam logic [16:0] REG_SINK_BASE_LO = 17'h020;
  localparam logic [16:0] REG_SINK_BASE_HI = 17'h024;
  localparam logic [16:0] REG_SINK_SIZE_LO = 17'h028;
  localparam logic [16:0] REG_SINK_SIZE_HI = 17'h02c;
  localparam logic [16:0] REG_SINK_WPTR_LO = 17'h030;
  localparam logic [16:0] REG_SINK_WPTR_HI = 17'h034;
  localparam logic [16:0] REG_SINK_IPTR_LO = 17'h038;
  localparam logic [16:0] REG_SINK_IPTR_HI = 17'h03c;
  localparam logic [16:0] REG_ERR_ADDR_LO = 17'h040;
  localparam logic [16:0] REG_ERR_ADDR_HI = 17'h044;
  localparam logic [16:0] REG_HART_CFG = 17'h100;
  localparam logic [16:0] REG_OVF_COUNT = 17'h140;
  localparam logic [16:0] REG_HART_DCFG = 17'h120;
  localparam logic [16:0] REG_TRIG_STATUS = 17'h048;
  localparam logic [16:0] BUFFER_WINDOW = 17'h10000;

  localparam logic [31:0] CTRL_EN = 32'h1;
  localparam logic [31:0] CTRL_SINK_AXI = 32'h2;
  localparam logic [31:0] CTRL_WRAP = 32'h4;
  localparam logic [31:0] CTRL_FLUSH = 32'h8;
  localparam logic [31:0] STATUS_IDLE = 32'h1;
  localparam logic [31:0] STATUS_FULL = 32'h2;
  localparam logic [31:0] STATUS_WRAPPED = 32'h4;
  localparam logic [31:0] STATUS_ERR = 32'h8;
  localparam logic [31:0] ID_VALUE = 32'h5b7e_0100;
  localparam logic [31:0] HART_CFG_RESET = 32'h0f00_1040;
  localparam int HART_CFG_BMAP_LSB = 7;
  localparam int HART_CFG_JTC_LSB = 13;
  localparam int HART_CFG_RAS_LSB = 18;
  localparam int HART_CFG_PRIV_LSB = 24;
  localparam logic [63:0] SINK_BASE = 64'h0000_0008_0000_0000;
  localparam int BURST_BYTES = 256;

  // CLOCKS AND RESETS
  logic clk_core = 1'b0;
  logic clk_fabric = 1'b0;
  logic rst_core_n;
  logic rst_fabric_n;
  int core_half_ps = 833;
  int fabric_half_ps = 1250;
  int fabric_run_half_ps;  // restored after each fabric slowdown
  int slower_half_ps;
  bit core_clock_stopped;  // holds clk_core low from its next falling edge
  bit clocks_read;
  longint unsigned fabric_cycle;

  // The half periods are read before the first edge, so that a run at
  // another clock ratio never sees an edge at the nominal period.
  initial begin
    void'($value$plusargs("core_half_ps=%d", core_half_ps));
    void'($value$plusargs("fabric_half_ps=%d", fabric_half_ps));
    fabric_run_half_ps = fabric_half_ps;
    slower_half_ps = (core_half_ps > fabric_half_ps) ? core_half_ps : fabric_half_ps;
    clocks_read = 1'b1;
    fork
      forever begin
        #(core_half_ps);
        if (clk_core || !core_clock_stopped) clk_core = ~clk_core;
      end
      forever begin
        #(fabric_half_ps);
        clk_fabric = ~clk_fabric;
      end
    join
  end

  always @(posedge clk_core) core_cycle++;
  always @(posedge clk_fabric) fabric_cycle++;

  // RETIRE PORTS
  logic      [   4*HARTS-1:0] rt_valid;
  logic      [64*4*HARTS-1:0] rt_start;
  logic      [ 4*4*HARTS-1:0] rt_count;
  logic      [ 6*4*HARTS-1:0] rt_size;
  logic      [ 4*4*HARTS-1:0] rt_kind;
  logic      [   4*HARTS-1:0] rt_taken;
  logic      [64*4*HARTS-1:0] rt_target;
  logic      [ 2*4*HARTS-1:0] rt_priv;
  logic      [32*4*HARTS-1:0] rt_context;
  logic      [ 7*4*HARTS-1:0] rt_cause;
  logic      [   4*HARTS-1:0] mr_valid;
  logic      [ 2*4*HARTS-1:0] mr_block;
  logic      [ 5*4*HARTS-1:0] mr_offset;
  logic      [   4*HARTS-1:0] mr_store;
  logic      [64*4*HARTS-1:0] mr_addr;
  logic      [     HARTS-1:0] stall;
  logic      [     HARTS-1:0] trigger;
  logic      [          63:0] time_gray;
  logic      [          63:0] time_binary;

  core_model                  cores         [HARTS];
  bit                         plusargs_read;

  for (genvar h = 0; h < HARTS; h++) begin : g_hart
    sbt_tb_retire_if rif (.clk(clk_core));

    assign rt_valid[4*h+:4] = rif.valid;
    assign rt_start[256*h+:256] = rif.start;
    assign rt_count[16*h+:16] = rif.count;
    assign rt_size[24*h+:24] = rif.size;
    assign rt_kind[16*h+:16] = rif.kind;
    assign rt_taken[4*h+:4] = rif.taken;
    assign rt_target[256*h+:256] = rif.target;
    assign rt_priv[8*h+:8] = rif.priv;
    assign rt_context[128*h+:128] = rif.context_id;
    assign rt_cause[28*h+:28] = rif.cause;
    assign mr_valid[4*h+:4] = rif.mr_valid;
    assign mr_block[8*h+:8] = rif.mr_block;
    assign mr_offset[20*h+:20] = rif.mr_offset;
    assign mr_store[4*h+:4] = rif.mr_store;
    assign mr_addr[256*h+:256] = rif.mr_addr;
    assign rif.stall = stall[h];

    initial begin
      wait (plusargs_read);
      cores[h] = new(h, rif, 32'(seed));
    end
  end

  // APB AND AXI
  logic [ 16:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         awvalid;
  logic         awready;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awid;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bresp;
  logic [  3:0] bid;

  sbt_top #(
      .NUM_HARTS(HARTS),
      .BUF_BYTES(BUF_BYTES)
  ) dut (
      .*
  );

  // TIMEBASE
  // The tick follows core_half_ps, so every test keeps the timebase limit,
  // and runs on while clk_core is stopped. The check counts the clk_core
  // edges that are actually driven.
  sbt_tb_timebase timebase (
      .run         (clocks_read),
      .core_half_ps(core_half_ps),
      .time_gray   (time_gray),
      .time_binary (time_binary)
  );

  sbt_tb_timebase_check timebase_check (
      .clk_core (clk_core),
      .time_gray(time_gray)
  );

  sbt_tb_apb_if apb_bus (.clk(clk_fabric));
  apb_master apb;

  assign paddr = apb_bus.paddr;
  assign psel = apb_bus.psel;
  assign penable = apb_bus.penable;
  assign pwrite = apb_bus.pwrite;
  assign pwdata = apb_bus.pwdata;
  assign pstrb = apb_bus.pstrb;
  assign pprot = apb_bus.pprot;
  assign apb_bus.prdata = prdata;
  assign apb_bus.pready = pready;
  assign apb_bus.pslverr = pslverr;

  sbt_tb_axi_slave axi (
      .clk  (clk_fabric),
      .rst_n(rst_fabric_n),
      .*
  );

  // The full buffer readback alone takes about 100,000 core cycles.
  sbt_tb_watchdog #(.DEFAULT_LIMIT(3000000)) watchdog (.clk(clk_core));

  // CONFIGURATION
  int seed = 1;
  string test = "all_programs";
  logic [31:0] hart_cfg[HARTS];
  logic [6:0] data_cfg[HARTS];  // HART_DCFG, MODE and TABLE
  int group_instructions[HARTS];  // fixed group target, 0 for random
  bit data_trace;  // some hart has a data mode
  int sync_per = 4096;
  int stall_limit = 1024;
  int ovf_space = 32;
  int max_records;
  logic [31:0] sink_size = 32'h0100_0000;
  bit random_weights = 1'b1;
  logic [31:0] funnel_weight;  // written when random_weights is clear
  string retire_path[HARTS];
  string elf_path[HARTS];
  string commits_path[HARTS];
  string cfg_json[HARTS];
  rand_source rng;
  synth_stream synth[HARTS];

  // PORT CHECKS
  int stall_run[HARTS];
  longint unsigned stall_limit_hits[HARTS];
  longint unsigned drops_seen[HARTS];
  longint drop_legal_until[HARTS];  // -1 while the stall has given up
  bit stall_limit_check;
  bit core_in_reset;
  longint unsigned fabric_reset_cycle;

  always @(posedge clk_core) begin
    core_reset_edges = (rst_core_n !== 1'b1) ? core_reset_edges + 1 : 0;
    for (int h = 0; h < HARTS; h++) begin
      if (rst_core_n !== 1'b1) begin
        if (core_reset_edges > 1 && stall[h] !== 1'b0)
          fail($sformatf("hart %0d: stall high during the core reset", h));
        if (core_reset_edges > 1 && trigger[h] !== 1'b0)
          fail($sformatf("hart %0d: trigger high during the core reset", h));
        stall_run[h] = 0;
      end else begin
        if ($isunknown(stall[h])) fail($sformatf("hart %0d: stall unknown", h));
        if ($isunknown(trigger[h])) fail($sformatf("hart %0d: trigger unknown", h));
        if (stall[h] === 1'b1) begin
          stall_run[h]++;
          if (stall_run[h] == 1 && drop_legal_until[h] < 0)
            drop_legal_until[h] = longint'(core_cycle) + 8;
          if (hart_cfg[h][28] !== 1'b1) fail($sformatf("hart %0d: stall with STALL_EN clear", h));
          if (stall_run[h] > stall_limit)
            fail($sformatf(
                 "hart %0d: stall high for %0d cycles, limit %0d", h, stall_run[h], stall_limit));
          if (rst_fabric_n !== 1'b1 && core_cycle > fabric_reset_cycle + 8)
            fail($sformatf("hart %0d: stall high during the fabric reset", h));
        end else begin
          // Drops are legal only once the stall has given up at its limit.
          if (stall_run[h] == stall_limit) begin
            stall_limit_hits[h]++;
            drop_legal_until[h] = -1;
          end
          stall_run[h] = 0;
        end
        if (drops[h] != drops_seen[h]) begin
          drops_seen[h] = drops[h];
          if (stall_limit_check && hart_cfg[h][28] && drop_legal_until[h] >= 0 &&
              longint'(core_cycle) > drop_legal_until[h])
            fail($sformatf("hart %0d: group dropped while the stall had not reached its limit", h));
        end
      end
    end
  end

  // Outputs are judged from the second edge of a reset on. From random
  // initial state a synchronized reset can already be low when the reset
  // falls, and then the flops behind it clear only at the first clock edge.
  int fabric_reset_edges;
  int core_reset_edges;

  always @(posedge clk_fabric) begin
    fabric_reset_edges = (rst_fabric_n !== 1'b1) ? fabric_reset_edges + 1 : 0;
    if (fabric_reset_edges > 1 && pready === 1'b1) fail("PREADY high during the fabric reset");
  end

  // EXPECTED HART ENABLES
  // Taken from the bench's own APB transfers, so that the model can judge
  // whether a group should have been traced without asking the design. A
  // transfer refused with PSLVERR changes nothing, and the refusal rules
  // are judged by the configuration tests. After each change the window in
  // which either decision is legal closes 4 fabric cycles and then 32 core
  // cycles later, as the interface specification gives it.
  localparam int ENABLE_FABRIC_CYCLES = 4;
  localparam int ENABLE_CORE_CYCLES = 32;
  bit ctrl_en_expected;
  logic [7:0] hart_en_expected;
  int enable_changes[HARTS];
  int enable_fabric_wait[HARTS];
  int enable_armed[HARTS];
  int enable_closed[HARTS];
  int enable_core_wait[HARTS];

  initial enable_known = 1'b1;

  // The shared copies are written from the two clocked blocks rather than
  // from a combinational block, which Verilator would wake on every change
  // of the per-hart counters.
  function automatic void publish_enables();
    for (int h = 0; h < HARTS; h++) begin
      enable_expected[h] = ctrl_en_expected && hart_en_expected[h];
      enable_window[h]   = enable_closed[h] != enable_changes[h];
    end
  endfunction

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    bit ctrl_en_next;
    logic [7:0] hart_en_next;
    ctrl_en_next = ctrl_en_expected;
    hart_en_next = hart_en_expected;
    if (rst_fabric_n !== 1'b1) begin
      ctrl_en_next = 1'b0;
      hart_en_next = 8'hff;
    end else if (psel && penable && pready === 1'b1 && pwrite && pslverr === 1'b0) begin
      if (paddr == REG_CTRL) ctrl_en_next = (pwdata & CTRL_EN) != 0 && (pwdata & CTRL_FLUSH) == 0;
      else if (paddr == REG_HART_EN) hart_en_next = pwdata[7:0];
    end

    for (int h = 0; h < HARTS; h++) begin
      if ((ctrl_en_next && hart_en_next[h]) != (ctrl_en_expected && hart_en_expected[h])) begin
        enable_changes[h]++;
        enable_fabric_wait[h] = ENABLE_FABRIC_CYCLES;
      end else if (enable_fabric_wait[h] > 0) begin
        enable_fabric_wait[h]--;
      end
    end
    ctrl_en_expected = ctrl_en_next;
    hart_en_expected = hart_en_next;
    publish_enables();
  end

  // The core part of a window counts only once the fabric part is over, and
  // only while clk_core runs.
  always @(posedge clk_core) begin
    for (int h = 0; h < HARTS; h++) begin
      if (enable_closed[h] != enable_changes[h]) begin
        if (enable_armed[h] != enable_changes[h] || enable_fabric_wait[h] != 0) begin
          enable_armed[h] = enable_changes[h];
          enable_core_wait[h] = ENABLE_CORE_CYCLES;
        end else if (enable_core_wait[h] > 0) begin
          enable_core_wait[h]--;
        end
        if (enable_core_wait[h] == 0) enable_closed[h] = enable_armed[h];
      end
    end
    publish_enables();
  end


  // Groups presented while the hart was enabled, outside the enable window
  // and more than 32 core cycles after a core reset. A hart with such groups
  // must have admitted some, so its decode is never skipped.
  localparam longint unsigned RESTART_CORE_CYCLES = 32;
  longint unsigned core_up_cycles;
  longint unsigned enabled_groups [HARTS];

  always @(posedge clk_core) begin
    core_up_cycles = (rst_core_n !== 1'b1) ? 0 : core_up_cycles + 1;
    for (int h = 0; h < HARTS; h++) begin
      if (rst_fabric_n !== 1'b1) enabled_groups[h] = 0;
      else if (enable_expected[h] && !enable_window[h] && core_up_cycles > RESTART_CORE_CYCLES &&
               rt_valid[4*h] === 1'b1)
        enabled_groups[h]++;
    end
  end

  // HELPERS
  task automatic core_cycles(int cycles);
    repeat (cycles) @(posedge clk_core);
  endtask

  task automatic fabric_cycles(int cycles);
    repeat (cycles) @(posedge clk_fabric);
  endtask

  task automatic hold_cores(bit value);
    @(negedge clk_core);
    for (int h = 0; h < HARTS; h++) cores[h].hold = value;
  endtask

  function automatic bit cores_finished();
    for (int h = 0; h < HARTS; h++) if (!cores[h].finished()) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit any_core_finished();
    for (int h = 0; h < HARTS; h++) if (cores[h].finished()) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_cores_finished(int limit);
    int waited = 0;
    while (!cores_finished() && waited < limit) begin
      @(posedge clk_core);
      waited++;
    end
    if (!cores_finished()) fail($sformatf("core models still busy after %0d cycles", limit));
  endtask

  task automatic load_programs(int records);
    for (int h = 0; h < HARTS; h++) begin
      if (retire_path[h] == "") fail($sformatf("hart %0d: no +retire%0d", h, h));
      else void'(cores[h].load_retire(retire_path[h], records));
    end
  endtask

  // Each release falls within 0.8 of the slower clock period, which is
  // 2000 ps at the nominal clocks.
  task automatic reset_both();
    int release_window_ps = 8 * slower_half_ps / 5;
    rst_core_n = 1'b0;
    rst_fabric_n = 1'b0;
    fabric_in_reset = 1'b1;
    core_cycles(6);
    #(1 + $urandom % release_window_ps);
    rst_fabric_n = 1'b1;
    #(1 + $urandom % release_window_ps);
    rst_core_n = 1'b1;
    fabric_cycles(4);
    fabric_in_reset = 1'b0;
    core_cycles(4);
  endtask

  // COMPARATORS
  localparam logic [16:0] REG_CMP = 17'h200;
  localparam int CMP_STRIDE = 64;
  localparam int CMP_ADDR_LO = 'h00;  // plus 8 per address comparator
  localparam int CMP_CTX_VALUE = 'h20;  // plus 8 per context comparator
  localparam int CMP_CTX_MASK = 'h24;
  localparam int CMP_CTRL = 'h30;
  localparam int CMP_FIRST_RESERVED = 'h34;
  localparam int CMP_WORDS = 16;
  localparam int ADDRESS_COMPARATORS = 4;
  localparam int CONTEXT_COMPARATORS = 2;
  localparam int ACTION_START = 1;
  localparam int ACTION_STOP = 2;
  localparam int ACTION_TRIGGER = 3;
  localparam int MODE_SINGLE = 0;
  localparam int MODE_INCLUDE = 2;
  localparam int MODE_EXCLUDE = 3;
  localparam int CTRL_CONTEXT_LSB = 8;
  localparam int CTRL_RANGE_LSB = 12;

  // Context IDs of the context phases, as in the bench configuration script
  localparam logic [31:0] CONTEXT_IDS[4] = '{
      32'h0000_1000,
      32'h0000_2011,
      32'h0000_3022,
      32'h8000_4033
  };

  // Loop bounds held in variables keep Verilator from unrolling the loops
  // below into every caller.
  int hart_count = HARTS;
  int lane_count = LANES;
  int address_count = ADDRESS_COMPARATORS;
  int context_count = CONTEXT_COMPARATORS;
  int pair_count = 2;
  int cmp_last = CMP_CTRL;
  int cmp_end = 4 * CMP_WORDS;

  bit cmp_program;
  bit cmp_start_armed[HARTS];
  logic [63:0] cmp_addr[HARTS][ADDRESS_COMPARATORS];
  logic [31:0] ctx_value[HARTS][CONTEXT_COMPARATORS];
  logic [31:0] ctx_mask[HARTS][CONTEXT_COMPARATORS];
  logic [15:0] cmp_ctrl[HARTS];
  int context_phase;

  function automatic logic [16:0] cmp_register(int hart, int offset);
    return REG_CMP + 17'(CMP_STRIDE * hart + offset);
  endfunction

  function automatic logic [31:0] cmp_word(int hart, int offset);
    if (offset < CMP_CTX_VALUE) begin
      logic [63:0] address = cmp_addr[hart][offset/8];
      return (offset % 8 == 0) ? address[31:0] : address[63:32];
    end
    if (offset < CMP_CTRL) begin
      int index = (offset - CMP_CTX_VALUE) / 8;
      return (offset % 8 == 0) ? ctx_value[hart][index] : ctx_mask[hart][index];
    end
    return {16'h0, cmp_ctrl[hart]};
  endfunction

  task automatic write_comparators(int hart);
    for (int offset = 0; offset <= cmp_last; offset += 4)
      apb.write(cmp_register(hart, offset), cmp_word(hart, offset));
  endtask

  task automatic check_comparators(int hart);
    for (int offset = 0; offset <= cmp_last; offset += 4)
      apb.check(cmp_register(hart, offset), cmp_word(hart, offset));
  endtask

  // Every comparator word of the harts written with other bits, each refused
  task automatic comparator_writes_refused(logic [7:0] harts);
    for (int h = 0; h < hart_count; h++) begin
      if (!harts[h]) continue;
      for (int offset = 0; offset <= cmp_last; offset += 4) begin
        apb.write_refused(cmp_register(h, offset), cmp_word(h, offset) ^ 32'h0000_5555);
      end
      check_comparators(h);
    end
  endtask

  // CONTEXT IDS
  // Replay programs run in one context, so the bench gives records their
  // context IDs. The drive log carries them to the model.
  task automatic set_contexts(int hart, int first, int count, logic [31:0] context_id);
    for (int i = first; i < first + count && i < cores[hart].records.size(); i++)
      cores[hart].records[i].context_id = context_id;
  endtask

  task automatic apply_context_phases();
    if (context_phase == 0) return;
    for (int h = 0; h < hart_count; h++)
      for (int i = 0; i < cores[h].records.size(); i++)
        cores[h].records[i].context_id = CONTEXT_IDS[(i/context_phase)%4];
  endtask

  // TRIGGER PULSES
  // The falling edge holds the value that the next rising edge samples, so a
  // pulse seen there belongs to cycle core_cycle + 1.
  longint unsigned trigger_cycles[HARTS][$];
  realtime trigger_times[HARTS][$];
  int trigger_session[HARTS];

  always @(negedge clk_core) begin
    for (int h = 0; h < hart_count; h++) begin
      if (rst_core_n !== 1'b1 || trigger[h] !== 1'b1) continue;
      if (trigger_session[h] != session) begin
        trigger_cycles[h].delete();
        trigger_times[h].delete();
        trigger_session[h] = session;
      end
      trigger_cycles[h].push_back(core_cycle + 1);
      trigger_times[h].push_back($realtime);
    end
  end

  function automatic string write_triggers(int hart);
    string path = $sformatf("%shart%0d.%0d.trg", out_dir, hart, session);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return "";
    end
    if (trigger_session[hart] == session)
      foreach (trigger_cycles[hart][i]) $fwrite(fd, "%0d\n", trigger_cycles[hart][i]);
    $fclose(fd);
    return path;
  endfunction

  // TRIG_STATUS
  // A bit must be set once a pulse came after its last clear and at least
  // TRIG_STATUS_CYCLES before the read, and clear when no pulse came from
  // that long ahead of the clear up to the read. The margin over the
  // specified 8 fabric cycles covers the read's own access phase.
  localparam int TRIG_STATUS_CYCLES = 10;
  realtime trig_clear_time[HARTS];

  task automatic check_trig_status(string when);
    logic [31:0] status;
    realtime read_time;
    realtime window = real'(TRIG_STATUS_CYCLES * 2 * fabric_half_ps);
    apb.read(REG_TRIG_STATUS, status);
    read_time = $realtime;
    if (status[31:HARTS] != 0) fail($sformatf("%s: TRIG_STATUS 0x%08h", when, status));
    for (int h = 0; h < hart_count; h++) begin
      bit must_set = 1'b0;
      bit may_set = 1'b0;
      foreach (trigger_times[h][i]) begin
        realtime pulse = trigger_times[h][i];
        if (pulse > trig_clear_time[h] && pulse + window < read_time) must_set = 1'b1;
        if (pulse + window > trig_clear_time[h]) may_set = 1'b1;
      end
      if (must_set && !status[h])
        fail($sformatf("%s: TRIG_STATUS bit %0d clear after a pulse", when, h));
      if (!may_set && status[h])
        fail($sformatf("%s: TRIG_STATUS bit %0d set without a pulse since its clear", when, h));
    end
    note($sformatf("%s: TRIG_STATUS 0x%02h", when, status[HARTS-1:0]));
  endtask

  task automatic clear_trig_status(logic [7:0] bits);
    apb.write(REG_TRIG_STATUS, {24'h0, bits});
    for (int h = 0; h < hart_count; h++) if (bits[h]) trig_clear_time[h] = $realtime;
  endtask

  // Sticky bits read, a write of 0 changes nothing, and a write of 1 clears
  // them once the cores are held.
  task automatic finish_trig_status();
    check_trig_status("after the session");
    apb.write(REG_TRIG_STATUS, 32'h0);
    check_trig_status("after writing 0");
    clear_trig_status(8'hff);
    fabric_cycles(TRIG_STATUS_CYCLES);
    apb.check(REG_TRIG_STATUS, 32'h0);
  endtask

  // COMPARATOR CASES
  // A short reading of the comparator rules at the retire ports, kept only
  // to show that a test reached the cases it was written for. The model
  // decides every expected byte and pulse.
  typedef enum int {
    CASE_ADDRESS_START,
    CASE_ADDRESS_STOP,
    CASE_ADDRESS_TRIGGER,
    CASE_CONTEXT_START,
    CASE_CONTEXT_STOP,
    CASE_CONTEXT_TRIGGER,
    CASE_ENTRY,
    CASE_MIDDLE,
    CASE_INCLUDE,
    CASE_EXCLUDE,
    CASE_STRADDLE_END,
    CASE_ONE_BLOCK,
    CASE_ONE_GROUP,
    CASE_TRIGGER_OFF,
    CASE_STOP_DROPPED,
    CASE_START_DROPPED,
    CASE_TRIGGER_DROPPED,
    CASE_OFF_AT_MARKER,
    CASES
  } case_t;

  int case_count = CASES;

  localparam int FLAG_START = 0;
  localparam int FLAG_STOP = 1;
  localparam int FLAG_TRIGGER = 2;

  longint unsigned cases[HARTS][CASES];
  bit case_state[HARTS];  // start/stop state as the cases see it
  bit case_first[HARTS];
  bit case_inside[HARTS][2];
  logic [2:0] case_groups[HARTS][$];  // flags of groups not yet decided
  longint unsigned case_decided[HARTS];
  longint unsigned case_drops[HARTS];
  longint unsigned case_marks[HARTS];

  function automatic logic [63:0] canonical(logic [63:0] address, int va);
    if (va >= 64) return address;
    return 64'($signed(address << (64 - va)) >>> (64 - va));
  endfunction

  function automatic int action_of(int hart, int lsb);
    return int'(cmp_ctrl[hart][lsb+:2]);
  endfunction

  function automatic bit start_armed(int hart);
    for (int i = 0; i < address_count; i++) begin
      bit own_action = action_of(hart, CTRL_RANGE_LSB + 2 * (i / 2)) == MODE_SINGLE || i % 2 == 0;
      if (own_action && action_of(hart, 2 * i) == ACTION_START) return 1'b1;
    end
    for (int i = 0; i < context_count; i++) begin
      if (action_of(hart, CTRL_CONTEXT_LSB + 2 * i) == ACTION_START) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The start/stop state as the enable rises
  function automatic void case_session(logic [7:0] harts);
    for (int h = 0; h < hart_count; h++) begin
      if (!harts[h]) continue;
      case_state[h] = !cmp_start_armed[h];
      case_first[h] = 1'b1;
    end
  endfunction

  function automatic logic [2:0] case_block(int hart, logic [63:0] start_raw, int size,
                                            logic [31:0] context_id);
    int va = int'(hart_cfg[hart][6:0]);
    logic [63:0] start = canonical(start_raw, va);
    logic [2:0] flags = '0;
    int action;

    for (int i = 0; i < address_count; i++) begin
      logic [63:0] address = canonical(cmp_addr[hart][i], va);
      action = action_of(hart, 2 * i);
      if (action == 0 || action_of(hart, CTRL_RANGE_LSB + 2 * (i / 2)) != MODE_SINGLE) continue;
      if (address - start >= 64'(size)) continue;
      flags[action-1] = 1'b1;
      cases[hart][CASE_ADDRESS_START+action-1]++;
      if (address != start) cases[hart][CASE_MIDDLE]++;
    end

    for (int pair = 0; pair < pair_count; pair++) begin
      int mode = action_of(hart, CTRL_RANGE_LSB + 2 * pair);
      logic [63:0] low = canonical(cmp_addr[hart][2*pair], va);
      logic [63:0] high = canonical(cmp_addr[hart][2*pair+1], va);
      bit in_range = start >= low && start < high;
      if (mode == MODE_SINGLE) continue;
      action = action_of(hart, 4 * pair);
      if (in_range && (case_first[hart] || !case_inside[hart][pair]) && action != 0) begin
        flags[action-1] = 1'b1;
        cases[hart][CASE_ENTRY]++;
      end
      if (in_range && mode == MODE_INCLUDE) cases[hart][CASE_INCLUDE]++;
      if (in_range && mode == MODE_EXCLUDE) cases[hart][CASE_EXCLUDE]++;
      if (in_range && mode >= MODE_INCLUDE && high - start < 64'(size))
        cases[hart][CASE_STRADDLE_END]++;
      case_inside[hart][pair] = in_range;
    end
    case_first[hart] = 1'b0;

    for (int i = 0; i < context_count; i++) begin
      action = action_of(hart, CTRL_CONTEXT_LSB + 2 * i);
      if (action == 0 || ((context_id ^ ctx_value[hart][i]) & ctx_mask[hart][i]) != 0) continue;
      flags[action-1] = 1'b1;
      cases[hart][CASE_CONTEXT_START+action-1]++;
    end

    if (flags[FLAG_START] && flags[FLAG_STOP]) cases[hart][CASE_ONE_BLOCK]++;
    if (flags[FLAG_TRIGGER] && !case_state[hart] && !flags[FLAG_START])
      cases[hart][CASE_TRIGGER_OFF]++;
    if (flags[FLAG_START]) case_state[hart] = 1'b1;
    if (flags[FLAG_STOP]) case_state[hart] = 1'b0;
    return flags;
  endfunction

  function automatic void case_present(int hart);
    logic [2:0] group_flags = '0;
    int start_lane = -1;
    int stop_lane = -1;
    for (int lane = 0; lane < lane_count; lane++) begin
      int index = 4 * hart + lane;
      logic [2:0] flags;
      if (rt_valid[index] !== 1'b1 || rt_kind[4*index+:4] == 4'(KIND_TRAP)) continue;
      flags = case_block(hart, rt_start[64*index+:64], int'(rt_size[6*index+:6]),
                         rt_context[32*index+:32]);
      if (flags[FLAG_START] && start_lane < 0) start_lane = lane;
      if (flags[FLAG_STOP]) stop_lane = lane;
      group_flags |= flags;
    end
    if (start_lane >= 0 && stop_lane >= 0 && start_lane != stop_lane) cases[hart][CASE_ONE_GROUP]++;
    case_groups[hart].push_back(group_flags);
  endfunction

  // Decisions come at most one a cycle, in presentation order.
  function automatic void case_decide(int hart);
    logic [2:0] flags;
    if (present_groups[hart] != case_decided[hart] && case_groups[hart].size() > 0) begin
      flags = case_groups[hart].pop_front();
      case_decided[hart]++;
      if (drops[hart] != case_drops[hart]) begin
        case_drops[hart] = drops[hart];
        if (flags[FLAG_STOP]) cases[hart][CASE_STOP_DROPPED]++;
        if (flags[FLAG_START]) cases[hart][CASE_START_DROPPED]++;
        if (flags[FLAG_TRIGGER]) cases[hart][CASE_TRIGGER_DROPPED]++;
      end
    end
    if (ovf_marks[hart] != case_marks[hart]) begin
      case_marks[hart] = ovf_marks[hart];
      if (!case_state[hart]) cases[hart][CASE_OFF_AT_MARKER]++;
    end
  endfunction

  always @(posedge clk_core) begin
    for (int h = 0; h < hart_count; h++) begin
      if (!cmp_program || rst_core_n !== 1'b1) begin
        case_groups[h].delete();
        case_decided[h] = present_groups[h];
        case_drops[h]   = drops[h];
        case_marks[h]   = ovf_marks[h];
      end else begin
        if (rt_valid[4*h] === 1'b1) case_present(h);
        case_decide(h);
      end
    end
  end

  function automatic void report_cases();
    for (int h = 0; h < hart_count; h++) begin
      string line = "";
      for (int c = 0; c < case_count; c++) begin
        if (cases[h][c] != 0)
          line = {line, $sformatf(" %s %0d", case_name(case_t'(c)), cases[h][c])};
      end
      note($sformatf("hart %0d comparator cases:%s", h, line));
    end
  endfunction

  function automatic string case_name(case_t which);
    string name = which.name();
    return name.substr(5, name.len() - 1).tolower();
  endfunction

  // Every hart of the mask, or at least one of them with any_hart set
  function automatic void require_case(case_t which, logic [7:0] harts = 8'hff,
                                       bit any_hart = 1'b0);
    int reached = 0;
    for (int h = 0; h < hart_count; h++) begin
      if (!harts[h]) continue;
      if (cases[h][which] != 0) reached++;
      else if (!any_hart) fail($sformatf("hart %0d never reached %s", h, case_name(which)));
    end
    if (any_hart && reached == 0) fail($sformatf("no hart reached %s", case_name(which)));
  endfunction

  // OPENING GROUPS
  // The first admitted group after an overflow marker opens with the SYNC of
  // reason overflow, and the first after a stop marker with that of reason
  // enable. Each is counted with the memory records that its hart's data
  // mode selects. The tests that read the counts program no filter, so
  // every such record of an admitted group is traced.
  localparam int OPEN_NONE = 0;
  localparam int OPEN_OVERFLOW = 1;
  localparam int OPEN_ENABLE = 2;

  int reopen_pending[HARTS];
  int reopen_items[HARTS][$];  // selected memory records of groups not yet decided
  longint unsigned reopen_decided[HARTS];
  longint unsigned reopen_admits[HARTS];
  longint unsigned reopen_ovf_marks[HARTS];
  longint unsigned reopen_stop_marks[HARTS];
  longint unsigned reopens[HARTS][3];
  longint unsigned reopens_with_items[HARTS][3];

  function automatic int selected_memory(int hart);
    int count = 0;
    for (int lane = 0; lane < MEMORY_LANES; lane++) begin
      int index = 4 * hart + lane;
      int mode_bit = (mr_store[index] === 1'b1) ? 1 : 0;
      if (mr_valid[index] === 1'b1 && data_cfg[hart][mode_bit]) count++;
    end
    return count;
  endfunction

  // Within one cycle the monitor counts a marker ahead of the group's
  // decision, and an overflow marker ahead of a stop marker.
  function automatic void reopen_decide(int hart);
    int items;
    if (ovf_marks[hart] != reopen_ovf_marks[hart]) begin
      reopen_ovf_marks[hart] = ovf_marks[hart];
      reopen_pending[hart]   = OPEN_OVERFLOW;
    end
    if (stop_marks[hart] != reopen_stop_marks[hart]) begin
      reopen_stop_marks[hart] = stop_marks[hart];
      reopen_pending[hart] = OPEN_ENABLE;
    end
    if (present_groups[hart] == reopen_decided[hart] || reopen_items[hart].size() == 0) return;
    items = reopen_items[hart].pop_front();
    reopen_decided[hart]++;
    if (admits[hart] == reopen_admits[hart]) return;
    reopen_admits[hart] = admits[hart];
    if (reopen_pending[hart] == OPEN_NONE) return;
    reopens[hart][reopen_pending[hart]]++;
    if (items != 0) reopens_with_items[hart][reopen_pending[hart]]++;
    reopen_pending[hart] = OPEN_NONE;
  endfunction

  always @(posedge clk_core) begin
    for (int h = 0; h < hart_count; h++) begin
      if (!data_trace || rst_core_n !== 1'b1) begin
        reopen_items[h].delete();
        reopen_pending[h] = OPEN_NONE;
        reopen_decided[h] = present_groups[h];
        reopen_admits[h] = admits[h];
        reopen_ovf_marks[h] = ovf_marks[h];
        reopen_stop_marks[h] = stop_marks[h];
      end else begin
        if (rt_valid[4*h] === 1'b1) reopen_items[h].push_back(selected_memory(h));
        reopen_decide(h);
      end
    end
  end

  function automatic void require_reopens(int reason, string what);
    longint unsigned total = 0;
    for (int h = 0; h < hart_count; h++) begin
      note($sformatf(
           "hart %0d: %0d %s, %0d holding a traced load or store",
           h,
           reopens[h][reason],
           what,
           reopens_with_items[h][reason]
           ));
      total += reopens_with_items[h][reason];
    end
    if (total == 0)
      fail($sformatf("no %s held a traced load or store, so the case was not reached", what));
  endfunction

  // BRING-UP
  task automatic configure();
    logic [31:0] weights;
    apb.check(REG_ID, ID_VALUE);
    apb.write(REG_SINK_BASE_LO, SINK_BASE[31:0]);
    apb.write(REG_SINK_BASE_HI, SINK_BASE[63:32]);
    apb.write(REG_SINK_SIZE_LO, sink_size);
    apb.write(REG_SINK_SIZE_HI, 32'h0000_0000);
    for (int h = 0; h < HARTS; h++) apb.write(REG_HART_CFG + 17'(4 * h), hart_cfg[h]);
    configure_data();
    apb.write(REG_SYNC_PER, 32'(sync_per));
    apb.write(REG_STALL_LIMIT, 32'(stall_limit));
    apb.write(REG_OVF_SPACE, 32'(ovf_space));
    weights = random_weights ? rng.next() : funnel_weight;
    apb.write(REG_FUNNEL_WEIGHT, weights);
    for (int h = 0; h < HARTS; h++) apb.check(REG_HART_CFG + 17'(4 * h), hart_cfg[h]);
    apb.check(REG_FUNNEL_WEIGHT, weights);
  endtask

  // HART_DCFG is written only in data trace tests, so the other tests make
  // exactly the transfers they made before the register existed.
  task automatic configure_data();
    if (!data_trace) return;
    for (int h = 0; h < HARTS; h++) apb.write(REG_HART_DCFG + 17'(4 * h), {25'h0, data_cfg[h]});
    for (int h = 0; h < HARTS; h++) apb.check(REG_HART_DCFG + 17'(4 * h), {25'h0, data_cfg[h]});
  endtask

  task automatic start_session(bit wrap, logic [7:0] harts, bit system_memory = 1'b0);
    logic [31:0] ctrl;
    ctrl = CTRL_EN | (wrap ? CTRL_WRAP : 32'h0) | (system_memory ? CTRL_SINK_AXI : 32'h0);
    if (system_memory) axi.open_window(SINK_BASE, longint'(sink_size));
    apb.write(REG_HART_EN, {24'h0, harts});
    case_session(harts);
    apb.write(REG_CTRL, ctrl);
    apb.check(REG_CTRL, ctrl, CTRL_EN | CTRL_WRAP | CTRL_SINK_AXI);
  endtask

  task automatic flush_session();
    logic [31:0] status;
    bit idle;
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.read(REG_STATUS, status);
    if (status[0] == 1'b0) apb.check(REG_CTRL, CTRL_FLUSH, CTRL_FLUSH | CTRL_EN);
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);
  endtask

  // SINK READBACK
  logic [7:0] image[];
  int image_bytes;
  logic [31:0] wptr;
  bit wrapped;
  bit full;
  int entry_gap_limit;  // frames, 0 for no limit

  // Loop bounds held in variables keep Verilator from unrolling the
  // byte loops of the sink checks.
  int frame_bytes = 16;
  int data_frames = 31;
  int word_bytes = 4;

  task automatic read_sink();
    logic [31:0] status;
    logic [31:0] high;
    logic [31:0] word;
    int fd;
    apb.read(REG_SINK_WPTR_LO, wptr);
    apb.read(REG_SINK_WPTR_HI, high);
    apb.read(REG_STATUS, status);
    wrapped = status[2];
    full = status[1];
    if (high != 0) fail($sformatf("SINK_WPTR_HI 0x%08h", high));
    if (wptr % SEGMENT_BYTES != 0)
      fail($sformatf("SINK_WPTR 0x%08h is not a segment offset", wptr));
    if (status[3]) fail("STATUS.ERR set in an on-chip buffer session");
    if (wptr > BUF_BYTES || (wptr == BUF_BYTES && !full))
      fail($sformatf("SINK_WPTR 0x%08h beyond the buffer", wptr));

    image_bytes = (wrapped || full || wptr > BUF_BYTES) ? BUF_BYTES : int'(wptr);
    image_bytes -= image_bytes % SEGMENT_BYTES;
    image = new[image_bytes];
    for (int offset = 0; offset < image_bytes; offset += 4) begin
      apb.read(BUFFER_WINDOW + 17'(offset), word);
      for (int b = 0; b < word_bytes; b++) image[offset+b] = word[8*b+:8];
    end
    fd = $fopen({out_dir, "sink.bin"}, "wb");
    for (int i = 0; i < image_bytes; i++) $fwrite(fd, "%c", image[i]);
    $fclose(fd);
    note(
        $sformatf(
        "sink: WPTR 0x%05h, %0d bytes read, wrapped %0d, full %0d", wptr, image_bytes, wrapped, full
        ));
    check_sink_structure();
  endtask

  // Index frames, sequence numbers, fillers and entry points, independent
  // of the model.
  function automatic void check_sink_structure();
    int segments = image_bytes / SEGMENT_BYTES;
    int first = wrapped ? int'(wptr) / SEGMENT_BYTES : 0;
    int previous_sequence = -1;
    int frames[HARTS];
    int entries[HARTS];
    int since_entry[HARTS];
    int longest_gap[HARTS];
    for (int h = 0; h < HARTS; h++) since_entry[h] = -1;

    for (int k = 0; k < segments; k++) begin
      int segment = (first + k) % segments;
      int base = segment * SEGMENT_BYTES;
      logic [127:0] index;
      int sequence_number;
      for (int b = 0; b < frame_bytes; b++) index[8*b+:8] = image[base+496+b];
      sequence_number = int'(index[127:124]);
      if (!wrapped && sequence_number != k % 16)
        fail($sformatf("segment %0d has sequence number %0d", k, sequence_number));
      if (previous_sequence >= 0 && sequence_number != (previous_sequence + 1) % 16)
        fail($sformatf(
             "segment at 0x%05h: sequence %0d after %0d", base, sequence_number, previous_sequence
             ));
      previous_sequence = sequence_number;

      for (int slot = 0; slot < data_frames; slot++) begin
        logic [3:0] code = index[4*slot+:4];
        int hart = int'(code[2:0]);
        int frame = base + 16 * slot;
        bit all_pad = 1'b1;
        for (int b = 0; b < frame_bytes; b++) if (image[frame+b] != 8'h00) all_pad = 1'b0;
        if (code[3] && image[frame] == 8'h00) begin
          if (!all_pad || code != 4'b1000)
            fail($sformatf("frame at 0x%05h: code %b starts with PAD but is no filler", frame, code
                 ));
          continue;
        end
        if (hart >= HARTS) fail($sformatf("frame at 0x%05h: hart %0d", frame, hart));
        frames[hart]++;
        if (code[3]) begin
          if (image[frame][3:0] != 4'h5 || image[frame][7:4] == 4'd0 || image[frame][7:4] > 4'd5)
            fail($sformatf(
                 "entry frame at 0x%05h of hart %0d starts with 0x%02h", frame, hart, image[frame]
                 ));
          entries[hart]++;
          since_entry[hart] = 0;
        end else if (since_entry[hart] >= 0) begin
          since_entry[hart]++;
          if (since_entry[hart] > longest_gap[hart]) longest_gap[hart] = since_entry[hart];
        end
      end
    end

    for (int h = 0; h < HARTS; h++) begin
      note($sformatf(
           "sink: hart %0d has %0d frames, %0d entry points, longest run %0d",
           h,
           frames[h],
           entries[h],
           longest_gap[h]
           ));
      if (entry_gap_limit > 0 && frames[h] > 0) begin
        if (entries[h] == 0) fail($sformatf("hart %0d: no entry point in the sink", h));
        if (longest_gap[h] > entry_gap_limit)
          fail($sformatf(
               "hart %0d: %0d frames without an entry point, limit %0d",
               h,
               longest_gap[h],
               entry_gap_limit
               ));
      end
    end
  endfunction

  // SYSTEM MEMORY READBACK
  logic [31:0] axi_wptr;
  logic [31:0] axi_iptr;
  logic [63:0] error_address;
  bit sink_error;

  // Pointers, error state and WRAPPED against the bursts and responses that
  // the memory model saw. A stop-on-full session never wraps, and both
  // pointers read SINK_SIZE once it is full.
  bit axi_stop_mode;

  task automatic read_axi_registers();
    logic [31:0] status;
    logic [31:0] high;
    logic [31:0] low;
    longint unsigned expected_wptr = axi.offset_of(axi.ok_prefix);
    longint unsigned expected_iptr = axi.offset_of(axi.aw_count);
    bit expected_wrapped = axi.ok_prefix * BURST_BYTES >= longint'(sink_size);
    bit expected_full = 1'b0;

    if (axi_stop_mode) begin
      expected_full = axi.aw_count * BURST_BYTES >= longint'(sink_size);
      if (axi.ok_prefix * BURST_BYTES >= longint'(sink_size)) expected_wptr = longint'(sink_size);
      if (expected_full) expected_iptr = longint'(sink_size);
      expected_wrapped = 1'b0;
    end

    apb.read(REG_SINK_WPTR_LO, axi_wptr);
    apb.read(REG_SINK_WPTR_HI, high);
    if (high != 0) fail($sformatf("SINK_WPTR_HI 0x%08h", high));
    apb.read(REG_SINK_IPTR_LO, axi_iptr);
    apb.read(REG_SINK_IPTR_HI, high);
    if (high != 0) fail($sformatf("SINK_IPTR_HI 0x%08h", high));
    apb.read(REG_ERR_ADDR_LO, low);
    apb.read(REG_ERR_ADDR_HI, high);
    error_address = {high, low};
    apb.read(REG_STATUS, status);
    sink_error = status[3];
    wrapped = status[2];
    full = status[1];
    note($sformatf(
         "AXI sink: WPTR 0x%05h IPTR 0x%05h ERR %0d ERR_ADDR 0x%h WRAPPED %0d FULL %0d",
         axi_wptr,
         axi_iptr,
         sink_error,
         error_address,
         wrapped,
         full
         ));
    note($sformatf(
         "AXI sink: %0d bursts, %0d responses, %0d OKAY before an error, %0d errors, %0d outstanding at most",
         axi.aw_count,
         axi.responses,
         axi.ok_prefix,
         axi.errors_sent,
         axi.outstanding_high
         ));

    if (longint'(axi_wptr) != expected_wptr)
      fail($sformatf(
           "SINK_WPTR 0x%05h, expected 0x%05h after %0d OKAY responses",
           axi_wptr,
           expected_wptr,
           axi.ok_prefix
           ));
    if (longint'(axi_iptr) != expected_iptr)
      fail($sformatf(
           "SINK_IPTR 0x%05h, expected 0x%05h after %0d bursts",
           axi_iptr,
           expected_iptr,
           axi.aw_count
           ));
    if (sink_error != axi.error_seen)
      fail($sformatf("STATUS.ERR %0d after %0d error responses", sink_error, axi.errors_sent));
    if (axi.error_seen && error_address != axi.first_error_address)
      fail($sformatf(
           "ERR_ADDR 0x%h, first failing burst at 0x%h", error_address, axi.first_error_address));
    if (wrapped != expected_wrapped)
      fail($sformatf(
           "STATUS.WRAPPED %0d after %0d OKAY bursts in a window of 0x%h",
           wrapped,
           axi.ok_prefix,
           sink_size
           ));
    if (full != expected_full)
      fail($sformatf(
           "STATUS.FULL %0d after %0d bursts in a window of 0x%h", full, axi.aw_count, sink_size));
    axi.check_quiet();
  endtask

  // Copy bytes of the window into the image and write it as a sink file.
  task automatic load_axi_image(longint unsigned offset, longint unsigned bytes, string name);
    longint unsigned unwritten = 0;
    logic [127:0] beat;
    int fd;
    image_bytes = int'(bytes);
    image = new[image_bytes];
    for (int i = 0; i < image_bytes; i += frame_bytes) begin
      if (!axi.beat_written(offset + longint'(i))) unwritten++;
      beat = axi.beat_at(offset + longint'(i));
      for (int b = 0; b < frame_bytes; b++) image[i+b] = beat[8*b+:8];
    end
    if (unwritten != 0)
      fail($sformatf("%s: %0d beats from offset 0x%05h were never written", name, unwritten, offset
           ));
    fd = $fopen({out_dir, name}, "wb");
    for (int i = 0; i < image_bytes; i++) $fwrite(fd, "%c", image[i]);
    $fclose(fd);
    note($sformatf("%s: %0d bytes from window offset 0x%05h", name, bytes, offset));
  endtask

  // Whole segments up to SINK_WPTR, or the whole window read from SINK_WPTR
  // once it wrapped.
  task automatic read_axi_sink();
    read_axi_registers();
    wptr = axi_wptr - axi_wptr % SEGMENT_BYTES;
    if (wrapped) load_axi_image(0, longint'(sink_size), "sink.bin");
    else load_axi_image(0, longint'(wptr), "sink.bin");
    check_sink_structure();
  endtask

  // MODEL CHECKS
  // The decode must reach the last traced PC unless the sink stopped or a
  // reset cut the stream, and it must hold every traced PC when nothing was
  // dropped and the buffer did not wrap.
  // A sink that stopped on an error, and a stream cut by a core reset, hold
  // a whole-frame prefix, which the model takes as it does a full sink.
  bit sink_stopped;
  string window_arg;  // the pointers of a whole system-memory window
  string trace_name = "sink.bin";

  // With cover_per_hart set, a hart is held to every retired PC unless its
  // own comparators or privilege filter leave blocks out. Otherwise any
  // programmed comparator exempts every hart. CMP_CTRL values are only
  // read from the plusargs when comparators are programmed, and the core
  // models use up their records as they drive them, so the filter is
  // judged right after loading.
  bit cover_per_hart;
  bit priv_filtered[HARTS];
  bit session_gap[HARTS];  // groups presented while disabled between two sessions

  function automatic void note_priv_filters();
    for (int h = 0; h < hart_count; h++) begin
      priv_filtered[h] = 1'b0;
      foreach (cores[h].records[i])
      if (!hart_cfg[h][HART_CFG_PRIV_LSB+cores[h].records[i].priv]) priv_filtered[h] = 1'b1;
    end
  endfunction

  function automatic bit whole_trace(int hart);
    if (!cover_per_hart) return !cmp_program;
    return !(cmp_program && cmp_ctrl[hart] != 16'h0) && !priv_filtered[hart];
  endfunction

  function automatic void add_model_checks(bit decode, bit cut = 1'b0);
    string wptr_arg = wrapped ? $sformatf(" --wptr %0d", wptr) : "";
    if (window_arg != "") wptr_arg = window_arg;
    if (sink_stopped || full || cut) wptr_arg = {wptr_arg, " --full"};
    check_all_decided(HARTS);
    for (int h = 0; h < HARTS; h++) begin
      int coverage = COVER_NONE;
      string triggers = write_triggers(h);
      cores[h].close_log();
      // A filtered trace need not reach the last retired PC.
      if (!cut && !full && whole_trace(h))
        coverage = (wrapped || drops[h] != 0 || session_gap[h]) ? COVER_LAST : COVER_EXACT;
      if (decode && commits_path[h] != "" && enabled_groups[h] != 0) begin
        add_hart_checks(h, cfg_json[h], wptr_arg, elf_path[h], commits_path[h],
                        cores[h].session_skip, coverage, 1'b1, triggers, trace_name);
      end else begin
        if (decode && commits_path[h] != "")
          note($sformatf("hart %0d: no group presented while enabled, so not decoded", h));
        add_hart_checks(h, cfg_json[h], wptr_arg, "", "", 0, COVER_NONE, 1'b1, triggers,
                        trace_name);
      end
    end
  endfunction

  task automatic finish_programs(bit decode = 1'b1);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_sink();
    add_model_checks(decode);
  endtask

  function automatic void require_drops(string what);
    longint unsigned total = 0;
    for (int h = 0; h < HARTS; h++) total += drops[h];
    if (total == 0) fail($sformatf("%s: no group was dropped, so the case was not reached", what));
    else note($sformatf("%s: %0d groups dropped", what, total));
  endfunction

  // Slow the fabric side so that the FIFOs fill.
  task automatic fabric_speed(int half_ps);
    @(posedge clk_fabric);
    fabric_half_ps = half_ps;
  endtask

  // TESTS
  task automatic test_programs(int records, bit wrap = 1'b1);
    load_programs(records);
    hold_cores(1'b1);
    configure();
    start_session(wrap, 8'hff);
    hold_cores(1'b0);
    wait_cores_finished(200000);
    finish_programs();
  endtask

  task automatic test_enable_midloop();
    load_programs(max_records);
    configure();
    start_session(1'b1, 8'h00);
    hold_cores(1'b0);
    for (int h = 0; h < HARTS; h++) begin
      core_cycles(rng.between(150, 900));
      apb.write(REG_HART_EN, 32'((1 << (h + 1)) - 1));
    end
    wait_cores_finished(200000);
    finish_programs();
  endtask

  // The dt_flush_loop window is meant to stop data_walk in its walk closed
  // by a direct jump, after the list setup. Nothing checks where the stop
  // lands.
  task automatic test_flush_open_map();
    int low = (test == "dt_flush_loop") ? 8200 : 300;
    int high = (test == "dt_flush_loop") ? 9800 : 2500;
    for (int h = 0; h < HARTS; h++)
      void'(cores[h].load_retire(retire_path[h], rng.between(low, high)));
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    wait_cores_finished(200000);
    flush_session();
    read_sink();
    add_model_checks(1'b1);
  endtask

  task automatic test_wrap_decode();
    int wraps = 0;
    logic [31:0] last_wptr = 0;
    logic [31:0] now_wptr;

    // Fewer groups a cycle keep the funnel ahead, so that little is dropped.
    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = rng.between(45, 60);
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);

    // Every hart stops with the first to finish, so that each one still has
    // frames in the last buffer's worth.
    while (!any_core_finished()) begin
      fabric_cycles(400);
      apb.read(REG_SINK_WPTR_LO, now_wptr);
      if (now_wptr < last_wptr) wraps++;
      last_wptr = now_wptr;
    end
    finish_programs();
    note($sformatf("buffer wrapped %0d times", wraps));
    if (wraps < 2) fail($sformatf("buffer wrapped %0d times, the test needs 2", wraps));
  endtask

  task automatic test_stop_on_full();
    bit filled;
    logic [31:0] status;
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b0, 8'hff);
    hold_cores(1'b0);
    apb.poll(REG_STATUS, STATUS_FULL, STATUS_FULL, 3000, filled);
    core_cycles(2000);
    apb.read(REG_STATUS, status);
    if (status[2]) fail("WRAPPED set in stop-on-full mode");
    finish_programs();
    if (!full) fail("FULL not set");
  endtask

  // Core-domain reset at a random phase of a running session, with the cores
  // held, a group in the first cycle after it, and a flush while the core
  // domain is held in reset.
  task automatic core_reset_pulse(bit flush_inside);
    bit idle;

    // Groups in flight at the ingress would be lost without a decision.
    hold_cores(1'b1);
    core_cycles(12);
    #(1 + $urandom % (2 * core_half_ps));
    rst_core_n = 1'b0;
    core_in_reset = 1'b1;
    core_cycles(rng.between(3, 20));
    apb.check(REG_CTRL, CTRL_EN, CTRL_EN);
    if (flush_inside) begin
      apb.write(REG_CTRL, CTRL_FLUSH);
      apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
      apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);
    end
    #(1 + $urandom % (2 * core_half_ps));
    rst_core_n = 1'b1;
    core_in_reset = 1'b0;

    // The domain leaves reset two rising edges later, and the cores present
    // at the falling edge after that.
    @(posedge clk_core);
    @(posedge clk_core);
    for (int h = 0; h < HARTS; h++) begin
      cores[h].no_bubble_once = 1'b1;
      cores[h].hold = 1'b0;
    end
    @(negedge clk_core);
    for (int h = 0; h < HARTS; h++)
      if (!flush_inside && !cores[h].finished()) expect_admit_cycle[h] = core_cycle + 1;
  endtask

  task automatic test_reset_core();
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    core_cycles(rng.between(600, 1200));
    core_reset_pulse(1'b0);
    core_cycles(rng.between(600, 1200));
    core_reset_pulse(1'b1);
    core_cycles(50);
    apb.check(REG_HART_EN, 32'hff);
    hold_cores(1'b1);
    read_sink();
    add_model_checks(1'b1, 1'b1);
  endtask

  // Fabric-domain reset in a running session, with the cores held so that no
  // record arrives during it, an APB transfer set up while the domain leaves
  // reset, and a new session afterwards.
  task automatic test_reset_fabric();
    logic [31:0] data;
    logic [31:0] status;
    bit error;
    longint unsigned released;
    int idle_limit;
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    core_cycles(rng.between(600, 1200));

    // The encoders ignore the retire lanes during the fabric reset.
    hold_cores(1'b1);
    core_cycles(12);
    #(1 + $urandom % (2 * fabric_half_ps));
    rst_fabric_n = 1'b0;
    fabric_in_reset = 1'b1;
    fabric_reset_cycle = core_cycle;
    fabric_cycles(rng.between(3, 20));
    #(1 + $urandom % (2 * fabric_half_ps));
    rst_fabric_n = 1'b1;
    released = fabric_cycle;
    apb.transfer(1'b0, REG_ID, '0, 4'h0, data, error);
    if (error || data !== ID_VALUE) fail($sformatf("ID read while leaving reset: 0x%08h", data));
    apb.check(REG_CTRL, 32'h0);
    apb.check(REG_HART_EN, 32'hff);
    apb.check(REG_STATUS, 32'h0, STATUS_FULL | STATUS_WRAPPED | STATUS_ERR);

    // IDLE can read 0 until both sides of every crossing are up. We hold it
    // to the 32 core cycles in which the core side resynchronizes, plus the
    // fabric domain's own release.
    idle_limit = 4 + (32 * core_half_ps + fabric_half_ps - 1) / fabric_half_ps;
    do
      apb.read(REG_STATUS, status);
    while (!status[0] && fabric_cycle - released <= 64'(idle_limit));
    if (!status[0])
      fail($sformatf("IDLE still 0 %0d fabric cycles after the fabric reset", idle_limit));
    else
      note($sformatf(
           "IDLE read 1 %0d fabric cycles after the fabric reset, limit %0d",
           fabric_cycle - released,
           idle_limit
           ));
    for (int h = 0; h < HARTS; h++) apb.check(REG_HART_CFG + 17'(4 * h), HART_CFG_RESET);
    if (data_trace) for (int h = 0; h < HARTS; h++) apb.check(REG_HART_DCFG + 17'(4 * h), 32'h0);
    apb.check(REG_SYNC_PER, 32'd4096);
    fabric_in_reset = 1'b0;

    // Logs of the discarded session stay behind.
    core_cycles(20);
    session++;
    hold_cores(1'b0);
    configure();
    start_session(1'b1, 8'hff);
    wait_cores_finished(200000);
    finish_programs();
  endtask

  task automatic test_cfg_while_enabled();
    logic [31:0] status;
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    core_cycles(500);

    // REFUSED WHILE ENABLED
    for (int h = 0; h < HARTS; h++) begin
      apb.write_refused(REG_HART_CFG + 17'(4 * h), hart_cfg[h] ^ 32'h0000_0080);
      apb.check(REG_HART_CFG + 17'(4 * h), hart_cfg[h]);
    end
    apb.write_refused(REG_SYNC_PER, 32'd64);
    apb.write_refused(REG_STALL_LIMIT, 32'd99);
    apb.write_refused(REG_OVF_SPACE, 32'd64);
    apb.write_refused(REG_FUNNEL_WEIGHT, 32'h1234_5678);
    apb.write_refused(REG_SINK_BASE_LO, 32'h0000_1000);
    apb.write_refused(REG_SINK_BASE_HI, 32'h0000_0009);
    apb.write_refused(REG_SINK_SIZE_LO, 32'h0000_2000);
    apb.write_refused(REG_SINK_SIZE_HI, 32'h0000_0001);
    apb.write_refused(REG_CTRL, CTRL_EN);
    apb.write_refused(REG_CTRL, CTRL_EN | CTRL_WRAP | CTRL_SINK_AXI);
    apb.check(REG_SYNC_PER, 32'(sync_per));
    apb.check(REG_STALL_LIMIT, 32'(stall_limit));
    apb.check(REG_OVF_SPACE, 32'(ovf_space));
    apb.check(REG_SINK_BASE_LO, 32'h0);
    apb.check(REG_SINK_BASE_HI, 32'h8);
    apb.check(REG_SINK_SIZE_LO, 32'h0100_0000);
    apb.check(REG_SINK_SIZE_HI, 32'h0);
    apb.check(REG_CTRL, CTRL_EN | CTRL_WRAP);

    // REFUSED ALWAYS
    apb.read_refused(17'h01000);
    apb.read_refused(17'h0fffc);
    apb.read_refused(17'h0004c);
    apb.read_refused(17'h00160);
    apb.write_refused(17'h01000, 32'h1);
    apb.write_refused(REG_ID, 32'h0);
    apb.write_refused(REG_STATUS, 32'h0);
    apb.write_refused(REG_SINK_WPTR_LO, 32'h0);
    apb.write_refused(REG_SINK_IPTR_LO, 32'h0);
    apb.write_refused(REG_ERR_ADDR_LO, 32'h0);
    apb.write_refused(REG_OVF_COUNT, 32'h0);
    apb.write_refused(BUFFER_WINDOW, 32'h0);
    apb.write_refused(REG_HART_EN, 32'hff, 4'b0001);
    apb.check(REG_ID, ID_VALUE);
    apb.check(REG_HART_EN, 32'hff);

    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);

    // Enable while the flush is in progress
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.read(REG_STATUS, status);
    if (status[0] == 1'b0) begin
      apb.write_refused(REG_CTRL, CTRL_EN | CTRL_WRAP);
      apb.write_refused(REG_HART_CFG, hart_cfg[0] ^ 32'h0000_0080);
    end else begin
      note("flush finished within one transfer, enable-while-flushing not exercised");
    end
    flush_session();
    read_sink();
    add_model_checks(1'b1);

    // OUT OF RANGE
    apb.write_refused(REG_HART_CFG, (hart_cfg[0] & ~32'h7f) | 32'd40);
    apb.write_refused(REG_HART_CFG, (hart_cfg[0] & ~32'h1f80));
    apb.write_refused(REG_HART_CFG, (hart_cfg[0] & ~32'h1f80) | (32'd33 << 7));
    apb.write_refused(REG_HART_CFG, (hart_cfg[0] & ~32'h3e000) | (32'd3 << 13));
    apb.write_refused(REG_HART_CFG, (hart_cfg[0] & ~32'hfc0000) | (32'd33 << 18));
    apb.check(REG_HART_CFG, hart_cfg[0]);
    apb.write_refused(REG_SYNC_PER, 32'd15);
    apb.write_refused(REG_SYNC_PER, 32'd65537);
    apb.write_refused(REG_STALL_LIMIT, 32'd0);
    apb.write_refused(REG_OVF_SPACE, 32'd0);
    apb.write_refused(REG_OVF_SPACE, 32'd129);
    apb.write_refused(REG_SINK_BASE_LO, 32'h0000_0800);
    apb.write_refused(REG_SINK_SIZE_LO, 32'h0000_1001);
    apb.check(REG_SYNC_PER, 32'(sync_per));
    apb.check(REG_STALL_LIMIT, 32'(stall_limit));
    apb.check(REG_OVF_SPACE, 32'(ovf_space));
    apb.check(REG_SINK_BASE_LO, 32'h0);
    apb.check(REG_SINK_SIZE_LO, 32'h0100_0000);

    // Limits themselves are accepted
    apb.write(REG_SYNC_PER, 32'd16);
    apb.write(REG_SYNC_PER, 32'd65536);
    apb.write(REG_OVF_SPACE, 32'd128);
    apb.write(REG_HART_CFG, (hart_cfg[0] & ~32'hfc1f80) | (32'd32 << 18) | (32'd1 << 7));
    apb.write(REG_HART_CFG, (hart_cfg[0] & ~32'hfc1f80) | (32'd32 << 18) | (32'd32 << 7));
    apb.write(REG_SINK_SIZE_LO, 32'h0);
    apb.write(REG_SINK_SIZE_HI, 32'h0);
    apb.write_refused(REG_CTRL, CTRL_EN | CTRL_SINK_AXI);
    apb.check(REG_CTRL, 32'h0, CTRL_EN);
  endtask

  // CTRL WRITES
  localparam logic [31:0] CTRL_FIELDS = CTRL_EN | CTRL_SINK_AXI | CTRL_WRAP | CTRL_FLUSH;
  localparam int CTRL_ROUNDS = 5;
  string ctrl_case;

  function automatic string ctrl_bits(logic [31:0] value);
    string text = "";
    if ((value & CTRL_EN) != 0) text = {text, "|EN"};
    if ((value & CTRL_SINK_AXI) != 0) text = {text, "|SINK_AXI"};
    if ((value & CTRL_WRAP) != 0) text = {text, "|WRAP"};
    if ((value & CTRL_FLUSH) != 0) text = {text, "|FLUSH"};
    return (text == "") ? "none" : text.substr(1, text.len() - 1);
  endfunction

  task automatic ctrl_write(logic [31:0] value, bit refused);
    logic [31:0] unused;
    bit error;
    string written = ctrl_bits(value);
    string seen = "low";
    string wanted = "low (accepted)";
    apb.transfer(1'b1, REG_CTRL, value, 4'hf, unused, error);
    if (error) seen = "high";
    if (refused) wanted = "high (refused)";
    if (error != refused)
      fail($sformatf(
           "ctrl_writes %s: CTRL write 0x%0h (%s) completed with PSLVERR %s, expected %s",
           ctrl_case,
           value,
           written,
           seen,
           wanted
           ));
  endtask

  task automatic ctrl_expect(logic [31:0] expected, string after);
    logic [31:0] value;
    string seen;
    string wanted = ctrl_bits(expected);
    apb.read(REG_CTRL, value);
    seen = ctrl_bits(value);
    if ((value & CTRL_FIELDS) !== expected)
      fail($sformatf(
           "ctrl_writes %s: CTRL reads 0x%0h (%s) %s, expected 0x%0h (%s)",
           ctrl_case,
           value,
           seen,
           after,
           expected,
           wanted
           ));
  endtask

  // A case that is not reached fails, so that no case passes unjudged.
  task automatic status_expect_idle(bit idle, string when);
    logic [31:0] status;
    apb.read(REG_STATUS, status);
    if (status[0] !== idle)
      fail($sformatf(
           "ctrl_writes %s: STATUS.IDLE reads %0d %s, expected %0d, so the case was not reached",
           ctrl_case,
           status[0],
           when,
           idle
           ));
  endtask

  // A write that is refused, or accepted, and changes nothing
  task automatic ctrl_unchanged(logic [31:0] value, bit refused, logic [31:0] held);
    ctrl_write(value, refused);
    ctrl_expect(held, $sformatf("after the write of 0x%0h (%s)", value, ctrl_bits(value)));
  endtask

  task automatic test_ctrl_writes();
    logic [31:0] session = CTRL_EN | CTRL_WRAP;
    logic [31:0] size_low;
    logic [31:0] wptr_before;
    logic [31:0] wptr_after;
    logic [31:0] status;
    bit idle;

    load_programs(max_records);
    hold_cores(1'b1);
    configure();

    // CASE 4: disabled and idle, with both sink size halves 0. Only a write
    // that sets EN is judged against the sink size.
    ctrl_case = "case 4 (disabled, idle, sink size 0)";
    apb.write(REG_SINK_SIZE_LO, 32'h0);
    apb.write(REG_SINK_SIZE_HI, 32'h0);
    apb.check(REG_SINK_SIZE_LO, 32'h0);
    apb.check(REG_SINK_SIZE_HI, 32'h0);
    status_expect_idle(1'b1, "before the writes");
    ctrl_expect(32'h0, "before the writes");
    ctrl_write(CTRL_SINK_AXI, 1'b0);
    ctrl_expect(CTRL_SINK_AXI, "after the write of SINK_AXI");
    ctrl_write(CTRL_SINK_AXI | CTRL_WRAP, 1'b0);
    ctrl_expect(CTRL_SINK_AXI | CTRL_WRAP, "after the write of SINK_AXI|WRAP");
    ctrl_unchanged(CTRL_EN | CTRL_SINK_AXI, 1'b1, CTRL_SINK_AXI | CTRL_WRAP);
    ctrl_unchanged(CTRL_EN | CTRL_SINK_AXI | CTRL_WRAP, 1'b1, CTRL_SINK_AXI | CTRL_WRAP);
    status_expect_idle(1'b1, "after the writes");
    ctrl_write(32'h0, 1'b0);
    ctrl_expect(32'h0, "after the write of 0");
    apb.write(REG_SINK_SIZE_LO, sink_size);
    apb.check(REG_SINK_SIZE_LO, sink_size);
    apb.check(REG_SINK_SIZE_HI, 32'h0);

    // CASE 2: EN set with no hart enabled, so no frame is written and
    // STATUS.IDLE stays 1. A write with EN set while EN is set must keep
    // SINK_AXI and WRAP, idle or not.
    ctrl_case = "case 2 (EN set, no hart enabled, idle)";
    apb.write(REG_HART_EN, 32'h0);
    ctrl_write(CTRL_EN, 1'b0);
    ctrl_expect(CTRL_EN, "after the enable");
    core_cycles(100);
    apb.read(REG_SINK_SIZE_LO, size_low);
    if (size_low == 0) fail({"ctrl_writes ", ctrl_case, ": SINK_SIZE_LO reads 0"});
    status_expect_idle(1'b1, "before the write of EN|WRAP");
    ctrl_unchanged(CTRL_EN | CTRL_WRAP, 1'b1, CTRL_EN);
    status_expect_idle(1'b1, "before the write of EN|SINK_AXI");
    ctrl_unchanged(CTRL_EN | CTRL_SINK_AXI, 1'b1, CTRL_EN);
    status_expect_idle(1'b1, "before the write of EN|SINK_AXI|WRAP");
    ctrl_unchanged(CTRL_EN | CTRL_SINK_AXI | CTRL_WRAP, 1'b1, CTRL_EN);
    status_expect_idle(1'b1, "before the write of EN");
    ctrl_unchanged(CTRL_EN, 1'b0, CTRL_EN);
    status_expect_idle(1'b1, "after the writes");
    // A session that wrote no frame writes nothing.
    ctrl_write(32'h0, 1'b0);
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    ctrl_expect(32'h0, "after the session with no hart ended");
    apb.check(REG_SINK_WPTR_LO, 32'h0);

    // CASE 1: a session with every hart in traffic. Writes with EN set and
    // the session's SINK_AXI and WRAP are taken and change nothing, and
    // writes that change either bit are refused.
    ctrl_case = "case 1 (enabled, traffic)";
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    for (int round = 0; round < CTRL_ROUNDS; round++) begin
      string when = $sformatf("in round %0d", round);
      core_cycles(rng.between(150, 400));
      if (any_core_finished())
        fail($sformatf("ctrl_writes %s: a core model finished before round %0d", ctrl_case, round));
      apb.read(REG_SINK_WPTR_LO, wptr_before);
      status_expect_idle(1'b0, {"before the write of EN|WRAP ", when});
      ctrl_unchanged(session, 1'b0, session);
      status_expect_idle(1'b0, {"after the write of EN|WRAP ", when});
      ctrl_unchanged(CTRL_EN, 1'b1, session);
      ctrl_unchanged(CTRL_EN | CTRL_SINK_AXI | CTRL_WRAP, 1'b1, session);
      ctrl_unchanged(CTRL_EN | CTRL_SINK_AXI, 1'b1, session);
      ctrl_unchanged(session, 1'b0, session);
      apb.read(REG_SINK_WPTR_LO, wptr_after);
      apb.read(REG_STATUS, status);
      if (!status[2] && wptr_after < wptr_before)
        fail($sformatf(
             "ctrl_writes %s: SINK_WPTR fell from 0x%05h to 0x%05h %s without a wrap",
             ctrl_case,
             wptr_before,
             wptr_after,
             when
             ));
      note($sformatf(
           "%s: round %0d, SINK_WPTR 0x%05h to 0x%05h", ctrl_case, round, wptr_before, wptr_after));
    end
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);

    // CASE 3: a flush held open by a stopped clk_core. Writes with EN and
    // FLUSH clear are taken and set SINK_AXI and WRAP, with FLUSH still 1.
    ctrl_case = "case 3 (flush in progress)";
    stop_core_clock();
    ctrl_write(CTRL_FLUSH, 1'b0);
    ctrl_expect(CTRL_FLUSH | CTRL_WRAP, "after the write of FLUSH");
    status_expect_idle(1'b0, "before the writes");
    ctrl_write(32'h0, 1'b0);
    ctrl_expect(CTRL_FLUSH, "after the write of 0");
    ctrl_write(CTRL_WRAP, 1'b0);
    ctrl_expect(CTRL_FLUSH | CTRL_WRAP, "after the write of WRAP");
    ctrl_write(CTRL_SINK_AXI, 1'b0);
    ctrl_expect(CTRL_FLUSH | CTRL_SINK_AXI, "after the write of SINK_AXI");
    ctrl_write(CTRL_SINK_AXI | CTRL_WRAP, 1'b0);
    ctrl_expect(CTRL_FLUSH | CTRL_SINK_AXI | CTRL_WRAP, "after the write of SINK_AXI|WRAP");
    ctrl_write(CTRL_WRAP, 1'b0);
    ctrl_expect(CTRL_FLUSH | CTRL_WRAP, "after the write of WRAP");
    status_expect_idle(1'b0, "after the writes");
    start_core_clock();
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    ctrl_expect(CTRL_WRAP, "after the flush");
    read_sink();
    add_model_checks(1'b1);
  endtask

  task automatic test_backpressure(int slow_half_ps, int phases, int phase_cycles = 2500);
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    for (int phase = 0; phase < phases && !cores_finished(); phase++) begin
      fabric_speed(phase % 2 == 0 ? slow_half_ps : fabric_run_half_ps);
      core_cycles(rng.between(phase_cycles / 3, phase_cycles));
    end
    fabric_speed(fabric_run_half_ps);
    wait_cores_finished(200000);
    finish_programs();
  endtask

  task automatic wait_any_drop(int limit, output int hart);
    int waited = 0;
    hart = -1;
    while (hart < 0 && waited < limit && !cores_finished()) begin
      for (int h = 0; h < HARTS; h++) if (in_drop[h] && hart < 0) hart = h;
      if (hart < 0) @(posedge clk_core);
      waited++;
    end
  endtask

  // A hart's enable cleared while it drops, twice, then a flush during a
  // drop. Each must be taken after the overflow marker.
  task automatic test_disable_during_drop();
    int hart;
    bit idle;
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);

    for (int round = 0; round < 2; round++) begin
      fabric_speed(100000);
      wait_any_drop(20000, hart);
      if (hart < 0) begin
        fail($sformatf("round %0d: no hart dropped", round));
        fabric_speed(fabric_run_half_ps);
        break;
      end
      apb.write(REG_HART_EN, 32'hff & ~(32'h1 << hart));
      note($sformatf("hart %0d disabled during a drop", hart));
      fabric_speed(fabric_run_half_ps);
      core_cycles(1000);
      apb.write(REG_HART_EN, 32'hff);
      core_cycles(500);
    end

    fabric_speed(100000);
    wait_any_drop(20000, hart);
    if (hart < 0) fail("no drop before the final flush");
    else note($sformatf("flush while hart %0d drops", hart));
    apb.write(REG_CTRL, CTRL_FLUSH);
    fabric_speed(fabric_run_half_ps);
    hold_cores(1'b1);
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    read_sink();
    add_model_checks(1'b1);
  endtask

  task automatic test_synthetic(bit largest);
    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = rng.between(0, 25);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    if (!largest) begin
      for (int h = 0; h < HARTS; h++) plan_bmap_straddle(cores[h], synth[h], rng, 9);
    end else begin
      for (int variant = 0; variant < 3; variant++) begin
        longint unsigned marks[HARTS];
        bit saw_drop[HARTS];

        // Every hart drops, then the largest group recovers
        for (int h = 0; h < HARTS; h++) marks[h] = ovf_marks[h];
        fabric_speed(40000);
        for (int h = 0; h < HARTS; h++) saw_drop[h] = 1'b0;
        for (int cycle = 0; cycle < 30000; cycle++) begin
          bit all_dropped = 1'b1;
          for (int h = 0; h < HARTS; h++) begin
            if (cores[h].group_plan.size() < 4) cores[h].push_group(random_group(synth[h], rng));
            saw_drop[h] |= in_drop[h];
            all_dropped &= saw_drop[h];
          end
          if (all_dropped) break;
          @(posedge clk_core);
        end
        hold_cores(1'b1);
        core_cycles(4);
        for (int h = 0; h < HARTS; h++) begin
          cores[h].group_plan.delete();
          cores[h].records.delete();
        end
        fabric_speed(fabric_run_half_ps);
        for (int cycle = 0; cycle < 30000; cycle++) begin
          bit all_marked = 1'b1;
          for (int h = 0; h < HARTS; h++) all_marked &= (ovf_marks[h] != marks[h]);
          if (all_marked) break;
          @(posedge clk_core);
        end
        for (int h = 0; h < HARTS; h++) begin
          if (ovf_marks[h] == marks[h]) fail($sformatf("hart %0d: no overflow marker", h));
          cores[h].push_group(largest_group(synth[h], variant));
          repeat (10) cores[h].push_group(random_group(synth[h], rng));
        end
        hold_cores(1'b0);
        wait_cores_finished(20000);
      end
    end
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_sink();
    add_model_checks(1'b0);
  endtask

  task automatic test_stall_limit();
    stall_limit_check = 1'b1;
    test_backpressure(100000, 6, 8000);
    for (int h = 0; h < HARTS; h++)
      note(
          $sformatf(
          "hart %0d: stall reached its limit %0d times, %0d drops", h, stall_limit_hits[h], drops[h]
          ));
    begin
      longint unsigned hits = 0;
      for (int h = 0; h < HARTS; h++) hits += stall_limit_hits[h];
      if (hits == 0) fail("no stall reached STALL_LIMIT");
    end
  endtask

  // OVERFLOW SPACE OF A HALF FRAME
  // The FIFO is read in whole frames, so a drop that begins with an odd
  // number of words in the hart's stream keeps the first word of a frame in
  // the FIFO until the marker. OVF_SPACE 128 is accepted, and the encoder
  // counts it as 127 so that every such drop still ends. A drop that never
  // ended would leave FLUSH pending and fail the IDLE poll.
  localparam logic [7:0] HALF_FRAME_HARTS = 8'h03;
  localparam int HALF_FRAME_SLOW_PS = 4000;
  localparam logic [31:0] HALF_FRAME_WINDOW = 32'h0010_0000;
  localparam logic [3:0] PACKET_PAD = 4'h0;
  localparam logic [3:0] PACKET_MAP = 4'h1;
  localparam logic [3:0] PACKET_PMAP = 4'h2;
  localparam logic [3:0] PACKET_ADDR = 4'h3;
  localparam logic [3:0] PACKET_JTC = 4'h4;
  localparam logic [3:0] PACKET_SYNC = 4'h5;
  localparam logic [3:0] PACKET_TRAP = 4'h6;
  localparam logic [3:0] PACKET_OVF = 4'h7;
  localparam logic [3:0] PACKET_STOP = 4'h8;
  localparam logic [3:0] PACKET_JCOUNT = 4'h9;

  logic [7:0] walk_stream[$];

  function automatic void collect_stream(int hart);
    walk_stream.delete();
    for (int base = 0; base + SEGMENT_BYTES <= image_bytes; base += SEGMENT_BYTES) begin
      for (int slot = 0; slot < data_frames; slot++) begin
        logic [3:0] code = image[base+496+slot/2][4*(slot%2)+:4];
        int frame = base + 16 * slot;
        if (code == 4'b1000 && image[frame] == 8'h00) continue;
        if (int'(code[2:0]) != hart) continue;
        for (int b = 0; b < frame_bytes; b++) walk_stream.push_back(image[frame+b]);
      end
    end
  endfunction

  // Length from the header and the hart's configuration, with data trace
  // off. A header that such a hart never sends gives 0.
  function automatic int packet_bytes(int offset, int hart);
    logic [7:0] header = walk_stream[offset];
    int bmap = int'(hart_cfg[hart][12:7]);
    int address_bytes = (int'(hart_cfg[hart][6:0]) + 7) / 8;
    int count;
    case (header[3:0])
      PACKET_PAD: return (header == 8'h00) ? 1 : 0;
      PACKET_MAP: return 1 + ((bmap > 4) ? (bmap + 3) / 8 : 0);
      PACKET_PMAP: begin
        if (offset + 1 >= walk_stream.size()) return 0;
        count = int'(walk_stream[offset+1][4:0]);
        return 2 + ((count > 7) ? count / 8 : 0);
      end
      PACKET_ADDR, PACKET_OVF, PACKET_STOP: return 2 + int'(header[7:5]);
      PACKET_JTC: return 1;
      PACKET_SYNC: return 16 + address_bytes;
      PACKET_TRAP: return 18 + int'(header[7:5]) + address_bytes;
      PACKET_JCOUNT: return (header[7:4] == 4'h0) ? 3 : 1;
      default: return 0;
    endcase
  endfunction

  // The marker's partial map and jump count come ahead of its OVF, so the
  // drop began where the first of them starts.
  function automatic void count_overflows(int hart, output int overflows, output int odd_drops,
                                          output int odd_packets);
    int offset = 0;
    int marker_start = -1;
    overflows   = 0;
    odd_drops   = 0;
    odd_packets = 0;
    collect_stream(hart);
    while (offset < walk_stream.size()) begin
      int bytes = packet_bytes(offset, hart);
      logic [3:0] kind = walk_stream[offset][3:0];
      if (bytes == 0 || offset + bytes > walk_stream.size()) begin
        fail($sformatf(
             "hart %0d: header 0x%02h at stream byte %0d cannot be walked",
             hart,
             walk_stream[offset],
             offset
             ));
        return;
      end
      if (kind == PACKET_PMAP || kind == PACKET_JCOUNT) begin
        if (marker_start < 0) marker_start = offset;
      end else begin
        if (kind == PACKET_OVF) begin
          int drop_start = (marker_start < 0) ? offset : marker_start;
          overflows++;
          if ((drop_start / 8) % 2 == 1) odd_drops++;
          if ((offset / 8) % 2 == 1) odd_packets++;
        end
        marker_start = -1;
      end
      offset += bytes;
    end
  endfunction

  task automatic test_ovf_space_half_frame();
    int odd_total = 0;

    // Refused above 128, old value kept
    apb.check(REG_OVF_SPACE, 32'd32);
    apb.write_refused(REG_OVF_SPACE, 32'd129);
    apb.write_refused(REG_OVF_SPACE, 32'h0000_0181);
    apb.check(REG_OVF_SPACE, 32'd32);
    apb.write(REG_OVF_SPACE, 32'd128);
    apb.check(REG_OVF_SPACE, 32'd128);

    for (int h = 0; h < HARTS; h++) begin
      if (!HALF_FRAME_HARTS[h]) continue;
      void'(cores[h].load_retire(retire_path[h], max_records));
      cores[h].bubble_percent = rng.between(0, 10);
    end
    // The system memory window is read from the memory model, so the
    // readback costs no APB transfers.
    sink_size = HALF_FRAME_WINDOW;
    random_axi_gaps();
    hold_cores(1'b1);
    configure();
    apb.check(REG_OVF_SPACE, 32'(ovf_space));
    start_session(1'b1, HALF_FRAME_HARTS, 1'b1);
    fabric_speed(HALF_FRAME_SLOW_PS);
    hold_cores(1'b0);
    wait_cores_finished(400000);
    fabric_speed(fabric_run_half_ps);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    add_model_checks(1'b1);
    require_drops(test);

    if (sink_error || wrapped) begin
      fail("error or wrap in the window, so the streams cannot be walked from their start");
      return;
    end
    for (int h = 0; h < HARTS; h++) begin
      int overflows;
      int odd_drops;
      int odd_packets;
      if (!HALF_FRAME_HARTS[h]) continue;
      count_overflows(h, overflows, odd_drops, odd_packets);
      apb.check(REG_OVF_COUNT + 17'(4 * h), 32'(overflows));
      note($sformatf(
           "hart %0d: %0d overflows, %0d began on an odd word count, %0d OVF packets in an odd word",
           h,
           overflows,
           odd_drops,
           odd_packets
           ));
      odd_total += odd_drops;
    end
    if (odd_total == 0)
      fail("no overflow began on an odd word count, so the half frame was not held");
  endtask

  task automatic test_flush_sequence();
    logic [31:0] first_wptr;
    logic [31:0] status;
    test_programs(max_records);
    first_wptr = wptr;
    fabric_cycles(1000);
    apb.check(REG_SINK_WPTR_LO, first_wptr);
    apb.read(REG_STATUS, status);
    if (!status[0]) fail("IDLE fell after the flush");
    if (!wrapped && int'(wptr) != image_bytes) fail("WPTR does not match the image");
  endtask

  // STOPPED CORE CLOCK
  // The clock stops low at a random phase, after every presented group has
  // been decided, so the harts hold open maps and trace but nothing is lost.
  localparam int FLUSH_WAIT_CYCLES = 3000;

  task automatic stop_core_clock();
    #(1 + $urandom % (2 * core_half_ps));
    core_clock_stopped = 1'b1;
    #(2 * core_half_ps);
    if (clk_core !== 1'b0) fail("clk_core did not stop low");
    note($sformatf("clk_core stopped after %0d cycles", core_cycle));
  endtask

  task automatic start_core_clock();
    core_clock_stopped = 1'b0;
    @(posedge clk_core);
    note("clk_core running again");
  endtask

  // FLUSH must stay set and IDLE clear while the clock is stopped. The write
  // also ends the session, so an enable and a configuration write are refused.
  task automatic check_flush_waits();
    logic [31:0] status;
    longint unsigned start = fabric_cycle;
    longint unsigned stopped_at = core_cycle;
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.check(REG_CTRL, CTRL_FLUSH, CTRL_FLUSH | CTRL_EN);
    apb.write_refused(REG_CTRL, CTRL_EN | CTRL_WRAP);
    apb.write_refused(REG_HART_CFG, hart_cfg[0] ^ 32'h0000_0080);
    while (fabric_cycle - start < 64'(FLUSH_WAIT_CYCLES)) begin
      apb.read(REG_STATUS, status);
      if (status[0]) fail("IDLE set while clk_core is stopped with trace open");
      apb.check(REG_CTRL, CTRL_FLUSH, CTRL_FLUSH | CTRL_EN);
      fabric_cycles(40);
    end
    if (core_cycle != stopped_at) fail("clk_core ran while it was stopped");
    note($sformatf(
         "FLUSH still waiting %0d fabric cycles after it was written", fabric_cycle - start));
  endtask

  task automatic test_flush_core_stopped(bit reset_inside);
    bit idle;
    logic [31:0] after_flush;
    longint unsigned start;

    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    core_cycles(rng.between(600, 1500));
    hold_cores(1'b1);
    core_cycles(20);
    stop_core_clock();
    check_flush_waits();

    if (!reset_inside) begin
      start = fabric_cycle;
      start_core_clock();
      apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
      apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);
      note($sformatf("flush done %0d fabric cycles after clk_core started", fabric_cycle - start));
      read_sink();
      add_model_checks(1'b1);
      return;
    end

    // A hart whose core domain is in reset counts as drained, so the flush
    // ends without clk_core. Whatever the FIFOs had not delivered is lost.
    #(1 + $urandom % (2 * fabric_half_ps));
    rst_core_n = 1'b0;
    core_in_reset = 1'b1;
    start = fabric_cycle;
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);
    if (clk_core !== 1'b0 || !core_clock_stopped) fail("clk_core ran during the flush");
    note($sformatf(
         "flush done %0d fabric cycles after the core reset, clk_core stopped", fabric_cycle - start
         ));
    apb.read(REG_SINK_WPTR_LO, after_flush);

    // The domain leaves reset with no hart enabled and adds nothing.
    start_core_clock();
    core_cycles(rng.between(3, 20));
    #(1 + $urandom % (2 * core_half_ps));
    rst_core_n = 1'b1;
    core_in_reset = 1'b0;
    core_cycles(100);
    apb.check(REG_STATUS, STATUS_IDLE, STATUS_IDLE);
    apb.check(REG_SINK_WPTR_LO, after_flush);
    read_sink();
    add_model_checks(1'b1, 1'b1);
  endtask

  // CORE CLOCK STOPS IN TRAFFIC
  // clk_core stops for thousands of timebase ticks while every hart traces,
  // so groups wait in the ingress and one waits on the ports. The stops take
  // turns. One is placed where a hart is about to retire a trap, so that a
  // TRAP is stamped within the window of the restart, and the next a few
  // edges after a trap was presented, so that the trap is decided before the
  // stop but its window reaches past it. The compare holds every timestamp
  // to the counts of the logged clk_core edges.
  localparam int CLOCK_STOPS = 4;
  localparam int STOP_TICKS_LOW = 2000;
  localparam int STOP_TICKS_HIGH = 6000;
  localparam int STAMP_EDGES = 8;  // window before presentation, in clk_core edges
  localparam int DECIDE_EDGES = 3;  // presentation to decision
  localparam int TRAP_SEARCH_CYCLES = 2000;

  function automatic int traps_on_ports();
    int traps = 0;
    for (int lane = 0; lane < 4 * HARTS; lane++) begin
      if (rt_valid[lane] === 1'b1 && rt_kind[4*lane+:4] == 4'(KIND_TRAP)) traps++;
    end
    return traps;
  endfunction

  function automatic bit trap_ahead(int lookahead);
    for (int h = 0; h < hart_count; h++) begin
      for (int i = 0; i < lookahead && i < cores[h].records.size(); i++) begin
        if (cores[h].records[i].kind == KIND_TRAP) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The clock falls half a cycle after the rising edge at which this returns
  // and then stays low, so the group driven at that falling edge is presented
  // at the first edge after the restart.
  task automatic find_stop_edge(bit trap_after, output int traps_before, output int edges_since);
    int lookahead = rng.between(1, 6);
    int waited = 0;
    traps_before = 0;
    edges_since  = 0;
    @(posedge clk_core);
    if (trap_after) begin
      bit found = trap_ahead(lookahead);
      while (!found && waited < TRAP_SEARCH_CYCLES) begin
        @(posedge clk_core);
        waited++;
        found = trap_ahead(lookahead);
      end
      if (!found) fail("no trap ahead of a clock stop");
      return;
    end

    while (traps_on_ports() == 0 && waited < TRAP_SEARCH_CYCLES) begin
      @(posedge clk_core);
      waited++;
    end
    if (traps_on_ports() == 0) fail("no trap presented ahead of a clock stop");
    traps_before = traps_on_ports();
    edges_since  = rng.between(DECIDE_EDGES, STAMP_EDGES - 1);
    repeat (edges_since) @(posedge clk_core);
  endtask

  task automatic test_core_clock_stop();
    longint unsigned ticks_stopped = 0;
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    timebase_check.log_edges({out_dir, "timebase.edges"});
    compare_options = {" --edges ", out_dir, "timebase.edges"};
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);

    for (int stop = 0; stop < CLOCK_STOPS; stop++) begin
      bit trap_after = (stop % 2 == 0);
      int ticks = rng.between(STOP_TICKS_LOW, STOP_TICKS_HIGH);
      int traps_before;
      int edges_since;
      int traps_after = 0;
      longint unsigned stopped_at;

      core_cycles(rng.between(300, 1200));
      if (any_core_finished()) fail("a core model finished before every clock stop was made");
      find_stop_edge(trap_after, traps_before, edges_since);
      #1;
      core_clock_stopped = 1'b1;
      #(2 * core_half_ps);
      if (clk_core !== 1'b0) fail("clk_core did not stop low");
      stopped_at = core_cycle;
      #(longint'(ticks) * timebase.tick_ps);
      if (core_cycle != stopped_at) fail("clk_core ran while it was stopped");
      ticks_stopped += 64'(ticks);

      start_core_clock();
      for (int edge_number = 0; edge_number < STAMP_EDGES; edge_number++) begin
        if (edge_number > 0) @(posedge clk_core);
        traps_after += traps_on_ports();
      end
      note($sformatf(
           "clock stop %0d: %0d ticks after cycle %0d, trap records %0d presented %0d edges before, %0d in the %0d edges after",
           stop,
           ticks,
           stopped_at,
           traps_before,
           edges_since,
           traps_after,
           STAMP_EDGES
           ));
      if (trap_after && traps_after == 0)
        fail($sformatf(
             "clock stop %0d: no trap record within %0d edges of the restart", stop, STAMP_EDGES));
    end

    if (timebase_check.stops != 64'(CLOCK_STOPS))
      fail($sformatf(
           "timebase check saw %0d stops, %0d were made", timebase_check.stops, CLOCK_STOPS));
    if (timebase_check.stopped_codes + 64'(CLOCK_STOPS) < ticks_stopped)
      fail($sformatf(
           "%0d codes passed while clk_core was stopped, expected about %0d",
           timebase_check.stopped_codes,
           ticks_stopped
           ));
    wait_cores_finished(200000);
    finish_programs();
  endtask

  // WINDOW READ AGAINST A FUNNEL WRITE
  // One word of every frame of a segment is read well before the funnel
  // reaches it, then read back to back while the funnel writes the segment,
  // and once more after the segment is complete. Every read must return the
  // old or the new word and finish within WINDOW_READ_WAITS wait states. The
  // old word is the first read, two segments or more ahead of SINK_WPTR, and
  // the new word comes from the sink image that the model checks. The buffer
  // never wraps, so each word is written once.
  localparam int WINDOW_READ_WAITS = 5;  // the port within 4 cycles, then the macro read
  localparam int TRACK_WORDS = 31 + 1;  // one a frame, index frame included
  localparam int WPTR_EVERY = 16;

  typedef struct {
    int offset;
    logic [31:0] old_word;
    logic [31:0] values[$];
    bit settled_valid;
    logic [31:0] settled;
  } tracked_word_t;

  tracked_word_t tracked[$];
  int window_wait_high;

  task automatic window_read(input int offset, output logic [31:0] word);
    longint unsigned waits = apb.wait_cycles;
    apb.read(BUFFER_WINDOW + 17'(offset), word);
    waits = apb.wait_cycles - waits;
    if (int'(waits) > window_wait_high) window_wait_high = int'(waits);
    if (waits > 64'(WINDOW_READ_WAITS))
      fail($sformatf(
           "window read 0x%05h took %0d wait states, limit %0d", offset, waits, WINDOW_READ_WAITS));
  endtask

  task automatic track_segment(int base, output bit tracked_one);
    tracked_word_t words[TRACK_WORDS];
    logic [31:0] now;
    logic [31:0] word;
    int current = 0;
    int reads = 0;
    bit complete = 1'b0;
    tracked_one = 1'b0;

    // OLD WORDS
    for (int k = 0; k < TRACK_WORDS; k++) begin
      words[k].offset = base + 16 * k + 4 * int'(rng.below(4));
      window_read(words[k].offset, words[k].old_word);
    end
    apb.read(REG_SINK_WPTR_LO, now);
    if (int'(now) > base - 2 * SEGMENT_BYTES) return;

    // RACE
    while (!complete && current < TRACK_WORDS) begin
      window_read(words[current].offset, word);
      words[current].values.push_back(word);
      if (word != words[current].old_word) current++;
      reads++;
      if (reads % WPTR_EVERY == 0) begin
        apb.read(REG_SINK_WPTR_LO, now);
        complete = int'(now) > base;
        if (cores_finished()) break;
      end
    end
    while (!complete && !cores_finished()) begin
      apb.read(REG_SINK_WPTR_LO, now);
      complete = int'(now) > base;
    end

    // SETTLED
    if (complete)
      for (int k = 0; k < TRACK_WORDS; k++) begin
        window_read(words[k].offset, words[k].settled);
        words[k].settled_valid = 1'b1;
      end
    for (int k = 0; k < TRACK_WORDS; k++) tracked.push_back(words[k]);
    tracked_one = 1'b1;
  endtask

  function automatic void check_tracked_words();
    int switched = 0;
    int reads = 0;
    foreach (tracked[i]) begin
      logic [31:0] new_word;
      bit seen_new = 1'b0;
      int offset = tracked[i].offset;
      // A segment past the end of the session was never written.
      if (offset + word_bytes > image_bytes) new_word = tracked[i].old_word;
      else for (int b = 0; b < word_bytes; b++) new_word[8*b+:8] = image[offset+b];
      foreach (tracked[i].values[r]) begin
        logic [31:0] value = tracked[i].values[r];
        reads++;
        if (value == new_word) begin
          if (!seen_new && new_word != tracked[i].old_word) switched++;
          seen_new = 1'b1;
        end else if (value != tracked[i].old_word) begin
          fail($sformatf(
               "window 0x%05h read 0x%08h, old word 0x%08h, new word 0x%08h",
               offset,
               value,
               tracked[i].old_word,
               new_word
               ));
        end else if (seen_new) begin
          fail($sformatf(
               "window 0x%05h returned the old word 0x%08h after the new 0x%08h",
               offset,
               value,
               new_word
               ));
        end
      end
      if (tracked[i].settled_valid && tracked[i].settled != new_word)
        fail($sformatf(
             "window 0x%05h read 0x%08h after its segment, the sink holds 0x%08h",
             offset,
             tracked[i].settled,
             new_word
             ));
    end
    note($sformatf(
         "window: %0d words tracked, %0d reads while the funnel wrote, %0d seen to change",
         tracked.size(),
         reads,
         switched
         ));
    note($sformatf(
         "window: %0d reads next to a funnel write of the word, %0d wait states at most",
         buffer_meetings,
         window_wait_high
         ));
    if (switched == 0) fail("no tracked word was seen to change");
    if (buffer_meetings == 0) fail("no window read met a funnel write of its word");
  endfunction

  task automatic test_window_read_write();
    logic [31:0] now;
    bit tracked_one;
    int segments = 0;

    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = rng.between(45, 60);
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    while (!cores_finished()) begin
      int base;
      apb.read(REG_SINK_WPTR_LO, now);
      base = int'(now) + 3 * SEGMENT_BYTES;
      if (base + SEGMENT_BYTES > BUF_BYTES) break;
      track_segment(base, tracked_one);
      if (tracked_one) segments++;
    end
    note($sformatf("window: %0d segments tracked", segments));
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_sink();
    if (wrapped) fail("the buffer wrapped, so a tracked word may have been written twice");
    check_tracked_words();
    add_model_checks(1'b1);
  endtask

  // SYSTEM MEMORY TESTS
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  function automatic longint unsigned floor_segment(longint unsigned offset);
    return offset - offset % longint'(SEGMENT_BYTES);
  endfunction

  function automatic void random_axi_gaps();
    axi.aw_ready_percent = rng.between(50, 95);
    axi.w_ready_percent = 80;
    axi.min_latency = 1;
    axi.max_latency = 200;
    note($sformatf(
         "AXI: AWREADY %0d%%, WREADY %0d%%, responses after %0d to %0d cycles",
         axi.aw_ready_percent,
         axi.w_ready_percent,
         axi.min_latency,
         axi.max_latency
         ));
  endfunction

  task automatic start_axi_programs(logic [31:0] size, bit wrap = 1'b1);
    sink_size = size;
    random_axi_gaps();
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(wrap, 8'hff, 1'b1);
    hold_cores(1'b0);
  endtask

  // Whole programs into a window large enough for no wrap or error
  task automatic run_axi_session(logic [31:0] size);
    start_axi_programs(size);
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    if (axi_iptr != axi_wptr) fail("SINK_IPTR differs from SINK_WPTR after the flush");
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");
    add_model_checks(1'b1);
  endtask

  task automatic test_axi_sink();
    run_axi_session(32'h0010_0000);
  endtask

  // DEBUGGER BRING-UP
  // The bring-up sequence as a debugger writes it. Nothing else is written, so
  // HART_EN, STALL_LIMIT, OVF_SPACE and FUNNEL_WEIGHT keep their reset
  // values, and every hart must be traced from HART_EN's reset value.
  localparam logic [31:0] BRINGUP_HART_CFG = 32'h0f82_1030;  // VA 48, BMAP 32, JTC 16, RAS 32
  localparam logic [31:0] BRINGUP_SINK_SIZE = 32'h0100_0000;

  // Frames of every hart in the image, and groups it presented while enabled
  function automatic void require_every_hart_traced();
    int frames[HARTS];
    for (int base = 0; base + SEGMENT_BYTES <= image_bytes; base += SEGMENT_BYTES) begin
      for (int slot = 0; slot < data_frames; slot++) begin
        logic [3:0] code = image[base+496+slot/2][4*(slot%2)+:4];
        if (code == 4'b1000 && image[base+16*slot] == 8'h00) continue;
        frames[code[2:0]]++;
      end
    end
    for (int h = 0; h < HARTS; h++) begin
      if (frames[h] == 0 || admits[h] == 0 || enabled_groups[h] == 0)
        fail($sformatf(
             "hart %0d not traced: %0d frames, %0d groups admitted, %0d presented while enabled",
             h,
             frames[h],
             admits[h],
             enabled_groups[h]
             ));
      else note($sformatf("hart %0d: %0d frames, %0d groups admitted", h, frames[h], admits[h]));
    end
  endfunction

  task automatic test_debugger_bringup();
    logic [31:0] typed_wptr;
    logic [31:0] typed_wptr_high;
    bit idle;

    // The model and the bench must see the values that the sequence writes.
    for (int h = 0; h < HARTS; h++)
      if (hart_cfg[h] != BRINGUP_HART_CFG)
        fail($sformatf(
             "hart %0d: HART_CFG 0x%08h in the test table, not the typed value", h, hart_cfg[h]));
    if (sync_per != 4096 || stall_limit != 1024 || ovf_space != 32)
      fail("SYNC_PER, STALL_LIMIT or OVF_SPACE in the test table differs from the typed values");
    sink_size = BRINGUP_SINK_SIZE;
    random_axi_gaps();
    load_programs(max_records);
    hold_cores(1'b1);
    axi.open_window(SINK_BASE, longint'(sink_size));
    case_session(8'hff);

    // TYPED SEQUENCE
    apb.write(REG_SINK_BASE_LO, SINK_BASE[31:0]);
    apb.write(REG_SINK_BASE_HI, SINK_BASE[63:32]);
    apb.write(REG_SINK_SIZE_LO, BRINGUP_SINK_SIZE);
    apb.write(REG_SINK_SIZE_HI, 32'h0);
    for (int h = 0; h < HARTS; h++) apb.write(REG_HART_CFG + 17'(4 * h), BRINGUP_HART_CFG);
    apb.write(REG_SYNC_PER, 32'd4096);
    apb.write(REG_CTRL, CTRL_EN | CTRL_SINK_AXI | CTRL_WRAP);
    hold_cores(1'b0);
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    apb.read(REG_SINK_WPTR_LO, typed_wptr);
    apb.read(REG_SINK_WPTR_HI, typed_wptr_high);

    // CHECKS
    apb.check(REG_HART_EN, 32'hff);
    apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);
    read_axi_sink();
    if (typed_wptr_high != 0 || typed_wptr != axi_wptr)
      fail($sformatf(
           "SINK_WPTR read 0x%08h_%08h after IDLE, then 0x%08h",
           typed_wptr_high,
           typed_wptr,
           axi_wptr
           ));
    if (axi_iptr != axi_wptr) fail("SINK_IPTR differs from SINK_WPTR after the flush");
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");
    require_every_hart_traced();
    add_model_checks(1'b1);
  endtask

  // The system-memory sink fills in stop-on-full mode: FULL is set, both
  // pointers read SINK_SIZE, and every hart keeps a whole-frame prefix.
  task automatic test_axi_stop_on_full();
    bit filled;
    axi_stop_mode = 1'b1;
    start_axi_programs(32'h0000_4000, 1'b0);
    apb.poll(REG_STATUS, STATUS_FULL, STATUS_FULL, 20000, filled);
    if (!filled) fail("FULL not set while the programs ran");
    core_cycles(2000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    if (!full) fail("FULL not set after the flush");
    if (wrapped || sink_error) fail("WRAPPED or ERR set in a stop-on-full session");
    if (axi_wptr != sink_size || axi_iptr != sink_size)
      fail($sformatf(
           "WPTR 0x%05h and IPTR 0x%05h after filling, expected SINK_SIZE 0x%05h",
           axi_wptr,
           axi_iptr,
           sink_size
           ));
    add_model_checks(1'b1);
  endtask

  task automatic test_axi_wrap_decode();
    longint unsigned wraps;

    // Fewer groups a cycle keep the funnel ahead, so that little is dropped.
    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = rng.between(45, 60);
    start_axi_programs(32'h0000_4000);

    // Every hart stops with the first to finish, so that each one still has
    // frames in the last buffer's worth.
    while (!any_core_finished()) core_cycles(100);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    wraps = axi.ok_prefix * BURST_BYTES / longint'(sink_size);
    note($sformatf("window wrapped %0d times", wraps));
    if (wraps < 3) fail($sformatf("window wrapped %0d times, the test needs 3", wraps));
    add_model_checks(1'b1);
  endtask

  task automatic wait_outstanding(int count, int limit, output bit reached);
    int waited = 0;
    reached = 1'b0;
    while (waited < limit) begin
      if (axi.outstanding == count && !axi.bvalid) begin
        reached = 1'b1;
        break;
      end
      @(posedge clk_fabric);
      waited++;
    end
  endtask

  // A core-domain reset once the window has wrapped twice, and enough
  // traffic after it that the restart lies inside the last window. Each hart
  // then holds the end of a stream that the reset cut, followed by its
  // restarted stream.
  task automatic test_axi_wrap_reset_core();
    longint unsigned bursts_per_wrap;
    longint unsigned reset_burst;
    longint unsigned wraps;

    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = rng.between(45, 60);
    start_axi_programs(32'h0000_4000);
    bursts_per_wrap = longint'(sink_size) / longint'(BURST_BYTES);
    while (axi.aw_count < 2 * bursts_per_wrap && !any_core_finished()) core_cycles(100);
    core_reset_pulse(1'b0);
    reset_burst = axi.aw_count;
    note($sformatf("core reset at burst %0d", reset_burst));
    while (axi.aw_count < reset_burst + bursts_per_wrap / 2 && !any_core_finished())
      core_cycles(100);
    if (any_core_finished()) fail("a program ended before the restart was half a window back");
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    wraps = axi.ok_prefix * BURST_BYTES / longint'(sink_size);
    note($sformatf("window wrapped %0d times", wraps));
    if (wraps < 2) fail($sformatf("window wrapped %0d times, the test needs 2", wraps));
    add_model_checks(1'b1);
  endtask

  // Disable with 16 bursts outstanding, then one SLVERR or DECERR among
  // their responses.
  task automatic test_axi_error_disable();
    bit reached;
    bit idle;
    longint unsigned first_held;
    longint unsigned failing;

    start_axi_programs(32'h0010_0000);
    core_cycles(rng.between(300, 1500));
    axi.hold_responses = 1'b1;
    wait_outstanding(16, 100000, reached);
    if (!reached) begin
      fail($sformatf("only %0d bursts outstanding while responses were held", axi.outstanding));
      axi.hold_responses = 1'b0;
    end
    first_held = axi.responses;

    apb.write(REG_CTRL, 32'h0);
    hold_cores(1'b1);
    if (axi.outstanding != 16)
      fail($sformatf("%0d bursts outstanding at the disable, expected 16", axi.outstanding));
    note($sformatf("EN cleared with bursts %0d to %0d outstanding", first_held, first_held + 15));
    fabric_cycles(rng.between(20, 400));

    failing = first_held + longint'(rng.between(1, 14));
    axi.error_burst = longint'(failing);
    axi.error_code = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
    axi.hold_responses = 1'b0;
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);

    read_axi_registers();
    if (!sink_error) fail("STATUS.ERR clear after an error response");
    if (axi.ok_prefix != failing)
      fail($sformatf("%0d OKAY responses before the error, expected %0d", axi.ok_prefix, failing));
    if (error_address != SINK_BASE + axi.offset_of(failing))
      fail($sformatf(
           "ERR_ADDR 0x%h, burst %0d is at 0x%h",
           error_address,
           failing,
           SINK_BASE + axi.offset_of(
               failing
           )
           ));
    if (axi.aw_count < first_held + 16) fail("fewer bursts than were outstanding");

    wrapped = 1'b0;
    wptr = 32'(floor_segment(longint'(axi_wptr)));
    load_axi_image(0, longint'(wptr), "sink.bin");
    check_sink_structure();
    sink_stopped = 1'b1;
    add_model_checks(1'b1, 1'b1);
  endtask

  // An error in a window that has wrapped three times. The oldest whole
  // segment is the first at or after SINK_IPTR, and the newest ends at
  // SINK_WPTR. A reader that starts at SINK_WPTR must be caught.
  task automatic test_axi_wrap_error();
    longint unsigned size;
    longint unsigned first;
    longint unsigned last;
    longint unsigned bursts_per_wrap;
    int fd;
    int waited = 0;

    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = rng.between(45, 60);
    start_axi_programs(32'h0000_4000);
    size = longint'(sink_size);
    bursts_per_wrap = size / longint'(BURST_BYTES);
    axi.error_burst = longint'(3 * bursts_per_wrap) + longint'(rng.below(32'(bursts_per_wrap)));
    axi.error_code = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
    note($sformatf("AXI: burst %0d will fail", axi.error_burst));

    while (!axi.error_seen && !any_core_finished() && waited < 400000) begin
      core_cycles(100);
      waited += 100;
    end
    if (!axi.error_seen) fail("a program ended before the failing burst");
    core_cycles(2000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();

    read_axi_registers();
    if (!sink_error) fail("STATUS.ERR clear after an error response");
    if (longint'(axi.ok_prefix) != axi.error_burst)
      fail($sformatf(
           "%0d OKAY responses before the error, expected %0d", axi.ok_prefix, axi.error_burst));

    first = floor_segment(longint'(axi_iptr) + longint'(SEGMENT_BYTES) - 1) % size;
    last  = floor_segment(longint'(axi_wptr));
    note($sformatf("decoding window offsets 0x%05h up to 0x%05h", first, last));
    load_axi_image(0, size, "buffer.bin");
    load_axi_image(first, (last + size - first) % size, "sink.bin");
    wrapped = 1'b1;
    wptr = 0;
    check_sink_structure();
    sink_stopped = 1'b1;

    // The model finds the same window in the whole buffer from the two
    // pointers.
    window_arg   = $sformatf(" --wptr %0d --iptr %0d", axi_wptr, axi_iptr);
    trace_name   = "buffer.bin";
    add_model_checks(1'b1, 1'b1);

    // The naive reading from SINK_WPTR
    fd = $fopen({out_dir, "from_wptr.txt"}, "w");
    for (int h = 0; h < HARTS; h++)
      if (admits[h] != 0)
        $fwrite(
            fd,
            "model/sbt_model.py decode --elf %s --trace %sbuffer.bin --check %shart%0d.window --hart %0d --wptr %0d --full\n",
            elf_path[h],
            out_dir,
            out_dir,
            h,
            h,
            last
        );
    $fclose(fd);
    add_check("from_wptr", {"dv/tb/common/expect_mismatch.py ", out_dir, "from_wptr.txt"});
  endtask

  // Every hart at 8 instructions a cycle, one BMAP=1 map packet a group, so
  // about one byte a core cycle each, with responses at 200 fabric cycles.
  task automatic test_bandwidth_axi(int cycles);
    record_queue_t group;
    longint unsigned start_cycle;
    longint unsigned start_fabric;
    longint unsigned start_beats;
    longint unsigned start_valid;
    real core_ns;
    real fabric_cycles_run;
    real utilization;
    real valid_share;
    real gigabytes;
    string streams = "";
    string records = "";

    for (int h = 0; h < HARTS; h++) begin
      for (int g = 0; g < cycles; g++) begin
        group.delete();
        group.push_back(synth[h].block(KIND_NONE, 4));
        group.push_back(synth[h].block(KIND_BRANCH, 4, rng.chance(50)));
        cores[h].push_group(group);
      end
    end
    sink_size = 32'h0010_0000;
    random_weights = 1'b0;
    axi.aw_ready_percent = 80;
    axi.w_ready_percent = 80;
    axi.min_latency = 200;
    axi.max_latency = 200;
    configure();
    start_session(1'b1, 8'hff, 1'b1);

    @(negedge clk_core);
    start_cycle  = core_cycle;
    start_fabric = axi.cycle;
    start_beats  = axi.w_transfers;
    start_valid  = axi.w_valid_cycles;
    hold_cores(1'b0);
    wait_cores_finished(cycles + 100000);

    core_ns = real'(core_cycle - start_cycle) * 2.0 * real'(core_half_ps) / 1000.0;
    fabric_cycles_run = real'(axi.cycle - start_fabric);
    utilization = real'(axi.w_transfers - start_beats) / fabric_cycles_run;
    valid_share = real'(axi.w_valid_cycles - start_valid) / fabric_cycles_run;
    gigabytes = real'(axi.w_transfers - start_beats) * 16.0 / core_ns;
    note($sformatf(
         "bandwidth: %0d core cycles driven, %0.0f fabric cycles",
         core_cycle - start_cycle,
         fabric_cycles_run
         ));
    note($sformatf(
         "bandwidth: W beats in %0.3f of fabric cycles, WVALID in %0.3f, %0.3f GB/s written",
         utilization,
         valid_share,
         gigabytes
         ));
    note($sformatf("bandwidth: %0d outstanding at most", axi.outstanding_high));

    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    check_no_overflow();
    add_model_checks(1'b0);

    for (int h = 0; h < HARTS; h++) begin
      string records_file = $sformatf("%shart%0d.%0d.rec", out_dir, h, session);
      string decisions_file = $sformatf("%shart%0d.%0d.dec", out_dir, h, session);
      string stream_file = $sformatf("%shart%0d.pkt", out_dir, h);
      add_check($sformatf("encode%0d", h), $sformatf(
                "model/sbt_model.py encode --records %s --decisions %s --cfg %s -o %s",
                records_file,
                decisions_file,
                cfg_json[h],
                stream_file
                ));
      records = {records, " ", records_file};
      streams = {streams, " ", stream_file};
    end
    add_check("rate", $sformatf(
              "dv/tb/common/stream_rate.py --core-mhz %0.1f --min-rate 1.0 --records%s --streams%s",
              1.0e6 / (2.0 * real'(core_half_ps)),
              records,
              streams
              ));
  endtask

  // FUNNEL SHARES
  // Every enabled hart presents a full group each core cycle, with a trap
  // record that makes its packer the limit, so its FIFO stays full and the
  // weighted round robin alone decides the shares. STALL_EN keeps every group.
  localparam logic [31:0] FUNNEL_WEIGHTS = 32'h0000_003f;  // hart 0 at 15, hart 1 at 3
  localparam int FUNNEL_CYCLES = 16000;
  localparam int FUNNEL_STALL_PERCENT = 50;
  localparam real FUNNEL_TOLERANCE = 2.0;  // percentage points
  localparam int FUNNEL_MIN_FRAMES = 2000;

  bit count_stalls;
  longint unsigned stall_cycles[HARTS];
  longint unsigned counted_cycles;

  always @(posedge clk_core) begin
    if (count_stalls) begin
      counted_cycles++;
      for (int h = 0; h < HARTS; h++) if (stall[h] === 1'b1) stall_cycles[h]++;
    end
  end

  function automatic record_queue_t full_group(synth_stream stream);
    record_queue_t group;
    group.push_back(stream.block(KIND_BRANCH, 2, rng.chance(50)));
    group.push_back(stream.block(KIND_BRANCH, 3, rng.chance(50)));
    group.push_back(stream.trap(8, 3));
    group.push_back(stream.block(KIND_IJUMP, 3));
    return group;
  endfunction

  task automatic test_funnel_weights(logic [7:0] harts);
    sink_size = 32'h0010_0000;
    random_weights = 1'b0;
    funnel_weight = FUNNEL_WEIGHTS;
    axi.aw_ready_percent = 100;
    axi.w_ready_percent = 100;
    axi.min_latency = 1;
    axi.max_latency = 4;
    configure();
    start_session(1'b0, harts, 1'b1);
    hold_cores(1'b0);

    count_stalls = 1'b1;
    for (int cycle = 0; cycle < FUNNEL_CYCLES; cycle++) begin
      for (int h = 0; h < HARTS; h++)
      if (harts[h] && cores[h].group_plan.size() < 4) cores[h].push_group(full_group(synth[h]));
      @(posedge clk_core);
    end
    count_stalls = 1'b0;
    hold_cores(1'b1);

    // Without a full FIFO the shares say nothing about the weights.
    for (int h = 0; h < HARTS; h++) begin
      int percent;
      if (!harts[h]) continue;
      percent = int'(100 * stall_cycles[h] / counted_cycles);
      note($sformatf(
           "hart %0d: stall high in %0d%% of %0d cycles, %0d groups driven",
           h,
           percent,
           counted_cycles,
           cores[h].groups_driven
           ));
      if (percent < FUNNEL_STALL_PERCENT)
        fail(
            $sformatf(
            "hart %0d: stall high in only %0d%% of the cycles, so its FIFO was not full", h, percent
            ));
      if (drops[h] != 0) fail($sformatf("hart %0d: %0d groups dropped in stall mode", h, drops[h]));
      cores[h].group_plan.delete();
      cores[h].records.delete();
    end

    core_cycles(20);
    flush_session();
    read_axi_sink();
    add_model_checks(1'b0);
    add_check("shares", $sformatf(
              "dv/tb/common/funnel_share.py --trace %ssink.bin --harts 0x%02h --weights 0x%08h --tolerance %0.1f --min-frames %0d",
              out_dir,
              harts,
              FUNNEL_WEIGHTS,
              FUNNEL_TOLERANCE,
              FUNNEL_MIN_FRAMES
              ));
  endtask

  // FIRST GROUPS OF A SESSION
  // Every hart presents groups from before its enable, so the first groups
  // judged after it must already see the session's VA. Harts 0, 1, 4 and 5
  // loop on one block that a trigger or stop comparator matches only in
  // canonical form. The others enter an include range and leave it through a
  // trap whose handler address carries other bits above VA.
  localparam logic [63:0] LOOP_BLOCK = 64'h0000_0000_8000_0000;
  localparam logic [63:0] RANGE_BLOCK = 64'h0000_0000_8100_0010;
  localparam logic [63:0] HANDLER_LOW = 64'h0000_0000_0020_0000;
  localparam logic [63:0] ABOVE_VA = 64'h458a_b100_0000_0000;
  localparam int LOOP_GROUPS = 2000;
  localparam int RANGE_GROUPS = 300;
  localparam logic [31:0] FIRST_CONTEXT = 32'h1;

  // At VA 39 the handler 0xffffffc000200000 is presented as 0xba754ec000200000.
  function automatic logic [63:0] presented_handler(int va);
    logic [63:0] handler = ('1 << (va - 1)) | HANDLER_LOW;
    return handler ^ (ABOVE_VA & ('1 << va));
  endfunction

  function automatic void plan_first_groups(int hart);
    logic [63:0] handler = presented_handler(int'(hart_cfg[hart][6:0]));
    record_t loop = make_record(LOOP_BLOCK, 3, KIND_BRANCH, LOOP_BLOCK, 1'b1, 0, FIRST_CONTEXT);
    record_t in_range = make_record(RANGE_BLOCK, 2, KIND_NONE, 0, 1'b0, 0, FIRST_CONTEXT);
    record_t to_handler = make_record(
        RANGE_BLOCK + 8, 0, KIND_TRAP, handler, 1'b0, 1, FIRST_CONTEXT, 8
    );
    record_t in_handler = make_record(handler, 3, KIND_XRET, RANGE_BLOCK, 1'b0, 1, FIRST_CONTEXT);
    record_queue_t group;
    if (hart % 4 < 2) begin
      group = '{loop, loop};
      repeat (LOOP_GROUPS) cores[hart].push_group(group);
    end else begin
      group = '{in_range, to_handler, in_handler};
      repeat (RANGE_GROUPS) cores[hart].push_group(group);
    end
  endfunction

  task automatic test_first_groups();
    for (int h = 0; h < hart_count; h++) plan_first_groups(h);
    sink_size = 32'h0010_0000;
    random_axi_gaps();
    configure();
    for (int h = 0; h < hart_count; h++) write_comparators(h);
    for (int h = 0; h < hart_count; h++) check_comparators(h);
    hold_cores(1'b0);
    core_cycles(64);
    start_session(1'b0, 8'hff, 1'b1);
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    finish_trig_status();
    report_cases();
    add_model_checks(1'b0);
    require_case(CASE_ADDRESS_TRIGGER, 8'h11);
    require_case(CASE_ADDRESS_STOP, 8'h22);
    require_case(CASE_INCLUDE, 8'hcc);
  endtask

  // RESTART PENDING ACROSS A FABRIC RESET
  // Hart 0 traces nothing in the first session, because its include range is
  // empty, so the restart of power-on is still pending when a fabric reset
  // ends that session. The first SYNC of the next session carries it.
  localparam int RESTART_FIRST_CYCLES = 1500;
  localparam int RESTART_RESET_CYCLES = 4;  // fabric cycles
  localparam int RESTART_SECOND_CYCLES = 100;
  localparam int RESTART_HOLD_CYCLES = 8;  // every presented group decided

  // The model configuration of a session without comparators
  function automatic string write_plain_cfg(int hart);
    string path = $sformatf("%scfg%0d.%0d.json", out_dir, hart, session);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return "";
    end
    $fwrite(
        fd,
        "{\"va\": %0d, \"bmap\": %0d, \"jtc\": %0d, \"ras\": %0d, \"sync_per\": %0d, \"priv\": %0d}\n",
        hart_cfg[hart][HART_CFG_BMAP_LSB-1:0], hart_cfg[hart][HART_CFG_JTC_LSB-1:HART_CFG_BMAP_LSB],
        hart_cfg[hart][HART_CFG_RAS_LSB-1:HART_CFG_JTC_LSB],
        hart_cfg[hart][HART_CFG_PRIV_LSB-1:HART_CFG_RAS_LSB], sync_per,
        hart_cfg[hart][HART_CFG_PRIV_LSB+:4]);
    $fclose(fd);
    return path;
  endfunction

  // Groups of up to eight instructions and two uninferable records, each
  // followed by an idle cycle
  function automatic void plan_every_other_cycle(core_model core);
    int index = 0;
    while (index < core.records.size()) begin
      int size = 0;
      int instructions = 0;
      int uninferable = 0;
      while (index + size < core.records.size() && size < LANES) begin
        record_t next = core.records[index+size];
        int extra = is_uninferable(next.kind) ? 1 : 0;
        if (size > 0 && (instructions + next.count > GROUP_INSTRUCTIONS ||
                         uninferable + extra > GROUP_UNINFERABLE))
          break;
        size++;
        instructions += next.count;
        uninferable += extra;
      end
      core.group_plan.push_back(size);
      core.group_plan.push_back(0);
      index += size;
    end
    core.planned = 1'b1;
  endfunction

  task automatic test_reset_fabric_restart();
    void'(cores[0].load_retire(retire_path[0], max_records));
    cover_per_hart = 1'b1;
    note_priv_filters();
    plan_every_other_cycle(cores[0]);
    sink_size = 32'h0010_0000;
    random_axi_gaps();
    configure();
    write_comparators(0);
    check_comparators(0);
    start_session(1'b0, 8'h01, 1'b1);
    hold_cores(1'b0);
    core_cycles(RESTART_FIRST_CYCLES);

    #(1 + $urandom % (2 * fabric_half_ps));
    rst_fabric_n = 1'b0;
    fabric_in_reset = 1'b1;
    fabric_reset_cycle = core_cycle;
    fabric_cycles(RESTART_RESET_CYCLES);
    #(1 + $urandom % (2 * fabric_half_ps));
    rst_fabric_n = 1'b1;
    core_cycles(RESTART_SECOND_CYCLES - RESTART_HOLD_CYCLES);

    // The logs change session with no group in flight.
    hold_cores(1'b1);
    core_cycles(RESTART_HOLD_CYCLES);
    fabric_in_reset = 1'b0;
    compare_earlier[0] = $sformatf(
        " --earlier %shart0.%0d.rec %shart0.%0d.dec %s",
        out_dir,
        session,
        out_dir,
        session,
        cfg_json[0]
    );
    session++;
    hold_cores(1'b0);
    apb.write(REG_SINK_BASE_LO, SINK_BASE[31:0]);
    apb.write(REG_SINK_BASE_HI, SINK_BASE[63:32]);
    apb.write(REG_SINK_SIZE_LO, sink_size);
    apb.write(REG_SINK_SIZE_HI, 32'h0000_0000);
    apb.write(REG_HART_CFG, hart_cfg[0]);
    cmp_ctrl[0] = '0;
    cfg_json[0] = write_plain_cfg(0);
    start_session(1'b0, 8'h01, 1'b1);
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    add_model_checks(1'b1);
  endtask

  // COMPARATOR TESTS
  // Every comparator test runs this one task, which keeps each helper
  // inlined once. Fewer groups a cycle keep the filtered streams, which pay
  // a SYNC and a STOP at every turn of the trace, mostly within the funnel's
  // rate.
  localparam logic [7:0] EARLY_HARTS = 8'h0f;  // enabled first in cmp_while_enabled
  localparam int DROP_ON = 1;  // context phase that the start matches
  localparam int DROP_OFF = 2;  // and the stop
  localparam int DROP_SLOW_HALF_PS = 100000;
  localparam int DROP_WAIT = 30000;
  localparam int DROP_LONG_RUN = 1500;
  localparam int DROP_SHORT_RUN = 40;
  localparam int DROP_HOLD_SLOW = 400;
  localparam int DROP_EPISODES = 3;

  task automatic test_comparators();
    bit while_enabled = (test == "cmp_while_enabled");
    logic [7:0] first_harts = while_enabled ? EARLY_HARTS : 8'hff;
    int low_bubble = (test == "cmp_drop") ? 5 : 50;
    for (int h = 0; h < hart_count; h++)
      cores[h].bubble_percent = rng.between(low_bubble, low_bubble + 20);
    load_programs(max_records);
    apply_context_phases();
    if (test == "cmp_adjacent") apply_adjacent_pattern();
    if (test == "cmp_drop")
      for (int h = 0; h < hart_count; h++)
        set_contexts(h, 0, cores[h].records.size(), CONTEXT_IDS[DROP_ON]);
    hold_cores(1'b1);
    configure();
    for (int h = 0; h < hart_count; h++) if (first_harts[h]) write_comparators(h);
    for (int h = 0; h < hart_count; h++) if (first_harts[h]) check_comparators(h);
    start_session(1'b1, first_harts);
    hold_cores(1'b0);

    case (test)
      "cmp_trigger_status": trigger_status_rounds();
      "cmp_drop": drop_episodes();
      "cmp_while_enabled": writes_while_enabled();
      default: ;
    endcase

    wait_cores_finished(400000);
    hold_cores(1'b1);
    core_cycles(20);
    if (while_enabled) write_while_flushing();
    flush_session();
    read_sink();
    finish_trig_status();
    report_cases();
    add_model_checks(1'b1);
    if (while_enabled) writes_after_session();
    require_test_cases();
  endtask

  function automatic void require_test_cases();
    for (int c = 0; c < case_count; c++) begin
      case_t which = case_t'(c);
      logic [7:0] harts = 8'hff;
      bit any_hart = 1'b0;
      bit wanted = 1'b0;
      case (test)
        "cmp_address_actions":
        wanted = which inside {CASE_ADDRESS_START, CASE_ADDRESS_STOP, CASE_ADDRESS_TRIGGER, CASE_MIDDLE};
        "cmp_context_actions":
        wanted = which inside {CASE_CONTEXT_START, CASE_CONTEXT_STOP, CASE_ONE_BLOCK, CASE_ENTRY};
        "cmp_trigger_status":
        wanted = which inside {CASE_CONTEXT_TRIGGER, CASE_ADDRESS_TRIGGER, CASE_TRIGGER_OFF};
        "cmp_ranges": wanted = which inside {CASE_INCLUDE, CASE_EXCLUDE, CASE_STRADDLE_END};
        "cmp_adjacent": wanted = which inside {CASE_ONE_BLOCK, CASE_ONE_GROUP};
        "cmp_drop": begin
          wanted = which inside {CASE_STOP_DROPPED, CASE_START_DROPPED, CASE_TRIGGER_DROPPED,
                                 CASE_OFF_AT_MARKER};
          any_hart = 1'b1;
        end
        "cmp_sv39_upper": begin
          wanted = which inside {CASE_ENTRY, CASE_ADDRESS_START, CASE_ADDRESS_STOP, CASE_MIDDLE};
          harts  = (which == CASE_ENTRY) ? 8'h0f : 8'hf0;
        end
        "cmp_while_enabled": wanted = which == CASE_ADDRESS_TRIGGER;
        default: ;
      endcase
      if (wanted) require_case(which, harts, any_hart);
    end
  endfunction

  // TRIG_STATUS read, written with 0 and partly cleared at random points,
  // while pulses come and go.
  task automatic trigger_status_rounds();
    int step = 0;
    while (!cores_finished()) begin
      string when = "in the run";
      case (step % 3)
        0: core_cycles(rng.between(200, 900));
        1: begin
          apb.write(REG_TRIG_STATUS, 32'h0);
          when = "after writing 0 in the run";
        end
        default: begin
          clear_trig_status(8'(rng.next()));
          when = "after a clear in the run";
        end
      endcase
      check_trig_status(when);
      step++;
    end
  endtask

  // Every PATTERN_EVERY records: a stop and a start on the next record, a
  // block that matches both, and a stop and a start two records apart.
  localparam int PATTERN_EVERY = 160;

  task automatic apply_adjacent_pattern();
    for (int h = 0; h < hart_count; h++) begin
      for (int i = 0; i < cores[h].records.size(); i++) begin
        int phase;
        case (i % PATTERN_EVERY)
          0, 100: phase = 2;
          1, 102: phase = 1;
          80: phase = 3;
          default: phase = 0;
        endcase
        cores[h].records[i].context_id = CONTEXT_IDS[phase];
      end
    end
  endtask

  // DROPS
  // The records carry the context ID that starts the trace. While a hart
  // drops, its next records get the ID that stops it. A long run outlasts
  // the drop, so the overflow marker finds the trace stopped. A short run
  // ends inside the drop, so a start is dropped as well.

  task automatic drop_episodes();
    core_cycles(rng.between(200, 600));
    for (int episode = 0; episode < DROP_EPISODES; episode++) begin
      bit short_run = (episode == 1);
      bit relabelled[HARTS] = '{default: 1'b0};
      int waited = 0;
      fabric_speed(DROP_SLOW_HALF_PS);
      while (waited < DROP_WAIT) begin
        bit all_done = 1'b1;
        for (int h = 0; h < hart_count; h++) begin
          if (!relabelled[h] && in_drop[h]) begin
            set_contexts(h, 0, short_run ? DROP_SHORT_RUN : DROP_LONG_RUN, CONTEXT_IDS[DROP_OFF]);
            relabelled[h] = 1'b1;
          end
          all_done &= relabelled[h] || cores[h].finished();
        end
        if (all_done) break;
        @(posedge clk_core);
        waited++;
      end
      for (int h = 0; h < hart_count; h++) begin
        if (!relabelled[h]) note($sformatf("episode %0d: hart %0d did not drop", episode, h));
      end
      if (short_run) core_cycles(DROP_HOLD_SLOW);
      fabric_speed(fabric_run_half_ps);
      core_cycles(rng.between(2000, 3000));
    end
  endtask

  // WRITES WHILE ENABLED
  // The first harts trace while the comparators of the others, which are not
  // enabled yet, are written. Every write to an enabled hart's comparators is
  // refused, and the model checks that each stream follows the first values.
  task automatic writes_while_enabled();
    for (int h = 0; h < hart_count; h++)
      if (!EARLY_HARTS[h])
        for (int offset = 0; offset <= cmp_last; offset += 4)
          apb.check(cmp_register(h, offset), 32'h0);
    core_cycles(rng.between(200, 600));
    comparator_writes_refused(EARLY_HARTS);
    for (int h = 0; h < hart_count; h++)
      for (int offset = CMP_FIRST_RESERVED; offset < cmp_end; offset += 4) begin
        apb.write_refused(cmp_register(h, offset), 32'h1);
        apb.read_refused(cmp_register(h, offset));
      end

    for (int h = 0; h < hart_count; h++) if (!EARLY_HARTS[h]) write_comparators(h);
    for (int h = 0; h < hart_count; h++) if (!EARLY_HARTS[h]) check_comparators(h);
    apb.write(REG_HART_EN, 32'hff);
    case_session(~EARLY_HARTS);
    core_cycles(rng.between(100, 400));
    comparator_writes_refused(~EARLY_HARTS);
  endtask

  task automatic write_while_flushing();
    logic [31:0] status;
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.read(REG_STATUS, status);
    if (status[0] == 1'b0) apb.write_refused(cmp_register(0, CMP_CTRL), 32'h0);
    else note("flush finished within one transfer, a write while flushing not exercised");
  endtask

  // Out-of-range control words are refused after the session, and others
  // are taken.
  task automatic writes_after_session();
    logic [31:0] range_word = 32'(1 << CTRL_RANGE_LSB) | 32'(ACTION_TRIGGER);
    check_comparators(0);
    apb.write_refused(cmp_register(0, CMP_CTRL), 32'(1 << CTRL_RANGE_LSB) | 32'(ACTION_STOP << 2));
    apb.write_refused(cmp_register(0, CMP_CTRL),
                      32'(MODE_EXCLUDE << (CTRL_RANGE_LSB + 2)) | 32'(ACTION_TRIGGER << 6));
    check_comparators(0);
    apb.write(cmp_register(0, CMP_CTRL), range_word);
    apb.check(cmp_register(0, CMP_CTRL), range_word);
    apb.write(cmp_register(0, CMP_ADDR_LO + 4), 32'hdead_beef);
    apb.check(cmp_register(0, CMP_ADDR_LO + 4), 32'hdead_beef);
  endtask

  // CONFIGURATION SWEEP
  // tb_config.py draws each hart's configuration and program from the seed.
  // The bench only applies it, so the draw is printed here as written.
  task automatic test_cfg_random();
    load_programs(max_records);
    apply_context_phases();
    note($sformatf(
         "cfg_random: SYNC_PER %0d, context phase %0d, comparators %0d",
         sync_per,
         context_phase,
         cmp_program
         ));
    for (int h = 0; h < hart_count; h++)
      note($sformatf(
           "hart %0d: HART_CFG 0x%08h (VA %0d, BMAP %0d, JTC %0d, RAS %0d, PRIV 0x%0h), CMP_CTRL 0x%04h, %0d records of %s",
           h,
           hart_cfg[h],
           hart_cfg[h][HART_CFG_BMAP_LSB-1:0],
           hart_cfg[h][HART_CFG_JTC_LSB-1:HART_CFG_BMAP_LSB],
           hart_cfg[h][HART_CFG_RAS_LSB-1:HART_CFG_JTC_LSB],
           hart_cfg[h][HART_CFG_PRIV_LSB-1:HART_CFG_RAS_LSB],
           hart_cfg[h][HART_CFG_PRIV_LSB+:4],
           cmp_program ? cmp_ctrl[h] : 16'h0,
           cores[h].records.size(),
           retire_path[h]
           ));
    cover_per_hart = 1'b1;
    note_priv_filters();
    hold_cores(1'b1);
    configure();
    if (cmp_program) begin
      for (int h = 0; h < hart_count; h++) write_comparators(h);
      for (int h = 0; h < hart_count; h++) check_comparators(h);
    end
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    wait_cores_finished(400000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_sink();
    if (cmp_program) finish_trig_status();
    add_model_checks(1'b1);
  endtask

  // DATA TRACE
  function automatic void note_memory_cases();
    for (int h = 0; h < hart_count; h++)
    note($sformatf(
         "hart %0d: HART_DCFG 0x%02h, %0d loads and %0d stores driven, %0d groups with four of one instruction, %0d with records around a trap, %0d blocks split",
         h,
         data_cfg[h],
         memory_loads[h],
         memory_stores[h],
         memory_four_one_pc[h],
         memory_around_trap[h],
         memory_split_blocks[h]
         ));
  endfunction

  // MODE bit 0 selects loads and bit 1 stores.
  function automatic void require_memory_records();
    for (int h = 0; h < hart_count; h++)
    if ((data_cfg[h][0] ? memory_loads[h] : 0) + (data_cfg[h][1] ? memory_stores[h] : 0) == 0 &&
          data_cfg[h][1:0] != 2'd0)
      fail($sformatf(
           "hart %0d: data mode %0d and no memory record of a kind it selects driven",
           h,
           data_cfg[h][1:0]
           ));
  endfunction

  function automatic void require_four_one_pc();
    for (int h = 0; h < hart_count; h++)
    if (memory_four_one_pc[h] == 0)
      fail($sformatf("hart %0d: no group with four records of one instruction", h));
  endfunction

  function automatic void require_around_trap();
    for (int h = 0; h < hart_count; h++)
    if (memory_around_trap[h] == 0)
      fail($sformatf("hart %0d: no group with memory records around a trap record", h));
  endfunction

  // Every group holds a trap record with loads ahead of it and memory
  // records in the handler block, and every later group first returns.
  function automatic void plan_trap_loads(core_model core, synth_stream stream, int groups);
    record_queue_t group;
    record_t r;
    for (int g = 0; g < groups; g++) begin
      group.delete();
      if (g > 0) begin
        r = stream.block(KIND_XRET, 2);
        stream.accesses(r, 1);
        group.push_back(r);
      end
      r = stream.block(KIND_NONE, 3);
      stream.accesses(r, g > 0 ? 2 : 3);
      group.push_back(r);
      group.push_back(stream.trap(8, 3));
      r = stream.block(KIND_NONE, 2);
      stream.accesses(r, 0, 1);
      group.push_back(r);
      core.push_group(group);
    end
  endfunction

  localparam logic [31:0] STALL_TRAP_WINDOW = 32'h0040_0000;  // every stream of the stall test

  task automatic test_data_stall(bit system_memory = 1'b0);
    longint unsigned stalled = 0;
    stall_limit_check = 1'b1;
    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = rng.between(0, 10);
    if (system_memory) sink_size = STALL_TRAP_WINDOW;
    configure();
    start_session(1'b1, 8'hff, system_memory);
    for (int h = 0; h < HARTS; h++) plan_trap_loads(cores[h], synth[h], 3000);
    hold_cores(1'b0);
    for (int phase = 0; phase < 6 && !cores_finished(); phase++) begin
      fabric_speed(phase % 2 == 0 ? 100000 : fabric_run_half_ps);
      core_cycles(rng.between(2000, 5000));
    end
    fabric_speed(fabric_run_half_ps);
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    if (system_memory) begin
      read_axi_sink();
      if (sink_error || wrapped) fail("error or wrap in a window meant to hold every stream");
    end else begin
      read_sink();
    end
    add_model_checks(1'b0);
    for (int h = 0; h < HARTS; h++) begin
      note($sformatf(
           "hart %0d: stalled %0d cycles, stall reached its limit %0d times, %0d drops",
           h,
           cores[h].stalled_cycles,
           stall_limit_hits[h],
           drops[h]
           ));
      stalled += cores[h].stalled_cycles;
    end
    if (stalled == 0) fail("no hart was stalled, so the case was not reached");
    require_around_trap();
  endtask

  // DATA PACKETS WITH NO MAIN ENTRY
  // A block that jumps to itself sends no map bit and no target, so only its
  // loads reach the stream until the STOP. SYNC_PER 65536 and fewer than
  // 0xFF00 jumps keep every SYNC and JCOUNT out of the run.
  localparam logic [7:0] DATA_ONLY_HARTS = 8'h03;
  localparam int DATA_ONLY_GROUPS = 3000;
  localparam int DATA_ONLY_PACKETS = 500;  // fewest data packets a hart must send

  // The block length changes from group to group at one address, which only a
  // stream without a program image can do.
  function automatic void plan_self_jumps(core_model core, synth_stream stream, int groups);
    record_queue_t group;
    record_t r;
    for (int g = 0; g < groups; g++) begin
      int loads = rng.between(1, 4);
      group.delete();
      r = make_record(stream.pc, loads + 1, KIND_JUMP, stream.pc, 1'b0, stream.priv,
                      stream.context_id);
      stream.accesses(r, loads);
      group.push_back(r);
      core.push_group(group);
      core.push_idle(rng.between(1, 2));
    end
  endfunction

  task automatic test_data_only_flush();
    int flush_at = rng.between(DATA_ONLY_GROUPS / 3, 2 * DATA_ONLY_GROUPS / 3);
    configure();
    start_session(1'b1, DATA_ONLY_HARTS);
    for (int h = 0; h < HARTS; h++)
      if (DATA_ONLY_HARTS[h]) plan_self_jumps(cores[h], synth[h], DATA_ONLY_GROUPS);
    hold_cores(1'b0);

    // Flush in the middle of the run
    for (int h = 0; h < HARTS; h++) begin
      if (!DATA_ONLY_HARTS[h]) continue;
      while (cores[h].groups_driven < 64'(flush_at) && !cores[h].finished()) @(posedge clk_core);
    end
    for (int h = 0; h < HARTS; h++)
      if (DATA_ONLY_HARTS[h] && cores[h].finished())
        fail($sformatf("hart %0d: all %0d groups driven before the FLUSH", h, DATA_ONLY_GROUPS));
    note($sformatf("FLUSH after %0d groups", flush_at));
    flush_session();

    hold_cores(1'b1);
    for (int h = 0; h < HARTS; h++) begin
      if (!DATA_ONLY_HARTS[h]) continue;
      note($sformatf(
           "hart %0d: %0d groups driven, %0d admitted", h, cores[h].groups_driven, admits[h]));
      cores[h].group_plan.delete();
      cores[h].records.delete();
    end
    read_sink();
    check_no_overflow();
    add_model_checks(1'b0);
    for (int h = 0; h < HARTS; h++)
      if (DATA_ONLY_HARTS[h])
        add_check($sformatf("data_only%0d", h), $sformatf(
                  "dv/tb/common/cover_check.py --trace %ssink.bin --hart %0d --data-only %0d",
                  out_dir,
                  h,
                  DATA_ONLY_PACKETS
                  ));
  endtask

  // STALL THAT NEVER GIVES UP
  // At the largest STALL_LIMIT every episode ends with the queues back above
  // their thresholds, so no drop has an excuse. Without drops there are no
  // overflow SYNCs, and the 64 KB buffer keeps an entry point of few harts,
  // so the streams go to a system-memory window that holds all of them.
  task automatic test_data_stall_strict();
    test_data_stall(1'b1);
    for (int h = 0; h < HARTS; h++)
      if (stall_limit_hits[h] != 0)
        fail($sformatf("hart %0d: stall reached its limit %0d times", h, stall_limit_hits[h]));
    check_no_overflow();
  endtask

  // PERIODIC SYNCS OF THE CHASE
  // Two harts with equal weights and long bubbles present less than the
  // AXI sink drains at WREADY 80%, so no group is dropped and the entry
  // points after the enable SYNC are periodic SYNCs. Data items count
  // toward SYNC_PER, so the chase reaches a periodic SYNC about every 4,000
  // of its 20,480 iterations. Counting MAPs alone, it would take about
  // 130,000.
  localparam logic [7:0] CHASE_HARTS = 8'h81;
  localparam logic [31:0] CHASE_WEIGHTS = 32'h3000_0003;  // weight 4 for harts 0 and 7
  localparam int CHASE_PERIODIC = 2;
  localparam logic [3:0] REASON_PERIODIC = 4'd3;
  localparam logic [3:0] REASON_OVERFLOW = 4'd4;

  int periodic_entries[HARTS];
  int overflow_entries[HARTS];

  // Entry frames by the reason of the SYNC that opens them
  function automatic void count_entry_reasons();
    for (int h = 0; h < HARTS; h++) begin
      periodic_entries[h] = 0;
      overflow_entries[h] = 0;
    end
    for (int base = 0; base + SEGMENT_BYTES <= image_bytes; base += SEGMENT_BYTES) begin
      for (int slot = 0; slot < data_frames; slot++) begin
        logic [3:0] code = image[base+496+slot/2][4*(slot%2)+:4];
        logic [7:0] header = image[base+16*slot];
        if (!code[3] || header == 8'h00) continue;
        if (header[7:4] == REASON_PERIODIC) periodic_entries[code[2:0]]++;
        if (header[7:4] == REASON_OVERFLOW) overflow_entries[code[2:0]]++;
      end
    end
  endfunction

  task automatic test_periodic_chase();
    sink_size = 32'h0010_0000;
    random_weights = 1'b0;
    funnel_weight = CHASE_WEIGHTS;
    random_axi_gaps();
    for (int h = 0; h < HARTS; h++) begin
      if (!CHASE_HARTS[h]) continue;
      cores[h].bubble_percent = rng.between(60, 70);
      void'(cores[h].load_retire(retire_path[h], max_records));
    end
    hold_cores(1'b1);
    configure();
    start_session(1'b1, CHASE_HARTS, 1'b1);
    hold_cores(1'b0);
    fifo_watch = 1'b1;
    wait_cores_finished(400000);
    fifo_watch = 1'b0;
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");

    count_entry_reasons();
    for (int h = 0; h < HARTS; h++) begin
      if (!CHASE_HARTS[h]) continue;
      note($sformatf(
           "hart %0d: %0d groups driven, %0d dropped, FIFO backlog up to %0d words, %0d periodic and %0d overflow entry points",
           h,
           cores[h].groups_driven,
           drops[h],
           fifo_backlog_high[h],
           periodic_entries[h],
           overflow_entries[h]
           ));
      if (drops[h] != 0) fail($sformatf("hart %0d: %0d groups dropped", h, drops[h]));
      if (overflow_entries[h] != 0)
        fail($sformatf("hart %0d: %0d overflow SYNCs", h, overflow_entries[h]));
      if (periodic_entries[h] < CHASE_PERIODIC)
        fail($sformatf(
             "hart %0d: %0d periodic SYNCs in the sink, the test needs %0d",
             h,
             periodic_entries[h],
             CHASE_PERIODIC
             ));
    end
    add_model_checks(1'b1);

    // The script counts packets between aligned SYNCs. Only at table 0 is
    // every item a DADDR, so only there does its count equal the packet
    // counter and its spacing rule hold.
    for (int h = 0; h < HARTS; h++) begin
      if (!CHASE_HARTS[h] || data_cfg[h][6:2] != 0) continue;
      add_check($sformatf("periodic%0d", h), $sformatf(
                "dv/tb/common/cover_check.py --trace %ssink.bin --hart %0d --cfg %s --periodic %0d",
                out_dir,
                h,
                cfg_json[h],
                CHASE_PERIODIC
                ));
    end
  endtask

  // RANGE OPENINGS
  // A run of blocks inside include range 0, read at the retire ports and
  // judged as its groups are decided. An opening counts when every group
  // from its first block to the block that leaves the range was admitted
  // and one of its blocks holds a load that the data mode selects. Two of
  // them put a STOP between items of the same hart.
  bit count_openings;
  int openings[HARTS];
  bit opening_inside[HARTS];
  bit opening_loaded[HARTS];
  bit opening_whole[HARTS];
  logic [11:0] opening_groups[HARTS][$];  // per lane: block, inside, load
  longint unsigned opening_decided[HARTS];
  longint unsigned opening_admits[HARTS];

  function automatic void opening_present(int hart);
    int va = int'(hart_cfg[hart][6:0]);
    logic [63:0] low = canonical(cmp_addr[hart][0], va);
    logic [63:0] high = canonical(cmp_addr[hart][1], va);
    logic [11:0] lanes = '0;
    for (int lane = 0; lane < lane_count; lane++) begin
      int index = 4 * hart + lane;
      logic [63:0] start;
      if (rt_valid[index] !== 1'b1 || rt_kind[4*index+:4] == 4'(KIND_TRAP)) continue;
      start = canonical(rt_start[64*index+:64], va);
      lanes[3*lane] = 1'b1;
      lanes[3*lane+1] = start >= low && start < high;
    end
    for (int lane = 0; lane < lane_count; lane++) begin
      int index = 4 * hart + lane;
      int block = int'(mr_block[2*index+:2]);
      if (mr_valid[index] === 1'b1 && mr_store[index] === 1'b0 && data_cfg[hart][0])
        lanes[3*block+2] = 1'b1;
    end
    opening_groups[hart].push_back(lanes);
  endfunction

  function automatic void opening_decide(int hart, logic [11:0] lanes, bit admitted);
    for (int lane = 0; lane < lane_count; lane++) begin
      logic [2:0] block = lanes[3*lane+:3];
      if (!block[0]) continue;
      if (block[1]) begin
        if (!opening_inside[hart]) begin
          opening_inside[hart] = 1'b1;
          opening_loaded[hart] = 1'b0;
          opening_whole[hart]  = 1'b1;
        end
        if (!admitted) opening_whole[hart] = 1'b0;
        if (admitted && block[2]) opening_loaded[hart] = 1'b1;
      end else if (opening_inside[hart]) begin
        if (admitted && opening_whole[hart] && opening_loaded[hart]) openings[hart]++;
        opening_inside[hart] = 1'b0;
      end
    end
  endfunction

  always @(posedge clk_core) begin
    for (int h = 0; h < hart_count; h++) begin
      if (!count_openings || rst_core_n !== 1'b1) begin
        opening_groups[h].delete();
        opening_decided[h] = present_groups[h];
        opening_admits[h]  = admits[h];
      end else begin
        if (rt_valid[4*h] === 1'b1) opening_present(h);
        if (present_groups[h] != opening_decided[h] && opening_groups[h].size() > 0) begin
          opening_decided[h]++;
          opening_decide(h, opening_groups[h].pop_front(), admits[h] != opening_admits[h]);
          opening_admits[h] = admits[h];
        end
      end
    end
  end

  function automatic void require_openings(int needed);
    for (int h = 0; h < hart_count; h++) begin
      if (data_cfg[h][1:0] == 2'd0) continue;
      if (action_of(h, CTRL_RANGE_LSB) != MODE_INCLUDE)
        fail($sformatf("hart %0d: range openings are counted for an include range 0 only", h));
      note($sformatf("hart %0d: %0d range openings with a traced load", h, openings[h]));
      if (openings[h] < needed)
        fail($sformatf(
             "hart %0d: %0d range openings with a traced load, the test needs %0d",
             h,
             openings[h],
             needed
             ));
    end
  endfunction

  // TRACE AFTER A FABRIC RESET
  // Every hart of the session after the reset must reach the sink. The
  // model checks alone pass when no hart is ever enabled, because the
  // ingress then decides every group as not traced.
  task automatic test_reset_fabric_trace();
    int frames[HARTS];
    test_reset_fabric();

    for (int base = 0; base + SEGMENT_BYTES <= image_bytes; base += SEGMENT_BYTES) begin
      for (int slot = 0; slot < data_frames; slot++) begin
        logic [3:0] code;
        code = image[base+496+slot/2][4*(slot%2)+:4];
        if (code == 4'b1000 && image[base+16*slot] == 8'h00) continue;
        if (int'(code[2:0]) < HARTS) frames[code[2:0]]++;
      end
    end
    for (int h = 0; h < HARTS; h++) begin
      if (frames[h] == 0)
        fail($sformatf("hart %0d: no frame in the sink after the fabric reset", h));
      else note($sformatf("hart %0d: %0d frames after the fabric reset", h, frames[h]));
    end
  endtask

  // CORE RESET AND THE FIRST ACCESS AFTER IT
  // A core-domain reset alone in a running session, with the cores held.
  // The APB side reads STATUS and SINK_WPTR from the first fabric cycle
  // after the core domain has left reset, a hart is enabled right after it,
  // and the first SYNC of every hart after the reset is held to the
  // timebase.
  localparam int RESET_HOLD_CYCLES = 8;  // every presented group decided
  localparam int RESET_QUIET_FABRIC = 16;  // frames past the FIFOs reach the sink
  localparam int RESYNC_CORE_CYCLES = 40;  // past the 32 cycles of the restart bound
  localparam logic [7:0] SYNC_RESTART = 8'h55;

  longint last_core_edge_ps;
  longint core_left_reset_ps;

  always @(posedge clk_core) last_core_edge_ps = longint'($realtime);

  // Groups in flight at the ingress would be lost without a decision.
  task automatic assert_core_reset();
    hold_cores(1'b1);
    core_cycles(RESET_HOLD_CYCLES);
    #(1 + $urandom % (2 * core_half_ps));
    rst_core_n = 1'b0;
    core_in_reset = 1'b1;
  endtask

  // rst_core_n rises at a random point between two core edges chosen ahead,
  // so the domain leaves reset at a known edge, the second after the rise.
  // The first transfer is set up on the fabric edge before the first fabric
  // edge after that one, so its access phase is the first fabric cycle after
  // the reset. The cores present a group in the first core cycle after it.
  task automatic release_core_reset(input logic [16:0] first_address,
                                    input logic [16:0] second_address,
                                    input logic [7:0] running_harts, output logic [31:0] first_data,
                                    output logic [31:0] second_data);
    longint core_period = 2 * longint'(core_half_ps);
    longint fabric_period = 2 * longint'(fabric_half_ps);
    longint now;
    longint leave;
    longint release_at;
    longint setup_edge;
    int setup_waits;
    int unsigned jitter;
    bit error;

    @(posedge clk_fabric);
    now   = longint'($realtime);
    leave = last_core_edge_ps + core_period;
    while (leave < now + 3 * fabric_period + 2 * core_period || (leave - now) % fabric_period == 0)
      leave += core_period;
    jitter = $urandom % 32'(core_period - 1);
    release_at = leave - 2 * core_period + 1 + longint'(jitter);
    setup_edge = now + ((leave - now) / fabric_period) * fabric_period;
    setup_waits = int'((setup_edge - now) / fabric_period) - 1;
    core_left_reset_ps = leave;

    fork
      begin
        #(release_at - now);
        rst_core_n = 1'b1;
        core_in_reset = 1'b0;
        @(posedge clk_core);
        @(posedge clk_core);
        if (longint'($realtime) != leave)
          fail($sformatf("core domain left reset at %0t, planned at %0d", $realtime, leave));
        for (int h = 0; h < HARTS; h++) begin
          cores[h].no_bubble_once = 1'b1;
          cores[h].hold = 1'b0;
        end
        @(negedge clk_core);
        for (int h = 0; h < HARTS; h++)
        if (running_harts[h] && !cores[h].finished()) expect_admit_cycle[h] = core_cycle + 1;
      end
      begin
        repeat (setup_waits) @(posedge clk_fabric);
        apb.transfer(1'b0, first_address, '0, 4'h0, first_data, error);
        if (error) fail($sformatf("APB read 0x%05h refused after the core reset", first_address));
        if (longint'($realtime) != setup_edge + 2 * fabric_period)
          fail("first access after the core reset not in the first fabric cycle");
        apb.transfer(1'b0, second_address, '0, 4'h0, second_data, error);
        if (error) fail($sformatf("APB read 0x%05h refused after the core reset", second_address));
      end
    join
    note($sformatf(
         "core reset released at %0d ps, domain out of reset at %0d ps, first access from %0d ps",
         release_at,
         leave,
         setup_edge + fabric_period
         ));
  endtask

  // FIRST SYNC AFTER A RESTART
  // It goes with the first admitted group after the restart that holds a
  // block. The group's presentation cycle follows from the monitor's
  // decision latency, and the timebase around it is kept in a ring.
  localparam int STAMP_RING = 64;
  localparam int STAMP_CYCLES = 8;  // the Timebase section's bound

  longint unsigned stamp_cycle;
  logic [63:0] stamp_ring[STAMP_RING];
  bit block_ring[HARTS][STAMP_RING];
  longint unsigned stamp_restarts[HARTS];
  longint unsigned stamp_admits[HARTS];
  bit stamp_armed[HARTS];
  longint unsigned stamp_group[HARTS];  // presentation cycle, 0 while unknown
  bit stamp_ready[HARTS];
  logic [63:0] stamp_low[HARTS];
  logic [63:0] stamp_high[HARTS];
  bit stamp_block;
  longint unsigned stamp_presented;

  function automatic int ring_slot(longint unsigned cycle);
    return int'(cycle % 64'(STAMP_RING));
  endfunction

  always @(posedge clk_core) begin
    stamp_cycle++;
    stamp_ring[ring_slot(stamp_cycle)] = time_binary;
    for (int h = 0; h < HARTS; h++) begin
      stamp_block = 1'b0;
      for (int lane = 0; lane < LANES; lane++)
      if (rt_valid[4*h+lane] === 1'b1 && rt_kind[16*h+4*lane+:4] != 4'(KIND_TRAP))
        stamp_block = 1'b1;
      block_ring[h][ring_slot(stamp_cycle)] = stamp_block;

      if (restarts[h] != stamp_restarts[h]) begin
        stamp_restarts[h] = restarts[h];
        stamp_armed[h] = 1'b1;
        stamp_ready[h] = 1'b0;
        stamp_group[h] = 0;
      end
      if (admits[h] != stamp_admits[h]) begin
        stamp_presented = stamp_cycle - 1 - latency_high[h];
        stamp_admits[h] = admits[h];
        if (stamp_armed[h] && block_ring[h][ring_slot(stamp_presented)]) begin
          stamp_group[h] = stamp_presented;
          stamp_armed[h] = 1'b0;
        end
      end
      if (stamp_group[h] != 0 && !stamp_ready[h] &&
          stamp_cycle == stamp_group[h] + 64'(STAMP_CYCLES)) begin
        stamp_low[h]   = stamp_ring[ring_slot(stamp_group[h]-64'(STAMP_CYCLES))];
        stamp_high[h]  = stamp_ring[ring_slot(stamp_cycle)];
        stamp_ready[h] = 1'b1;
      end
    end
  end

  // The last entry-point SYNC of reason restart in each hart's stream must
  // be its first SYNC after the reset, with its timestamp inside the
  // timebase values of the 8 core cycles either side of its group.
  function automatic void check_restart_stamps(logic [7:0] twice);
    if (wrapped) begin
      fail("the buffer wrapped, so the SYNCs after the reset cannot be found");
      return;
    end
    for (int h = 0; h < HARTS; h++) begin
      logic [7:0] stream[$];
      int entries[$];
      int found = 0;
      int offset = -1;
      int address_bytes = (int'(hart_cfg[h][6:0]) + 7) / 8;
      int data_byte = (data_cfg[h][1:0] != 2'd0) ? 1 : 0;  // data config byte
      int expected = twice[h] ? 2 : 1;
      logic [63:0] stamp = '0;

      for (int base = 0; base + SEGMENT_BYTES <= image_bytes; base += SEGMENT_BYTES) begin
        for (int slot = 0; slot < data_frames; slot++) begin
          logic [3:0] code = image[base+496+slot/2][4*(slot%2)+:4];
          int frame = base + 16 * slot;
          if (code == 4'b1000 && image[frame] == 8'h00) continue;
          if (int'(code[2:0]) != h) continue;
          if (code[3]) entries.push_back(stream.size());
          for (int b = 0; b < frame_bytes; b++) stream.push_back(image[frame+b]);
        end
      end
      foreach (entries[i]) begin
        if (stream[entries[i]] == SYNC_RESTART) begin
          found++;
          offset = entries[i];
        end
      end
      if (found != expected) begin
        fail($sformatf(
             "hart %0d: %0d entry points with a restart SYNC, expected %0d", h, found, expected));
        continue;
      end
      if (offset + 16 + data_byte + address_bytes > stream.size()) begin
        fail($sformatf("hart %0d: the restart SYNC at stream byte %0d is cut", h, offset));
        continue;
      end
      for (int b = 0; b < 8; b++) stamp[8*b+:8] = stream[offset+8+data_byte+address_bytes+b];
      if (!stamp_ready[h]) begin
        fail($sformatf("hart %0d: no admitted group with a block after the restart", h));
      end else if (latency_low[h] != latency_high[h]) begin
        fail($sformatf(
             "hart %0d: decision latency %0d to %0d, so the SYNC's group is unknown",
             h,
             latency_low[h],
             latency_high[h]
             ));
      end else if (stamp < stamp_low[h] || stamp > stamp_high[h]) begin
        fail($sformatf(
             "hart %0d: restart SYNC timestamp 0x%016h outside 0x%016h to 0x%016h of its group at cycle %0d",
             h,
             stamp,
             stamp_low[h],
             stamp_high[h],
             stamp_group[h]
             ));
      end else begin
        note($sformatf(
             "hart %0d: restart SYNC timestamp 0x%016h within 0x%016h to 0x%016h of its group at cycle %0d",
             h,
             stamp,
             stamp_low[h],
             stamp_high[h],
             stamp_group[h]
             ));
      end
    end
  endfunction

  // The session is flushed while the core domain is in reset, so nothing is
  // left in the block. IDLE must read 1, SINK_WPTR must hold and HART_CFG
  // writes must be taken from the first fabric cycle after the reset until
  // past the restart bound. A new session then starts at once, with
  // SINK_WPTR at 0, and is checked whole.
  task automatic test_reset_core_first_access();
    logic [31:0] flushed_wptr;
    logic [31:0] status;
    logic [31:0] now_wptr;
    int reads = 0;
    bit idle;

    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    core_cycles(rng.between(600, 1200));

    assert_core_reset();
    core_cycles(rng.between(3, 20));
    apb.check(REG_CTRL, CTRL_EN, CTRL_EN);
    apb.write(REG_CTRL, CTRL_FLUSH);
    apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
    apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);
    fabric_cycles(RESET_QUIET_FABRIC);
    apb.read(REG_SINK_WPTR_LO, flushed_wptr);
    apb.check(REG_STATUS, STATUS_IDLE, STATUS_IDLE);

    // Logs of the flushed session stay behind.
    session++;
    core_cycles(2);

    release_core_reset(REG_STATUS, REG_SINK_WPTR_LO, 8'h00, status, now_wptr);
    if (!status[0]) fail("IDLE 0 in the first fabric cycle after the core reset");
    if (now_wptr != flushed_wptr)
      fail($sformatf("SINK_WPTR 0x%05h after the core reset, 0x%05h before", now_wptr, flushed_wptr
           ));

    // Every hart has drained, so its configuration is open as well.
    while (longint'($realtime) < core_left_reset_ps + RESYNC_CORE_CYCLES * 2 * longint'(core_half_ps)) begin
      case (reads % 4)
        1: apb.write(REG_HART_CFG + 17'(4 * ((reads / 4) % HARTS)), hart_cfg[(reads/4)%HARTS]);
        3: begin
          apb.read(REG_SINK_WPTR_LO, now_wptr);
          if (now_wptr != flushed_wptr)
            fail($sformatf(
                 "SINK_WPTR 0x%05h after the core reset, 0x%05h before", now_wptr, flushed_wptr));
        end
        default: begin
          apb.read(REG_STATUS, status);
          if (!status[0]) fail("IDLE 0 after the core reset with nothing to trace");
        end
      endcase
      reads++;
    end
    note($sformatf("%0d transfers after the core reset, SINK_WPTR 0x%05h", reads + 2, flushed_wptr
         ));

    // HART_EN kept its value through the reset, so EN starts every hart.
    case_session(8'hff);
    apb.write(REG_CTRL, CTRL_EN | CTRL_WRAP);
    apb.check(REG_SINK_WPTR_LO, 32'h0);
    apb.check(REG_HART_EN, 32'hff);
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_sink();
    require_every_hart_traced();
    check_restart_stamps(8'h00);
    add_model_checks(1'b1);
  endtask

  // Harts 0 to 3 trace through a core reset, and harts 4 to 7 are enabled
  // by a HART_EN write right after it. SINK_WPTR must hold from the reset
  // to the first fabric cycle after it, and IDLE may read either value,
  // because the open segment of the session can hold frames.
  task automatic test_reset_core_enable();
    logic [31:0] reset_wptr;
    logic [31:0] status;
    logic [31:0] now_wptr;

    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'h0f);
    hold_cores(1'b0);
    core_cycles(rng.between(600, 1200));

    assert_core_reset();
    core_cycles(rng.between(3, 20));
    fabric_cycles(RESET_QUIET_FABRIC);
    apb.check(REG_CTRL, CTRL_EN, CTRL_EN);
    apb.check(REG_HART_EN, 32'h0f);
    apb.read(REG_SINK_WPTR_LO, reset_wptr);

    release_core_reset(REG_SINK_WPTR_LO, REG_STATUS, 8'h0f, now_wptr, status);
    apb.write(REG_HART_EN, 32'hff);
    case_session(8'hf0);
    if (now_wptr != reset_wptr)
      fail($sformatf("SINK_WPTR 0x%05h after the core reset, 0x%05h during it", now_wptr, reset_wptr
           ));
    note($sformatf("after the core reset: SINK_WPTR 0x%05h, STATUS 0x%08h", now_wptr, status));

    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_sink();
    require_every_hart_traced();
    check_restart_stamps(8'h0f);
    add_model_checks(1'b1, 1'b1);
  endtask

  // FIFO CROSSING AT THE RATIO ENDS
  // Harts 0 and 1 replay dense programs in full groups with no bubbles into
  // a system-memory sink that is always ready. At ratio 2.5 each FIFO must
  // keep running nearly empty, and at 0.4 both must fill to their last word
  // and pace their encoders through stall, with nothing dropped.
  localparam logic [7:0] FIFO_RATIO_HARTS = 8'h03;
  localparam int FIFO_DEPTH_WORDS = 128;
  // Twice what one pointer round trip holds at one word a core cycle
  localparam int FIFO_FAST_BACKLOG_WORDS = 16;
  localparam int FIFO_SLOW_STALL_PERCENT = 50;
  localparam int FIFO_SLOW_FULL_PERCENT = 10;
  localparam longint unsigned FIFO_MIN_WORDS = 4000;

  // Kept by the watch bound into every encoder FIFO
  bit fifo_watch;
  int fifo_watch_instances;
  longint unsigned fifo_watch_cycles[HARTS];
  longint unsigned fifo_words[HARTS];
  longint unsigned fifo_full_cycles[HARTS];
  longint unsigned fifo_empty_cycles[HARTS];
  int fifo_backlog_high[HARTS];
  bit fifo_watched[HARTS];

  function automatic bit ratio_hart_finished();
    for (int h = 0; h < HARTS; h++) if (FIFO_RATIO_HARTS[h] && cores[h].finished()) return 1'b1;
    return 1'b0;
  endfunction

  // Every hart must be watched exactly once, and only the traced harts may
  // write, which also shows that the watch found each FIFO's hart.
  function automatic void check_fifo_watch();
    if (fifo_watch_instances != HARTS)
      fail($sformatf("%0d encoder FIFOs watched, expected %0d", fifo_watch_instances, HARTS));
    for (int h = 0; h < HARTS; h++) begin
      if (!fifo_watched[h]) fail($sformatf("hart %0d: no FIFO watch", h));
      note($sformatf(
           "hart %0d: %0d FIFO words written in %0d cycles, backlog up to %0d words, %0d cycles full, %0d empty",
           h,
           fifo_words[h],
           fifo_watch_cycles[h],
           fifo_backlog_high[h],
           fifo_full_cycles[h],
           fifo_empty_cycles[h]
           ));
      if (FIFO_RATIO_HARTS[h] && fifo_words[h] < FIFO_MIN_WORDS)
        fail($sformatf("hart %0d: only %0d FIFO words written", h, fifo_words[h]));
      if (!FIFO_RATIO_HARTS[h] && fifo_words[h] != 0)
        fail($sformatf("hart %0d: %0d FIFO words written while disabled", h, fifo_words[h]));
    end
  endfunction

  // No OVF in any stream, so no group may be dropped and every count is 0.
  task automatic check_no_overflow();
    logic [31:0] count;
    for (int h = 0; h < HARTS; h++) begin
      apb.read(REG_OVF_COUNT + 17'(4 * h), count);
      if (count != 0 || drops[h] != 0 || ovf_marks[h] != 0)
        fail($sformatf(
             "hart %0d: OVF_COUNT %0d, %0d groups dropped, %0d overflow markers",
             h,
             count,
             drops[h],
             ovf_marks[h]
             ));
    end
  endtask

  // RE-ENABLE BEHIND FULL QUEUES
  // Hart 7 drops at funnel weight 0 behind seven replaying harts at weight
  // 15 that stall on full FIFOs, into a slow system-memory sink. It is
  // disabled just after an overflow marker, while the groups admitted since
  // then owe more bytes than its FIFO has room for, and enabled again 50 to
  // 100 core cycles after its stop marker. The first traced group after the
  // enable is held to the enable windows.
  localparam int PROBE_HART = 7;
  localparam logic [31:0] PROBE_WEIGHTS = 32'h0fff_ffff;  // hart 7 at 0, the rest at 15
  localparam logic [7:0] PROBE_OTHERS = 8'h7f;
  localparam int PROBE_LEAD_CYCLES = 10;  // latest disable after the overflow marker
  localparam int PROBE_SYNC_LIMIT = 300000;
  localparam int PROBE_AFTER_CYCLES = 2000;

  // Item k of the hart goes to base plus k strides. Consecutive traced items
  // then differ by at least 2^28, and the first after a barrier lies above
  // 2^40, so at TABLE 0 every DADDR holds at least 5 bytes.
  localparam logic [63:0] PROBE_DATA_BASE = 64'h0000_0100_0000_0000;
  localparam logic [63:0] PROBE_DATA_STRIDE = 64'h0000_0000_1000_0001;
  localparam int PROBE_DADDR_BYTES = 5;
  localparam int PROBE_ITEM_WRAP = 1 << 18;  // keeps every address below 2^47

  int probe_item;

  function automatic record_queue_t probe_group(synth_stream stream);
    record_queue_t group;
    record_t first = stream.block(KIND_NONE, 4);
    record_t second = stream.block(KIND_BRANCH, 4, rng.chance(50));
    int items = rng.between(1, 4);
    for (int i = 0; i < items; i++) begin
      logic [63:0] address = PROBE_DATA_BASE + 64'(probe_item) * PROBE_DATA_STRIDE;
      probe_item = (probe_item + 1) % PROBE_ITEM_WRAP;
      if (i < 2) add_memory(first, 4 * i, rng.chance(40), address);
      else add_memory(second, 4 * (i - 2), rng.chance(40), address);
    end
    group.push_back(first);
    group.push_back(second);
    return group;
  endfunction

  task automatic test_reenable_full_queues();
    longint unsigned group_cycles[$];
    int group_items[$];
    longint unsigned seen_groups = present_groups[PROBE_HART];
    longint unsigned seen_admits = admits[PROBE_HART];
    longint unsigned seen_drops = drops[PROBE_HART];
    longint unsigned seen_ovf = ovf_marks[PROBE_HART];
    longint unsigned seen_stops = stop_marks[PROBE_HART];
    longint unsigned latency = 0;
    longint unsigned items_admitted = 0;  // since the last overflow marker
    longint unsigned marker_words = 0;
    bit fifo_was_full = 1'b0;
    int free_words = FIFO_DEPTH_WORDS;
    int step = 0;
    int lead = rng.between(PROBE_LEAD_CYCLES / 2, PROBE_LEAD_CYCLES);
    int gap = rng.between(50, 100);
    longint unsigned marker_cycle = 0;
    longint unsigned disable_cycle = 0;
    longint unsigned stop_cycle = 0;
    longint unsigned stop_decided = 0;
    longint unsigned enable_cycle = 0;
    longint unsigned window_cycle = 0;
    longint unsigned window_end = 0;
    longint unsigned traced_cycle = 0;
    longint unsigned sync_cycle = 0;
    longint unsigned untraced_late = 0;
    int stop_free = 0;
    longint unsigned stop_words = 0;
    longint owed = 0;
    bit traced_admitted = 1'b0;
    bit drop_before_stop = 1'b0;
    bit reached = 1'b0;
    longint unsigned done_cycle = 0;
    longint unsigned step_limit = core_cycle + 64'(PROBE_SYNC_LIMIT);

    // System-memory sink
    sink_size = 32'h0010_0000;
    random_weights = 1'b0;
    funnel_weight = PROBE_WEIGHTS;
    axi.aw_ready_percent = rng.between(50, 95);
    axi.w_ready_percent = rng.between(15, 50);
    axi.min_latency = 2;
    axi.max_latency = 8;
    note($sformatf(
         "AXI: AWREADY %0d%%, WREADY %0d%%, responses after %0d to %0d cycles",
         axi.aw_ready_percent,
         axi.w_ready_percent,
         axi.min_latency,
         axi.max_latency
         ));

    // Replay on the others, synthetic groups every cycle on the probed hart
    for (int h = 0; h < HARTS; h++) begin
      cores[h].bubble_percent = 0;
      if (!PROBE_OTHERS[h]) continue;
      if (retire_path[h] == "") fail($sformatf("hart %0d: no +retire%0d", h, h));
      else void'(cores[h].load_retire(retire_path[h], max_records));
    end
    elf_path[PROBE_HART] = "";
    commits_path[PROBE_HART] = "";
    for (int g = 0; g < 4; g++) cores[PROBE_HART].push_group(probe_group(synth[PROBE_HART]));

    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff, 1'b1);
    fifo_watch = 1'b1;
    hold_cores(1'b0);

    // One pass a core cycle, 1 ps after the falling edge, where the monitor
    // has logged the decisions and the core model has driven the next group.
    // Steps: wait for a marker after a full FIFO, disable, stop marker,
    // enable, first admitted group, then run on.
    while (step < 6) begin
      #1;
      if (cores[PROBE_HART].group_plan.size() < 4)
        cores[PROBE_HART].push_group(probe_group(synth[PROBE_HART]));

      // The watch keeps the highest backlog only, so it is cleared every
      // cycle to read that of the last rising edge.
      free_words = FIFO_DEPTH_WORDS - fifo_backlog_high[PROBE_HART];
      fifo_backlog_high[PROBE_HART] = 0;
      if (free_words == 0) fifo_was_full = 1'b1;

      // Markers and decisions
      if (rt_valid[4*PROBE_HART] === 1'b1) begin
        group_cycles.push_back(core_cycle + 1);
        group_items.push_back(selected_memory(PROBE_HART));
      end
      if (ovf_marks[PROBE_HART] != seen_ovf) begin
        seen_ovf = ovf_marks[PROBE_HART];
        items_admitted = 0;
        marker_words = fifo_words[PROBE_HART];
        if (step == 0 && fifo_was_full) begin
          marker_cycle = core_cycle - latency;
          step = 1;
        end
        if (step == 2) drop_before_stop = 1'b1;
      end
      if (stop_marks[PROBE_HART] != seen_stops) begin
        seen_stops = stop_marks[PROBE_HART];
        if (step == 2) begin
          stop_decided = core_cycle;
          stop_cycle = core_cycle - latency;
          stop_free = free_words;
          stop_words = fifo_words[PROBE_HART];
          owed = PROBE_DADDR_BYTES * longint'(items_admitted) -
              8 * longint'(fifo_words[PROBE_HART] - marker_words);
          reached = owed > 8 * longint'(free_words);
          step = 3;
        end
      end
      if (present_groups[PROBE_HART] != seen_groups && group_cycles.size() > 0) begin
        longint unsigned cycle = group_cycles.pop_front();
        int items = group_items.pop_front();
        bit admitted = admits[PROBE_HART] != seen_admits;
        bit dropped = drops[PROBE_HART] != seen_drops;
        seen_groups = present_groups[PROBE_HART];
        seen_admits = admits[PROBE_HART];
        seen_drops = drops[PROBE_HART];
        latency = core_cycle - cycle;
        if (admitted && step < 3) items_admitted += 64'(items);
        if (step >= 4 && enable_cycle != 0 && cycle >= enable_cycle && sync_cycle == 0) begin
          if (!admitted && !dropped && window_cycle != 0 && cycle > window_end) untraced_late++;
          if ((admitted || dropped) && traced_cycle == 0) begin
            traced_cycle = cycle;
            traced_admitted = admitted;
          end
          if (admitted) sync_cycle = cycle;
        end
      end

      // HART_EN writes and the enable window
      if (step == 1 && core_cycle >= marker_cycle + latency + 64'(lead)) begin
        fork
          apb.write(REG_HART_EN, {24'h0, PROBE_OTHERS});
        join_none
        step = 2;
      end
      if (step == 2 && disable_cycle == 0 && !enable_expected[PROBE_HART])
        disable_cycle = core_cycle;
      if (step == 3 && core_cycle >= stop_decided + 64'(gap)) begin
        fork
          apb.write(REG_HART_EN, 32'hff);
        join_none
        step = 4;
      end
      if (step == 4 && enable_cycle == 0 && enable_expected[PROBE_HART]) enable_cycle = core_cycle;
      if (step == 4 && enable_cycle != 0 && window_cycle == 0 && !enable_window[PROBE_HART]) begin
        window_cycle = core_cycle;
        window_end   = window_cycle;
        if (stop_cycle + 64'(ENABLE_CORE_CYCLES) > window_end)
          window_end = stop_cycle + 64'(ENABLE_CORE_CYCLES);
      end
      if (step == 4 && window_cycle != 0 && sync_cycle != 0) begin
        done_cycle = core_cycle;
        step = 5;
      end
      if (step == 5 && core_cycle >= done_cycle + 64'(PROBE_AFTER_CYCLES)) step = 6;

      if (step < 5 && core_cycle >= step_limit) break;
      @(negedge clk_core);
    end
    fifo_watch = 1'b0;

    if (step < 5)
      fail($sformatf(
           "hart %0d: %s within %0d cycles",
           PROBE_HART,
           step == 0 ? "no overflow marker after its FIFO filled" :
           step < 3 ? "no stop marker after HART_EN was cleared" :
           "no group admitted after HART_EN was set again",
           PROBE_SYNC_LIMIT
           ));

    // Backlog at the stop marker
    note($sformatf(
         "hart %0d: overflow marker at cycle %0d, HART_EN cleared at cycle %0d, stop marker at cycle %0d",
         PROBE_HART,
         marker_cycle,
         disable_cycle,
         stop_cycle
         ));
    if (drop_before_stop)
      note($sformatf("hart %0d: the stop marker followed another overflow marker", PROBE_HART));
    note($sformatf(
         "hart %0d: at the stop marker %0d FIFO words free, and since the last overflow marker %0d items admitted at %0d bytes or more and %0d words written, so at least %0d bytes owed",
         PROBE_HART,
         stop_free,
         items_admitted,
         PROBE_DADDR_BYTES,
         stop_words - marker_words,
         owed
         ));
    if (step >= 3 && !reached)
      fail($sformatf(
           "hart %0d: at the stop marker its encoder was known to owe only %0d bytes against %0d free FIFO words, so the queues were not backed up",
           PROBE_HART,
           owed,
           stop_free
           ));

    // Where the enable took effect
    if (step >= 5) begin
      note($sformatf(
           "hart %0d: HART_EN set at cycle %0d, window closed at cycle %0d, first traced group of cycle %0d (%s), SYNC of reason enable with the group of cycle %0d",
           PROBE_HART,
           enable_cycle,
           window_end,
           traced_cycle,
           traced_admitted ? "admitted" : "dropped",
           sync_cycle
           ));
      if (untraced_late != 0)
        fail($sformatf(
             "hart %0d: HART_EN set at cycle %0d after the stop marker of cycle %0d, window closed at cycle %0d, but the SYNC of reason enable came with the group of cycle %0d, %0d cycles later, and %0d groups in between were not traced",
             PROBE_HART,
             enable_cycle,
             stop_cycle,
             window_end,
             sync_cycle,
             sync_cycle - window_end,
             untraced_late
             ));
    end

    hold_cores(1'b1);
    for (int h = 0; h < HARTS; h++) begin
      cores[h].group_plan.delete();
      cores[h].records.delete();
    end
    core_cycles(20);
    flush_session();
    read_axi_sink();
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");
    add_model_checks(1'b1);
  endtask

  task automatic test_fifo_ratio(bit slow);
    sink_size = 32'h0010_0000;
    axi.aw_ready_percent = 100;
    axi.w_ready_percent = 100;
    axi.min_latency = 1;
    axi.max_latency = 4;
    stall_limit_check = 1'b1;

    // Equal weights leave each hart half of the frames at ratio 0.4, well
    // below what its packer writes, so both FIFOs fill whatever the seed.
    random_weights = 1'b0;
    funnel_weight = 32'h0;

    // The fabric clock is detuned by a few picoseconds toward the inside of
    // the range, so that its edges walk across every phase of clk_core
    // instead of repeating the few that an exact ratio gives.
    fabric_run_half_ps = fabric_half_ps + (slow ? -rng.between(1, 5) : rng.between(1, 5));
    fabric_speed(fabric_run_half_ps);
    note($sformatf(
         "fabric half period %0d ps, fabric to core ratio %0.4f",
         fabric_run_half_ps,
         real'(core_half_ps) / real'(fabric_run_half_ps)
         ));

    for (int h = 0; h < HARTS; h++) begin
      if (!FIFO_RATIO_HARTS[h]) continue;
      cores[h].bubble_percent = 0;
      if (retire_path[h] == "") fail($sformatf("hart %0d: no +retire%0d", h, h));
      else void'(cores[h].load_retire(retire_path[h], max_records));
    end
    hold_cores(1'b1);
    configure();
    start_session(1'b1, FIFO_RATIO_HARTS, 1'b1);
    hold_cores(1'b0);

    // Stall is counted while both harts still present groups.
    fifo_watch   = 1'b1;
    count_stalls = 1'b1;
    while (!ratio_hart_finished()) @(posedge clk_core);
    count_stalls = 1'b0;
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    fifo_watch = 1'b0;

    flush_session();
    read_axi_sink();
    if (axi_iptr != axi_wptr) fail("SINK_IPTR differs from SINK_WPTR after the flush");
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");
    check_no_overflow();
    check_fifo_watch();

    for (int h = 0; h < HARTS; h++) begin
      int stall_percent;
      int full_percent;
      if (!FIFO_RATIO_HARTS[h]) continue;
      stall_percent = int'(100 * stall_cycles[h] / counted_cycles);
      full_percent  = int'(100 * fifo_full_cycles[h] / fifo_watch_cycles[h]);
      note($sformatf(
           "hart %0d: stall high in %0d%% of %0d cycles, FIFO full in %0d%%, %0d groups driven",
           h,
           stall_percent,
           counted_cycles,
           full_percent,
           cores[h].groups_driven
           ));
      if (slow) begin
        if (stall_percent < FIFO_SLOW_STALL_PERCENT)
          fail($sformatf("hart %0d: stall high in only %0d%% of the cycles", h, stall_percent));
        if (full_percent < FIFO_SLOW_FULL_PERCENT)
          fail($sformatf("hart %0d: FIFO full in only %0d%% of the cycles", h, full_percent));
      end else begin
        if (fifo_backlog_high[h] > FIFO_FAST_BACKLOG_WORDS)
          fail($sformatf(
               "hart %0d: FIFO backlog of %0d words, at most %0d expected at this ratio",
               h,
               fifo_backlog_high[h],
               FIFO_FAST_BACKLOG_WORDS
               ));
        if (fifo_empty_cycles[h] == 0) fail($sformatf("hart %0d: FIFO never drained", h));
      end
    end
    add_model_checks(1'b1);
  endtask

  // RE-ENABLE BEHIND A BACKLOG
  // Harts 0 to 6 keep their FIFOs full behind a slow AXI sink, so hart 7, at
  // weight 0, gets one frame in each round of 113. It writes a short stream,
  // is disabled and is enabled again about 480 core cycles later, with most
  // of its first session still queued. The enable must not wait for that
  // session to reach the sink.
  localparam int REENABLE_HART = 7;
  localparam logic [7:0] REENABLE_OTHERS = 8'h7f;
  localparam logic [63:0] REENABLE_SINK_BASE = 64'h0000_0001_0000_0000;
  localparam logic [31:0] REENABLE_SINK_SIZE = 32'h4000_0000;
  localparam logic [31:0] REENABLE_WEIGHTS = 32'h0fff_ffff;  // 15 for harts 0 to 6, 0 for hart 7
  localparam int REENABLE_BUBBLE_PERCENT = 5;
  localparam int REENABLE_QUIET_CYCLES = 1000;
  localparam longint unsigned REENABLE_STREAM_WORDS = 24;  // about 195 bytes with the packer's carry
  localparam int REENABLE_STREAM_LIMIT = 5000;
  localparam int REENABLE_IDLE_CYCLES = 100;
  localparam int REENABLE_GAP_CYCLES = 477;
  localparam int REENABLE_WAIT_CYCLES = 8000;
  localparam int REENABLE_TRACED_CYCLES = 300;
  localparam int STOP_MARKER_CORE_CYCLES = 32;
  localparam logic [3:0] REASON_ENABLE = 4'd1;

  // The memory model holds only the first 4 MB of the 1 GB window, because
  // the whole window would take over a gigabyte of host memory. The session
  // writes far less, and a burst past the model fails as outside the window.
  localparam longint unsigned REENABLE_MODEL_BYTES = 64'h0040_0000;

  task automatic hold_core(int hart, bit value);
    @(negedge clk_core);
    cores[hart].hold = value;
  endtask

  // Frames of the hart ahead of its last SYNC of reason enable, which opens
  // the second session, and how many of them lie below each beat count. No
  // such SYNC gives -1 frames.
  function automatic void first_session_frames(int hart, longint unsigned beats_disable,
                                               longint unsigned beats_enable, output int frames,
                                               output int sunk_disable, output int sunk_enable);
    int offsets[$];
    frames = -1;
    sunk_disable = 0;
    sunk_enable = 0;
    for (int base = 0; base + SEGMENT_BYTES <= image_bytes; base += SEGMENT_BYTES) begin
      for (int slot = 0; slot < data_frames; slot++) begin
        logic [3:0] code = image[base+496+slot/2][4*(slot%2)+:4];
        int frame = base + 16 * slot;
        if (int'(code[2:0]) != hart || (code[3] && image[frame] == 8'h00)) continue;
        if (code[3] && image[frame][7:4] == REASON_ENABLE) begin
          frames = offsets.size();
          sunk_disable = 0;
          sunk_enable = 0;
          foreach (offsets[i]) begin
            if (64'(offsets[i] / frame_bytes) < beats_disable) sunk_disable++;
            if (64'(offsets[i] / frame_bytes) < beats_enable) sunk_enable++;
          end
        end
        offsets.push_back(frame);
      end
    end
  endfunction

  task automatic test_reenable_backlog();
    int hart = REENABLE_HART;
    int waited;
    longint unsigned stops_before;
    longint unsigned admits_before;
    longint unsigned drops_before;
    longint unsigned disable_cycle;
    longint unsigned marker_cycle;
    longint unsigned enable_cycle;
    longint unsigned transfer_end;
    longint unsigned marker_end;
    longint unsigned window_end;
    longint unsigned decided;
    longint unsigned beats_disable;
    longint unsigned beats_enable;
    bit marker_seen;
    bit traced;
    bit dropped;
    int frames;
    int sunk_disable;
    int sunk_enable;
    string windows;

    load_programs(max_records);
    for (int h = 0; h < HARTS; h++)
      cores[h].bubble_percent = REENABLE_OTHERS[h] ? REENABLE_BUBBLE_PERCENT : 0;
    hold_cores(1'b1);
    sink_size = REENABLE_SINK_SIZE;
    random_weights = 1'b0;
    funnel_weight = REENABLE_WEIGHTS;
    axi.aw_ready_percent = 100;
    axi.w_ready_percent = 50;
    axi.min_latency = 1;
    axi.max_latency = 4;
    axi_stop_mode = 1'b1;
    stall_limit_check = 1'b1;
    configure();
    apb.write(REG_SINK_BASE_LO, REENABLE_SINK_BASE[31:0]);
    apb.write(REG_SINK_BASE_HI, REENABLE_SINK_BASE[63:32]);
    apb.check(REG_SINK_BASE_LO, REENABLE_SINK_BASE[31:0]);
    apb.check(REG_SINK_BASE_HI, REENABLE_SINK_BASE[63:32]);
    axi.open_window(REENABLE_SINK_BASE, REENABLE_MODEL_BYTES);
    apb.write(REG_HART_EN, 32'hff);
    apb.write(REG_CTRL, CTRL_EN | CTRL_SINK_AXI);
    apb.check(REG_CTRL, CTRL_EN | CTRL_SINK_AXI, CTRL_EN | CTRL_WRAP | CTRL_SINK_AXI);
    fifo_watch = 1'b1;
    @(negedge clk_core);
    for (int h = 0; h < HARTS; h++) if (REENABLE_OTHERS[h]) cores[h].hold = 1'b0;

    // FIRST SESSION OF HART 7
    core_cycles(REENABLE_QUIET_CYCLES);
    hold_core(hart, 1'b0);
    waited = 0;
    while (fifo_words[hart] < REENABLE_STREAM_WORDS && waited < REENABLE_STREAM_LIMIT) begin
      @(posedge clk_core);
      waited++;
    end
    hold_core(hart, 1'b1);
    note($sformatf(
         "hart %0d: %0d groups in %0d cycles, %0d FIFO words written",
         hart,
         cores[hart].groups_driven,
         waited,
         fifo_words[hart]
         ));
    if (fifo_words[hart] < REENABLE_STREAM_WORDS)
      fail($sformatf(
           "hart %0d wrote only %0d FIFO words in %0d cycles, so the case was not reached",
           hart,
           fifo_words[hart],
           REENABLE_STREAM_LIMIT
           ));
    core_cycles(REENABLE_IDLE_CYCLES);

    // DISABLE
    stops_before = stop_marks[hart];
    apb.write(REG_HART_EN, 32'(REENABLE_OTHERS));
    disable_cycle = core_cycle;
    beats_disable = axi.w_transfers;
    core_cycles(REENABLE_GAP_CYCLES);
    marker_seen  = stop_marks[hart] != stops_before;
    marker_cycle = stop_mark_cycle[hart];
    if (!marker_seen)
      fail($sformatf(
           "hart %0d: no stop marker in the %0d cycles after the disable of cycle %0d",
           hart,
           REENABLE_GAP_CYCLES,
           disable_cycle
           ));

    // RE-ENABLE
    // Hart 7 presents from just before the transfer, so a group falls in
    // every cycle around the enable.
    admits_before = admits[hart];
    drops_before  = drops[hart];
    hold_core(hart, 1'b0);
    apb.write(REG_HART_EN, 32'hff);
    enable_cycle = core_cycle;
    beats_enable = axi.w_transfers;
    traced = 1'b0;
    fork
      begin
        fabric_cycles(ENABLE_FABRIC_CYCLES);
        do @(negedge clk_core); while (enable_window[hart]);
        transfer_end = core_cycle;
      end
      begin
        waited = 0;
        while (!traced && waited < REENABLE_WAIT_CYCLES) begin
          @(posedge clk_core);
          waited++;
          if (admits[hart] != admits_before || drops[hart] != drops_before) begin
            traced  = 1'b1;
            dropped = drops[hart] != drops_before;
            decided = decided_cycle[hart];
          end
        end
      end
    join
    if (traced) core_cycles(REENABLE_TRACED_CYCLES);

    // The window cut from the commit log keeps the groups presented while
    // hart 7 was disabled, so its decode is held only to the last PC.
    session_gap[hart] = 1'b1;

    // FLUSH
    hold_cores(1'b1);
    core_cycles(20);
    fifo_watch = 1'b0;
    for (int h = 0; h < HARTS; h++)
      if (REENABLE_OTHERS[h] && cores[h].finished())
        fail($sformatf("hart %0d ran out of records before the flush", h));
    flush_session();
    read_axi_sink();
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");
    check_no_overflow();

    // STATE REACHED
    first_session_frames(hart, beats_disable, beats_enable, frames, sunk_disable, sunk_enable);
    note($sformatf(
         "hart %0d: %0d frames before its SYNC of reason enable, %0d in the sink at the disable, %0d at the re-enable",
         hart,
         frames,
         sunk_disable,
         sunk_enable
         ));
    if (frames < 0) fail($sformatf("hart %0d: no SYNC of reason enable in the sink", hart));
    else if (sunk_enable >= frames)
      fail($sformatf(
           "hart %0d: %0d of its %0d first-session frames were in the sink at the re-enable, so the case was not reached",
           hart,
           sunk_enable,
           frames
           ));

    // ENABLE WINDOWS
    marker_end = marker_seen ? marker_cycle + 64'(STOP_MARKER_CORE_CYCLES) : 0;
    window_end = (marker_end > transfer_end) ? marker_end : transfer_end;
    windows = $sformatf(
        "HART_EN written at cycle %0d, enable windows ended at cycle %0d (%0d from the write, %0d from the stop marker of cycle %0d)",
        enable_cycle,
        window_end,
        transfer_end,
        marker_end,
        marker_cycle
    );
    if (!traced)
      fail($sformatf(
           "hart %0d: no SYNC of reason enable, no group traced within %0d cycles of the write. %s",
           hart,
           REENABLE_WAIT_CYCLES,
           windows
           ));
    else if (dropped)
      fail($sformatf(
           "hart %0d: first group traced after the re-enable dropped at cycle %0d. %s",
           hart,
           decided,
           windows
           ));
    else if (decided > window_end)
      fail($sformatf(
           "hart %0d: SYNC of reason enable decided at the group of cycle %0d, after the windows. %s",
           hart,
           decided,
           windows
           ));
    else
      note($sformatf(
           "hart %0d: SYNC of reason enable decided at the group of cycle %0d. %s",
           hart,
           decided,
           windows
           ));
    add_model_checks(1'b1);
  endtask

  // RE-ENABLE IN STALL MODE BEHIND A BACKLOG
  // Hart 0 retires trap groups every cycle at weight 15. Hart 7, at weight 0
  // and in hart 1's place of the two-hart case, fills its FIFO and its
  // queues in stall mode, goes quiet until its stall has stayed low, and is
  // disabled and enabled again 460 to 520 core cycles later, while its
  // encoder still owes more than its FIFO has free.
  localparam logic [7:0] BACKLOG_HARTS = 8'h81;
  localparam logic [7:0] BACKLOG_OTHERS = 8'h01;
  localparam logic [31:0] BACKLOG_WEIGHTS = 32'h0000_000f;  // hart 0 at 15, hart 7 at 0
  localparam int BACKLOG_W_READY_PERCENT = 50;
  localparam int BACKLOG_IDLE_CYCLES = 3000;
  localparam int BACKLOG_LOW_CYCLES = 16;
  localparam int BACKLOG_PLAN_GROUPS = 16;
  localparam int BACKLOG_WAIT_LIMIT = 40000;
  localparam int BACKLOG_AFTER_CYCLES = 500;

  // Late limit for the SYNC of reason enable, counted from the end of the
  // windows. The stall was low for 16 cycles before the disable and only
  // the stop marker was charged since, so at the enable every queue is at
  // most one entry below its stall threshold. The first groups can then hold
  // stall high until the FIFO has taken one more entry of the earlier
  // session. That is about 80 bytes at most (four data address packets and
  // a periodic SYNC with its pad), and at WREADY 50% hart 7 gets one frame
  // in about 52 core cycles, so 5 frames take about 260 cycles. The rest
  // covers the core's stall grace and the ingress pipeline.
  localparam int BACKLOG_SYNC_SLACK = 400;

  bit backlog_in_handler;  // hart 0 has trapped and not yet returned

  // Four blocks in most groups, with a trap in every other one
  function automatic record_queue_t trap_traffic_group(synth_stream stream);
    record_queue_t group;
    record_t r;
    if (backlog_in_handler) begin
      r = stream.block(KIND_NONE, 2);
      stream.accesses(r, 0, 1);
      group.push_back(r);
      group.push_back(stream.block(KIND_XRET, 1));
      group.push_back(stream.block(KIND_BRANCH, 2, rng.chance(50)));
      if (rng.chance(90)) group.push_back(stream.block(KIND_BRANCH, 2, rng.chance(50)));
      backlog_in_handler = 1'b0;
    end else begin
      r = stream.block(KIND_BRANCH, 2, rng.chance(50));
      stream.accesses(r, 1);
      group.push_back(r);
      group.push_back(stream.block(KIND_NONE, 2));
      if (rng.chance(90)) group.push_back(stream.block(KIND_BRANCH, 2, rng.chance(50)));
      group.push_back(stream.trap(8, 3));
      backlog_in_handler = 1'b1;
    end
    return group;
  endfunction

  // Four blocks in most groups, and one to four items in half of them, at
  // the probe addresses, so that every DADDR holds at least 5 bytes
  function automatic record_queue_t backlog_group(synth_stream stream);
    record_queue_t group;
    int blocks = rng.chance(90) ? 4 : 3;
    int items = rng.chance(50) ? rng.between(1, 4) : 0;
    for (int b = 0; b < blocks; b++) begin
      record_t r;
      if (b == blocks - 1 || rng.chance(50)) r = stream.block(KIND_BRANCH, 2, rng.chance(50));
      else r = stream.block(KIND_NONE, 2);
      for (int i = 0; i < 2 && items > 0; i++) begin
        add_memory(r, 4 * i, rng.chance(40), PROBE_DATA_BASE + 64'(probe_item) * PROBE_DATA_STRIDE);
        probe_item = (probe_item + 1) % PROBE_ITEM_WRAP;
        items--;
      end
      group.push_back(r);
    end
    return group;
  endfunction

  // One core cycle, with both plans topped up 1 ps after the falling edge,
  // where the monitor has logged the decisions.
  task automatic backlog_cycle();
    @(negedge clk_core);
    #1;
    while (cores[0].group_plan.size() < BACKLOG_PLAN_GROUPS)
      cores[0].push_group(trap_traffic_group(synth[0]));
    while (cores[REENABLE_HART].group_plan.size() < BACKLOG_PLAN_GROUPS)
      cores[REENABLE_HART].push_group(backlog_group(synth[REENABLE_HART]));
  endtask

  task automatic test_reenable_stall_backlog();
    int hart = REENABLE_HART;
    int active_cycles = rng.between(2500, 3000);
    int gap = rng.between(460, 520);
    int waited;
    int low_run;
    int stall_run;
    int stall_longest;
    int free_enable;
    int frames;
    int sunk_disable;
    int sunk_enable;
    longint unsigned active_start;
    longint unsigned first_full = 0;
    longint unsigned disable_cycle;
    longint unsigned stop_cycle;
    longint unsigned enable_cycle;
    longint unsigned window_cycle = 0;
    longint unsigned window_end = 0;
    longint unsigned sync_cycle = 0;
    longint unsigned sync_seen = 0;
    longint unsigned words_disable;
    longint unsigned words_enable;
    longint unsigned beats_disable;
    longint unsigned beats_enable;
    longint unsigned stops_before;
    longint unsigned seen_groups;
    longint unsigned seen_admits;
    longint unsigned seen_drops;
    longint unsigned untraced_late = 0;
    longint owed;
    bit sync_dropped = 1'b0;
    string windows;

    // System-memory sink
    sink_size = REENABLE_SINK_SIZE;
    random_weights = 1'b0;
    funnel_weight = BACKLOG_WEIGHTS;
    axi.aw_ready_percent = 100;
    axi.w_ready_percent = BACKLOG_W_READY_PERCENT;
    axi.min_latency = 1;
    axi.max_latency = 4;
    axi_stop_mode = 1'b1;
    stall_limit_check = 1'b1;
    note($sformatf(
         "hart %0d: quiet for %0d cycles, then %0d cycles of groups, re-enabled %0d cycles after its disable",
         hart,
         BACKLOG_IDLE_CYCLES,
         active_cycles,
         gap
         ));

    for (int h = 0; h < HARTS; h++) cores[h].bubble_percent = 0;
    hold_cores(1'b1);
    configure();
    apb.write(REG_SINK_BASE_LO, REENABLE_SINK_BASE[31:0]);
    apb.write(REG_SINK_BASE_HI, REENABLE_SINK_BASE[63:32]);
    apb.check(REG_SINK_BASE_LO, REENABLE_SINK_BASE[31:0]);
    apb.check(REG_SINK_BASE_HI, REENABLE_SINK_BASE[63:32]);
    axi.open_window(REENABLE_SINK_BASE, REENABLE_MODEL_BYTES);
    apb.write(REG_HART_EN, {24'h0, BACKLOG_HARTS});
    apb.write(REG_CTRL, CTRL_EN | CTRL_SINK_AXI);
    apb.check(REG_CTRL, CTRL_EN | CTRL_SINK_AXI, CTRL_EN | CTRL_WRAP | CTRL_SINK_AXI);
    fifo_watch = 1'b1;
    backlog_cycle();
    cores[0].hold = 1'b0;

    // FIRST SESSION OF HART 7
    repeat (BACKLOG_IDLE_CYCLES) backlog_cycle();
    cores[hart].hold = 1'b0;
    active_start = core_cycle;
    repeat (active_cycles) begin
      backlog_cycle();
      if (first_full == 0 && fifo_full_cycles[hart] != 0) first_full = core_cycle;
    end
    cores[hart].hold = 1'b1;
    note($sformatf(
         "hart %0d: %0d groups driven, %0d stalled cycles, FIFO full from cycle %0d of the %0d",
         hart,
         cores[hart].groups_driven,
         cores[hart].stalled_cycles,
         first_full == 0 ? 0 : first_full - active_start,
         active_cycles
         ));
    if (first_full == 0 || first_full - active_start > 64'(active_cycles / 2))
      fail($sformatf(
           "hart %0d: FIFO not full in the first half of its groups, so the case was not reached",
           hart
           ));

    // Nothing more until every queue is back at its stall threshold
    low_run = 0;
    waited  = 0;
    while (low_run < BACKLOG_LOW_CYCLES && waited < BACKLOG_WAIT_LIMIT) begin
      backlog_cycle();
      waited++;
      low_run = (stall[hart] === 1'b0) ? low_run + 1 : 0;
    end
    note($sformatf(
         "hart %0d: stall low for %0d cycles in a row after %0d cycles", hart, low_run, waited));
    if (low_run < BACKLOG_LOW_CYCLES)
      fail($sformatf(
           "hart %0d: stall not low for %0d cycles in a row within %0d cycles",
           hart,
           BACKLOG_LOW_CYCLES,
           BACKLOG_WAIT_LIMIT
           ));

    // DISABLE
    stops_before = stop_marks[hart];
    apb.write(REG_HART_EN, {24'h0, BACKLOG_OTHERS});
    disable_cycle = core_cycle;
    words_disable = fifo_words[hart];
    beats_disable = axi.w_transfers;
    repeat (gap - 1) backlog_cycle();
    stop_cycle = stop_mark_cycle[hart];
    if (stop_marks[hart] == stops_before)
      fail($sformatf(
           "hart %0d: no stop marker in the %0d cycles after the disable of cycle %0d",
           hart,
           gap,
           disable_cycle
           ));
    if (ovf_marks[hart] != 0 || drops[hart] != 0)
      fail($sformatf(
           "hart %0d: %0d overflow markers and %0d drops before the stop marker",
           hart,
           ovf_marks[hart],
           drops[hart]
           ));

    // RE-ENABLE
    // The watch keeps the highest backlog only, so it is cleared to read
    // that of one edge.
    fifo_backlog_high[hart] = 0;
    backlog_cycle();
    free_enable  = FIFO_DEPTH_WORDS - fifo_backlog_high[hart];
    words_enable = fifo_words[hart];
    beats_enable = axi.w_transfers;
    seen_groups  = present_groups[hart];
    seen_admits  = admits[hart];
    seen_drops   = drops[hart];
    apb.write(REG_HART_EN, {24'h0, BACKLOG_HARTS});
    enable_cycle = core_cycle;
    cores[hart].hold = 1'b0;
    stall_run = 0;
    stall_longest = 0;
    waited = 0;
    while (waited < BACKLOG_WAIT_LIMIT) begin
      backlog_cycle();
      waited++;
      if (window_cycle == 0 && !enable_window[hart]) begin
        window_cycle = core_cycle;
        window_end   = window_cycle;
        if (stop_cycle + 64'(ENABLE_CORE_CYCLES) > window_end)
          window_end = stop_cycle + 64'(ENABLE_CORE_CYCLES);
      end
      if (window_cycle != 0 && sync_cycle == 0) begin
        stall_run = (stall[hart] === 1'b1) ? stall_run + 1 : 0;
        if (stall_run > stall_longest) stall_longest = stall_run;
      end
      if (present_groups[hart] != seen_groups) begin
        bit admitted = admits[hart] != seen_admits;
        bit dropped = drops[hart] != seen_drops;
        seen_groups = present_groups[hart];
        seen_admits = admits[hart];
        seen_drops  = drops[hart];
        if (sync_cycle == 0 && (admitted || dropped)) begin
          sync_cycle = decided_cycle[hart];
          sync_seen = core_cycle;
          sync_dropped = dropped;
        end else if (sync_cycle == 0 && window_cycle != 0 && decided_cycle[hart] > window_end) begin
          untraced_late++;
        end
      end
      if (sync_cycle != 0 && window_cycle != 0 &&
          core_cycle >= sync_seen + 64'(BACKLOG_AFTER_CYCLES) &&
          core_cycle >= window_end + 64'(BACKLOG_SYNC_SLACK + BACKLOG_AFTER_CYCLES))
        break;
    end

    // FLUSH
    hold_cores(1'b1);
    for (int h = 0; h < HARTS; h++) begin
      cores[h].group_plan.delete();
      cores[h].records.delete();
    end
    core_cycles(20);
    fifo_watch = 1'b0;
    flush_session();
    read_axi_sink();
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");
    check_no_overflow();

    // EARLIER SESSION AHEAD OF THE NEW ONE
    first_session_frames(hart, beats_disable, beats_enable, frames, sunk_disable, sunk_enable);
    owed = 16 * longint'(frames) - 8 * longint'(words_enable);
    note($sformatf(
         "hart %0d: %0d frames (%0d bytes) up to its STOP, %0d FIFO words written at the disable and %0d at the re-enable, %0d words free then, so %0d bytes owed",
         hart,
         frames,
         16 * frames,
         words_disable,
         words_enable,
         free_enable,
         owed
         ));
    if (frames <= 0) begin
      fail($sformatf("hart %0d: no SYNC of reason enable after its first session", hart));
    end else begin
      if (2 * longint'(frames) < longint'(words_enable))
        fail($sformatf(
             "hart %0d: only %0d frames ahead of the new session, but %0d words were written before the re-enable",
             hart,
             frames,
             words_enable
             ));
      if (owed <= 8 * longint'(free_enable))
        fail($sformatf(
             "hart %0d: at the re-enable its encoder owed %0d bytes against %0d free FIFO words, so the case was not reached",
             hart,
             owed,
             free_enable
             ));
    end

    // ENABLE WINDOWS
    windows = $sformatf(
        "HART_EN cleared at cycle %0d, stop marker at cycle %0d, HART_EN set at cycle %0d, windows closed at cycle %0d",
        disable_cycle,
        stop_cycle,
        enable_cycle,
        window_end
    );
    if (window_cycle == 0 || sync_cycle == 0) begin
      fail($sformatf(
           "hart %0d: no group traced within %0d cycles of the re-enable. %s",
           hart,
           BACKLOG_WAIT_LIMIT,
           windows
           ));
    end else begin
      note($sformatf(
           "hart %0d: %s. SYNC of reason enable with the group of cycle %0d, %0d cycles after the windows, %0d groups in between not traced, stall high for up to %0d cycles in a row",
           hart,
           windows,
           sync_cycle,
           longint'(sync_cycle) - longint'(window_end),
           untraced_late,
           stall_longest
           ));
      if (sync_dropped)
        fail($sformatf("hart %0d: first group traced after the re-enable was dropped", hart));
      if (sync_cycle > window_end + 64'(BACKLOG_SYNC_SLACK))
        fail($sformatf(
             "hart %0d: SYNC of reason enable %0d cycles after the windows closed, limit %0d",
             hart,
             sync_cycle - window_end,
             BACKLOG_SYNC_SLACK
             ));
      if (untraced_late != 0)
        fail($sformatf(
             "hart %0d: %0d groups presented after the windows closed were not traced",
             hart,
             untraced_late
             ));
    end
    add_model_checks(1'b0);
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out_dir=%s", out_dir));
    void'($value$plusargs("sync_per=%d", sync_per));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("ovf_space=%d", ovf_space));
    void'($value$plusargs("max_records=%d", max_records));
    void'($value$plusargs("context_phase=%d", context_phase));
    cmp_program = $test$plusargs("cmp_program");
    for (int h = 0; h < HARTS; h++) begin
      hart_cfg[h] = HART_CFG_RESET;
      void'($value$plusargs($sformatf("cfg_hart%0d=%%h", h), hart_cfg[h]));
      data_cfg[h] = '0;
      void'($value$plusargs($sformatf("cfg_data%0d=%%h", h), data_cfg[h]));
      if (data_cfg[h] != 0) data_trace = 1'b1;
      void'($value$plusargs($sformatf("retire%0d=%%s", h), retire_path[h]));
      void'($value$plusargs($sformatf("elf%0d=%%s", h), elf_path[h]));
      void'($value$plusargs($sformatf("commits%0d=%%s", h), commits_path[h]));
      void'($value$plusargs($sformatf("cfg_json%0d=%%s", h), cfg_json[h]));
      if (cfg_json[h] == "") fail($sformatf("no +cfg_json%0d for the model check", h));
      for (int i = 0; i < ADDRESS_COMPARATORS; i++) begin
        void'($value$plusargs($sformatf("cmp_addr%0d_%0d=%%h", h, i), cmp_addr[h][i]));
      end
      for (int i = 0; i < CONTEXT_COMPARATORS; i++) begin
        void'($value$plusargs($sformatf("ctx_value%0d_%0d=%%h", h, i), ctx_value[h][i]));
        void'($value$plusargs($sformatf("ctx_mask%0d_%0d=%%h", h, i), ctx_mask[h][i]));
      end
      void'($value$plusargs($sformatf("cmp_ctrl%0d=%%h", h), cmp_ctrl[h]));
      cmp_start_armed[h] = start_armed(h);
    end
    test_name = test;
    rng = new(64'(seed));
    plusargs_read = 1'b1;
    apb = new(apb_bus);
    note($sformatf(
         "clocks: core half period %0d ps, fabric half period %0d ps, fabric to core ratio %0.3f",
         core_half_ps,
         fabric_half_ps,
         real'(core_half_ps) / real'(fabric_half_ps)
         ));
    if (max_records == 0 && test != "wrap_decode" && test != "stop_on_full" &&
        test != "trap_storm_entry" && test != "dt_wrap_chase")
      max_records = 4000;
    for (int h = 0; h < HARTS; h++)
    void'($value$plusargs($sformatf("group_instructions%0d=%%d", h), group_instructions[h]));

    // Both resets fall at 1 ps, so that the asynchronous resets see an edge.
    rst_core_n   = 1'b1;
    rst_fabric_n = 1'b1;
    #1;
    rst_core_n   = 1'b0;
    rst_fabric_n = 1'b0;
    for (int h = 0; h < HARTS; h++) begin
      synth[h] = new(rng, 64'h0000_0000_8000_0000 + 64'(h) * 64'h0010_0000, 0, 32'(16 * h + 1));
      cores[h].bubble_percent = rng.between(5, 40);
      if (group_instructions[h] > 0) cores[h].min_instructions = group_instructions[h];
      cores[h].hold = 1'b1;
      fork
        automatic int hart = h;
        cores[hart].run();
      join_none
    end
    reset_both();

    case (test)
      "all_programs", "sv39_upper": test_programs(max_records);
      "cfg_random": test_cfg_random();
      "bmap_straddle": test_synthetic(1'b0);
      "largest_group": test_synthetic(1'b1);
      "enable_midloop": test_enable_midloop();
      "flush_open_map": test_flush_open_map();
      "wrap_decode": test_wrap_decode();
      "stop_on_full": test_stop_on_full();
      "reset_core", "reset_core_ratio_low", "reset_core_ratio_high": test_reset_core();
      "reset_fabric", "reset_fabric_ratio_low", "reset_fabric_ratio_high": test_reset_fabric();
      "reset_fabric_trace": test_reset_fabric_trace();
      "reset_core_first_access", "reset_core_first_access_ratio_low",
          "reset_core_first_access_ratio_high":
      test_reset_core_first_access();
      "reset_core_enable", "reset_core_enable_ratio_low", "reset_core_enable_ratio_high":
      test_reset_core_enable();
      "cfg_while_enabled": test_cfg_while_enabled();
      "ctrl_writes": test_ctrl_writes();
      "sink_backpressure": test_backpressure(6000, 8);
      "overflow_in_sync", "overflow_open_map": begin
        test_backpressure(100000, 8, 8000);
        require_drops(test);
      end
      "disable_during_drop": test_disable_during_drop();
      "dt_disable_during_drop": begin
        test_disable_during_drop();
        require_reopens(OPEN_ENABLE, "sessions opened after a stop marker");
      end
      "stall_limit": test_stall_limit();
      "ovf_space_half_frame": test_ovf_space_half_frame();
      "trap_storm_entry": begin
        entry_gap_limit = ((sync_per + 60) * 33) / 16 + 2;
        test_programs(max_records);
        if (!wrapped) fail("buffer did not wrap");
      end
      "flush_sequence": test_flush_sequence();
      "flush_core_stopped": test_flush_core_stopped(1'b0);
      "flush_core_stopped_reset": test_flush_core_stopped(1'b1);
      "core_clock_stop": test_core_clock_stop();
      "window_read_write": test_window_read_write();
      "axi_sink": test_axi_sink();
      "debugger_bringup": test_debugger_bringup();
      "axi_stop_on_full": test_axi_stop_on_full();
      "axi_wrap_decode": test_axi_wrap_decode();
      "axi_error_disable": test_axi_error_disable();
      "axi_wrap_error": test_axi_wrap_error();
      "axi_wrap_reset_core": test_axi_wrap_reset_core();
      "bandwidth_axi": test_bandwidth_axi(24000);
      "funnel_weights": test_funnel_weights(8'hff);
      "funnel_weights_two": test_funnel_weights(8'h03);
      "fifo_ratio_fast": test_fifo_ratio(1'b0);
      "fifo_ratio_slow": test_fifo_ratio(1'b1);
      "reenable_backlog": test_reenable_backlog();
      "cmp_first_groups": test_first_groups();
      "reset_fabric_restart": test_reset_fabric_restart();
      "dt_all_programs", "dt_loads_only", "dt_stores_only", "dt_sv39_upper", "dt_stride_sync":
      test_programs(max_records);
      "dt_four_per_group": begin
        test_programs(max_records);
        require_four_one_pc();
      end
      "dt_trap_sides": begin
        for (int h = 0; h < HARTS; h++) cores[h].cut_at_traps = 1'b1;
        test_programs(max_records);
        require_around_trap();
      end
      "dt_overflow": begin
        test_backpressure(100000, 8, 8000);
        require_drops(test);
      end
      "dt_overflow_recovery": begin
        test_backpressure(100000, 8, 8000);
        require_drops(test);
        require_reopens(OPEN_OVERFLOW, "recovery groups");
      end
      "dt_stall_trap": test_data_stall();
      "dt_stall_trap_strict": test_data_stall_strict();
      "dt_cmp_range": test_comparators();
      "dt_cmp_range_twice": begin
        count_openings = 1'b1;
        test_comparators();
        require_openings(2);
      end
      "dt_flush_loop": test_flush_open_map();
      "dt_wrap_chase": test_wrap_decode();
      "dt_periodic_chase": test_periodic_chase();
      "dt_reset_core": test_reset_core_first_access();
      "dt_reset_fabric": test_reset_fabric();
      "dt_cfg_random": test_cfg_random();
      "dt_data_only_flush": test_data_only_flush();
      "cmp_address_actions", "cmp_context_actions", "cmp_trigger_status", "cmp_ranges",
          "cmp_adjacent", "cmp_drop", "cmp_sv39_upper", "cmp_while_enabled", "cmp_random":
      test_comparators();
      "reenable_full_queues": test_reenable_full_queues();
      "reenable_stall_backlog": test_reenable_stall_backlog();
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (data_trace) begin
      note_memory_cases();
      require_memory_records();
    end
    timebase_check.report();
    close_checks();
    report_and_finish();
  end

endmodule

// Words and space of one encoder FIFO as its write side sees them. The last
// index in the instance path is the hart, as for the ingress monitor.
module tb_top_fifo_watch (
    input logic       clk_core,
    input logic       rst_core_n,
    input logic       fifo_wr_valid,
    input logic [7:0] fifo_free
);

  import sbt_tb_pkg::*;

  int hart;

  initial begin
    string path;
    int position;
    path = $sformatf("%m");
    position = -1;
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "[") begin
        position = i;
        break;
      end
    end
    hart = (position >= 0) ? path.substr(position + 1, path.len() - 1).atoi() : -1;
    if (hart < 0 || hart >= tb_top.HARTS || tb_top.fifo_watched[hart]) begin
      fail($sformatf("FIFO watch %s: hart index %0d taken or out of range", path, hart));
      hart = -1;
    end else begin
      tb_top.fifo_watched[hart] = 1'b1;
    end
    tb_top.fifo_watch_instances++;
  end

  always @(posedge clk_core) begin
    if (hart >= 0 && tb_top.fifo_watch && rst_core_n === 1'b1) begin
      int backlog;
      backlog = tb_top.FIFO_DEPTH_WORDS - int'(fifo_free);
      tb_top.fifo_watch_cycles[hart]++;
      if (fifo_wr_valid === 1'b1) tb_top.fifo_words[hart]++;
      if (fifo_free === 8'd0) tb_top.fifo_full_cycles[hart]++;
      if (backlog == 0) tb_top.fifo_empty_cycles[hart]++;
      if (backlog > tb_top.fifo_backlog_high[hart]) tb_top.fifo_backlog_high[hart] = backlog;
    end
  end

endmodule

bind sbt_enc_fifo tb_top_fifo_watch u_tb_fifo_watch (
    .clk_core     (clk_core),
    .rst_core_n   (rst_core_n),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_free    (fifo_free)
);
