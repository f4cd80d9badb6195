`timescale 1ns / 1ps

module tb_sbt_packer;

  localparam BEAT_BYTES = 16;
  localparam CARRY_BYTES = 32;
  localparam FIFO_WORDS = 128;

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic be_clear = 1'b0;
  logic beat_valid = 1'b0;
  logic [BEAT_BYTES*8-1:0] beat_data = '0;
  logic [4:0] beat_count = '0;
  logic beat_align = 1'b0;
  logic beat_flush = 1'b0;
  wire beat_ready;
  logic [7:0] fifo_free;
  wire fifo_wr_valid;
  wire [63:0] fifo_wr_data;
  wire fifo_wr_entry;
  wire packer_idle;

  always #1 clk_core = ~clk_core;

  sbt_packer dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(be_clear),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .beat_count(beat_count),
      .beat_align(beat_align),
      .beat_flush(beat_flush),
      .beat_ready(beat_ready),
      .fifo_free(fifo_free),
      .fifo_wr_valid(fifo_wr_valid),
      .fifo_wr_data(fifo_wr_data),
      .fifo_wr_entry(fifo_wr_entry),
      .packer_idle(packer_idle)
  );

  // REFERENCE STREAM
  // Bytes in stream order, padding applied as the packet format describes:
  // to a frame boundary ahead of an aligned beat and after a flush beat.
  byte unsigned expect_bytes[$];
  bit expect_entry[$];
  int unsigned words_seen = 0;
  int unsigned errors = 0;
  int unsigned beats_sent = 0;

  function automatic void pad_frame();
    while (expect_bytes.size() % BEAT_BYTES != 0) begin
      expect_bytes.push_back(8'h00);
      expect_entry.push_back(1'b0);
    end
  endfunction

  function automatic void reference_beat(input logic [BEAT_BYTES*8-1:0] data, input int count,
                                         input bit align, input bit flush);
    if (align) pad_frame();
    for (int i = 0; i < count; i++) begin
      expect_bytes.push_back(data[i*8+:8]);
      expect_entry.push_back(align && i == 0);
    end
    if (flush) pad_frame();
  endfunction

  // FIFO MODEL
  int unsigned fifo_level;
  int unsigned drain_percent;
  int unsigned reads_asked;  // reads that happen whatever drain_percent says
  int unsigned reads_done;

  always_comb fifo_free = 8'(FIFO_WORDS - fifo_level);

  always @(posedge clk_core) begin
    // Registers start from random values, so writes count only out of reset.
    if (rst_core_n && fifo_wr_valid) begin
      if (fifo_free == 0) begin
        $error("write with a full FIFO");
        errors++;
      end
      if (expect_bytes.size() < (words_seen + 1) * 8) begin
        $error("word %0d written ahead of the reference stream", words_seen);
        errors++;
      end else begin
        logic [63:0] want;
        bit want_entry;
        for (int i = 0; i < 8; i++) want[i*8+:8] = expect_bytes[words_seen*8+i];
        want_entry = expect_entry[words_seen*8];
        if (fifo_wr_data !== want || fifo_wr_entry !== want_entry) begin
          $error("word %0d: got %h entry %0b, expected %h entry %0b", words_seen, fifo_wr_data,
                 fifo_wr_entry, want, want_entry);
          errors++;
        end
      end
      words_seen++;
    end
    if (be_clear) begin
      fifo_level <= 0;
    end else begin
      bit pop;
      pop = fifo_level != 0 && (reads_done != reads_asked || $urandom_range(99) < drain_percent);
      if (pop && reads_done != reads_asked) reads_done <= reads_done + 1;
      fifo_level <= fifo_level + (fifo_wr_valid ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  // BEAT DRIVER
  // Beats change on the falling edge and are taken on the rising edge.
  task automatic send_beat(input int count, input bit align, input bit flush, input bit garbage);
    logic [BEAT_BYTES*8-1:0] data;
    bit taken;
    for (int i = 0; i < BEAT_BYTES; i++)
      data[i*8+:8] = (i < count || garbage) ? 8'($urandom) : 8'h00;
    beat_valid = 1'b1;
    beat_data = data;
    beat_count = 5'(count);
    beat_align = align;
    beat_flush = flush;
    taken = 1'b0;
    while (!taken) begin
      @(posedge clk_core);
      taken = beat_ready;
    end
    reference_beat(data, count, align, flush);
    beats_sent++;
    @(negedge clk_core);
    beat_valid = 1'b0;
  endtask

  task automatic idle_cycles(input int cycles);
    repeat (cycles) @(negedge clk_core);
  endtask

  // Close the stream with an empty flush beat, so every byte leaves
  task automatic drain();
    int guard = 0;
    send_beat(0, 1'b0, 1'b1, 1'b0);
    while (!(packer_idle && words_seen * 8 == expect_bytes.size()) && guard < 2000) begin
      @(negedge clk_core);
      guard++;
    end
    if (guard == 2000) begin
      $error("drain timed out with %0d of %0d bytes written", words_seen * 8, expect_bytes.size());
      errors++;
    end
  endtask

  task automatic random_beats(input int beats, input int align_percent, input int flush_percent,
                              input int gap_percent);
    for (int n = 0; n < beats; n++) begin
      bit align = $urandom_range(99) < align_percent;
      bit flush = $urandom_range(99) < flush_percent;
      int count = align ? $urandom_range(BEAT_BYTES, 1) : $urandom_range(BEAT_BYTES, flush ? 0 : 1);
      send_beat(count, align, flush, 1'($urandom_range(1)));
      if ($urandom_range(99) < gap_percent) idle_cycles($urandom_range(3, 1));
    end
  endtask

  // PAD AGAINST A FULL FIFO
  // The reader stops, so the FIFO fills and the carry keeps what follows.
  // Then held bytes and a flush beat of flush_bytes leave more than 24 bytes
  // in the carry with the pad still owed and no beat offered. With odd_word
  // set, one more word leaves first, so the carry starts halfway through a
  // frame. The carry is counted from the reference stream, and every case
  // must spend at least one cycle in that state.

  task automatic wait_words(input int unsigned words);
    int guard = 0;
    while (words_seen < words && guard < 2000) begin
      @(negedge clk_core);
      guard++;
    end
    if (words_seen < words) begin
      $error("%0d of %0d words written", words_seen, words);
      errors++;
    end
  endtask

  task automatic pad_against_full_fifo(input int held, input int flush_bytes, input bit odd_word);
    int unsigned stream_bytes;
    int unsigned first_word;
    int unsigned held_cycles = 0;
    while (fifo_level != 0) @(negedge clk_core);
    drain_percent = 0;
    first_word = words_seen;
    for (int n = 0; n < FIFO_WORDS / 2; n++) send_beat(16, 1'b0, 1'b0, 1'b0);
    wait_words(first_word + FIFO_WORDS);
    if (odd_word) begin
      send_beat(8, 1'b0, 1'b0, 1'b0);
      reads_asked++;
      wait_words(first_word + FIFO_WORDS + 1);
    end
    if (held != 0) send_beat(held, 1'b0, 1'b0, 1'b0);
    stream_bytes = expect_bytes.size() + flush_bytes;
    send_beat(flush_bytes, 1'b0, 1'b1, 1'b0);
    repeat (8) begin
      @(posedge clk_core);
      if (!beat_valid && fifo_free == 0 && stream_bytes - words_seen * 8 > 24) held_cycles++;
    end
    if (held_cycles == 0) begin
      $error("a flush after %0d held bytes left at most 24 bytes behind the full FIFO", held);
      errors++;
    end
    drain_percent = 100;
    drain();
  endtask

  // Clear in mid-traffic and restart the reference at stream offset 0
  task automatic clear_pipeline();
    be_clear = 1'b1;
    @(negedge clk_core);
    be_clear = 1'b0;
    expect_bytes.delete();
    expect_entry.delete();
    words_seen = 0;
  endtask

  int unsigned seed;
  int unsigned cycle_count;
  int unsigned start_cycle;

  always @(posedge clk_core) cycle_count <= cycle_count + 1;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drain_percent = 100;
    fifo_level = 0;
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;
    @(negedge clk_core);

    // Directed: aligned beat at offset 0 needs no pad
    send_beat(16, 1'b1, 1'b0, 1'b0);
    send_beat(8, 1'b0, 1'b0, 1'b0);
    // Aligned beat after an odd number of bytes
    send_beat(3, 1'b0, 1'b0, 1'b0);
    send_beat(16, 1'b1, 1'b0, 1'b1);
    // Flush, then an aligned beat that is already on a frame
    send_beat(5, 1'b0, 1'b1, 1'b0);
    send_beat(12, 1'b1, 1'b0, 1'b0);
    // Empty flush beats, on and off a frame boundary
    send_beat(4, 1'b0, 1'b0, 1'b0);
    send_beat(0, 1'b0, 1'b1, 1'b0);
    send_beat(0, 1'b0, 1'b1, 1'b0);
    // A 24-byte SYNC sent as 16 and 8 after 9 odd bytes
    send_beat(9, 1'b0, 1'b0, 1'b1);
    send_beat(16, 1'b1, 1'b0, 1'b0);
    send_beat(8, 1'b0, 1'b1, 1'b0);
    drain();

    // Throughput: full beats must sustain one word a cycle
    start_cycle = cycle_count;
    for (int n = 0; n < 64; n++) send_beat(16, 1'b0, 1'b0, 1'b0);
    drain();
    if (cycle_count - start_cycle > 64 * 2 + 8) begin
      $error("64 full beats took %0d cycles", cycle_count - start_cycle);
      errors++;
    end

    // Flush beats that leave 25 to 32 bytes behind a full FIFO
    pad_against_full_fifo(10, 16, 1'b0);
    pad_against_full_fifo(10, 16, 1'b1);
    pad_against_full_fifo(16, 16, 1'b1);
    pad_against_full_fifo(9, 16, 1'b1);

    // Random with a fast reader, then a slow one that fills the FIFO
    random_beats(3000, 10, 5, 20);
    drain();
    drain_percent = 5;
    random_beats(1500, 10, 5, 0);
    drain_percent = 100;
    drain();

    // Clear in mid-traffic
    drain_percent = 30;
    random_beats(200, 10, 5, 10);
    clear_pipeline();
    drain_percent = 100;
    random_beats(500, 10, 5, 10);
    send_beat(1, 1'b0, 1'b1, 1'b0);
    drain();

    if (errors == 0 && beats_sent > 0)
      $display("PASS sbt_packer seed %0d: %0d beats, %0d words", seed, beats_sent, words_seen);
    else $fatal(1, "FAIL sbt_packer seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL sbt_packer: time-out");
  end

endmodule
