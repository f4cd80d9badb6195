`timescale 1ps / 1ps

module tb_gls_encoder;

  // Shared include files declare more constants than the bench uses.
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fab_defs.vh"

  localparam CORE_HALF_PS = 833;
  localparam RESET_CYCLES = 8;
  localparam ENABLE_CYCLE = 16;
  localparam ENABLE_MARGIN = 32;  // the drive log takes every group as admitted
  localparam KNOWN_CYCLE = 4;  // outputs must be known this long after the reset release
  localparam DRAIN_LIMIT = 20000;
  localparam LINE_W = 8 * 256;
  localparam FIFO_WORDS = 1 << SBT_FIFO_PTR_W;
  localparam READ_SEEN_CYCLES = 2;  // a read reaches the write side's free count this late
  localparam HOLD_LIMIT = 4000;  // longest reader hold, far below STALL_LIMIT
  localparam [SBT_OVF_SPACE_WORDS_WIDTH-1:0] OVF_SPACE = SBT_RST_OVF_SPACE;

  // CLOCK AND RESET
  reg clk_core = 1'b0;
  reg rst_core_n = 1'b1;
  reg fabric_reset = 1'b1;
  reg signed [31:0] cycle = -1;  // core cycles since the reset release

  always #(CORE_HALF_PS) clk_core = ~clk_core;

  // DUT PORTS
  wire [SBT_LANES-1:0] rt_valid;
  wire [SBT_LANES*SBT_ADDR_W-1:0] rt_start;
  wire [SBT_LANES*SBT_COUNT_W-1:0] rt_count;
  wire [SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  wire [SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  wire [SBT_LANES-1:0] rt_taken;
  wire [SBT_LANES*SBT_ADDR_W-1:0] rt_target;
  wire [SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  wire [SBT_LANES*SBT_CTX_W-1:0] rt_context;
  wire [SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  wire [SBT_MEM_LANES-1:0] mr_valid;
  wire [SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] mr_block;
  wire [SBT_MEM_LANES*SBT_MEM_OFFSET_W-1:0] mr_offset;
  wire [SBT_MEM_LANES-1:0] mr_store;
  wire [SBT_MEM_LANES*SBT_ADDR_W-1:0] mr_addr;
  reg [SBT_CFG_DATA_W-1:0] cfg_data;
  reg [SBT_TIME_W-1:0] time_count;
  reg [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  reg [SBT_SYNC_PER_PACKETS_WIDTH-1:0] cfg_sync_per;
  reg hart_enable = 1'b0;
  wire stall;
  wire trigger;
  wire fifo_wr_valid;
  wire [SBT_WORD_W-1:0] fifo_wr_data;
  wire fifo_wr_entry;
  wire enc_idle;
  wire enc_idle_front;
  wire back_idle;
  wire [SBT_OVF_COUNT_GAPS_WIDTH-1:0] ovf_count_gray;
  reg [SBT_FIFO_PTR_W:0] fifo_free = FIFO_WORDS;

  sbt_encoder dut (
      .cfg_stall_limit({SBT_STALL_LIMIT_CYCLES_WIDTH{1'b1}}),
      .cfg_ovf_space(OVF_SPACE),
      .cfg_cmp_addr({SBT_FAB_CMP_ADDR_N * SBT_ADDR_W{1'b0}}),
      .cfg_ctx_value({SBT_FAB_CMP_CTX_N * SBT_CTX_W{1'b0}}),
      .cfg_ctx_mask({SBT_FAB_CMP_CTX_N * SBT_CTX_W{1'b0}}),
      .cfg_cmp_ctrl({SBT_FAB_CMP_CTRL_W{1'b0}}),
      .*
  );

  // RUN STATE
  integer errors = 0;
  integer words_written = 0;
  integer words_fd;
  reg [SBT_TIME_W-1:0] time_base;
  reg [1023:0] out_dir;
  reg stall_enabled;
  reg fifo_hold_mode;
  integer stall_rises = 0;
  integer stall_cycles = 0;
  integer stall_high_cycles = 0;  // current run
  reg stall_before = 1'b0;

  task fail;
    input [LINE_W-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("[%0t] ERROR: %0s", $time, message);
    end
  endtask

  // RESET FLOPS
  // The list of flops with an asynchronous reset or set pin is made from
  // the netlist at build time.
  integer unknown_flops;
  integer reset_flops;
  `include "reset_flops.svh"
  `include "sbt_gls_reset_check.svh"

  // TIMEBASE AND LANES
  // The timebase steps every second cycle. It is set one edge ahead, so
  // that at each sampling edge it holds the value that the drive log gives.
  always @(posedge clk_core) begin
    if (rst_core_n === 1'b1) begin
      cycle <= cycle + 1;
      time_count <= time_base + ((cycle + 2) >> 1);
    end
  end

  sbt_gls_replay #(
      .HART(0)
  ) replay (
      .clk(clk_core),
      .*
  );

  // FIFO
  // The reader takes a word a cycle, and the write side sees each read
  // READ_SEEN_CYCLES later, as through the crossing. With +fifo_hold the
  // reader stops until stall has been high for a drawn number of cycles,
  // then frees a drawn number of words, so that stall rises again and
  // again. The reader never holds once the replay has ended.
  integer fifo_used = 0;
  integer fifo_seen_used = 0;
  reg [READ_SEEN_CYCLES-1:0] reads_in_flight = 0;
  reg reading;
  reg replay_done = 1'b0;
  integer hold_cycles = 0;
  integer hold_stall_target = 0;
  integer drain_left = 0;
  integer fifo_seed = 1;
  integer fifo_full_cycles = 0;
  integer reader_holds = 0;

  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1 || fabric_reset) begin
      fifo_used = 0;
      fifo_seen_used = 0;
      reads_in_flight = 0;
    end else begin
      if (fifo_wr_valid === 1'b1) begin
        if (fifo_used == FIFO_WORDS) fail("FIFO write with every word in use");
        fifo_used = fifo_used + 1;
        fifo_seen_used = fifo_seen_used + 1;
      end
      if (reads_in_flight[READ_SEEN_CYCLES-1]) fifo_seen_used = fifo_seen_used - 1;
      reading = 1'b0;
      if (fifo_used > 0) begin
        if (!fifo_hold_mode || replay_done) begin
          reading = 1'b1;
        end else if (drain_left > 0) begin
          reading = 1'b1;
          drain_left = drain_left - 1;
        end else begin
          if (hold_cycles == 0) begin
            reader_holds = reader_holds + 1;
            hold_stall_target = 16 + {$random(fifo_seed)} % 240;
          end
          hold_cycles = hold_cycles + 1;
          if (stall_high_cycles >= hold_stall_target || hold_cycles >= HOLD_LIMIT) begin
            drain_left  = 2 + {$random(fifo_seed)} % 31;
            hold_cycles = 0;
          end
        end
      end
      if (reading) fifo_used = fifo_used - 1;
      reads_in_flight = {reads_in_flight[READ_SEEN_CYCLES-2:0], reading};
      if (fifo_used == FIFO_WORDS) fifo_full_cycles = fifo_full_cycles + 1;
    end
    fifo_free <= FIFO_WORDS - fifo_seen_used;
  end

  // STORE GATE
  // The FIFO stores nothing while back_idle of the cycle before is high.
  reg back_idle_seen = 1'b1;

  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1) begin
      back_idle_seen <= 1'b1;
    end else begin
      if (fifo_wr_valid === 1'b1 && back_idle_seen !== 1'b0)
        fail("FIFO write while back_idle of the cycle before was high");
      back_idle_seen <= back_idle;
    end
  end

  // OUTPUT CHECKS
  // No group may be dropped: without STALL_EN the reader never holds, and
  // with it the core honours stall and every hold is far shorter than
  // STALL_LIMIT.
  always @(posedge clk_core) begin
    if (cycle >= KNOWN_CYCLE) begin
      if ((^{stall, trigger, fifo_wr_valid, enc_idle, enc_idle_front, back_idle, ovf_count_gray}) === 1'bx)
        fail("control output unknown");
      if (stall === 1'b1 && !stall_enabled) fail("stall raised with STALL_EN clear");
      if (stall === 1'b1 && !stall_before) stall_rises = stall_rises + 1;
      if (stall === 1'b1) begin
        stall_cycles = stall_cycles + 1;
        stall_high_cycles = stall_high_cycles + 1;
      end else begin
        stall_high_cycles = 0;
      end
      stall_before = stall === 1'b1;
      if (trigger !== 1'b0) fail("trigger raised with the comparators off");
      if (ovf_count_gray !== 0) fail("overflow count moved, so a group was dropped");
      if (fifo_wr_valid === 1'b1) begin
        if ((^{fifo_wr_data, fifo_wr_entry}) === 1'bx) fail("FIFO write data unknown");
        $fwrite(words_fd, "%0d %016h\n", fifo_wr_entry, fifo_wr_data);
        words_written = words_written + 1;
      end
    end
  end

  // RUN
  integer waited;

  initial begin
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "";
    if (!$value$plusargs("cfg_hart0=%h", cfg_hart)) fail("no +cfg_hart0");
    if (!$value$plusargs("cfg_data0=%h", cfg_data)) fail("no +cfg_data0");
    if (!$value$plusargs("sync_per=%d", cfg_sync_per)) fail("no +sync_per");
    if (!$value$plusargs("time_base=%h", time_base)) fail("no +time_base");
    if (!$value$plusargs("seed=%d", fifo_seed)) fifo_seed = 1;
    fifo_hold_mode = $test$plusargs("fifo_hold");
    stall_enabled = cfg_hart[SBT_HART_CFG_STALL_EN_LSB];
    words_fd = $fopen({out_dir, "words.txt"}, "w");
    if (words_fd == 0) fail("cannot write words.txt");
    time_count = time_base;
    if (replay.first_cycle <= ENABLE_CYCLE + ENABLE_MARGIN)
      fail("first group too close to the enable");

    // RESET
    // The reset falls at 1 ps, so that the asynchronous resets see an edge.
    // The flops are checked before the first clock edge, where only their
    // reset pins can have set them, and again at the release.
    #1;
    rst_core_n = 1'b0;
    #(CORE_HALF_PS / 2);
    check_flops_in_reset;
    repeat (RESET_CYCLES) @(posedge clk_core);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    check_flops_at_release;
    repeat (3) @(negedge clk_core);
    fabric_reset = 1'b0;
    wait (cycle == KNOWN_CYCLE + 1);
    @(negedge clk_core);
    // The write word and its entry flag leave flops without reset, so they
    // are checked only while fifo_wr_valid qualifies them.
    if ((^{stall, trigger, fifo_wr_valid, enc_idle, enc_idle_front, back_idle, ovf_count_gray}) === 1'bx)
      fail("control output unknown after the reset");
    wait (cycle == ENABLE_CYCLE);
    @(negedge clk_core);
    hart_enable = 1'b1;

    // REPLAY
    // The disable follows the last group by one cycle, as the decision log
    // has it.
    wait (replay.finished && cycle == replay.last_driven + 1);
    replay_done = 1'b1;
    @(negedge clk_core);
    hart_enable = 1'b0;
    waited = 0;
    while (enc_idle !== 1'b1 && waited < DRAIN_LIMIT) begin
      @(posedge clk_core);
      waited = waited + 1;
    end
    if (enc_idle !== 1'b1) fail("enc_idle not raised after the disable");
    repeat (8) @(posedge clk_core);
    if (fifo_wr_valid !== 1'b0 || enc_idle !== 1'b1) fail("encoder active after enc_idle");
    if (!replay.finished) fail("records file not driven to its end");
    errors = errors + replay.errors;
    $fclose(words_fd);
    $display("%0d groups driven, %0d memory records, %0d words written, %0d cycles",
             replay.groups_driven, replay.memory_driven, words_written, cycle);
    $display("stall rose %0d times and was high %0d cycles, %0d groups deferred,", stall_rises,
             stall_cycles, replay.groups_deferred, " %0d reader holds, FIFO full %0d cycles",
             reader_holds, fifo_full_cycles);
    if (fifo_hold_mode && stall_rises == 0) fail("stall never rose under FIFO backpressure");
    if (!fifo_hold_mode && stall_rises != 0) fail("stall rose with the FIFO always read");
    if (errors == 0) $display("PASS: gate-level replay simulation");
    else $display("FAIL: gate-level replay simulation, %0d errors", errors);
    $finish;
  end

endmodule
