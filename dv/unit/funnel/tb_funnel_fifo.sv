module tb_funnel_fifo;

  parameter int NUM_HARTS = 8;
  parameter int CORE_HALF_PS = 833;
  parameter int FABRIC_HALF_PS = 1250;
  localparam int FRAME_W = 128;
  localparam int WORD_W = 64;
  localparam int WEIGHT_W = 4;
  localparam int FREE_W = 8;
  localparam int DATA_FRAMES = 31;
  localparam int FIFO_FRAMES = 64;

  // DUT SIGNALS
  logic                          clk_core = 1'b0;
  logic                          clk_fabric = 1'b0;
  logic                          rst_core_n = 1'b0;
  logic                          rst_fabric_n = 1'b0;
  logic [         NUM_HARTS-1:0] hart_enable;
  logic [         NUM_HARTS-1:0] fabric_reset;
  logic [  FREE_W*NUM_HARTS-1:0] fifo_free;
  logic [         NUM_HARTS-1:0] fifo_wr_valid;
  logic [  WORD_W*NUM_HARTS-1:0] fifo_wr_data;
  logic [         NUM_HARTS-1:0] fifo_wr_entry;
  logic [         NUM_HARTS-1:0] enc_idle;
  logic [         NUM_HARTS-1:0] back_idle;
  logic [         NUM_HARTS-1:0] fifo_enable = '0;
  logic [         NUM_HARTS-1:0] fifo_done;
  logic [         NUM_HARTS-1:0] frame_valid;
  logic [         NUM_HARTS-1:0] frame_ready;
  logic [ FRAME_W*NUM_HARTS-1:0] frame_data;
  logic [         NUM_HARTS-1:0] frame_entry;
  logic                          fun_start = 1'b0;
  logic                          fun_flush = 1'b0;
  logic [WEIGHT_W*NUM_HARTS-1:0] fun_weights = '0;
  logic                          fun_idle;
  logic                          seg_valid;
  logic                          seg_ready = 1'b1;
  logic [           FRAME_W-1:0] seg_data;
  logic                          seg_last;

  always #(CORE_HALF_PS * 1ps) clk_core = ~clk_core;
  always #(FABRIC_HALF_PS * 1ps) clk_fabric = ~clk_fabric;

  // FIFOS AND WRITERS
  // Each writer behaves as an encoder whose packer has a word every cycle:
  // it writes whenever the FIFO reports space, and after its enable falls
  // it completes the open frame and goes idle. A word holds the hart and
  // its word count, and an entry point is flagged on every third frame.
  int unsigned words_written[NUM_HARTS];

  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_hart
    logic [31:0] word_seq;
    logic [2:0] warm_count;
    logic writer_busy;
    logic back_idle_q;
    logic writing;
    logic [FREE_W-1:0] free;

    assign free = fifo_free[hart*FREE_W+:FREE_W];
    assign writer_busy = hart_enable[hart] || word_seq[0];
    assign writing = ((hart_enable[hart] && warm_count == 3'd4) || word_seq[0]) && free != '0;
    assign fifo_wr_valid[hart] = writing;
    assign fifo_wr_data[hart*WORD_W+:WORD_W] = {8'(hart), 24'h5A0000, word_seq};
    assign fifo_wr_entry[hart] = !word_seq[0] && ((word_seq >> 1) % 3 == 0);
    assign enc_idle[hart] = !writer_busy;
    assign back_idle[hart] = back_idle_q;

    always_ff @(posedge clk_core or negedge rst_core_n) begin
      if (!rst_core_n) begin
        word_seq    <= '0;
        warm_count  <= '0;
        back_idle_q <= 1'b1;
      end else begin
        back_idle_q <= !writer_busy;
        if (!hart_enable[hart]) warm_count <= '0;
        else if (warm_count != 3'd4) warm_count <= warm_count + 3'd1;
        if (writing) word_seq <= word_seq + 32'd1;
      end
    end

    always_ff @(posedge clk_core) begin
      words_written[hart] <= word_seq;
    end

    sbt_enc_fifo u_fifo (
        .clk_core      (clk_core),
        .rst_core_n    (rst_core_n),
        .hart_enable   (hart_enable[hart]),
        .fabric_reset  (fabric_reset[hart]),
        .fifo_free     (fifo_free[hart*FREE_W+:FREE_W]),
        .fifo_wr_valid (fifo_wr_valid[hart]),
        .fifo_wr_data  (fifo_wr_data[hart*WORD_W+:WORD_W]),
        .fifo_wr_entry (fifo_wr_entry[hart]),
        .enc_idle      (enc_idle[hart]),
        .enc_idle_front(enc_idle[hart]),
        .back_idle     (back_idle[hart]),
        .ovf_count_gray(32'd0),
        .clk_fabric    (clk_fabric),
        .rst_fabric_n  (rst_fabric_n),
        .fifo_enable   (fifo_enable[hart]),
        .fifo_done     (fifo_done[hart]),
        .frame_valid   (frame_valid[hart]),
        .frame_ready   (frame_ready[hart]),
        .frame_data    (frame_data[hart*FRAME_W+:FRAME_W]),
        .frame_entry   (frame_entry[hart]),
        .ovf_count     ()
    );
  end

  sbt_funnel #(
      .NUM_HARTS(NUM_HARTS)
  ) u_funnel (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .fun_start   (fun_start),
      .fun_flush   (fun_flush),
      .fun_discard (1'b0),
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

  // SCOREBOARD
  // Frames are checked at the sink against the word counts of their hart,
  // and each index frame against the frames of its segment. Grants and
  // deliveries are logged by fabric cycle for the window checks.
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned next_frame[NUM_HARTS];
  int unsigned seen_frames[NUM_HARTS];
  logic [FRAME_W-1:0] segment[$];
  int segment_harts[$];
  int unsigned grant_cycle[$];
  int grant_hart[$];
  int unsigned coded_cycle[$];
  int coded_hart[$];
  int unsigned deliver_cycles[$];
  bit logging = 1'b0;

  function automatic int unsigned weight_of(int unsigned hart);
    return int'(fun_weights[hart*WEIGHT_W+:WEIGHT_W]);
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  always @(posedge clk_fabric) begin
    if (rst_fabric_n) begin
      cycle++;
      if (logging && frame_ready != '0) begin
        for (int hart = 0; hart < NUM_HARTS; hart++) begin
          if (frame_ready[hart]) begin
            grant_cycle.push_back(cycle);
            grant_hart.push_back(hart);
          end
        end
      end
      if (seg_valid && seg_ready) begin
        if (logging) deliver_cycles.push_back(cycle);
        if (!seg_last) begin
          check_frame(seg_data);
        end else begin
          check_index(seg_data);
        end
      end
    end
  end

  task automatic check_frame(logic [FRAME_W-1:0] frame);
    int hart;
    logic [31:0] low_seq;
    hart = -1;
    if (frame != '0) begin
      hart = int'(frame[63:56]);
      low_seq = frame[31:0];
      if (hart >= NUM_HARTS || frame[127:120] != frame[63:56]) begin
        fail($sformatf("frame of no hart: %h", frame));
        hart = -1;
      end else if (low_seq != 32'(2 * next_frame[hart]) || frame[95:64] != low_seq + 32'd1) begin
        fail($sformatf("hart %0d frame %0d, expected frame %0d", hart, low_seq / 2, next_frame[hart]
             ));
        next_frame[hart] = low_seq / 2 + 1;
      end else begin
        next_frame[hart]++;
      end
      if (hart >= 0) seen_frames[hart]++;
    end
    segment.push_back(frame);
    segment_harts.push_back(hart);
  endtask

  task automatic check_index(logic [FRAME_W-1:0] index);
    if (segment.size() != DATA_FRAMES) begin
      fail($sformatf("index frame after %0d data frames", segment.size()));
    end
    foreach (segment[slot]) begin
      logic [3:0] code;
      logic [3:0] expected;
      code = index[4*slot+:4];
      if (segment_harts[slot] < 0) begin
        expected = 4'b1000;
      end else begin
        logic [31:0] frame_seq;
        frame_seq = segment[slot][31:0] >> 1;
        expected  = {frame_seq % 3 == 0, 3'(segment_harts[slot])};
        if (logging) begin
          coded_cycle.push_back(cycle);
          coded_hart.push_back(int'(code[2:0]));
        end
      end
      if (code != expected) fail($sformatf("slot %0d code %b, expected %b", slot, code, expected));
    end
    segment.delete();
    segment_harts.delete();
  endtask

  // SESSIONS
  task automatic start_session(logic [WEIGHT_W*NUM_HARTS-1:0] weights,
                               logic [NUM_HARTS-1:0] harts = '1);
    while (!fun_idle || frame_valid != '0) @(posedge clk_fabric);
    fun_weights <= weights;
    fun_start   <= 1'b1;
    @(posedge clk_fabric);
    fun_start   <= 1'b0;
    fifo_enable <= harts;
  endtask

  // Every hart stops at a frame boundary, then the funnel closes the open
  // segment, and every frame written must have reached the sink.
  task automatic end_session();
    fifo_enable <= '0;
    seg_ready   <= 1'b1;
    repeat (4) @(posedge clk_fabric);
    for (int wait_cycles = 0; fifo_done != '1; wait_cycles++) begin
      if (wait_cycles > 2000) begin
        fail($sformatf("FIFOs not done, done %b", fifo_done));
        break;
      end
      @(posedge clk_fabric);
    end
    fun_flush <= 1'b1;
    repeat (2) @(posedge clk_fabric);
    for (int wait_cycles = 0; !fun_idle; wait_cycles++) begin
      if (wait_cycles > 200) begin
        fail("funnel not idle after flush");
        break;
      end
      @(posedge clk_fabric);
    end
    fun_flush <= 1'b0;
    @(posedge clk_fabric);
    if (segment.size() != 0) fail("flush left an open segment");
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (words_written[hart] != 2 * seen_frames[hart]) begin
        fail($sformatf(
             "hart %0d wrote %0d words, sink saw %0d frames",
             hart,
             words_written[hart],
             seen_frames[hart]
             ));
      end
    end
  endtask

  function automatic int unsigned turn_frames(logic [WEIGHT_W*NUM_HARTS-1:0] weights);
    int unsigned total;
    total = 0;
    for (int hart = 0; hart < NUM_HARTS; hart++)
    total += int'(weights[hart*WEIGHT_W+:WEIGHT_W]) + 1;
    return total;
  endfunction

  // WEIGHTS
  // With every FIFO kept full, each hart's turn lasts exactly its weight
  // plus one frames, the sink gets a frame every cycle, and over the middle
  // half of the run each hart's share of the index codes is its weight plus
  // one over the sum, within a turn at each end of the window.
  task automatic run_weights(logic [WEIGHT_W*NUM_HARTS-1:0] weights, int unsigned cycles);
    int unsigned first;
    int unsigned last;
    int unsigned round;
    int unsigned total;
    int unsigned count[NUM_HARTS];
    int unsigned in_window;
    int run_hart;
    int unsigned run_length;
    int unsigned runs_checked;

    start_session(weights);
    grant_cycle.delete();
    grant_hart.delete();
    coded_cycle.delete();
    coded_hart.delete();
    deliver_cycles.delete();
    logging = 1'b1;
    first = cycle + cycles / 4;
    last = cycle + 3 * cycles / 4;
    repeat (cycles) @(posedge clk_fabric);
    logging = 1'b0;

    // Shares by index code
    round   = turn_frames(weights);
    total   = 0;
    for (int hart = 0; hart < NUM_HARTS; hart++) count[hart] = 0;
    foreach (coded_cycle[index]) begin
      if (coded_cycle[index] >= first && coded_cycle[index] < last) begin
        count[coded_hart[index]]++;
        total++;
      end
    end
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      real expected;
      real slack;
      expected = real'(total) * real'(weight_of(hart) + 1) / real'(round);
      slack = 2.0 * real'(weight_of(hart) + 1) + 1.0;
      $display("weights %h hart %0d: %0d of %0d frames (%.1f%%), expected %.1f%%", weights, hart,
               count[hart], total, 100.0 * real'(count[hart]) / real'(total),
               100.0 * real'(weight_of(hart) + 1) / real'(round));
      if (real'(count[hart]) < expected - slack || real'(count[hart]) > expected + slack) begin
        fail($sformatf(
             "weights %h: hart %0d has %0d of %0d frames, expected %.1f",
             weights,
             hart,
             count[hart],
             total,
             expected
             ));
      end
    end

    // One frame a cycle at the sink
    in_window = 0;
    foreach (deliver_cycles[index]) begin
      if (deliver_cycles[index] >= first && deliver_cycles[index] < last) in_window++;
    end
    if (in_window != last - first) begin
      fail($sformatf("weights %h: %0d frames in %0d cycles", weights, in_window, last - first));
    end

    // Turn lengths, from the grants in the window
    run_hart = -1;
    run_length = 0;
    runs_checked = 0;
    foreach (grant_cycle[index]) begin
      if (grant_cycle[index] >= first && grant_cycle[index] < last) begin
        if (grant_hart[index] == run_hart) begin
          run_length++;
        end else begin
          if (run_hart >= 0 && runs_checked > 0 && run_length != weight_of(run_hart) + 1) begin
            fail($sformatf(
                 "weights %h: hart %0d turn of %0d frames, expected %0d",
                 weights,
                 run_hart,
                 run_length,
                 weight_of(
                     run_hart
                 ) + 1
                 ));
          end
          if (run_hart >= 0) runs_checked++;
          run_hart   = grant_hart[index];
          run_length = 1;
        end
      end
    end
    if (runs_checked < 2 * NUM_HARTS) fail($sformatf("only %0d turns in the window", runs_checked));

    end_session();
  endtask

  // BACK TO BACK
  // One hart alone, its FIFO filled behind a stalled sink. Once the sink
  // takes frames again, the hart must supply one every cycle until the
  // stored frames are gone, which outlasts FIFO_FRAMES cycles.
  task automatic run_back_to_back(int unsigned hart);
    int unsigned taken;
    start_session('0, NUM_HARTS'(1) << hart);
    seg_ready <= 1'b0;
    repeat (6 * FIFO_FRAMES) @(posedge clk_fabric);
    seg_ready <= 1'b1;
    @(posedge clk_fabric);
    @(posedge clk_fabric);
    taken = 0;
    for (int index = 0; index < FIFO_FRAMES; index++) begin
      #1;
      if (frame_valid[hart] && frame_ready[hart]) begin
        taken++;
      end else if (!u_funnel.sbt_fun_index_due) begin
        fail($sformatf("hart %0d offered no frame %0d cycles after the sink resumed", hart, index));
        break;
      end
      @(posedge clk_fabric);
    end
    $display("back to back: hart %0d gave %0d frames in %0d cycles", hart, taken, FIFO_FRAMES);
    end_session();
  endtask

  initial begin
    int unsigned seed;
    logic [WEIGHT_W*NUM_HARTS-1:0] random_weights;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("funnel and FIFO test, %0d harts, seed %0d", NUM_HARTS, seed);
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      next_frame[hart]  = 0;
      seen_frames[hart] = 0;
    end

    repeat (3) @(posedge clk_fabric);
    rst_core_n   <= 1'b1;
    rst_fabric_n <= 1'b1;
    repeat (40) @(posedge clk_fabric);

    run_back_to_back($urandom_range(0, NUM_HARTS - 1));
    run_weights((WEIGHT_W * NUM_HARTS)'(32'h0000_003F), 4000);
    random_weights = (WEIGHT_W * NUM_HARTS)'({$urandom, $urandom});
    run_weights(random_weights, 4000);
    run_weights('0, 2000);

    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #200us;
    $display("FAIL: time-out");
    $fatal(1);
  end

endmodule
