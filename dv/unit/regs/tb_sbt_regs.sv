`timescale 1ns / 1ps

module tb_sbt_regs;

  parameter int NUM_HARTS = 8;
  localparam int BUF_BYTES = 65536;
  localparam int MAX_HARTS = 8;

  // REGISTER MAP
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
  localparam logic [16:0] REG_TRIG_STATUS = 17'h048;
  localparam logic [16:0] WINDOW = 17'h10000;
  localparam logic [16:0] REG_HART_CFG = 17'h100;
  localparam logic [16:0] REG_HART_DCFG = 17'h120;
  localparam logic [16:0] REG_CMP = 17'h200;
  localparam int CMP_STRIDE = 64;
  localparam int CMP_WORDS = 13;  // 0x200 to 0x230 of each hart
  localparam int CMP_CTRL_INDEX = 12;
  localparam logic [31:0] CMP_CTRL_MASK = 32'h0000_ffff;
  localparam logic [31:0] CTRL_EN = 32'h1;
  localparam logic [31:0] CTRL_FLUSH = 32'h8;
  localparam logic [31:0] STATUS_IDLE = 32'h1;
  localparam logic [31:0] ID_VALUE = 32'h5b7e_0100;
  localparam logic [31:0] HART_CFG_RESET = 32'h0f00_1040;
  localparam logic [31:0] HART_CFG_OTHER = 32'h0f10_8827;  // VA 39, BMAP 16, JTC 4, RAS 4
  localparam logic [31:0] HART_DCFG_MASK = 32'h0000_007f;

  // DUT SIGNALS
  logic                     clk_fabric = 1'b0;
  logic                     rst_fabric_n = 1'b0;
  logic [             16:0] paddr = '0;
  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic [             31:0] pwdata = '0;
  logic [              3:0] pstrb = '0;
  logic [             31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic [ 29*NUM_HARTS-1:0] cfg_hart;
  logic [  7*NUM_HARTS-1:0] cfg_data;
  logic [             16:0] cfg_sync_per;
  logic [             15:0] cfg_stall_limit;
  logic [              7:0] cfg_ovf_space;
  logic [256*NUM_HARTS-1:0] cfg_cmp_addr;
  logic [ 64*NUM_HARTS-1:0] cfg_ctx_value;
  logic [ 64*NUM_HARTS-1:0] cfg_ctx_mask;
  logic [ 16*NUM_HARTS-1:0] cfg_cmp_ctrl;
  logic [    NUM_HARTS-1:0] trig_pulse = '0;
  logic [    NUM_HARTS-1:0] hart_enable;
  logic [    NUM_HARTS-1:0] hart_done;
  logic [ 32*NUM_HARTS-1:0] ovf_count = '0;
  logic                     session_start;
  logic                     session_axi;
  logic                     session_wrap;
  logic                     fun_flush;
  logic [  4*NUM_HARTS-1:0] fun_weights;
  logic                     fun_idle = 1'b1;
  logic                     win_req;
  logic                     win_ack = 1'b0;
  logic [             63:0] sink_base;
  logic [             63:0] sink_size;

  sbt_regs #(
      .NUM_HARTS(NUM_HARTS),
      .BUF_BYTES(BUF_BYTES)
  ) dut (
      .clk_fabric     (clk_fabric),
      .rst_fabric_n   (rst_fabric_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .cfg_hart       (cfg_hart),
      .cfg_data       (cfg_data),
      .cfg_sync_per   (cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space  (cfg_ovf_space),
      .cfg_cmp_addr   (cfg_cmp_addr),
      .cfg_ctx_value  (cfg_ctx_value),
      .cfg_ctx_mask   (cfg_ctx_mask),
      .cfg_cmp_ctrl   (cfg_cmp_ctrl),
      .trig_pulse     (trig_pulse),
      .hart_enable    (hart_enable),
      .hart_done      (hart_done),
      .ovf_count      (ovf_count),
      .session_start  (session_start),
      .session_axi    (session_axi),
      .session_wrap   (session_wrap),
      .fun_flush      (fun_flush),
      .fun_weights    (fun_weights),
      .fun_idle       (fun_idle),
      .sink_full      (1'b0),
      .sink_wrapped   (1'b0),
      .sink_wptr      (64'h0),
      .sink_err       (1'b0),
      .sink_iptr      (64'h0),
      .err_addr       (64'h0),
      .sink_idle      (1'b1),
      .sink_base      (sink_base),
      .sink_size      (sink_size),
      .win_req        (win_req),
      .win_ack        (win_ack),
      .win_data       (32'h0)
  );

  always #1.25 clk_fabric = ~clk_fabric;

  // BUFFER WINDOW
  always @(posedge clk_fabric) win_ack <= win_req & ~win_ack;

  // HART DRAIN MODEL
  // A hart reports done while it is not enabled and has drained. After its
  // enable falls it drains for drain_cycles, or until drain_hold is released.
  logic [NUM_HARTS-1:0] drain_hold = '0;
  int unsigned drain_cycles = 6;
  int unsigned drain_left[NUM_HARTS];
  logic [NUM_HARTS-1:0] done_model = '1;

  always @(posedge clk_fabric) begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (hart_enable[h]) begin
        done_model[h] <= 1'b0;
        drain_left[h] = drain_cycles;
      end else if (drain_left[h] != 0) begin
        drain_left[h] = drain_left[h] - 1;
      end else if (!drain_hold[h]) begin
        done_model[h] <= 1'b1;
      end
    end
  end

  assign hart_done = done_model;

  // EXPECTED STATE
  logic [31:0] exp_cmp[NUM_HARTS][CMP_WORDS];
  logic [31:0] exp_dcfg[NUM_HARTS];
  logic [NUM_HARTS-1:0] exp_trig;
  int unsigned errors = 0;
  int unsigned transfers = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic logic [16:0] cmp_addr(int hart, int index);
    return REG_CMP + 17'(CMP_STRIDE * hart + 4 * index);
  endfunction

  function automatic string cmp_name(int hart, int index);
    string names[CMP_WORDS] = '{
        "CMP_ADDR0_LO",
        "CMP_ADDR0_HI",
        "CMP_ADDR1_LO",
        "CMP_ADDR1_HI",
        "CMP_ADDR2_LO",
        "CMP_ADDR2_HI",
        "CMP_ADDR3_LO",
        "CMP_ADDR3_HI",
        "CMP_CTX0_VALUE",
        "CMP_CTX0_MASK",
        "CMP_CTX1_VALUE",
        "CMP_CTX1_MASK",
        "CMP_CTRL"
    };
    return $sformatf("%s[%0d]", names[index], hart);
  endfunction

  function automatic logic [31:0] word_mask(int index);
    return index == CMP_CTRL_INDEX ? CMP_CTRL_MASK : 32'hffff_ffff;
  endfunction

  // A CMP_CTRL value is refused when a pair in a range mode gives its high
  // comparator an action.
  function automatic bit ctrl_refused(logic [31:0] value);
    return (value[13:12] != 2'd0 && value[3:2] != 2'd0) ||
        (value[15:14] != 2'd0 && value[7:6] != 2'd0);
  endfunction

  // HART_DCFG takes any MODE and a TABLE of 0, 4, 8 or 16 entries.
  function automatic bit dcfg_refused(logic [31:0] value);
    return !(value[6:2] inside {5'd0, 5'd4, 5'd8, 5'd16});
  endfunction

  function automatic logic [31:0] random_dcfg();
    logic [31:0] value;
    value = $urandom;
    value[6:2] = 5'(4 << $urandom_range(0, 2)) & {5{$urandom_range(0, 3) != 0}};
    return value;
  endfunction

  function automatic logic [31:0] random_ctrl();
    logic [31:0] value;
    do value = $urandom; while (ctrl_refused(value));
    return value;
  endfunction

  // APB
  // Signals change on the falling edge. A pulse vector can be applied in the
  // access cycle, which is the cycle the transfer takes effect.
  task automatic transfer(input bit write, input logic [16:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                          input logic [NUM_HARTS-1:0] access_pulse = '0);
    int waited = 0;
    @(negedge clk_fabric);
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk_fabric);
    penable = 1'b1;
    trig_pulse = access_pulse;
    #0.1;
    if (!pready) fail($sformatf("register transfer at 0x%05h waits", addr));
    while (!pready && waited < 16) begin
      @(negedge clk_fabric);
      trig_pulse = '0;
      #0.1;
      waited++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk_fabric);
    psel = 1'b0;
    penable = 1'b0;
    trig_pulse = '0;
    transfers++;
  endtask

  task automatic write_ok(logic [16:0] addr, logic [31:0] data, string what,
                          logic [NUM_HARTS-1:0] access_pulse = '0);
    logic [31:0] rdata;
    bit error;
    transfer(1'b1, addr, data, 4'hf, rdata, error, access_pulse);
    if (error) fail($sformatf("write of %s (0x%05h) refused", what, addr));
  endtask

  task automatic write_refused(logic [16:0] addr, logic [31:0] data, string what,
                               logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    bit error;
    transfer(1'b1, addr, data, strb, rdata, error);
    if (!error) fail($sformatf("write of %s (0x%05h) accepted", what, addr));
  endtask

  task automatic read_check(logic [16:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    bit error;
    transfer(1'b0, addr, '0, 4'h0, rdata, error);
    if (error) fail($sformatf("read of %s (0x%05h) refused", what, addr));
    else if (rdata !== expected)
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", what, rdata, expected));
  endtask

  task automatic read_refused(logic [16:0] addr, string what);
    logic [31:0] rdata;
    bit error;
    transfer(1'b0, addr, '0, 4'h0, rdata, error);
    if (!error) fail($sformatf("read of %s (0x%05h) accepted", what, addr));
    if (rdata !== 32'h0) fail($sformatf("refused read of %s returns 0x%08h", what, rdata));
  endtask

  // CHECKS
  task automatic check_outputs(string when);
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int i = 0; i < 4; i++) begin
        if (cfg_cmp_addr[h*256+i*64+:64] !== {exp_cmp[h][2*i+1], exp_cmp[h][2*i]})
          fail($sformatf(
               "%s: cfg_cmp_addr of hart %0d comparator %0d is 0x%016h",
               when,
               h,
               i,
               cfg_cmp_addr[h*256+i*64+:64]
               ));
      end
      for (int j = 0; j < 2; j++) begin
        if (cfg_ctx_value[h*64+j*32+:32] !== exp_cmp[h][8+2*j])
          fail($sformatf("%s: cfg_ctx_value of hart %0d comparator %0d", when, h, j));
        if (cfg_ctx_mask[h*64+j*32+:32] !== exp_cmp[h][9+2*j])
          fail($sformatf("%s: cfg_ctx_mask of hart %0d comparator %0d", when, h, j));
      end
      if (cfg_cmp_ctrl[h*16+:16] !== exp_cmp[h][CMP_CTRL_INDEX][15:0])
        fail($sformatf("%s: cfg_cmp_ctrl of hart %0d is 0x%04h", when, h, cfg_cmp_ctrl[h*16+:16]));
      if (cfg_data[h*7+:7] !== exp_dcfg[h][6:0])
        fail($sformatf("%s: cfg_data of hart %0d is 0x%02h", when, h, cfg_data[h*7+:7]));
    end
  endtask

  task automatic check_all_reads(string when);
    for (int h = 0; h < NUM_HARTS; h++)
      for (int i = 0; i < CMP_WORDS; i++)
        read_check(cmp_addr(h, i), exp_cmp[h][i], $sformatf("%s %s", when, cmp_name(h, i)));
    read_check(REG_TRIG_STATUS, 32'(exp_trig), $sformatf("%s TRIG_STATUS", when));
    for (int h = 0; h < NUM_HARTS; h++)
      read_check(REG_HART_DCFG + 17'(4 * h), exp_dcfg[h], $sformatf("%s HART_DCFG[%0d]", when, h));
  endtask

  function automatic void expect_reset();
    for (int h = 0; h < NUM_HARTS; h++) for (int i = 0; i < CMP_WORDS; i++) exp_cmp[h][i] = '0;
    for (int h = 0; h < NUM_HARTS; h++) exp_dcfg[h] = '0;
    exp_trig = '0;
  endfunction

  task automatic fabric_reset();
    @(negedge clk_fabric);
    rst_fabric_n = 1'b0;
    repeat ($urandom_range(1, 4)) @(negedge clk_fabric);
    rst_fabric_n = 1'b1;
    expect_reset();
  endtask

  task automatic write_all_random(int hart);
    for (int i = 0; i < CMP_WORDS; i++) begin
      logic [31:0] value;
      value = i == CMP_CTRL_INDEX ? random_ctrl() : $urandom;
      write_ok(cmp_addr(hart, i), value, cmp_name(hart, i));
      exp_cmp[hart][i] = value & word_mask(i);
    end
    write_dcfg(hart, random_dcfg(), "");
  endtask

  task automatic write_dcfg(int hart, logic [31:0] value, string why);
    write_ok(REG_HART_DCFG + 17'(4 * hart), value, $sformatf("HART_DCFG[%0d] %s", hart, why));
    exp_dcfg[hart] = value & HART_DCFG_MASK;
  endtask

  task automatic pulse(logic [NUM_HARTS-1:0] bits);
    @(negedge clk_fabric);
    trig_pulse = bits;
    @(negedge clk_fabric);
    trig_pulse = '0;
    exp_trig   = exp_trig | bits;
  endtask

  // TESTS
  task automatic test_reset_values();
    read_check(REG_ID, ID_VALUE, "ID");
    read_config(config_reset(), "power-up");
    check_all_reads("reset");
    check_outputs("reset");
  endtask

  task automatic test_unmapped();
    // Words past CMP_CTRL in every block, and every word of absent harts
    for (int h = 0; h < MAX_HARTS; h++) begin
      for (int i = 0; i < CMP_STRIDE / 4; i++) begin
        if (h < NUM_HARTS && i < CMP_WORDS) continue;
        read_refused(cmp_addr(h, i), $sformatf("unmapped comparator word %0d of hart %0d", i, h));
        write_refused(cmp_addr(h, i), $urandom, $sformatf(
                      "unmapped comparator word %0d of hart %0d", i, h));
      end
    end
    for (int h = NUM_HARTS; h < MAX_HARTS; h++) begin
      read_refused(REG_HART_DCFG + 17'(4 * h), $sformatf("HART_DCFG of absent hart %0d", h));
      write_refused(REG_HART_DCFG + 17'(4 * h), 32'h1, $sformatf("HART_DCFG of absent hart %0d", h
                    ));
    end
    read_refused(17'h0004c, "word after TRIG_STATUS");
    read_refused(17'h001fc, "word below the comparators");
    read_refused(17'h00400, "word above the comparators");

    // Bits 1:0 not zero and partial strobes
    for (int h = 0; h < NUM_HARTS; h++) begin
      int i = $urandom_range(0, CMP_WORDS - 1);
      for (int offset = 1; offset < 4; offset++) begin
        read_refused(cmp_addr(h, i) + 17'(offset), $sformatf("misaligned %s", cmp_name(h, i)));
        write_refused(cmp_addr(h, i) + 17'(offset), $urandom, $sformatf(
                      "misaligned %s", cmp_name(h, i)));
      end
      write_refused(cmp_addr(h, i), i == CMP_CTRL_INDEX ? random_ctrl() : $urandom, $sformatf(
                    "%s with strobe 0111", cmp_name(h, i)), 4'b0111);
      write_refused(cmp_addr(h, i), i == CMP_CTRL_INDEX ? random_ctrl() : $urandom, $sformatf(
                    "%s with strobe 1000", cmp_name(h, i)), 4'b1000);
    end
    pulse('1);
    write_refused(REG_TRIG_STATUS, '1, "TRIG_STATUS with strobe 0001", 4'b0001);
    write_refused(REG_TRIG_STATUS + 17'h2, '1, "misaligned TRIG_STATUS");
    check_all_reads("after refusals");
    check_outputs("after refusals");
  endtask

  task automatic test_read_back();
    for (int h = 0; h < NUM_HARTS; h++) write_all_random(h);
    check_all_reads("read back");
    check_outputs("read back");

    // CMP_CTRL keeps bits 15:0 only
    for (int h = 0; h < NUM_HARTS; h++) begin
      logic [31:0] value;
      value = random_ctrl() | 32'hffff_0000;
      write_ok(cmp_addr(h, CMP_CTRL_INDEX), value, cmp_name(h, CMP_CTRL_INDEX));
      exp_cmp[h][CMP_CTRL_INDEX] = value & CMP_CTRL_MASK;
      read_check(cmp_addr(h, CMP_CTRL_INDEX), exp_cmp[h][CMP_CTRL_INDEX], cmp_name(h, CMP_CTRL_INDEX
                 ));
    end
    check_outputs("upper CMP_CTRL bits");
  endtask

  // Every CMP_CTRL code on one hart, a sample on the others.
  task automatic test_ctrl_codes();
    int hart;
    int refused = 0;
    hart = $urandom_range(0, NUM_HARTS - 1);
    for (int code = 0; code < 65536; code++) begin
      logic [31:0] rdata;
      bit error;
      logic [31:0] value;
      value = {16'($urandom), 16'(code)};
      transfer(1'b1, cmp_addr(hart, CMP_CTRL_INDEX), value, 4'hf, rdata, error);
      if (error != ctrl_refused(value))
        fail($sformatf("CMP_CTRL 0x%04h %s", code, error ? "refused" : "accepted"));
      if (!ctrl_refused(value)) exp_cmp[hart][CMP_CTRL_INDEX] = value & CMP_CTRL_MASK;
      else refused++;
      if (cfg_cmp_ctrl[hart*16+:16] !== exp_cmp[hart][CMP_CTRL_INDEX][15:0])
        fail($sformatf("cfg_cmp_ctrl 0x%04h after code 0x%04h", cfg_cmp_ctrl[hart*16+:16], code));
      if (code % 4096 == 0)
        read_check(cmp_addr(hart, CMP_CTRL_INDEX), exp_cmp[hart][CMP_CTRL_INDEX], cmp_name(
                   hart, CMP_CTRL_INDEX));
    end
    // A pair accepts 7 of its 16 combinations of mode and high action, and
    // the other eight bits are free.
    if (refused != 65536 - 7 * 7 * 256) fail($sformatf("%0d CMP_CTRL codes refused", refused));
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int n = 0; n < 64; n++) begin
        logic [31:0] value;
        value = $urandom;
        if (ctrl_refused(value)) begin
          write_refused(cmp_addr(h, CMP_CTRL_INDEX), value, cmp_name(h, CMP_CTRL_INDEX));
        end else begin
          write_ok(cmp_addr(h, CMP_CTRL_INDEX), value, cmp_name(h, CMP_CTRL_INDEX));
          exp_cmp[h][CMP_CTRL_INDEX] = value & CMP_CTRL_MASK;
        end
      end
    end
    check_all_reads("CMP_CTRL codes");
    check_outputs("CMP_CTRL codes");
  endtask

  // Every comparator word of a hart, and its HART_CFG, while it is locked.
  task automatic expect_locked(int hart, string why);
    for (int i = 0; i < CMP_WORDS; i++)
      write_refused(cmp_addr(hart, i), i == CMP_CTRL_INDEX ? random_ctrl() : ~exp_cmp[hart][i],
                    $sformatf("%s %s", cmp_name(hart, i), why));
    write_refused(REG_HART_CFG + 17'(4 * hart), HART_CFG_OTHER, $sformatf(
                  "HART_CFG[%0d] %s", hart, why));
    write_refused(REG_HART_DCFG + 17'(4 * hart), exp_dcfg[hart] ^ 32'h3, $sformatf(
                  "HART_DCFG[%0d] %s", hart, why));
  endtask

  task automatic expect_open(int hart, string why);
    for (int i = 0; i < CMP_WORDS; i++) begin
      logic [31:0] value;
      value = i == CMP_CTRL_INDEX ? random_ctrl() : $urandom;
      write_ok(cmp_addr(hart, i), value, $sformatf("%s %s", cmp_name(hart, i), why));
      exp_cmp[hart][i] = value & word_mask(i);
    end
    write_dcfg(hart, random_dcfg(), why);
  endtask

  // The hart and, past two harts, the one two above it
  function automatic logic [NUM_HARTS-1:0] hart_pair(int hart);
    logic [NUM_HARTS-1:0] harts = NUM_HARTS'(1) << hart;
    if (NUM_HARTS > 2) harts[(hart+2)%NUM_HARTS] = 1'b1;
    return harts;
  endfunction

  task automatic test_locks();
    int hart;
    logic [NUM_HARTS-1:0] enabled;
    hart = $urandom_range(0, NUM_HARTS - 1);
    enabled = hart_pair(hart);

    // Enabled harts refuse, the others accept.
    write_ok(REG_HART_EN, 32'(enabled), "HART_EN");
    write_ok(REG_CTRL, CTRL_EN, "CTRL.EN");
    repeat (4) @(negedge clk_fabric);
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (enabled[h]) expect_locked(h, "while enabled");
      else expect_open(h, "while another hart is enabled");
    end
    pulse(enabled);
    write_ok(REG_TRIG_STATUS, 32'(enabled), "TRIG_STATUS while enabled");
    exp_trig = exp_trig & ~enabled;
    check_all_reads("enabled");

    // A hart whose enable fell stays locked until it has drained.
    drain_hold[hart] = 1'b1;
    write_ok(REG_HART_EN, 32'(enabled) & ~(32'(1) << hart), "HART_EN");
    repeat (16) @(negedge clk_fabric);
    expect_locked(hart, "while draining");
    drain_hold[hart] = 1'b0;
    repeat (4) @(negedge clk_fabric);
    expect_open(hart, "after the drain");
    write_ok(REG_HART_CFG + 17'(4 * hart), HART_CFG_OTHER, "HART_CFG after the drain");
    read_check(REG_HART_CFG + 17'(4 * hart), HART_CFG_OTHER, "HART_CFG after the drain");

    // Every hart is locked while a flush is in progress.
    fun_idle = 1'b0;
    write_ok(REG_CTRL, CTRL_FLUSH, "CTRL.FLUSH");
    repeat (20) @(negedge clk_fabric);
    for (int h = 0; h < NUM_HARTS; h++) expect_locked(h, "during a flush");
    pulse('1);
    write_ok(REG_TRIG_STATUS, 32'hffff_ffff, "TRIG_STATUS during a flush");
    exp_trig = '0;
    fun_idle = 1'b1;
    repeat (8) @(negedge clk_fabric);
    read_check(REG_CTRL, 32'h0, "CTRL after the flush");
    for (int h = 0; h < NUM_HARTS; h++) expect_open(h, "after the flush");
    write_ok(REG_HART_EN, 32'h0, "HART_EN");
    check_all_reads("locks");
    check_outputs("locks");
  endtask

  // CTRL WRITES WITH FLUSH CLEAR
  // The specification refuses a CTRL write that sets EN from 0 while
  // STATUS.IDLE is 0 or a flush is in progress, or with SINK_AXI set and a
  // sink size of 0, and a write with EN set while EN is set that changes
  // SINK_AXI or WRAP. A write with EN clear is never refused for its value.
  // ctrl holds EN, SINK_AXI and WRAP of CTRL before the write.
  function automatic bit ctrl_write_refused(logic [2:0] value, logic [2:0] ctrl, bit idle,
                                            bit flushing, bit size_zero);
    if (!value[0]) return 1'b0;
    if (ctrl[0]) return value[2:1] != ctrl[2:1];
    return !idle || flushing || (value[1] && size_zero);
  endfunction

  task automatic ctrl_write(logic [31:0] value, bit refused, string when);
    logic [31:0] rdata;
    bit error;
    transfer(1'b1, REG_CTRL, value, 4'hf, rdata, error);
    if (error && !refused) fail($sformatf("%s: CTRL write of 0x%01h refused", when, value));
    if (!error && refused) fail($sformatf("%s: CTRL write of 0x%01h accepted", when, value));
  endtask

  // Long enough for every hart to drain and a flush to finish once nothing
  // holds it open.
  task automatic ctrl_settle();
    repeat (16) @(negedge clk_fabric);
  endtask

  // Disabled, idle and drained, with SINK_AXI and WRAP given by cfg. The
  // caller leaves EN clear and no flush held open.
  task automatic ctrl_disabled(logic [1:0] cfg, string when);
    ctrl_write({29'h0, cfg, 1'b0}, 1'b0, $sformatf("%s: set up", when));
    read_check(REG_CTRL, {29'h0, cfg, 1'b0}, $sformatf("%s: CTRL set up", when));
    read_check(REG_STATUS, STATUS_IDLE, $sformatf("%s: STATUS set up", when));
  endtask

  // Enabled with session cfg: a session started from the disabled state,
  // with the harts of harts enabled.
  task automatic ctrl_enabled(logic [1:0] cfg, logic [NUM_HARTS-1:0] harts, string when);
    ctrl_write({29'h0, cfg, 1'b1}, 1'b0, $sformatf("%s: start", when));
    repeat (4) @(negedge clk_fabric);
    read_check(REG_CTRL, {29'h0, cfg, 1'b1}, $sformatf("%s: CTRL set up", when));
    read_check(REG_STATUS, harts == '0 ? STATUS_IDLE : 32'h0, $sformatf("%s: STATUS set up", when));
    if (hart_enable !== harts) fail($sformatf("%s: hart_enable 0x%02h", when, hart_enable));
  endtask

  // Disabled and idle, with a sink size that is not 0 (in the low half,
  // then in the high half only), then 0. Each write starts from each value
  // of SINK_AXI and WRAP.
  task automatic ctrl_disabled_writes();
    logic [63:0] sizes[3] = '{64'h1000, 64'h1_0000_0000, 64'h0};
    foreach (sizes[k]) begin
      write_ok(REG_SINK_SIZE_LO, sizes[k][31:0], "SINK_SIZE_LO");
      write_ok(REG_SINK_SIZE_HI, sizes[k][63:32], "SINK_SIZE_HI");
      for (int p = 0; p < 4; p++) begin
        for (int v = 0; v < 8; v++) begin
          logic [2:0] value = 3'(v);
          logic [2:0] prior = {2'(p), 1'b0};
          bit refused;
          string when;
          when = $sformatf("disabled, sink size 0x%0h, CTRL 0x%01h, write 0x%01h", sizes[k], prior,
                           value);
          ctrl_disabled(prior[2:1], when);
          refused = ctrl_write_refused(value, prior, 1'b1, 1'b0, sizes[k] == 64'h0);
          ctrl_write(32'(value), refused, when);
          read_check(REG_CTRL, 32'(refused ? prior : value), $sformatf("%s: CTRL", when));
          read_check(REG_STATUS, STATUS_IDLE, $sformatf("%s: STATUS", when));
          if (!refused && value[0]) begin
            // The write started a session; end it.
            ctrl_write(32'h0, 1'b0, $sformatf("%s: end", when));
            ctrl_settle();
            read_check(REG_CTRL, 32'(value & 3'b110), $sformatf("%s: CTRL after the end", when));
          end
        end
      end
    end
    write_ok(REG_SINK_SIZE_LO, 32'h1000, "SINK_SIZE_LO");
    write_ok(REG_SINK_SIZE_HI, 32'h0, "SINK_SIZE_HI");
    read_check(REG_SINK_SIZE_LO, 32'h1000, "SINK_SIZE_LO restored");
    read_check(REG_SINK_SIZE_HI, 32'h0, "SINK_SIZE_HI restored");
  endtask

  // Disabled while a flush is in progress. The flush is held open either by
  // the funnel (a FLUSH write while it is not idle) or by a hart that has
  // not drained (the end of a session of an enabled hart).
  task automatic ctrl_flushing_writes(logic [NUM_HARTS-1:0] harts);
    for (int way = 0; way < 2; way++) begin
      for (int p = 0; p < 4; p++) begin
        for (int v = 0; v < 8; v++) begin
          logic [2:0] value = 3'(v);
          logic [2:0] prior = {2'(p), 1'b0};
          bit refused;
          string how;
          string when;
          if (way == 0) how = "funnel busy";
          else how = "hart draining";
          when = $sformatf("flushing (%s), CTRL 0x%01h, write 0x%01h", how, prior, value);
          if (way == 0) begin
            write_ok(REG_HART_EN, 32'h0, "HART_EN");
            ctrl_disabled(prior[2:1], when);
            fun_idle = 1'b0;
            ctrl_write(CTRL_FLUSH | 32'(prior), 1'b0, $sformatf("%s: FLUSH", when));
          end else begin
            write_ok(REG_HART_EN, 32'(harts), "HART_EN");
            ctrl_enabled(prior[2:1], harts, when);
            drain_hold = harts;
            ctrl_write(32'(prior), 1'b0, $sformatf("%s: end", when));
          end
          repeat (4) @(negedge clk_fabric);
          read_check(REG_CTRL, CTRL_FLUSH | 32'(prior), $sformatf("%s: CTRL set up", when));
          read_check(REG_STATUS, 32'h0, $sformatf("%s: STATUS set up", when));
          refused = ctrl_write_refused(value, prior, 1'b0, 1'b1, 1'b0);
          ctrl_write(32'(value), refused, when);
          read_check(REG_CTRL, CTRL_FLUSH | 32'(refused ? prior : value), $sformatf("%s: CTRL", when
                     ));
          read_check(REG_STATUS, 32'h0, $sformatf("%s: STATUS", when));
          if (hart_enable !== '0) fail($sformatf("%s: hart_enable 0x%02h", when, hart_enable));
          fun_idle   = 1'b1;
          drain_hold = '0;
          ctrl_settle();
          read_check(REG_CTRL, 32'(refused ? prior : value), $sformatf(
                     "%s: CTRL after the flush", when));
          read_check(REG_STATUS, STATUS_IDLE, $sformatf("%s: STATUS after the flush", when));
        end
      end
    end
    write_ok(REG_HART_EN, 32'h0, "HART_EN");
  endtask

  // Enabled with the harts of harts enabled: none (STATUS.IDLE reads 1) or
  // some (it reads 0). Each write meets a session of each value of SINK_AXI
  // and WRAP, and each write that ends the session is held open by the
  // enabled harts, so that FLUSH reads 1.
  task automatic ctrl_enabled_writes(logic [NUM_HARTS-1:0] harts);
    write_ok(REG_HART_EN, 32'(harts), "HART_EN");
    for (int s = 0; s < 4; s++) begin
      for (int v = 0; v < 8; v++) begin
        logic [2:0] value = 3'(v);
        logic [2:0] prior = {2'(s), 1'b1};
        logic [31:0] status;
        bit refused;
        string when;
        when   = $sformatf("enabled, harts 0x%02h, CTRL 0x%01h, write 0x%01h", harts, prior, value);
        status = harts == '0 ? STATUS_IDLE : 32'h0;
        ctrl_enabled(prior[2:1], harts, when);
        drain_hold = harts;
        refused = ctrl_write_refused(value, prior, harts == '0, 1'b0, 1'b0);
        ctrl_write(32'(value), refused, when);
        if (refused || value[0]) begin
          // Nothing changes, and the session goes on.
          read_check(REG_CTRL, 32'(prior), $sformatf("%s: CTRL", when));
          read_check(REG_STATUS, status, $sformatf("%s: STATUS", when));
          if (hart_enable !== harts) fail($sformatf("%s: hart_enable 0x%02h", when, hart_enable));
          ctrl_write(32'h0, 1'b0, $sformatf("%s: end", when));
        end else begin
          // The session ends: EN clears at once and the SINK_AXI and WRAP
          // of the write are ignored.
          logic [31:0] rdata;
          bit error;
          transfer(1'b0, REG_CTRL, '0, 4'h0, rdata, error);
          if (harts != '0) begin
            if (error || rdata !== (CTRL_FLUSH | 32'(prior & 3'b110)))
              fail($sformatf("%s: CTRL reads 0x%08h", when, rdata));
            read_check(REG_STATUS, 32'h0, $sformatf("%s: STATUS", when));
          end else if (error || (rdata & ~CTRL_FLUSH) !== 32'(prior & 3'b110)) begin
            fail($sformatf("%s: CTRL reads 0x%08h", when, rdata));
          end
        end
        drain_hold = '0;
        ctrl_settle();
        read_check(REG_CTRL, 32'(prior & 3'b110), $sformatf("%s: CTRL after the end", when));
        read_check(REG_STATUS, STATUS_IDLE, $sformatf("%s: STATUS after the end", when));
        if (hart_enable !== '0)
          fail($sformatf("%s: hart_enable 0x%02h after the end", when, hart_enable));
      end
    end
    write_ok(REG_HART_EN, 32'h0, "HART_EN");
  endtask

  task automatic test_ctrl_writes();
    logic [NUM_HARTS-1:0] harts;
    harts = hart_pair($urandom_range(0, NUM_HARTS - 1));

    write_ok(REG_HART_EN, 32'h0, "HART_EN");
    read_check(REG_CTRL, 32'h0, "CTRL before the CTRL writes");
    read_check(REG_STATUS, STATUS_IDLE, "STATUS before the CTRL writes");
    ctrl_disabled_writes();
    ctrl_flushing_writes(harts);
    ctrl_enabled_writes('0);
    ctrl_enabled_writes(harts);
    ctrl_disabled(2'b00, "after the CTRL writes");
    read_check(REG_HART_EN, 32'h0, "HART_EN after the CTRL writes");
    check_all_reads("CTRL writes");
    check_outputs("CTRL writes");
  endtask

  task automatic test_trigger_status();
    logic [NUM_HARTS-1:0] bits;

    // Set, write 0, write 1
    for (int h = 0; h < NUM_HARTS; h++) begin
      pulse(NUM_HARTS'(1) << h);
      read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS after a pulse");
    end
    write_ok(REG_TRIG_STATUS, 32'h0, "TRIG_STATUS write of 0");
    read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS after a write of 0");
    for (int h = 0; h < NUM_HARTS; h++) begin
      write_ok(REG_TRIG_STATUS, 32'(1) << h, "TRIG_STATUS clear");
      exp_trig[h] = 1'b0;
      read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS after one clear");
    end

    // Bits of absent harts read 0
    pulse('1);
    write_ok(REG_TRIG_STATUS, 32'hffff_ff00, "TRIG_STATUS clear of absent harts");
    read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS with every hart set");

    // A set and a clear in one cycle leave the bit set.
    for (int h = 0; h < NUM_HARTS; h++) begin
      write_ok(REG_TRIG_STATUS, 32'(1) << h, "TRIG_STATUS clear with a pulse", NUM_HARTS'(1) << h);
      read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS after a clear met a pulse");
    end
    bits = NUM_HARTS'($urandom);
    write_ok(REG_TRIG_STATUS, 32'hffff_ffff, "TRIG_STATUS clear of all with pulses", bits);
    exp_trig = bits;
    read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS after a full clear met pulses");

    // Random pulses and clears
    for (int n = 0; n < 400; n++) begin
      case ($urandom_range(
          0, 3
      ))
        0: pulse(NUM_HARTS'($urandom));
        1: begin
          logic [31:0] value;
          value = $urandom;
          bits  = $urandom_range(0, 1) != 0 ? NUM_HARTS'($urandom) : '0;
          write_ok(REG_TRIG_STATUS, value, "TRIG_STATUS random clear", bits);
          exp_trig = (exp_trig & ~value[NUM_HARTS-1:0]) | bits;
        end
        2: read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS random read");
        default: repeat ($urandom_range(1, 5)) @(negedge clk_fabric);
      endcase
    end
    read_check(REG_TRIG_STATUS, 32'(exp_trig), "TRIG_STATUS after random traffic");
  endtask

  // A fabric reset clears every new register, and a transfer set up in the
  // first cycle after it completes normally.
  task automatic test_reset();
    for (int h = 0; h < NUM_HARTS; h++) write_all_random(h);
    pulse('1);
    fabric_reset();
    check_outputs("right after reset");
    read_check(cmp_addr(NUM_HARTS - 1, CMP_CTRL_INDEX), 32'h0, "first transfer after reset");
    check_all_reads("after reset");
    read_check(REG_HART_CFG, HART_CFG_RESET, "HART_CFG after reset");
    for (int h = 0; h < NUM_HARTS; h++)
      read_check(REG_HART_DCFG + 17'(4 * h), 32'h0, $sformatf("HART_DCFG[%0d] after reset", h));
  endtask

  // HART_DCFG: every code of bits 6:0 on one hart, then the refused and
  // the accepted table sizes on every hart.
  task automatic test_data_config();
    int hart;
    int refused = 0;
    int refused_sizes[3] = '{3, 5, 17};
    int table_sizes  [4] = '{0, 4, 8, 16};

    hart = $urandom_range(0, NUM_HARTS - 1);
    for (int code = 0; code < 128; code++) begin
      logic [31:0] rdata;
      bit error;
      logic [31:0] value;
      value = {25'($urandom), 7'(code)};
      transfer(1'b1, REG_HART_DCFG + 17'(4 * hart), value, 4'hf, rdata, error);
      if (error != dcfg_refused(value))
        fail($sformatf("HART_DCFG code 0x%02h %s", code, error ? "refused" : "accepted"));
      if (!dcfg_refused(value)) exp_dcfg[hart] = value & HART_DCFG_MASK;
      else refused++;
      read_check(REG_HART_DCFG + 17'(4 * hart), exp_dcfg[hart], $sformatf(
                 "HART_DCFG[%0d] after code 0x%02h", hart, code));
      check_outputs($sformatf("HART_DCFG code 0x%02h", code));
    end
    if (refused != 128 - 4 * 4) fail($sformatf("%0d HART_DCFG codes refused", refused));

    for (int h = 0; h < NUM_HARTS; h++) begin
      foreach (refused_sizes[i])
      write_refused(REG_HART_DCFG + 17'(4 * h), {25'h0, 5'(refused_sizes[i]), 2'($urandom)},
                    $sformatf("HART_DCFG[%0d] with TABLE %0d", h, refused_sizes[i]));
      check_outputs("refused TABLE");
      for (int mode = 0; mode < 4; mode++) begin
        foreach (table_sizes[i]) begin
          write_dcfg(h, {25'h0, 5'(table_sizes[i]), 2'(mode)}, $sformatf(
                     "with TABLE %0d", table_sizes[i]));
          read_check(REG_HART_DCFG + 17'(4 * h), exp_dcfg[h], $sformatf("HART_DCFG[%0d]", h));
        end
      end
      write_dcfg(h, random_dcfg(), "random");
    end
    check_all_reads("HART_DCFG");
    check_outputs("HART_DCFG");
  endtask

  // CONFIGURATION REGISTERS
  typedef struct {
    logic [31:0] hart_en;
    logic [31:0] sync_per;
    logic [31:0] stall_limit;
    logic [31:0] ovf_space;
    logic [31:0] weights;
    logic [63:0] base;
    logic [63:0] size;
  } config_t;

  function automatic config_t config_reset();
    config_t value;
    value.hart_en = (32'(1) << NUM_HARTS) - 1;
    value.sync_per = 32'd4096;
    value.stall_limit = 32'd1024;
    value.ovf_space = 32'd32;
    value.weights = 32'h0;
    value.base = 64'h0;
    value.size = 64'h1000;
    return value;
  endfunction

  // Weight bits of absent harts are not specified, so only present ones are compared.
  function automatic logic [31:0] weight_mask();
    return NUM_HARTS >= 8 ? 32'hffff_ffff : (32'(1) << (4 * NUM_HARTS)) - 1;
  endfunction

  function automatic config_t config_random();
    config_t value;
    value.hart_en = 32'($urandom) & ((32'(1) << NUM_HARTS) - 1);
    value.sync_per = 32'($urandom_range(16, 65536));
    value.stall_limit = 32'($urandom_range(1, 65535));
    value.ovf_space = 32'($urandom_range(1, 127));
    value.weights = 32'($urandom) & weight_mask();
    value.base = {32'($urandom), 20'($urandom), 12'h000};
    value.size = {32'($urandom), 20'($urandom_range(1, 1048575)), 12'h000};
    return value;
  endfunction

  task automatic read_config(config_t expected, string when);
    logic [31:0] rdata;
    bit error;
    read_check(REG_HART_EN, expected.hart_en, $sformatf("%s HART_EN", when));
    read_check(REG_SYNC_PER, expected.sync_per, $sformatf("%s SYNC_PER", when));
    read_check(REG_STALL_LIMIT, expected.stall_limit, $sformatf("%s STALL_LIMIT", when));
    read_check(REG_OVF_SPACE, expected.ovf_space, $sformatf("%s OVF_SPACE", when));
    transfer(1'b0, REG_FUNNEL_WEIGHT, '0, 4'h0, rdata, error);
    if (error || (rdata & weight_mask()) !== expected.weights)
      fail($sformatf("%s FUNNEL_WEIGHT reads 0x%08h", when, rdata));
    read_check(REG_SINK_BASE_LO, expected.base[31:0], $sformatf("%s SINK_BASE_LO", when));
    read_check(REG_SINK_BASE_HI, expected.base[63:32], $sformatf("%s SINK_BASE_HI", when));
    read_check(REG_SINK_SIZE_LO, expected.size[31:0], $sformatf("%s SINK_SIZE_LO", when));
    read_check(REG_SINK_SIZE_HI, expected.size[63:32], $sformatf("%s SINK_SIZE_HI", when));

    if (cfg_sync_per !== expected.sync_per[16:0]) fail($sformatf("%s cfg_sync_per", when));
    if (cfg_stall_limit !== expected.stall_limit[15:0]) fail($sformatf("%s cfg_stall_limit", when));
    if (cfg_ovf_space !== expected.ovf_space[7:0]) fail($sformatf("%s cfg_ovf_space", when));
    if ((32'(fun_weights) & weight_mask()) !== expected.weights)
      fail($sformatf("%s fun_weights", when));
    if (sink_base !== expected.base) fail($sformatf("%s sink_base", when));
    if (sink_size !== expected.size) fail($sformatf("%s sink_size", when));
  endtask

  task automatic write_config(config_t value);
    write_ok(REG_HART_EN, value.hart_en, "HART_EN");
    write_ok(REG_SYNC_PER, value.sync_per, "SYNC_PER");
    write_ok(REG_STALL_LIMIT, value.stall_limit, "STALL_LIMIT");
    write_ok(REG_OVF_SPACE, value.ovf_space, "OVF_SPACE");
    write_ok(REG_FUNNEL_WEIGHT, value.weights, "FUNNEL_WEIGHT");
    write_ok(REG_SINK_BASE_LO, value.base[31:0], "SINK_BASE_LO");
    write_ok(REG_SINK_BASE_HI, value.base[63:32], "SINK_BASE_HI");
    write_ok(REG_SINK_SIZE_LO, value.size[31:0], "SINK_SIZE_LO");
    write_ok(REG_SINK_SIZE_HI, value.size[63:32], "SINK_SIZE_HI");
  endtask

  // A fabric reset restores the reset values of the interface
  // specification over written ones.
  task automatic test_config_reset();
    config_t value;
    for (int n = 0; n < 4; n++) begin
      value = config_random();
      write_config(value);
      read_config(value, "written");
      fabric_reset();
      read_config(config_reset(), "after reset");
    end
  endtask

  // OVF_SPACE RANGE
  // Every code of bits 7:0, with random bits above the field. 1 to 128
  // words are taken.
  task automatic test_ovf_space();
    logic [31:0] expected = 32'd32;
    logic [31:0] rdata;
    bit error;
    int refused = 0;
    for (int code = 0; code < 256; code++) begin
      transfer(1'b1, REG_OVF_SPACE, {24'($urandom), 8'(code)}, 4'hf, rdata, error);
      if (error != (code == 0 || code > 128))
        fail($sformatf("OVF_SPACE %0d %s", code, error ? "refused" : "accepted"));
      if (error) refused++;
      else expected = 32'(code);
      read_check(REG_OVF_SPACE, expected, $sformatf("OVF_SPACE after a write of %0d", code));
      if (cfg_ovf_space !== expected[7:0])
        fail($sformatf("cfg_ovf_space 0x%02h after a write of %0d", cfg_ovf_space, code));
    end
    if (refused != 128) fail($sformatf("%0d OVF_SPACE codes refused", refused));

    // The upper limit and the first refused value in turn
    write_ok(REG_OVF_SPACE, 32'd128, "OVF_SPACE 128");
    write_refused(REG_OVF_SPACE, 32'd129, "OVF_SPACE 129");
    read_check(REG_OVF_SPACE, 32'd128, "OVF_SPACE after 129");
    if (cfg_ovf_space !== 8'd128) fail("cfg_ovf_space changed by a refused write of 129");
  endtask

  // BUFFER WINDOW
  // A window read waits for the sink, so it may take wait states.
  task automatic window_read(input logic [16:0] addr, output logic [31:0] rdata, output bit error);
    int waited = 0;
    @(negedge clk_fabric);
    paddr   = addr;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk_fabric);
    penable = 1'b1;
    #0.1;
    while (!pready && waited < 16) begin
      @(negedge clk_fabric);
      #0.1;
      waited++;
    end
    if (!pready) fail($sformatf("window read at 0x%05h never completes", addr));
    rdata = prdata;
    error = pslverr;
    @(negedge clk_fabric);
    psel = 1'b0;
    penable = 1'b0;
    transfers++;
  endtask

  // Every aligned window address below BUF_BYTES reads the sink, and
  // writes and misaligned reads are refused.
  task automatic test_window();
    logic [31:0] rdata;
    bit error;
    for (int n = 0; n < 64; n++) begin
      logic [16:0] addr;
      case (n)
        0: addr = WINDOW;
        1: addr = WINDOW + 17'(BUF_BYTES - 4);
        default: addr = WINDOW + 17'(4 * $urandom_range(0, BUF_BYTES / 4 - 1));
      endcase
      window_read(addr, rdata, error);
      if (error) fail($sformatf("window read at 0x%05h refused", addr));
      else if (rdata !== 32'h0)
        fail($sformatf("window read at 0x%05h returns 0x%08h", addr, rdata));
    end
    for (int n = 0; n < 8; n++) begin
      logic [16:0] addr;
      addr = WINDOW + 17'(4 * $urandom_range(0, BUF_BYTES / 4 - 1));
      write_refused(addr, $urandom, "window word");
      window_read(addr + 17'($urandom_range(1, 3)), rdata, error);
      if (!error) fail($sformatf("misaligned window read near 0x%05h accepted", addr));
    end
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("register unit test, %0d harts, seed %0d", NUM_HARTS, seed);
    for (int h = 0; h < NUM_HARTS; h++) drain_left[h] = 0;
    expect_reset();
    repeat (3) @(negedge clk_fabric);
    rst_fabric_n = 1'b1;

    test_reset_values();
    test_read_back();
    test_unmapped();
    test_trigger_status();
    test_locks();
    test_ctrl_writes();
    test_ctrl_codes();
    test_data_config();
    test_reset();
    test_window();
    test_config_reset();
    test_ovf_space();

    $display("transfers %0d", transfers);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #5ms;
    $display("FAIL: time-out");
    $fatal(1);
  end

endmodule
