`timescale 1ns / 1ps

module tb_sbt_axi_writer;

  localparam int BEATS = 16;
  localparam int SEG_FRAMES = 32;
  localparam longint unsigned BURST_BYTES = 256;
  localparam longint unsigned SEG_BYTES = 512;
  localparam longint unsigned FRAME_BYTES = 16;
  localparam int MAX_OUTSTANDING = 16;
  localparam real TARGET_RATE = 0.775;  // 4.96 GB/s of frames over 6.4 GB/s
  localparam longint unsigned SESSION_TIMEOUT = 200000;

  logic clk_fabric = 1'b0;
  logic rst_fabric_n = 1'b1;
  logic sink_start = 1'b0;
  logic sink_select = 1'b1;
  logic sink_wrap = 1'b1;
  logic [63:0] sink_base = '0;
  logic [63:0] sink_size = 64'h1000;
  logic seg_valid = 1'b0;
  wire seg_ready;
  logic [127:0] seg_data = '0;
  logic seg_last = 1'b0;
  wire awvalid;
  logic awready = 1'b0;
  wire [63:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awid;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire wvalid;
  logic wready = 1'b0;
  wire [127:0] wdata;
  wire [15:0] wstrb;
  wire wlast;
  logic bvalid = 1'b0;
  wire bready;
  logic [1:0] bresp = 2'b00;
  logic [3:0] bid = 4'h0;
  wire sink_full;
  wire sink_wrapped;
  wire sink_err;
  wire [63:0] sink_wptr;
  wire [63:0] sink_iptr;
  wire [63:0] err_addr;
  wire sink_idle;

  always #1 clk_fabric = ~clk_fabric;

  sbt_axi_writer dut (
      .clk_fabric(clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .sink_start(sink_start),
      .sink_select(sink_select),
      .sink_wrap(sink_wrap),
      .sink_base(sink_base),
      .sink_size(sink_size),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg_data(seg_data),
      .seg_last(seg_last),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awid(awid),
      .awcache(awcache),
      .awprot(awprot),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bresp(bresp),
      .bid(bid),
      .sink_full(sink_full),
      .sink_wrapped(sink_wrapped),
      .sink_err(sink_err),
      .sink_wptr(sink_wptr),
      .sink_iptr(sink_iptr),
      .err_addr(err_addr),
      .sink_idle(sink_idle)
  );

  int unsigned errors;
  longint unsigned cycle;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // SESSION KNOBS
  int unsigned session;
  longint unsigned frames_to_send;
  int unsigned source_percent;
  int unsigned aw_ready_percent;
  int unsigned w_ready_percent;
  int unsigned min_latency;
  int unsigned max_latency;
  logic [1:0] inject[int unsigned];  // response code by burst index

  // SEGMENT SOURCE
  longint unsigned frames_offered;
  longint unsigned frames_taken;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      seg_valid <= 1'b0;
      seg_last  <= 1'b0;
    end else begin
      if (seg_valid && seg_ready) frames_taken++;
      if (!seg_valid || seg_ready) begin
        if (frames_offered < frames_to_send && $urandom_range(99) < source_percent) begin
          seg_valid <= 1'b1;
          seg_data  <= {session, 32'(frames_offered), $urandom, $urandom};
          seg_last  <= (frames_offered % 64'(SEG_FRAMES)) == 64'(SEG_FRAMES - 1);
          frames_offered++;
        end else begin
          seg_valid <= 1'b0;
        end
      end
    end
  end

  // AXI SLAVE MEMORY
  // W bursts may arrive ahead of their address, so both sides queue, and a
  // burst completes when it has both. Responses leave in order, each at
  // least its own random latency after completion.
  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
  } response_t;

  logic [127:0] memory[longint unsigned];
  longint unsigned aw_queue[$];
  logic [127:0] w_beats[$];
  logic [127:0] w_bursts[$][$];
  response_t responses[$];
  response_t b_current;
  longint unsigned last_due;
  int unsigned aw_count;  // address handshakes of the session
  int unsigned w_count;  // completed W bursts of the session
  int unsigned paired;
  int unsigned b_count;
  int unsigned outstanding;
  int unsigned outstanding_peak;

  task automatic slave_clear();
    memory.delete();
    aw_queue.delete();
    w_beats.delete();
    w_bursts.delete();
    responses.delete();
    last_due = 0;
    aw_count = 0;
    w_count = 0;
    paired = 0;
    b_count = 0;
    outstanding = 0;
    outstanding_peak = 0;
  endtask

  // EXPECTED MODEL
  logic [127:0] stored[$];  // frames the writer keeps, in order
  longint unsigned exp_iptr;
  longint unsigned exp_wptr;
  longint unsigned exp_err_addr;
  bit exp_err;
  bit exp_full;
  bit exp_wrapped;
  bit session_wrap;
  longint unsigned session_base;
  longint unsigned session_size;

  function automatic longint unsigned burst_offset(input longint unsigned index);
    longint unsigned offset = index * BURST_BYTES;
    return session_wrap ? offset % session_size : offset;
  endfunction

  function automatic longint unsigned next_offset(input longint unsigned offset);
    longint unsigned next = offset + BURST_BYTES;
    return (session_wrap && next == session_size) ? 0 : next;
  endfunction

  task automatic model_clear();
    stored.delete();
    exp_iptr = 0;
    exp_wptr = 0;
    exp_err_addr = 0;
    exp_err = 1'b0;
    exp_full = 1'b0;
    exp_wrapped = 1'b0;
    session_wrap = sink_wrap;
    session_base = sink_base;
    session_size = sink_size;
  endtask

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      slave_clear();
      model_clear();
    end else begin
      bit b_error_now;
      cycle++;

      // Status against the model
      if (sink_iptr !== exp_iptr) fail($sformatf("SINK_IPTR %h, expected %h", sink_iptr, exp_iptr));
      if (sink_wptr !== exp_wptr) fail($sformatf("SINK_WPTR %h, expected %h", sink_wptr, exp_wptr));
      if (sink_err !== exp_err) fail($sformatf("ERR %b, expected %b", sink_err, exp_err));
      if (err_addr !== exp_err_addr) begin
        fail($sformatf("ERR_ADDR %h, expected %h", err_addr, exp_err_addr));
      end
      if (sink_full !== exp_full) fail($sformatf("FULL %b, expected %b", sink_full, exp_full));
      if (sink_wrapped !== exp_wrapped) begin
        fail($sformatf("WRAPPED %b, expected %b", sink_wrapped, exp_wrapped));
      end

      if (sink_start) begin
        slave_clear();
        model_clear();
      end

      // Address channel
      if (awvalid && awready) begin
        automatic longint unsigned offset = burst_offset(64'(aw_count));
        if (awaddr !== session_base + offset) begin
          fail($sformatf("burst %0d at %h, expected %h", aw_count, awaddr, session_base + offset));
        end
        if (!session_wrap && offset >= session_size) fail("burst past the end in stop mode");
        if (stored.size() < (aw_count + 1) * BEATS) begin
          fail($sformatf("burst %0d issued before its beats arrived", aw_count));
        end
        aw_queue.push_back(awaddr);
        aw_count++;
        outstanding++;
        if (outstanding > outstanding_peak) outstanding_peak = outstanding;
        exp_iptr = next_offset(exp_iptr);
        if (session_wrap && exp_iptr == 0) exp_wrapped = 1'b1;
      end

      // Data channel
      if (wvalid && wready) begin
        automatic int unsigned frame = w_count * BEATS + w_beats.size();
        if (frame >= stored.size()) fail($sformatf("W beat %0d was never stored", frame));
        else if (wdata !== stored[frame]) fail($sformatf("W beat %0d data mismatch", frame));
        w_beats.push_back(wdata);
        if (wlast !== (w_beats.size() == BEATS)) fail("WLAST off the 16th beat");
        if (w_beats.size() == BEATS) begin
          w_bursts.push_back(w_beats);
          w_beats.delete();
          w_count++;
        end
      end

      while (aw_queue.size() != 0 && w_bursts.size() != 0) begin
        automatic longint unsigned address = aw_queue.pop_front();
        automatic logic [127:0] beats[$] = w_bursts.pop_front();
        automatic response_t response;
        response.resp = inject.exists(paired) ? inject[paired] : 2'b00;
        if (!response.resp[1]) begin
          foreach (beats[beat]) memory[address+FRAME_BYTES*beat] = beats[beat];
        end
        response.due = cycle + 64'($urandom_range(max_latency, min_latency));
        if (response.due <= last_due) response.due = last_due + 1;
        last_due = response.due;
        responses.push_back(response);
        paired++;
      end

      // Response channel
      b_error_now = bvalid && bready && b_current.resp[1];
      if (bvalid && bready) begin
        if (!exp_err) begin
          if (b_current.resp[1]) begin
            exp_err = 1'b1;
            exp_err_addr = session_base + exp_wptr;
          end else begin
            exp_wptr = next_offset(exp_wptr);
          end
        end
        b_count++;
        outstanding--;
      end
      if (!bvalid || bready) begin
        if (responses.size() != 0 && responses[0].due <= cycle) begin
          b_current = responses.pop_front();
          bvalid <= 1'b1;
          bresp  <= b_current.resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Segment input after the response of this cycle
      if (seg_valid && seg_ready && sink_select && !exp_err && !b_error_now && !exp_full) begin
        stored.push_back(seg_data);
        if (seg_last && !session_wrap && longint'(stored.size()) * FRAME_BYTES == session_size) begin
          exp_full = 1'b1;
        end
      end

      awready <= $urandom_range(99) < aw_ready_percent;
      wready  <= $urandom_range(99) < w_ready_percent;
    end
  end

  // SESSION
  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk_fabric);
  endtask

  task automatic start_session(input longint unsigned base, input longint unsigned size,
                               input bit wrap, input int unsigned segments);
    session++;
    sink_base <= base;
    sink_size <= size;
    sink_wrap <= wrap;
    idle_cycles(2);
    sink_start <= 1'b1;
    @(posedge clk_fabric);
    sink_start <= 1'b0;
    frames_offered = 0;
    frames_taken   = 0;
    frames_to_send = 64'(segments) * SEG_FRAMES;
  endtask

  // Memory holds the OKAY bursts of every issued index, later ones on top.
  task automatic check_memory();
    logic [127:0] expected[longint unsigned];
    for (int unsigned index = 0; index < aw_count; index++) begin
      longint unsigned address = session_base + burst_offset(64'(index));
      if (!(inject.exists(index) && inject[index][1])) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          expected[address+FRAME_BYTES*beat] = stored[index*BEATS+beat];
        end
      end
    end
    if (expected.size() != memory.size()) begin
      fail($sformatf("memory holds %0d beats, expected %0d", memory.size(), expected.size()));
    end
    foreach (expected[address]) begin
      if (!memory.exists(address)) fail($sformatf("no write at %h", address));
      else if (memory[address] !== expected[address]) fail($sformatf("data at %h", address));
    end
  endtask

  task automatic finish_session(input string name);
    longint unsigned start = cycle;
    longint unsigned stored_expected;
    int unsigned first_error;
    wait (frames_taken == frames_to_send || cycle - start > SESSION_TIMEOUT);
    idle_cycles(2);
    wait ((sink_idle && !seg_valid) || cycle - start > SESSION_TIMEOUT);
    idle_cycles(4);
    if (cycle - start > SESSION_TIMEOUT) fail($sformatf("%s: time-out", name));
    if (!sink_idle) fail($sformatf("%s: not idle at the end", name));
    first_error = aw_count;
    foreach (inject[index]) begin
      if (inject[index][1] && index < first_error) first_error = index;
    end
    stored_expected = frames_to_send;
    if (!session_wrap && stored_expected * FRAME_BYTES > session_size) begin
      stored_expected = session_size / FRAME_BYTES;
    end
    if (first_error == aw_count) begin
      if (64'(stored.size()) != stored_expected) begin
        fail($sformatf("%s: %0d frames stored, expected %0d", name, stored.size(), stored_expected
             ));
      end
      if (aw_count * BEATS != stored.size()) begin
        fail($sformatf("%s: %0d bursts for %0d frames", name, aw_count, stored.size()));
      end
      if (sink_err) fail($sformatf("%s: ERR without an error response", name));
    end else begin
      if (!sink_err) fail($sformatf("%s: no ERR after burst %0d failed", name, first_error));
      if (aw_count > first_error + MAX_OUTSTANDING)
        fail($sformatf("%s: bursts after the error", name));
    end
    if (b_count != aw_count || w_count != aw_count) begin
      fail($sformatf("%s: %0d bursts, %0d W bursts, %0d responses", name, aw_count, w_count, b_count
           ));
    end
    check_memory();
    $display("%s: %0d frames sent, %0d bursts, peak %0d outstanding, wptr %h iptr %h%s%s%s", name,
             frames_to_send, aw_count, outstanding_peak, sink_wptr, sink_iptr,
             sink_full ? " FULL" : "", sink_wrapped ? " WRAPPED" : "", sink_err ? " ERR" : "");
  endtask

  task automatic set_traffic(input int unsigned source, input int unsigned aw_ready,
                             input int unsigned w_ready, input int unsigned low,
                             input int unsigned high);
    source_percent = source;
    aw_ready_percent = aw_ready;
    w_ready_percent = w_ready;
    min_latency = low;
    max_latency = high;
  endtask

  // DIRECTED SESSIONS
  // Full input rate against W ready 80% and responses 200 cycles late, the
  // bandwidth case of the budget.
  task automatic throughput_session();
    longint unsigned window_start;
    longint unsigned taken_start;
    longint unsigned w_beats_start;
    real rate;
    inject.delete();
    set_traffic(100, 80, 80, 200, 200);
    start_session(64'h8_0000_0000, 64'h1_0000, 1'b1, 200);
    idle_cycles(1000);
    window_start = cycle;
    taken_start  = frames_taken;
    idle_cycles(4000);
    rate = real'(frames_taken - taken_start) / real'(cycle - window_start);
    finish_session("throughput");
    $display("throughput: %.3f frames a cycle (target %.3f), peak %0d outstanding", rate,
             TARGET_RATE, outstanding_peak);
    if (rate < TARGET_RATE) fail($sformatf("throughput %.3f below %.3f", rate, TARGET_RATE));
    if (outstanding_peak < 10) fail("latency was not covered by outstanding bursts");
  endtask

  // An error in mid-stream, with a second one behind it.
  task automatic error_session(input logic [1:0] code);
    inject.delete();
    inject[6] = code;
    inject[9] = 2'b10;
    set_traffic(100, 100, 100, 200, 200);
    start_session(64'h0000_000f_ffff_f000, 64'h4000, 1'b1, 40);
    finish_session(code == 2'b11 ? "decerr" : "slverr");
  endtask

  // Responses slower than the budget hold 16 bursts outstanding, and one of
  // the last 16 fails after the input has ended.
  task automatic limit_session();
    inject.delete();
    inject[70] = 2'b10;
    set_traffic(100, 100, 100, 300, 500);
    start_session(64'h4_0000_0000, 64'h8000, 1'b1, 40);
    finish_session("outstanding limit");
    if (outstanding_peak != MAX_OUTSTANDING) begin
      fail($sformatf("outstanding limit: peak %0d bursts", outstanding_peak));
    end
    if (aw_count != 80 || sink_wptr != 64'h4600)
      fail("outstanding limit: bursts lost at the error");
  endtask

  // The last segment ends exactly at the buffer end, then more arrive.
  task automatic full_session();
    inject.delete();
    set_traffic(90, 60, 80, 1, 60);
    start_session(64'h1_0000_3000, 64'h2000, 1'b0, 24);
    finish_session("stop on full");
    if (!sink_full || sink_wptr != 64'h2000) fail("stop on full did not stop at the end");
  endtask

  // Reset in mid-traffic, then a session start and a frame in the first
  // cycle after the reset.
  task automatic reset_session();
    inject.delete();
    set_traffic(100, 70, 80, 20, 200);
    start_session(64'h2_0000_0000, 64'h1000, 1'b1, 30);
    idle_cycles($urandom_range(400, 100));
    @(negedge clk_fabric);
    rst_fabric_n = 1'b0;
    session++;
    sink_base = 64'h3_0000_1000;
    sink_size = 64'h3000;
    sink_wrap = 1'b1;
    frames_offered = 0;
    frames_taken = 0;
    frames_to_send = 20 * SEG_FRAMES;
    set_traffic(100, 70, 80, 1, 200);
    idle_cycles(3);
    @(negedge clk_fabric);
    rst_fabric_n = 1'b1;
    sink_start   = 1'b1;
    @(negedge clk_fabric);
    sink_start = 1'b0;
    finish_session("after reset");
  endtask

  // RANDOM SESSIONS
  task automatic random_session(input int unsigned number);
    longint unsigned base;
    longint unsigned size;
    int unsigned segments;
    int unsigned pick = $urandom_range(5);
    case (pick)
      0: size = 64'h1000;
      1: size = 64'h2000;
      2: size = 64'h3000;
      3: size = 64'h5000;
      4: size = 64'h10000;
      default: size = 64'h100_0000;
    endcase
    case ($urandom_range(
        3
    ))
      0: base = (64'($urandom_range(255)) << 40) | (64'($urandom_range(255)) << 12);
      1: base = 64'h0000_000f_ffff_f000 - 64'h1000 * $urandom_range(3);
      2: base = 64'hffff_ffff_0000_0000 + 64'h1000 * $urandom_range(4095);
      default: base = {$urandom, $urandom} & 64'h0000_fff0_ffff_f000;
    endcase
    segments = $urandom_range(90);
    inject.delete();
    case ($urandom_range(
        3
    ))
      0: inject[$urandom_range(segments*2)] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
      1: begin
        for (int unsigned index = 0; index < segments * 2; index++) begin
          if ($urandom_range(99) == 0) inject[index] = 2'b10;
        end
      end
      default: ;
    endcase
    set_traffic($urandom_range(100, 20), $urandom_range(100, 20), $urandom_range(100, 50),
                $urandom_range(20, 1), $urandom_range(200, 20));
    start_session(base, size, $urandom_range(1) != 0, segments);
    finish_session($sformatf("random %0d", number));
  endtask

  // MAIN
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_traffic(100, 100, 100, 1, 1);
    #0.5 rst_fabric_n = 1'b0;
    idle_cycles(3);
    rst_fabric_n = 1'b1;
    idle_cycles(3);
    throughput_session();
    error_session(2'b10);
    error_session(2'b11);
    limit_session();
    full_session();
    reset_session();
    for (int unsigned number = 0; number < 16; number++) random_session(number);
    if (errors == 0) $display("PASS sbt_axi_writer seed %0d: %0d sessions", seed, session);
    else $fatal(1, "FAIL sbt_axi_writer seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #5_000_000;
    $fatal(1, "FAIL sbt_axi_writer: time-out");
  end

endmodule
