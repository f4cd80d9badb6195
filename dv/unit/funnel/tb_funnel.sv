module tb_funnel;

  parameter int NUM_HARTS = 8;
  localparam int FRAME_W = 128;
  localparam int WEIGHT_W = 4;
  localparam int DATA_FRAMES = 31;
  localparam logic [3:0] FILLER_CODE = 4'b1000;

  // DUT SIGNALS
  logic                          clk_fabric = 1'b0;
  logic                          rst_fabric_n = 1'b0;
  logic                          fun_start = 1'b0;
  logic                          fun_flush = 1'b0;
  logic                          fun_discard = 1'b0;
  logic [WEIGHT_W*NUM_HARTS-1:0] fun_weights = '0;
  logic                          fun_idle;
  logic [         NUM_HARTS-1:0] frame_valid = '0;
  logic [         NUM_HARTS-1:0] frame_ready;
  logic [ FRAME_W*NUM_HARTS-1:0] frame_data = '0;
  logic [         NUM_HARTS-1:0] frame_entry = '0;
  logic                          seg_valid;
  logic                          seg_ready = 1'b0;
  logic [           FRAME_W-1:0] seg_data;
  logic                          seg_last;

  sbt_funnel #(
      .NUM_HARTS(NUM_HARTS)
  ) dut (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .fun_start   (fun_start),
      .fun_flush   (fun_flush),
      .fun_discard (fun_discard),
      .fun_weights (fun_weights),
      .fun_idle    (fun_idle),
      .frame_valid (frame_valid),
      .frame_ready (frame_ready),
      .frame_data  (frame_data),
      .frame_entry (frame_entry),
      .seg_valid   (seg_valid),
      .seg_ready   (seg_ready),
      .seg_data    (seg_data),
      .seg_last    (seg_last)
  );

  always #5 clk_fabric = ~clk_fabric;

  // STIMULUS SETTINGS
  int unsigned offer_percent[NUM_HARTS];  // chance a hart offers its next frame in a cycle
  int unsigned ready_percent = 100;
  bit sources_on = 1'b0;
  int unsigned frames_left[NUM_HARTS];

  // SCOREBOARD
  logic [FRAME_W-1:0] in_flight[NUM_HARTS][$];  // popped by the funnel, not yet seen at the sink
  int unsigned next_seq[NUM_HARTS];
  int unsigned sent_count[NUM_HARTS];
  int unsigned seen_count[NUM_HARTS];
  logic [FRAME_W-1:0] segment[$];
  int unsigned segment_seq;
  int unsigned frames_out;
  int unsigned segments_out;
  int unsigned fillers_out;
  int unsigned errors = 0;

  // REFERENCE ARBITER
  int unsigned ref_turn;
  int unsigned ref_sent;
  int unsigned ref_slot;
  int unsigned missed_limit;

  function automatic logic [FRAME_W-1:0] make_frame(int unsigned hart, int unsigned seq,
                                                    logic entry);
    logic [FRAME_W-1:0] frame;
    frame = {$urandom, $urandom, $urandom, $urandom};
    frame[127:120] = 8'hA0 | 8'(hart);
    frame[119] = entry;
    frame[95:64] = 32'(seq);
    return frame;
  endfunction

  function automatic int unsigned weight_of(int unsigned hart);
    return int'(fun_weights[hart*WEIGHT_W+:WEIGHT_W]);
  endfunction

  // Spec rule: each hart in turn, from hart 0 upward, sends up to its weight
  // plus one frames that are ready.
  function automatic int predict(logic [NUM_HARTS-1:0] valid);
    if (valid[ref_turn] && ref_sent < weight_of(ref_turn) + 1) return int'(ref_turn);
    for (int step = 1; step <= NUM_HARTS; step++) begin
      int unsigned hart;
      hart = (ref_turn + step) % NUM_HARTS;
      if (valid[hart]) return int'(hart);
    end
    return -1;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  task automatic reset_reference();
    ref_turn    = 0;
    ref_sent    = 0;
    ref_slot    = 0;
    segment_seq = 0;
    segment.delete();
    for (int hart = 0; hart < NUM_HARTS; hart++) in_flight[hart].delete();
  endtask

  // SOURCES
  // A hart keeps its frame offered until the funnel takes it.
  always @(posedge clk_fabric) begin
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (!frame_valid[hart] || frame_ready[hart]) begin
        if (sources_on && frames_left[hart] != 0 && ($urandom % 100) < offer_percent[hart]) begin
          logic entry;
          entry = ($urandom % 4) == 0;
          frame_data[hart*FRAME_W+:FRAME_W] <= make_frame(hart, sent_count[hart], entry);
          frame_entry[hart] <= entry;
          frame_valid[hart] <= 1'b1;
          sent_count[hart]++;
          frames_left[hart]--;
        end else begin
          frame_valid[hart] <= 1'b0;
        end
      end
    end
    seg_ready <= ($urandom % 100) < ready_percent;
  end

  // ARBITRATION CHECK
  always @(posedge clk_fabric) begin
    if (rst_fabric_n && !fun_start) begin
      if (fun_discard) begin
        if (frame_ready != frame_valid) fail("discarding funnel left a frame waiting");
      end else begin
        int expected;
        bit can_load;
        expected = predict(frame_valid);
        can_load = !seg_valid || seg_ready;
        if (frame_ready != '0) begin
          if (expected < 0 || frame_ready != (NUM_HARTS'(1) << expected)) begin
            fail($sformatf(
                 "grant %b, reference expects hart %0d (turn %0d sent %0d valid %b)",
                 frame_ready,
                 expected,
                 ref_turn,
                 ref_sent,
                 frame_valid
                 ));
          end
          for (int hart = 0; hart < NUM_HARTS; hart++) begin
            if (frame_ready[hart]) begin
              in_flight[hart].push_back(frame_data[hart*FRAME_W+:FRAME_W]);
              if (hart == int'(ref_turn) && ref_sent < weight_of(hart) + 1) begin
                ref_sent++;
              end else begin
                ref_turn = hart;
                ref_sent = 1;
              end
            end
          end
        end else if (frame_valid != '0 && can_load && ref_slot != DATA_FRAMES) begin
          fail($sformatf("no grant with valid %b and room for a data frame", frame_valid));
        end
        if (can_load) begin
          if (ref_slot == DATA_FRAMES) ref_slot = 0;
          else if (frame_ready != '0 || (fun_flush && ref_slot != 0)) ref_slot++;
        end
      end
    end
  end

  // SEGMENT CHECK
  always @(posedge clk_fabric) begin
    if (rst_fabric_n && !fun_start && seg_valid && seg_ready && !fun_discard) begin
      frames_out++;
      if (!seg_last) begin
        if (segment.size() == DATA_FRAMES) fail("data frame in the index slot");
        segment.push_back(seg_data);
      end else begin
        check_segment(seg_data);
      end
    end
  end

  task automatic check_segment(logic [FRAME_W-1:0] index);
    if (segment.size() != DATA_FRAMES) begin
      fail($sformatf("index frame after %0d data frames", segment.size()));
    end
    if (index[127:124] != 4'(segment_seq)) begin
      fail($sformatf("segment sequence %0d, expected %0d", index[127:124], segment_seq % 16));
    end
    foreach (segment[slot]) begin
      logic [3:0] code;
      logic [FRAME_W-1:0] frame;
      code  = index[4*slot+:4];
      frame = segment[slot];
      if (frame == '0) begin
        fillers_out++;
        if (code != FILLER_CODE) fail($sformatf("filler in slot %0d has code %b", slot, code));
      end else begin
        int unsigned hart;
        hart = int'(frame[123:120]);
        if (code != {frame[119], 3'(hart)}) begin
          fail($sformatf(
               "slot %0d code %b, frame from hart %0d entry %b", slot, code, hart, frame[119]));
        end
        if (in_flight[hart].size() == 0) begin
          fail($sformatf("frame from hart %0d was never granted", hart));
        end else begin
          logic [FRAME_W-1:0] expected;
          expected = in_flight[hart].pop_front();
          if (frame != expected) begin
            fail($sformatf("hart %0d frame %0d out of order or changed", hart, frame[95:64]));
          end
        end
        if (frame[95:64] != 32'(next_seq[hart])) begin
          fail($sformatf("hart %0d sequence %0d, expected %0d", hart, frame[95:64], next_seq[hart]
               ));
        end
        next_seq[hart] = int'(frame[95:64]) + 1;
        seen_count[hart]++;
      end
    end
    segment.delete();
    segment_seq = (segment_seq + 1) % 16;
    segments_out++;
  endtask

  // PHASES
  task automatic start_session(int unsigned weight_seed, bit end_discard = 1'b0);
    @(posedge clk_fabric);
    fun_weights <= weight_seed == 0 ? '0 : (WEIGHT_W * NUM_HARTS)'({$urandom, $urandom});
    fun_start   <= 1'b1;
    if (end_discard) fun_discard <= 1'b0;
    @(posedge clk_fabric);
    fun_start <= 1'b0;
    reset_reference();
  endtask

  task automatic set_traffic(int unsigned percent, int unsigned frames);
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      offer_percent[hart] = percent == 0 ? $urandom_range(5, 100) : percent;
      frames_left[hart]   = frames;
    end
  endtask

  task automatic drain_and_flush();
    sources_on = 1'b0;
    while (frame_valid != '0) @(posedge clk_fabric);
    @(posedge clk_fabric);
    fun_flush <= 1'b1;
    repeat (2) @(posedge clk_fabric);
    for (int wait_cycles = 0; !fun_idle; wait_cycles++) begin
      if (wait_cycles > 200) begin
        fail("funnel not idle after flush");
        break;
      end
      @(posedge clk_fabric);
    end
    @(posedge clk_fabric);
    fun_flush <= 1'b0;
    @(posedge clk_fabric);
    if (segment.size() != 0) fail("flush left an open segment");
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (in_flight[hart].size() != 0) fail($sformatf("hart %0d frames lost", hart));
      if (seen_count[hart] != sent_count[hart]) begin
        fail($sformatf(
             "hart %0d sent %0d frames, sink saw %0d", hart, sent_count[hart], seen_count[hart]));
      end
    end
  endtask

  task automatic run_saturated(int unsigned only_hart, int unsigned cycles);
    int unsigned frames_before;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      offer_percent[hart] = (only_hart >= NUM_HARTS || hart == int'(only_hart)) ? 100 : 0;
      frames_left[hart]   = 1 << 30;
    end
    ready_percent = 100;
    sources_on = 1'b1;
    repeat (8) @(posedge clk_fabric);
    frames_before = frames_out;
    repeat (cycles) @(posedge clk_fabric);
    if (frames_out - frames_before != cycles) begin
      fail($sformatf("%0d frames in %0d saturated cycles", frames_out - frames_before, cycles));
    end
    for (int hart = 0; hart < NUM_HARTS; hart++) frames_left[hart] = 0;
  endtask

  // Saturated traffic until the reference slot says the index frame is due
  // next. The sample is taken just after the edge, once the checkers have
  // moved the reference.
  task automatic run_to_index_slot();
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      offer_percent[hart] = 100;
      frames_left[hart]   = 1 << 30;
    end
    ready_percent = 100;
    sources_on = 1'b1;
    repeat (8) @(posedge clk_fabric);
    do begin
      @(posedge clk_fabric);
      #1;
    end while (ref_slot != DATA_FRAMES);
  endtask

  task automatic resync_counts();
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      next_seq[hart]   = sent_count[hart];
      seen_count[hart] = sent_count[hart];
    end
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("funnel unit test, seed %0d", seed);
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      sent_count[hart] = 0;
      seen_count[hart] = 0;
      next_seq[hart]   = 0;
    end

    repeat (3) @(posedge clk_fabric);
    rst_fabric_n <= 1'b1;

    // Saturation with equal and then random weights, then one hart alone.
    start_session(0);
    run_saturated(NUM_HARTS, 640);
    drain_and_flush();
    start_session(1);
    run_saturated(NUM_HARTS, 640);
    drain_and_flush();
    start_session(1);
    run_saturated($urandom_range(0, NUM_HARTS - 1), 320);
    drain_and_flush();

    // Random offers and sink stalls.
    for (int pass = 0; pass < 4; pass++) begin
      start_session(1);
      set_traffic(0, $urandom_range(20, 400));
      ready_percent = $urandom_range(50, 100);
      sources_on = 1'b1;
      repeat (2500) @(posedge clk_fabric);
      drain_and_flush();
    end

    // Discard while traffic runs, as after a full stop-on-full sink.
    start_session(1);
    set_traffic(0, 1 << 30);
    ready_percent = 90;
    sources_on = 1'b1;
    repeat ($urandom_range(200, 600)) @(posedge clk_fabric);
    while (!(seg_valid && seg_ready && seg_last)) @(posedge clk_fabric);
    fun_discard <= 1'b1;
    ready_percent = 100;
    repeat (300) @(posedge clk_fabric);
    if (seg_valid) fail("output written while discarding");
    sources_on = 1'b0;
    while (frame_valid != '0) @(posedge clk_fabric);
    repeat (2) @(posedge clk_fabric);
    if (!fun_idle) fail("discarding funnel not idle");
    resync_counts();

    // A restarted session begins at sequence 0 with the turn at hart 0. The
    // discard stays up through the start cycle, as the top level holds it.
    start_session(1);
    fun_discard <= 1'b0;
    set_traffic(0, $urandom_range(40, 200));
    ready_percent = 75;
    sources_on = 1'b1;
    repeat (1500) @(posedge clk_fabric);
    drain_and_flush();

    // Discard from the index slot on, and a start in the cycle the discard
    // falls. The new session must open with a data frame, not the index of
    // the discarded segment.
    start_session(1);
    run_to_index_slot();
    fun_discard <= 1'b1;
    repeat ($urandom_range(20, 80)) @(posedge clk_fabric);
    for (int hart = 0; hart < NUM_HARTS; hart++) frames_left[hart] = 0;
    sources_on = 1'b0;
    while (frame_valid != '0) @(posedge clk_fabric);
    repeat (2) @(posedge clk_fabric);
    if (!fun_idle) fail("discarding funnel not idle at the index slot");
    resync_counts();
    start_session(1, 1'b1);
    set_traffic(0, $urandom_range(40, 200));
    ready_percent = 75;
    sources_on = 1'b1;
    repeat (1500) @(posedge clk_fabric);
    drain_and_flush();

    $display("segments %0d, frames %0d, fillers %0d", segments_out, frames_out, fillers_out);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL: time-out");
    $fatal(1);
  end

endmodule
