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
  localparam logic [63:0] SINK_BASE = 64'h0000_0008_0000_0000;
  localparam int BURST_BYTES = 256;

  // CLOCKS AND RESETS
  logic clk_core = 1'b0;
  logic clk_fabric = 1'b0;
  logic rst_core_n;
  logic rst_fabric_n;
  int core_half_ps = 833;
  int fabric_half_ps = 1250;

  always begin
    #(core_half_ps);
    clk_core = ~clk_core;
  end

  always begin
    #(fabric_half_ps);
    clk_fabric = ~clk_fabric;
  end

  always @(posedge clk_core) core_cycle++;

  // RETIRE PORTS
  logic [  4*HARTS-1:0] rt_valid;
  logic [ 64*4*HARTS-1:0] rt_start;
  logic [  4*4*HARTS-1:0] rt_count;
  logic [  6*4*HARTS-1:0] rt_size;
  logic [  4*4*HARTS-1:0] rt_kind;
  logic [  4*HARTS-1:0] rt_taken;
  logic [ 64*4*HARTS-1:0] rt_target;
  logic [  2*4*HARTS-1:0] rt_priv;
  logic [ 32*4*HARTS-1:0] rt_context;
  logic [  7*4*HARTS-1:0] rt_cause;
  logic [      HARTS-1:0] stall;
  logic [      HARTS-1:0] trigger;
  logic [           63:0] time_gray;
  logic [           63:0] time_binary;

  core_model cores[HARTS];
  bit plusargs_read;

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
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .rt_valid    (rt_valid),
      .rt_start    (rt_start),
      .rt_count    (rt_count),
      .rt_size     (rt_size),
      .rt_kind     (rt_kind),
      .rt_taken    (rt_taken),
      .rt_target   (rt_target),
      .rt_priv     (rt_priv),
      .rt_context  (rt_context),
      .rt_cause    (rt_cause),
      .stall       (stall),
      .trigger     (trigger),
      .time_gray   (time_gray),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .awvalid     (awvalid),
      .awready     (awready),
      .awaddr      (awaddr),
      .awlen       (awlen),
      .awsize      (awsize),
      .awburst     (awburst),
      .awid        (awid),
      .awcache     (awcache),
      .awprot      (awprot),
      .wvalid      (wvalid),
      .wready      (wready),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .wlast       (wlast),
      .bvalid      (bvalid),
      .bready      (bready),
      .bresp       (bresp),
      .bid         (bid)
  );

  sbt_tb_timebase timebase (
      .time_gray  (time_gray),
      .time_binary(time_binary)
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
      .clk    (clk_fabric),
      .rst_n  (rst_fabric_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awid   (awid),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .bid    (bid)
  );

  // The full buffer readback alone takes about 100,000 core cycles.
  sbt_tb_watchdog #(.DEFAULT_LIMIT(3000000)) watchdog (.clk(clk_core));

  // CONFIGURATION
  int seed = 1;
  string test = "all_programs";
  logic [31:0] hart_cfg[HARTS];
  int sync_per = 4096;
  int stall_limit = 1024;
  int ovf_space = 32;
  int max_records;
  logic [31:0] sink_size = 32'h0100_0000;
  bit random_weights = 1'b1;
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
        stall_run[h] = 0;
      end else begin
        if ($isunknown(stall[h])) fail($sformatf("hart %0d: stall unknown", h));
        if (trigger[h] !== 1'b0) fail($sformatf("hart %0d: trigger not low", h));
        if (stall[h] === 1'b1) begin
          stall_run[h]++;
          if (stall_run[h] == 1 && drop_legal_until[h] < 0) drop_legal_until[h] = longint'(core_cycle) + 8;
          if (hart_cfg[h][28] !== 1'b1) fail($sformatf("hart %0d: stall with STALL_EN clear", h));
          if (stall_run[h] > stall_limit)
            fail($sformatf("hart %0d: stall high for %0d cycles, limit %0d", h, stall_run[h],
                           stall_limit));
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

  task automatic reset_both();
    rst_core_n = 1'b0;
    rst_fabric_n = 1'b0;
    fabric_in_reset = 1'b1;
    core_cycles(6);
    #(1 + $urandom % 2000);
    rst_fabric_n = 1'b1;
    #(1 + $urandom % 2000);
    rst_core_n = 1'b1;
    fabric_cycles(4);
    fabric_in_reset = 1'b0;
    core_cycles(4);
  endtask

  // BRING-UP
  task automatic configure();
    logic [31:0] weights;
    apb.check(REG_ID, ID_VALUE);
    apb.write(REG_SINK_BASE_LO, SINK_BASE[31:0]);
    apb.write(REG_SINK_BASE_HI, SINK_BASE[63:32]);
    apb.write(REG_SINK_SIZE_LO, sink_size);
    apb.write(REG_SINK_SIZE_HI, 32'h0000_0000);
    for (int h = 0; h < HARTS; h++) apb.write(REG_HART_CFG + 17'(4 * h), hart_cfg[h]);
    apb.write(REG_SYNC_PER, 32'(sync_per));
    apb.write(REG_STALL_LIMIT, 32'(stall_limit));
    apb.write(REG_OVF_SPACE, 32'(ovf_space));
    weights = random_weights ? rng.next() : 32'h0;
    apb.write(REG_FUNNEL_WEIGHT, weights);
    for (int h = 0; h < HARTS; h++) apb.check(REG_HART_CFG + 17'(4 * h), hart_cfg[h]);
    apb.check(REG_FUNNEL_WEIGHT, weights);
  endtask

  task automatic start_session(bit wrap, logic [7:0] harts, bit system_memory = 1'b0);
    logic [31:0] ctrl;
    ctrl = CTRL_EN | (wrap ? CTRL_WRAP : 32'h0) | (system_memory ? CTRL_SINK_AXI : 32'h0);
    if (system_memory) axi.open_window(SINK_BASE, longint'(sink_size));
    apb.write(REG_HART_EN, {24'h0, harts});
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
    if (wptr % SEGMENT_BYTES != 0) fail($sformatf("SINK_WPTR 0x%08h is not a segment offset", wptr));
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
    note($sformatf("sink: WPTR 0x%05h, %0d bytes read, wrapped %0d, full %0d", wptr, image_bytes,
                   wrapped, full));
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
        fail($sformatf("segment at 0x%05h: sequence %0d after %0d", base, sequence_number,
                       previous_sequence));
      previous_sequence = sequence_number;

      for (int slot = 0; slot < data_frames; slot++) begin
        logic [3:0] code = index[4*slot+:4];
        int hart = int'(code[2:0]);
        int frame = base + 16 * slot;
        bit all_pad = 1'b1;
        for (int b = 0; b < frame_bytes; b++) if (image[frame+b] != 8'h00) all_pad = 1'b0;
        if (code[3] && image[frame] == 8'h00) begin
          if (!all_pad || code != 4'b1000)
            fail($sformatf("frame at 0x%05h: code %b starts with PAD but is no filler", frame,
                           code));
          continue;
        end
        if (hart >= HARTS) fail($sformatf("frame at 0x%05h: hart %0d", frame, hart));
        frames[hart]++;
        if (code[3]) begin
          if (image[frame][3:0] != 4'h5 || image[frame][7:4] == 4'd0 || image[frame][7:4] > 4'd5)
            fail($sformatf("entry frame at 0x%05h of hart %0d starts with 0x%02h", frame, hart,
                           image[frame]));
          entries[hart]++;
          since_entry[hart] = 0;
        end else if (since_entry[hart] >= 0) begin
          since_entry[hart]++;
          if (since_entry[hart] > longest_gap[hart]) longest_gap[hart] = since_entry[hart];
        end
      end
    end

    for (int h = 0; h < HARTS; h++) begin
      note($sformatf("sink: hart %0d has %0d frames, %0d entry points, longest run %0d", h,
                     frames[h], entries[h], longest_gap[h]));
      if (entry_gap_limit > 0 && frames[h] > 0) begin
        if (entries[h] == 0) fail($sformatf("hart %0d: no entry point in the sink", h));
        if (longest_gap[h] > entry_gap_limit)
          fail($sformatf("hart %0d: %0d frames without an entry point, limit %0d", h,
                         longest_gap[h], entry_gap_limit));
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
    note($sformatf("AXI sink: WPTR 0x%05h IPTR 0x%05h ERR %0d ERR_ADDR 0x%h WRAPPED %0d FULL %0d",
                   axi_wptr, axi_iptr, sink_error, error_address, wrapped, full));
    note($sformatf("AXI sink: %0d bursts, %0d responses, %0d OKAY before an error, %0d errors, %0d outstanding at most",
                   axi.aw_count, axi.responses, axi.ok_prefix, axi.errors_sent,
                   axi.outstanding_high));

    if (longint'(axi_wptr) != expected_wptr)
      fail($sformatf("SINK_WPTR 0x%05h, expected 0x%05h after %0d OKAY responses", axi_wptr,
                     expected_wptr, axi.ok_prefix));
    if (longint'(axi_iptr) != expected_iptr)
      fail($sformatf("SINK_IPTR 0x%05h, expected 0x%05h after %0d bursts", axi_iptr,
                     expected_iptr, axi.aw_count));
    if (sink_error != axi.error_seen)
      fail($sformatf("STATUS.ERR %0d after %0d error responses", sink_error, axi.errors_sent));
    if (axi.error_seen && error_address != axi.first_error_address)
      fail($sformatf("ERR_ADDR 0x%h, first failing burst at 0x%h", error_address,
                     axi.first_error_address));
    if (wrapped != expected_wrapped)
      fail($sformatf("STATUS.WRAPPED %0d after %0d OKAY bursts in a window of 0x%h", wrapped,
                     axi.ok_prefix, sink_size));
    if (full != expected_full)
      fail($sformatf("STATUS.FULL %0d after %0d bursts in a window of 0x%h", full, axi.aw_count,
                     sink_size));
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
      fail($sformatf("%s: %0d beats from offset 0x%05h were never written", name, unwritten,
                     offset));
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
  bit skip_compare;

  function automatic void add_model_checks(bit decode, bit cut = 1'b0);
    string wptr_arg = wrapped ? $sformatf(" --wptr %0d", wptr) : "";
    if (sink_stopped || full || cut) wptr_arg = {wptr_arg, " --full"};
    check_all_decided(HARTS);
    for (int h = 0; h < HARTS; h++) begin
      int coverage = COVER_NONE;
      cores[h].close_log();
      if (!cut && !full) coverage = (wrapped || drops[h] != 0) ? COVER_LAST : COVER_EXACT;
      if (decode && commits_path[h] != "" && admits[h] != 0)
        add_hart_checks(h, cfg_json[h], wptr_arg, elf_path[h], commits_path[h],
                        cores[h].session_skip, coverage, !skip_compare);
      else add_hart_checks(h, cfg_json[h], wptr_arg, "", "", 0, COVER_NONE, !skip_compare);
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

  task automatic test_flush_open_map();
    for (int h = 0; h < HARTS; h++)
      void'(cores[h].load_retire(retire_path[h], rng.between(300, 2500)));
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

  // Core-domain reset at a random phase in mid-traffic, a group in the first
  // cycle after it, and a flush while the core domain is held in reset.
  task automatic core_reset_pulse(bit flush_inside);
    bit idle;

    // Groups in flight at the ingress would be lost without a decision.
    hold_cores(1'b1);
    core_cycles(12);
    #(1 + $urandom % 1666);
    rst_core_n = 1'b0;
    core_in_reset = 1'b1;
    core_cycles(rng.between(3, 20));
    apb.check(REG_CTRL, CTRL_EN, CTRL_EN);
    if (flush_inside) begin
      apb.write(REG_CTRL, CTRL_FLUSH);
      apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, 4000, idle);
      apb.check(REG_CTRL, 32'h0, CTRL_FLUSH | CTRL_EN);
    end
    #(1 + $urandom % 1666);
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

  // Fabric-domain reset in mid-traffic, an APB transfer set up while the
  // domain leaves reset, and a new session afterwards.
  task automatic test_reset_fabric();
    logic [31:0] data;
    bit error;
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    core_cycles(rng.between(600, 1200));

    // The encoders ignore the retire lanes during the fabric reset.
    hold_cores(1'b1);
    core_cycles(12);
    #(1 + $urandom % 2500);
    rst_fabric_n = 1'b0;
    fabric_in_reset = 1'b1;
    fabric_reset_cycle = core_cycle;
    fabric_cycles(rng.between(3, 20));
    #(1 + $urandom % 2500);
    rst_fabric_n = 1'b1;
    apb.transfer(1'b0, REG_ID, '0, 4'h0, data, error);
    if (error || data !== ID_VALUE) fail($sformatf("ID read while leaving reset: 0x%08h", data));
    apb.check(REG_CTRL, 32'h0);
    apb.check(REG_HART_EN, 32'h0);
    apb.check(REG_STATUS, STATUS_IDLE, STATUS_IDLE | STATUS_FULL | STATUS_WRAPPED | STATUS_ERR);
    for (int h = 0; h < HARTS; h++) apb.check(REG_HART_CFG + 17'(4 * h), HART_CFG_RESET);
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
    apb.read_refused(17'h00048);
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

  task automatic test_backpressure(int slow_half_ps, int phases, int phase_cycles = 2500);
    load_programs(max_records);
    hold_cores(1'b1);
    configure();
    start_session(1'b1, 8'hff);
    hold_cores(1'b0);
    for (int phase = 0; phase < phases && !cores_finished(); phase++) begin
      fabric_speed(phase % 2 == 0 ? slow_half_ps : 1250);
      core_cycles(rng.between(phase_cycles / 3, phase_cycles));
    end
    fabric_speed(1250);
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
        fabric_speed(1250);
        break;
      end
      apb.write(REG_HART_EN, 32'hff & ~(32'h1 << hart));
      note($sformatf("hart %0d disabled during a drop", hart));
      fabric_speed(1250);
      core_cycles(1000);
      apb.write(REG_HART_EN, 32'hff);
      core_cycles(500);
    end

    fabric_speed(100000);
    wait_any_drop(20000, hart);
    if (hart < 0) fail("no drop before the final flush");
    else note($sformatf("flush while hart %0d drops", hart));
    apb.write(REG_CTRL, CTRL_FLUSH);
    fabric_speed(1250);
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
        fabric_speed(1250);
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
      note($sformatf("hart %0d: stall reached its limit %0d times, %0d drops", h,
                     stall_limit_hits[h], drops[h]));
    begin
      longint unsigned hits = 0;
      for (int h = 0; h < HARTS; h++) hits += stall_limit_hits[h];
      if (hits == 0) fail("no stall reached STALL_LIMIT");
    end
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
    note($sformatf("AXI: AWREADY %0d%%, WREADY %0d%%, responses after %0d to %0d cycles",
                   axi.aw_ready_percent, axi.w_ready_percent, axi.min_latency, axi.max_latency));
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

  task automatic test_axi_sink();
    start_axi_programs(32'h0010_0000);
    wait_cores_finished(200000);
    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    if (axi_iptr != axi_wptr) fail("SINK_IPTR differs from SINK_WPTR after the flush");
    if (sink_error || wrapped) fail("error or wrap in a session that should have neither");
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
      fail($sformatf("WPTR 0x%05h and IPTR 0x%05h after filling, expected SINK_SIZE 0x%05h",
                     axi_wptr, axi_iptr, sink_size));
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
      fail($sformatf("%0d OKAY responses before the error, expected %0d", axi.ok_prefix,
                     failing));
    if (error_address != SINK_BASE + axi.offset_of(failing))
      fail($sformatf("ERR_ADDR 0x%h, burst %0d is at 0x%h", error_address, failing,
                     SINK_BASE + axi.offset_of(failing)));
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
      fail($sformatf("%0d OKAY responses before the error, expected %0d", axi.ok_prefix,
                     axi.error_burst));

    first = floor_segment(longint'(axi_iptr) + longint'(SEGMENT_BYTES) - 1) % size;
    last = floor_segment(longint'(axi_wptr));
    note($sformatf("decoding window offsets 0x%05h up to 0x%05h", first, last));
    load_axi_image(first, (last + size - first) % size, "sink.bin");
    wrapped = 1'b1;
    wptr = 0;
    check_sink_structure();
    sink_stopped = 1'b1;

    // The model's compare takes a stopped sink only when it never wrapped.
    skip_compare = 1'b1;
    add_model_checks(1'b1, 1'b1);

    // The naive reading from SINK_WPTR
    load_axi_image(0, size, "buffer.bin");
    fd = $fopen({out_dir, "from_wptr.txt"}, "w");
    for (int h = 0; h < HARTS; h++)
      if (admits[h] != 0)
        $fwrite(fd, "model/sbt_model.py decode --elf %s --trace %sbuffer.bin --check %shart%0d.window --hart %0d --wptr %0d --full\n",
                elf_path[h], out_dir, out_dir, h, h, last);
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
    logic [31:0] count;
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
    start_cycle = core_cycle;
    start_fabric = axi.cycle;
    start_beats = axi.w_transfers;
    start_valid = axi.w_valid_cycles;
    hold_cores(1'b0);
    wait_cores_finished(cycles + 100000);

    core_ns = real'(core_cycle - start_cycle) * 2.0 * real'(core_half_ps) / 1000.0;
    fabric_cycles_run = real'(axi.cycle - start_fabric);
    utilization = real'(axi.w_transfers - start_beats) / fabric_cycles_run;
    valid_share = real'(axi.w_valid_cycles - start_valid) / fabric_cycles_run;
    gigabytes = real'(axi.w_transfers - start_beats) * 16.0 / core_ns;
    note($sformatf("bandwidth: %0d core cycles driven, %0.0f fabric cycles", core_cycle - start_cycle,
                   fabric_cycles_run));
    note($sformatf("bandwidth: W beats in %0.3f of fabric cycles, WVALID in %0.3f, %0.3f GB/s written",
                   utilization, valid_share, gigabytes));
    note($sformatf("bandwidth: %0d outstanding at most", axi.outstanding_high));

    hold_cores(1'b1);
    core_cycles(20);
    flush_session();
    read_axi_sink();
    for (int h = 0; h < HARTS; h++) begin
      apb.read(REG_OVF_COUNT + 17'(4 * h), count);
      if (count != 0 || drops[h] != 0 || ovf_marks[h] != 0)
        fail($sformatf("hart %0d: OVF_COUNT %0d, %0d groups dropped, %0d overflow markers", h,
                       count, drops[h], ovf_marks[h]));
    end
    add_model_checks(1'b0);

    for (int h = 0; h < HARTS; h++) begin
      string records_file = $sformatf("%shart%0d.%0d.rec", out_dir, h, session);
      string decisions_file = $sformatf("%shart%0d.%0d.dec", out_dir, h, session);
      string stream_file = $sformatf("%shart%0d.pkt", out_dir, h);
      add_check($sformatf("encode%0d", h), $sformatf(
                "model/sbt_model.py encode --records %s --decisions %s --cfg %s -o %s",
                records_file, decisions_file, cfg_json[h], stream_file));
      records = {records, " ", records_file};
      streams = {streams, " ", stream_file};
    end
    add_check("rate", $sformatf(
              "dv/tb/common/stream_rate.py --core-mhz %0.1f --min-rate 0.95 --records%s --streams%s",
              1.0e6 / (2.0 * real'(core_half_ps)), records, streams));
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
    for (int h = 0; h < HARTS; h++) begin
      hart_cfg[h] = HART_CFG_RESET;
      void'($value$plusargs($sformatf("cfg_hart%0d=%%h", h), hart_cfg[h]));
      void'($value$plusargs($sformatf("retire%0d=%%s", h), retire_path[h]));
      void'($value$plusargs($sformatf("elf%0d=%%s", h), elf_path[h]));
      void'($value$plusargs($sformatf("commits%0d=%%s", h), commits_path[h]));
      void'($value$plusargs($sformatf("cfg_json%0d=%%s", h), cfg_json[h]));
      if (cfg_json[h] == "") fail($sformatf("no +cfg_json%0d for the model check", h));
    end
    test_name = test;
    rng = new(64'(seed));
    plusargs_read = 1'b1;
    apb = new(apb_bus);
    if (max_records == 0 && test != "wrap_decode" && test != "stop_on_full" &&
        test != "trap_storm_entry")
      max_records = 4000;

    // Both resets fall at 1 ps, so that the asynchronous resets see an edge.
    rst_core_n = 1'b1;
    rst_fabric_n = 1'b1;
    #1;
    rst_core_n = 1'b0;
    rst_fabric_n = 1'b0;
    for (int h = 0; h < HARTS; h++) begin
      synth[h] = new(rng, 64'h0000_0000_8000_0000 + 64'(h) * 64'h0010_0000, 0, 32'(16 * h + 1));
      cores[h].bubble_percent = rng.between(5, 40);
      cores[h].hold = 1'b1;
      fork
        automatic int hart = h;
        cores[hart].run();
      join_none
    end
    reset_both();

    case (test)
      "all_programs", "sv39_upper": test_programs(max_records);
      "bmap_straddle": test_synthetic(1'b0);
      "largest_group": test_synthetic(1'b1);
      "enable_midloop": test_enable_midloop();
      "flush_open_map": test_flush_open_map();
      "wrap_decode": test_wrap_decode();
      "stop_on_full": test_stop_on_full();
      "reset_core": test_reset_core();
      "reset_fabric": test_reset_fabric();
      "cfg_while_enabled": test_cfg_while_enabled();
      "sink_backpressure": test_backpressure(6000, 8);
      "overflow_in_sync", "overflow_open_map": begin
        test_backpressure(100000, 8, 8000);
        require_drops(test);
      end
      "disable_during_drop": test_disable_during_drop();
      "stall_limit": test_stall_limit();
      "trap_storm_entry": begin
        entry_gap_limit = ((sync_per + 60) * 33) / 16 + 2;
        test_programs(max_records);
        if (!wrapped) fail("buffer did not wrap");
      end
      "flush_sequence": test_flush_sequence();
      "axi_sink": test_axi_sink();
      "axi_stop_on_full": test_axi_stop_on_full();
      "axi_wrap_decode": test_axi_wrap_decode();
      "axi_error_disable": test_axi_error_disable();
      "axi_wrap_error": test_axi_wrap_error();
      "bandwidth_axi": test_bandwidth_axi(24000);
      default: fail($sformatf("unknown test %s", test));
    endcase

    close_checks();
    report_and_finish();
  end

endmodule
