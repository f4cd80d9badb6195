`timescale 1ps / 1ps

module tb_gls_fabric;

  // Shared include files declare more constants than the bench uses.
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fab_defs.vh"

  localparam HARTS = 2;
  localparam BUF_BYTES = 16384;
  localparam CORE_HALF_PS = 833;
  localparam FABRIC_HALF_PS = 1250;
  localparam RESET_CYCLES = 8;
  localparam ENABLE_MARGIN = 64;  // the drive logs take every group as admitted
  localparam IDLE_POLLS = 4000;
  localparam READY_LIMIT = 100;
  localparam SEGMENT_BYTES = 512;
  localparam [SBT_FAB_APB_ADDR_W-1:0] WINDOW_BASE = 1 << SBT_FAB_WINDOW_ADDR_W;
  localparam [31:0] CTRL_EN = 1 << SBT_CTRL_EN_LSB;
  localparam [31:0] CTRL_FLUSH = 1 << SBT_CTRL_FLUSH_LSB;
  localparam [31:0] CTRL_SINK_AXI = 1 << SBT_CTRL_SINK_AXI_LSB;
  localparam BURST_BYTES = 256;
  localparam BEAT_BYTES = 16;
  localparam [63:0] SINK_BASE = 64'h8_0000_0000;
  localparam [31:0] SINK_SIZE = 32'h0001_0000;  // no wrap in one replay
  localparam [31:0] HART_EN_ALL = (1 << HARTS) - 1;

  // CLOCKS AND RESETS
  reg clk_core = 1'b0;
  reg clk_fabric = 1'b0;
  reg rst_core_n = 1'b1;
  reg rst_fabric_n = 1'b1;
  reg signed [31:0] cycle = -1;  // core cycles since the reset release

  always #(CORE_HALF_PS) clk_core = ~clk_core;
  always #(FABRIC_HALF_PS) clk_fabric = ~clk_fabric;

  // TIMEBASE
  // The count steps every second core cycle and is set one edge ahead, so
  // that at each sampling edge it holds the value that the drive logs give.
  reg  [SBT_TIME_W-1:0] time_base;
  reg  [SBT_TIME_W-1:0] time_binary;
  wire [SBT_TIME_W-1:0] time_gray = time_binary ^ (time_binary >> 1);

  always @(posedge clk_core) begin
    if (rst_core_n === 1'b1) begin
      cycle <= cycle + 1;
      time_binary <= time_base + ((cycle + 2) >> 1);
    end
  end

  // RETIRE LANES
  wire [HARTS*SBT_LANES-1:0] rt_valid;
  wire [HARTS*SBT_LANES*SBT_ADDR_W-1:0] rt_start;
  wire [HARTS*SBT_LANES*SBT_COUNT_W-1:0] rt_count;
  wire [HARTS*SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  wire [HARTS*SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  wire [HARTS*SBT_LANES-1:0] rt_taken;
  wire [HARTS*SBT_LANES*SBT_ADDR_W-1:0] rt_target;
  wire [HARTS*SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  wire [HARTS*SBT_LANES*SBT_CTX_W-1:0] rt_context;
  wire [HARTS*SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  wire [HARTS-1:0] stall;
  wire [HARTS*SBT_MEM_LANES-1:0] mr_valid;
  wire [HARTS*SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] mr_block;
  wire [HARTS*SBT_MEM_LANES*SBT_MEM_OFFSET_W-1:0] mr_offset;
  wire [HARTS*SBT_MEM_LANES-1:0] mr_store;
  wire [HARTS*SBT_MEM_LANES*SBT_ADDR_W-1:0] mr_addr;

  genvar hart;
  generate
    for (hart = 0; hart < HARTS; hart = hart + 1) begin : g_replay
      sbt_gls_replay #(
          .HART(hart)
      ) replay (
          .clk(clk_core),
          .cycle(cycle),
          .time_count(time_binary),
          .stall(stall[hart]),
          .rt_valid(rt_valid[hart*SBT_LANES+:SBT_LANES]),
          .rt_start(rt_start[hart*SBT_LANES*SBT_ADDR_W+:SBT_LANES*SBT_ADDR_W]),
          .rt_count(rt_count[hart*SBT_LANES*SBT_COUNT_W+:SBT_LANES*SBT_COUNT_W]),
          .rt_size(rt_size[hart*SBT_LANES*SBT_SIZE_W+:SBT_LANES*SBT_SIZE_W]),
          .rt_kind(rt_kind[hart*SBT_LANES*SBT_KIND_W+:SBT_LANES*SBT_KIND_W]),
          .rt_taken(rt_taken[hart*SBT_LANES+:SBT_LANES]),
          .rt_target(rt_target[hart*SBT_LANES*SBT_ADDR_W+:SBT_LANES*SBT_ADDR_W]),
          .rt_priv(rt_priv[hart*SBT_LANES*SBT_PRIV_W+:SBT_LANES*SBT_PRIV_W]),
          .rt_context(rt_context[hart*SBT_LANES*SBT_CTX_W+:SBT_LANES*SBT_CTX_W]),
          .rt_cause(rt_cause[hart*SBT_LANES*SBT_CAUSE_W+:SBT_LANES*SBT_CAUSE_W]),
          .mr_valid(mr_valid[hart*SBT_MEM_LANES+:SBT_MEM_LANES]),
          .mr_block(mr_block[hart*SBT_MEM_LANES*SBT_MEM_BLOCK_W+:SBT_MEM_LANES*SBT_MEM_BLOCK_W]),
          .mr_offset (mr_offset[hart*SBT_MEM_LANES*SBT_MEM_OFFSET_W+:SBT_MEM_LANES*SBT_MEM_OFFSET_W]),
          .mr_store(mr_store[hart*SBT_MEM_LANES+:SBT_MEM_LANES]),
          .mr_addr(mr_addr[hart*SBT_MEM_LANES*SBT_ADDR_W+:SBT_MEM_LANES*SBT_ADDR_W])
      );
    end
  endgenerate

  // DUT
  // sbt_top with each encoder's three layout units and the fabric side as
  // netlists.
  reg [SBT_FAB_APB_ADDR_W-1:0] paddr = 0;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [SBT_FAB_APB_DATA_W-1:0] pwdata = 0;
  reg [SBT_FAB_APB_STRB_W-1:0] pstrb = 0;
  wire [SBT_FAB_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire [HARTS-1:0] trigger;
  wire awvalid;
  wire [SBT_FAB_AXI_ADDR_W-1:0] awaddr;
  wire [SBT_FAB_AXI_LEN_W-1:0] awlen;
  wire [SBT_FAB_AXI_SIZE_W-1:0] awsize;
  wire [SBT_FAB_AXI_BURST_W-1:0] awburst;
  wire [SBT_FAB_AXI_ID_W-1:0] awid;
  wire [SBT_FAB_AXI_CACHE_W-1:0] awcache;
  wire [SBT_FAB_AXI_PROT_W-1:0] awprot;
  wire wvalid;
  wire [SBT_FAB_AXI_DATA_W-1:0] wdata;
  wire [SBT_FAB_AXI_STRB_W-1:0] wstrb;
  wire wlast;
  wire bready;
  wire awready;
  wire wready;
  wire bvalid;
  wire [SBT_FAB_AXI_RESP_W-1:0] bresp;
  wire [SBT_FAB_AXI_ID_W-1:0] bid;

  sbt_top #(
      .NUM_HARTS(HARTS),
      .BUF_BYTES(BUF_BYTES)
  ) dut (
      .pprot({SBT_FAB_APB_PROT_W{1'b0}}),
      .*
  );

  // AXI MEMORY
  // The top-level bench's memory model. It stays idle, and fails on any
  // AXI request, until a system-memory session opens its window.
  sbt_tb_axi_slave axi (
      .clk  (clk_fabric),
      .rst_n(rst_fabric_n),
      .*
  );

  // RUN STATE
  integer errors = 0;
  integer unknown_flops;
  integer reset_flops;
  integer last_cycle0;
  integer last_cycle1;
  reg [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart0;
  reg [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart1;
  reg [SBT_CFG_DATA_W-1:0] cfg_data0;
  reg [SBT_CFG_DATA_W-1:0] cfg_data1;
  reg [31:0] sync_per;
  reg [1023:0] out_dir;
  reg checking = 1'b0;
  reg sink_axi;
  integer error_burst;

  task fail;
    input [8*256-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("[%0t] ERROR: %0s", $time, message);
    end
  endtask

  // RESET FLOPS
  // The list of the netlists' flops with an asynchronous reset or set pin
  // is made at build time.
  `include "reset_flops.svh"
  `include "sbt_gls_reset_check.svh"

  // APB
  task apb_transfer;
    input write;
    input [SBT_FAB_APB_ADDR_W-1:0] address;
    input [SBT_FAB_APB_DATA_W-1:0] data;
    output [SBT_FAB_APB_DATA_W-1:0] read_data;
    integer waited;
    begin
      @(posedge clk_fabric);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= write;
      paddr <= address;
      pwdata <= data;
      pstrb <= write ? {SBT_FAB_APB_STRB_W{1'b1}} : {SBT_FAB_APB_STRB_W{1'b0}};
      @(posedge clk_fabric);
      penable <= 1'b1;
      waited = 0;
      @(posedge clk_fabric);
      while (pready !== 1'b1 && waited < READY_LIMIT) begin
        @(posedge clk_fabric);
        waited = waited + 1;
      end
      read_data = prdata;
      if (pready !== 1'b1) fail("PREADY never rose");
      if (pslverr !== 1'b0) fail("APB transfer refused or PSLVERR unknown");
      if (!write && (^prdata) === 1'bx) fail("APB read returned unknown data");
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  task apb_write;
    input [SBT_FAB_APB_ADDR_W-1:0] address;
    input [SBT_FAB_APB_DATA_W-1:0] data;
    reg [SBT_FAB_APB_DATA_W-1:0] unused;
    begin
      apb_transfer(1'b1, address, data, unused);
    end
  endtask

  task apb_read;
    input [SBT_FAB_APB_ADDR_W-1:0] address;
    output [SBT_FAB_APB_DATA_W-1:0] data;
    begin
      apb_transfer(1'b0, address, 0, data);
    end
  endtask

  // OUTPUT CHECKS
  // From the first fabric edge after both resets, in every fabric cycle.
  always @(posedge clk_fabric) begin
    if (checking) begin
      if ((^{stall, trigger, pready, pslverr, awvalid, wvalid, bready}) === 1'bx)
        fail("control output unknown");
      if (stall !== 0) fail("stall raised with STALL_EN clear");
      // Write data comes from the writer's staging storage, which has no
      // reset, so it is only checked while WVALID qualifies it.
      if (wvalid === 1'b1 && (^wdata) === 1'bx) fail("AXI WDATA unknown while WVALID is high");
      if (awvalid === 1'b1 && (^{awaddr, awlen, awsize, awburst, awid, awcache, awprot}) === 1'bx)
        fail("AXI AW payload unknown while AWVALID is high");
      if (wvalid === 1'b1 && (^{wstrb, wlast}) === 1'bx)
        fail("AXI WSTRB or WLAST unknown while WVALID is high");
    end
  end

  // READBACK STATE
  integer polls;
  integer offset;
  integer words_fd;
  integer first_group;
  integer last_group;
  reg [31:0] word;
  reg [31:0] wptr;
  reg [31:0] status;
  reg [31:0] iptr;
  reg [31:0] high;
  reg [63:0] error_address;
  reg [127:0] beat;
  integer image_bytes;
  integer unwritten;

  // BUFFER READBACK
  task read_buffer;
    begin
      apb_read(SBT_REG_SINK_WPTR_LO, wptr);
      apb_read(SBT_REG_STATUS, status);
      if (wptr % SEGMENT_BYTES != 0 || wptr == 0 || wptr > BUF_BYTES)
        fail("SINK_WPTR is not a segment offset inside the buffer");
      if (status[SBT_STATUS_WRAPPED_LSB] !== 1'b0 || status[SBT_STATUS_FULL_LSB] !== 1'b0)
        fail("buffer wrapped or full");
      words_fd = $fopen({out_dir, "window.txt"}, "w");
      if (words_fd == 0) fail("cannot write window.txt");
      for (offset = 0; offset < wptr && offset < BUF_BYTES; offset = offset + 4) begin
        apb_read(WINDOW_BASE + offset, word);
        $fwrite(words_fd, "%08h\n", word);
      end
      $fclose(words_fd);
    end
  endtask

  // SYSTEM MEMORY READBACK
  // One burst fails and nothing wraps, so the writer stops with SINK_WPTR
  // at the failing burst and ERR_ADDR holding its address. SINK_IPTR
  // counts every burst issued, which the memory model counted too. The
  // image is the whole segments below SINK_WPTR, so a hart's stream there
  // is a prefix of the model's.
  task read_axi_sink;
    begin
      apb_read(SBT_REG_SINK_WPTR_LO, wptr);
      apb_read(SBT_REG_SINK_WPTR_HI, high);
      if (high !== 0) fail("SINK_WPTR_HI not 0");
      apb_read(SBT_REG_SINK_IPTR_LO, iptr);
      apb_read(SBT_REG_SINK_IPTR_HI, high);
      if (high !== 0) fail("SINK_IPTR_HI not 0");
      apb_read(SBT_REG_ERR_ADDR_LO, error_address[31:0]);
      apb_read(SBT_REG_ERR_ADDR_HI, error_address[63:32]);
      apb_read(SBT_REG_STATUS, status);
      $display("AXI sink: STATUS 0x%0h, SINK_WPTR 0x%0h, SINK_IPTR 0x%0h, ERR_ADDR 0x%0h", status,
               wptr, iptr, error_address);
      $display("AXI sink: %0d bursts, %0d responses, %0d OKAY before the error, %0d errors,",
               axi.aw_count, axi.responses, axi.ok_prefix, axi.errors_sent,
               " %0d outstanding at most, %0d of %0d W cycles ready", axi.outstanding_high,
               axi.w_transfers, axi.w_valid_cycles);

      if (axi.errors_sent != 1) fail("the session did not see exactly one error response");
      if (status[SBT_STATUS_ERR_LSB] !== 1'b1) fail("STATUS.ERR clear after SLVERR");
      if (status[SBT_STATUS_WRAPPED_LSB] !== 1'b0 || status[SBT_STATUS_FULL_LSB] !== 1'b0)
        fail("STATUS.WRAPPED or FULL set in a window that cannot fill");
      if (error_address !== SINK_BASE + BURST_BYTES * error_burst)
        fail("ERR_ADDR is not the address of the failing burst");
      if (error_address !== axi.first_error_address)
        fail("ERR_ADDR differs from the burst that the memory failed");
      if (axi.ok_prefix != error_burst) fail("OKAY responses before the error not all counted");
      if (wptr !== BURST_BYTES * error_burst)
        fail("SINK_WPTR is not the offset of the failing burst");
      if (iptr !== BURST_BYTES * axi.aw_count)
        fail("SINK_IPTR is not the offset after the last burst");
      if (axi.aw_count <= error_burst) fail("the failing burst was never issued");
      $display("AXI sink: %0d bursts issued after the failing one",
               axi.aw_count > error_burst ? axi.aw_count - error_burst - 1 : 0);
      axi.check_quiet;

      image_bytes = wptr - wptr % SEGMENT_BYTES;
      if (image_bytes == 0) fail("no whole segment below SINK_WPTR");
      unwritten = 0;
      words_fd  = $fopen({out_dir, "window.txt"}, "w");
      if (words_fd == 0) fail("cannot write window.txt");
      for (offset = 0; offset < image_bytes; offset = offset + BEAT_BYTES) begin
        if (!axi.beat_written(offset)) unwritten = unwritten + 1;
        beat = axi.beat_at(offset);
        $fwrite(words_fd, "%08h\n%08h\n%08h\n%08h\n", beat[31:0], beat[63:32], beat[95:64],
                beat[127:96]);
      end
      $fclose(words_fd);
      if (unwritten != 0) fail("beats below SINK_WPTR never written");
    end
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "";
    if (!$value$plusargs("sync_per=%d", sync_per)) fail("no +sync_per");
    if (!$value$plusargs("time_base=%h", time_base)) fail("no +time_base");
    if (!$value$plusargs("cfg_hart0=%h", cfg_hart0)) fail("no +cfg_hart0");
    if (!$value$plusargs("cfg_hart1=%h", cfg_hart1)) fail("no +cfg_hart1");
    if (!$value$plusargs("cfg_data0=%h", cfg_data0)) fail("no +cfg_data0");
    if (!$value$plusargs("cfg_data1=%h", cfg_data1)) fail("no +cfg_data1");
    if (!$value$plusargs("last_cycle0=%d", last_cycle0)) fail("no +last_cycle0");
    if (!$value$plusargs("last_cycle1=%d", last_cycle1)) fail("no +last_cycle1");
    sink_axi = $test$plusargs("sink_axi");
    if (sink_axi && !$value$plusargs("error_burst=%d", error_burst)) fail("no +error_burst");
    time_binary = time_base;

    // RESETS
    // Both resets fall at 1 ps, so that the asynchronous resets see an
    // edge. The flops are checked before the first clock edge, where only
    // their reset pins can have set them, and again at the release.
    #1;
    rst_core_n   = 1'b0;
    rst_fabric_n = 1'b0;
    #(CORE_HALF_PS / 2);
    check_flops_in_reset;
    repeat (RESET_CYCLES) @(posedge clk_fabric);
    @(negedge clk_fabric);
    rst_fabric_n = 1'b1;
    @(negedge clk_core);
    rst_core_n = 1'b1;
    check_flops_at_release;
    repeat (4) @(posedge clk_fabric);
    if ((^{stall, trigger, pready, pslverr, awvalid, wvalid, bready}) === 1'bx)
      fail("control output unknown after the reset");
    if ((^prdata) === 1'bx) fail("PRDATA unknown after the reset");
    if ((^{awaddr, awlen, awsize, awburst, awid, awcache, awprot}) === 1'bx)
      fail("AXI AW payload unknown after the reset");
    if ((^{wstrb, wlast}) === 1'bx) fail("AXI WSTRB or WLAST unknown after the reset");
    checking = 1'b1;

    // BRING-UP
    apb_read(SBT_REG_ID, word);
    if (word !== SBT_RST_ID) fail("ID register differs from its reset value");
    apb_write(SBT_REG_HART_CFG, cfg_hart0);
    apb_write(SBT_REG_HART_CFG + SBT_REG_HART_CFG_STRIDE, cfg_hart1);
    // HART_DCFG keeps its reset value on a hart without data trace.
    if (cfg_data0 != 0) apb_write(SBT_REG_HART_DCFG, cfg_data0);
    if (cfg_data1 != 0) apb_write(SBT_REG_HART_DCFG + SBT_REG_HART_DCFG_STRIDE, cfg_data1);
    apb_write(SBT_REG_SYNC_PER, sync_per);
    apb_write(SBT_REG_HART_EN, HART_EN_ALL);
    if (sink_axi) begin
      apb_write(SBT_REG_SINK_BASE_LO, SINK_BASE[31:0]);
      apb_write(SBT_REG_SINK_BASE_HI, SINK_BASE[63:32]);
      apb_write(SBT_REG_SINK_SIZE_LO, SINK_SIZE);
      apb_write(SBT_REG_SINK_SIZE_HI, 0);
      axi.open_window(SINK_BASE, SINK_SIZE);
      axi.w_ready_percent = 70;
      axi.aw_ready_percent = 80;
      axi.min_latency = 100;
      axi.max_latency = 400;
      axi.error_burst = error_burst;
      axi.error_code = 2'b10;
      $display("AXI sink: burst %0d of the session will return SLVERR", error_burst);
      apb_write(SBT_REG_CTRL, CTRL_EN | CTRL_SINK_AXI);
    end else begin
      apb_write(SBT_REG_CTRL, CTRL_EN);
    end
    first_group = g_replay[0].replay.first_cycle;
    if (g_replay[1].replay.first_cycle < first_group) first_group = g_replay[1].replay.first_cycle;
    if (cycle + ENABLE_MARGIN >= first_group)
      fail("enable written too close to the first group of the drive logs");

    // REPLAY AND FLUSH
    last_group = last_cycle0 > last_cycle1 ? last_cycle0 : last_cycle1;
    wait (cycle > last_group);
    apb_write(SBT_REG_CTRL, CTRL_FLUSH);
    status = 0;
    polls  = 0;
    while (status[SBT_STATUS_IDLE_LSB] !== 1'b1 && polls < IDLE_POLLS) begin
      apb_read(SBT_REG_STATUS, status);
      polls = polls + 1;
    end
    if (status[SBT_STATUS_IDLE_LSB] !== 1'b1) fail("STATUS.IDLE not set after FLUSH");
    if (!g_replay[0].replay.finished || !g_replay[1].replay.finished)
      fail("records file not driven to its end");
    errors = errors + g_replay[0].replay.errors + g_replay[1].replay.errors;

    if (sink_axi) read_axi_sink;
    else read_buffer;
    errors = errors + sbt_tb_pkg::error_count;
    $display("%0d and %0d groups driven, %0d and %0d memory records, SINK_WPTR 0x%0h,",
             g_replay[0].replay.groups_driven, g_replay[1].replay.groups_driven,
             g_replay[0].replay.memory_driven, g_replay[1].replay.memory_driven, wptr,
             " %0d core cycles", cycle);
    if (errors == 0) $display("PASS: gate-level fabric simulation");
    else $display("FAIL: gate-level fabric simulation, %0d errors", errors);
    $finish;
  end

endmodule
