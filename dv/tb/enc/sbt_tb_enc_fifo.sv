module sbt_tb_enc_fifo (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic        wr_valid,
    input  logic [63:0] wr_data,
    input  logic        wr_entry,
    input  logic        back_idle,
    output logic [ 7:0] free
);

  import sbt_tb_pkg::*;

  localparam int DEPTH = 128;
  localparam int CROSSING_CYCLES = 4;  // read pointer seen late, as through a gray synchronizer

  // KNOBS
  int drain_percent = 50;
  bit hold;

  // STATE
  logic [63:0] words[$];
  bit entries[$];
  longint unsigned written;
  longint unsigned drained;
  longint unsigned drained_seen[CROSSING_CYCLES];
  longint unsigned full_cycles;
  longint unsigned cleared_writes;
  rand_source rng;

  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng = new(64'(seed) ^ 64'h0f1f0);
  end

  // STORE GATE
  // The FIFO stores nothing while the back end's idle of the cycle before is
  // high, so a word offered then would be lost.
  logic back_idle_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_idle_seen <= 1'b1;
    end else if (clear) begin
      back_idle_seen <= 1'b1;
    end else begin
      if (wr_valid === 1'b1 && back_idle_seen !== 1'b0)
        fail("FIFO write while back_idle of the cycle before was high");
      back_idle_seen <= back_idle;
    end
  end

  // WRITE SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= 0;
      drained <= 0;
      for (int i = 0; i < CROSSING_CYCLES; i++) drained_seen[i] <= 0;
      free <= 8'(DEPTH);
    end else if (clear) begin
      // Both halves are held in reset, so the free count reads 0 and a word
      // offered meanwhile is lost with the rest of the FIFO.
      if (wr_valid === 1'b1) cleared_writes++;
      written <= 0;
      drained <= 0;
      for (int i = 0; i < CROSSING_CYCLES; i++) drained_seen[i] <= 0;
      free <= 8'd0;
    end else begin
      longint unsigned written_next;
      longint unsigned drained_next;
      written_next = written;
      drained_next = drained;

      if (wr_valid === 1'b1) begin
        if (free == 0) fail("encoder wrote a word with fifo_free at 0");
        if (written - drained >= 64'(DEPTH)) fail("FIFO model overflow");
        if (wr_entry === 1'b1 && words.size() % 2 != 0)
          fail($sformatf("entry flag on word %0d, which does not start a frame", words.size()));
        if ($isunknown(wr_data) || $isunknown(wr_entry)) fail("unknown FIFO write data");
        words.push_back(wr_data);
        entries.push_back(wr_entry === 1'b1);
        written_next++;
      end else if (wr_valid !== 1'b0) begin
        fail("fifo_wr_valid unknown");
      end

      // READ SIDE
      if (!hold && drained < written && rng.chance(32'(drain_percent))) drained_next++;
      if (written_next - drained_seen[CROSSING_CYCLES-1] >= 64'(DEPTH)) full_cycles++;

      for (int i = CROSSING_CYCLES - 1; i > 0; i--) drained_seen[i] <= drained_seen[i-1];
      drained_seen[0] <= drained_next;
      written <= written_next;
      drained <= drained_next;
      free <= 8'(DEPTH - int'(written_next - drained_seen[CROSSING_CYCLES-1]));
    end
  end

  function bit empty();
    return drained == written;
  endfunction

  function void discard();
    words.delete();
    entries.delete();
  endfunction

  // SINK IMAGE
  // Frames go into 512-byte segments of 31 data frames and an index frame,
  // as the funnel would write them for a single hart 0.
  // A count below the stream's length writes only its first words.
  function int write_image(string path, int count = -1);
    int fd;
    int frames;
    int segments;
    logic [127:0] index_frame;
    int slot;

    while (count >= 0 && words.size() > count) begin
      void'(words.pop_back());
      void'(entries.pop_back());
    end
    if (words.size() % 2 != 0) begin
      fail($sformatf("stream of %0d words ends inside a frame", words.size()));
      words.push_back('0);
      entries.push_back(1'b0);
    end
    fd = $fopen(path, "wb");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return 0;
    end

    frames = words.size() / 2;
    segments = 0;
    slot = 0;
    index_frame = '0;
    for (int frame = 0; frame < frames || slot != 0; frame++) begin
      logic [63:0] low;
      logic [63:0] high;
      bit entry;
      if (frame < frames) begin
        low   = words[2*frame];
        high  = words[2*frame+1];
        entry = entries[2*frame];
      end else begin
        low   = '0;
        high  = '0;
        entry = 1'b1;
      end
      for (int b = 0; b < 8; b++) $fwrite(fd, "%c", low[8*b+:8]);
      for (int b = 0; b < 8; b++) $fwrite(fd, "%c", high[8*b+:8]);
      index_frame[4*slot+:4] = {entry, 3'd0};
      slot++;
      if (slot == 31) begin
        index_frame[127:124] = 4'(segments);
        for (int b = 0; b < 16; b++) $fwrite(fd, "%c", index_frame[8*b+:8]);
        segments++;
        slot = 0;
        index_frame = '0;
      end
    end
    $fclose(fd);
    return segments;
  endfunction

endmodule
