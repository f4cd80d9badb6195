module sbt_tb_axi_slave (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awid,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         wvalid,
    output logic         wready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  1:0] bresp,
    output logic [  3:0] bid
);

  import sbt_tb_pkg::*;

  localparam int MAX_OUTSTANDING = 16;
  localparam int BURST_BEATS = 16;
  localparam longint unsigned BEAT_BYTES = 16;
  localparam longint unsigned BURST_BYTES = 256;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // A failed burst is overwritten with reserved headers (type 0xE) when its
  // response goes out, so a decoder that trusts those bytes meets a format
  // error instead of stale trace.
  localparam logic [127:0] POISON = {16{8'hee}};

  // KNOBS
  bit expect_idle = 1'b1;
  int aw_ready_percent = 80;
  int w_ready_percent = 80;
  int min_latency = 1;
  int max_latency = 200;
  int error_per_mille = 0;
  longint error_burst = -1;  // burst number of the session that fails
  logic [1:0] error_code = RESP_SLVERR;
  bit hold_responses;

  // WINDOW
  logic [63:0] window_base;
  longint unsigned window_size;
  logic [127:0] memory[];
  bit written[];

  // SESSION STATE
  logic [63:0] aw_pending_address[$];  // accepted, waiting for data
  longint unsigned aw_pending_number[$];
  logic [127:0] w_beats[$];  // beats not yet matched to an address
  int w_complete;  // whole bursts among them
  int w_beat_in_burst;
  longint unsigned response_due[$];
  longint unsigned response_number[$];
  logic [63:0] response_address[$];
  longint unsigned presented_number;
  logic [63:0] presented_address;

  longint unsigned cycle;
  longint unsigned aw_count;
  longint unsigned responses;
  longint unsigned ok_prefix;  // OKAY responses before the first error
  int outstanding;
  int outstanding_high;
  bit error_seen;  // an error response completed
  logic [63:0] first_error_address;
  longint unsigned error_cycle;
  longint unsigned errors_sent;
  longint unsigned violations;

  // W channel use
  longint unsigned w_transfers;
  longint unsigned w_valid_cycles;

  // Per-edge temporaries
  logic [63:0] expected_address;
  logic [63:0] burst_address;
  int first_beat;
  logic [127:0] beat_data;
  logic [1:0] code;

  // Handshake stability
  bit aw_waiting;
  logic [63:0] aw_held_address;
  bit w_waiting;
  logic [127:0] w_held_data;
  bit w_held_last;

  rand_source rng;
  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng = new(64'(seed) ^ 64'h00a5_1a7e);
    void'($value$plusargs("axi_error_per_mille=%d", error_per_mille));
    void'($value$plusargs("axi_max_latency=%d", max_latency));
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = RESP_OKAY;
    bid = 4'h0;
  end

  function automatic void violation(string message);
    violations++;
    fail($sformatf("AXI: %s", message));
  endfunction

  // SESSION CONTROL
  // Called with the port quiet, before the session that uses the window
  // is enabled.
  function automatic void open_window(logic [63:0] base, longint unsigned size);
    if (outstanding != 0 || aw_pending_address.size() != 0 || w_beats.size() != 0)
      violation("window opened with transfers in flight");
    window_base = base;
    window_size = size;
    memory = new[int'(size / BEAT_BYTES)];
    written = new[int'(size / BEAT_BYTES)];
    aw_count = 0;
    responses = 0;
    ok_prefix = 0;
    outstanding_high = 0;
    error_seen = 1'b0;
    first_error_address = '0;
    errors_sent = 0;
    error_burst = -1;
    w_transfers = 0;
    w_valid_cycles = 0;
    expect_idle = 1'b0;
  endfunction

  function automatic longint unsigned offset_of(longint unsigned bursts);
    return (bursts * BURST_BYTES) % window_size;
  endfunction

  // Everything issued has its data and its response.
  function automatic void check_quiet();
    if (outstanding != 0) violation($sformatf("%0d responses not collected", outstanding));
    if (aw_pending_address.size() != 0)
      violation($sformatf("%0d bursts without their W beats", aw_pending_address.size()));
    if (w_beats.size() != 0) violation($sformatf("%0d W beats without an address", w_beats.size()));
    if (bvalid) violation("response still valid");
  endfunction

  // READBACK
  // Offsets wrap at the end of the window. Beats never written read as 0.
  function automatic int beat_index(longint unsigned offset);
    return int'((offset % window_size) / BEAT_BYTES);
  endfunction

  function automatic logic [127:0] beat_at(longint unsigned offset);
    return written[beat_index(offset)] ? memory[beat_index(offset)] : '0;
  endfunction

  function automatic bit beat_written(longint unsigned offset);
    return written[beat_index(offset)];
  endfunction

  // IDLE CHECK
  // On-chip buffer sessions never touch the port.
  always @(posedge clk) begin
    if (expect_idle && rst_n === 1'b1 && (awvalid !== 1'b0 || wvalid !== 1'b0))
      fail($sformatf("AXI not idle: awvalid %b wvalid %b", awvalid, wvalid));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_pending_address.delete();
      aw_pending_number.delete();
      w_beats.delete();
      response_due.delete();
      response_number.delete();
      response_address.delete();
      w_complete = 0;
      w_beat_in_burst = 0;
      outstanding = 0;
      aw_waiting = 1'b0;
      w_waiting = 1'b0;
      cycle <= 0;
    end else if (!expect_idle) begin
      cycle <= cycle + 1;
      if ($isunknown({awvalid, wvalid, bready})) violation("valid or ready unknown");

      // WRITE ADDRESS
      if (aw_waiting && (awvalid !== 1'b1 || awaddr !== aw_held_address))
        violation($sformatf("AW 0x%h withdrawn or changed before AWREADY", aw_held_address));
      if (awvalid === 1'b1 && !aw_waiting && error_seen && cycle > error_cycle)
        violation($sformatf("AW 0x%h presented after the error response", awaddr));

      if (awvalid && awready) begin
        expected_address = window_base + offset_of(aw_count);
        if (awlen != 8'd15 || awsize != 3'd4 || awburst != 2'b01)
          violation($sformatf(
                    "burst 0x%h: len %0d size %0d burst %0d", awaddr, awlen, awsize, awburst));
        if (awid != 4'h0 || awcache != 4'b0011 || awprot != 3'b000)
          violation($sformatf("burst 0x%h: id %h cache %b prot %b", awaddr, awid, awcache, awprot));
        if (awaddr[7:0] != 8'h00) violation($sformatf("burst 0x%h not 256-byte aligned", awaddr));
        if (awaddr[11:0] > 12'hf00) violation($sformatf("burst 0x%h crosses 4 KB", awaddr));
        if (awaddr < window_base || awaddr + BURST_BYTES > window_base + window_size)
          violation($sformatf(
                    "burst 0x%h outside the window 0x%h + 0x%h", awaddr, window_base, window_size));
        else if (awaddr != expected_address)
          violation($sformatf("burst %0d at 0x%h, expected 0x%h", aw_count, awaddr, expected_address
                    ));
        if (outstanding == MAX_OUTSTANDING)
          violation($sformatf("burst 0x%h beyond %0d outstanding", awaddr, MAX_OUTSTANDING));
        aw_pending_address.push_back(awaddr);
        aw_pending_number.push_back(aw_count);
        aw_count++;
        outstanding++;
        if (outstanding > outstanding_high) outstanding_high = outstanding;
      end
      aw_waiting = awvalid && !awready;
      aw_held_address = awaddr;
      awready <= rng.chance(32'(aw_ready_percent));

      // WRITE DATA
      // W may lead AW, so beats queue until their address arrives.
      if (w_waiting && (wvalid !== 1'b1 || wdata !== w_held_data || wlast !== w_held_last))
        violation("W beat withdrawn or changed before WREADY");
      if (wvalid === 1'b1) w_valid_cycles++;
      if (wvalid && wready) begin
        if (wstrb != 16'hffff) violation($sformatf("W strobe %h", wstrb));
        w_beat_in_burst++;
        if (wlast != (w_beat_in_burst == BURST_BEATS))
          violation($sformatf("WLAST %b on beat %0d", wlast, w_beat_in_burst));
        w_beats.push_back(wdata);
        w_transfers++;
        if (w_beat_in_burst == BURST_BEATS) begin
          w_beat_in_burst = 0;
          w_complete++;
        end
      end
      w_waiting   = wvalid && !wready;
      w_held_data = wdata;
      w_held_last = wlast;
      wready <= rng.chance(32'(w_ready_percent));

      // BURST COMPLETE
      while (w_complete > 0 && aw_pending_address.size() > 0) begin
        burst_address = aw_pending_address.pop_front();
        first_beat = int'((burst_address - window_base) / BEAT_BYTES);
        for (int beat = 0; beat < BURST_BEATS; beat++) begin
          beat_data = w_beats.pop_front();
          if (burst_address >= window_base &&
              burst_address + BURST_BYTES <= window_base + window_size) begin
            memory[first_beat+beat]  = beat_data;
            written[first_beat+beat] = 1'b1;
          end
        end
        w_complete--;
        response_due.push_back(cycle + 64'(rng.between(min_latency, max_latency)));
        response_number.push_back(aw_pending_number.pop_front());
        response_address.push_back(burst_address);
      end

      // WRITE RESPONSE
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        outstanding--;
        responses++;
        if (bresp == RESP_OKAY) begin
          if (!error_seen) ok_prefix++;
        end else if (!error_seen) begin
          error_seen = 1'b1;
          error_cycle = cycle;
          first_error_address = presented_address;
        end
      end else if (!bvalid && !hold_responses && response_due.size() > 0 &&
                   response_due[0] <= cycle) begin
        code = RESP_OKAY;
        void'(response_due.pop_front());
        presented_number  = response_number.pop_front();
        presented_address = response_address.pop_front();
        if (longint'(presented_number) == error_burst) code = error_code;
        else if (rng.below(1000) < 32'(error_per_mille)) code = RESP_SLVERR;
        if (code != RESP_OKAY) begin
          if (presented_address >= window_base &&
              presented_address + BURST_BYTES <= window_base + window_size) begin
            first_beat = int'((presented_address - window_base) / BEAT_BYTES);
            for (int beat = 0; beat < BURST_BEATS; beat++) memory[first_beat+beat] = POISON;
          end
          errors_sent++;
          note($sformatf(
               "AXI: response %b for burst %0d at 0x%h", code, presented_number, presented_address
               ));
        end
        bresp <= code;
        bid <= 4'h0;
        bvalid <= 1'b1;
      end
    end
  end

endmodule
