// ENCODER FIFO
module sbt_enc_fifo_sva #(
    parameter PTR_W = 8,
    parameter DEPTH = 128
) (
    input logic             clk_core,
    input logic             rst_core_n,
    input logic             clk_fabric,
    input logic             rst_fabric_n,
    input logic             fabric_reset,
    input logic             fifo_wr_valid,
    input logic [     63:0] fifo_wr_data,
    input logic             fifo_wr_entry,
    input logic             enc_idle,
    input logic             front_idle,
    input logic             back_idle,
    input logic [      7:0] fifo_free,
    input logic             wr_accept,
    input logic             wr_active,
    input logic             wr_peer_up,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] wr_gray,
    input logic [PTR_W-1:0] wr_rd_ptr,
    input logic [PTR_W-2:0] wr_rd_sync,     // frames
    input logic [PTR_W-2:0] wr_rd_meta,     // frames
    input logic [      7:0] wr_free,
    input logic [PTR_W-1:0] wr_ptr_plus1,
    input logic [PTR_W-1:0] wr_gray_plus1,
    input logic [PTR_W-1:0] wr_free_hold,
    input logic [PTR_W-1:0] wr_free_step,
    input logic             wr_store,
    input logic             wr_back_idle,
    input logic             ram_wr_enable,
    input logic             rd_active,
    input logic             rd_peer_up,
    input logic [PTR_W-2:0] rd_frame,
    input logic [PTR_W-2:0] rd_gray,        // frames
    input logic [PTR_W-1:0] rd_wr_ptr,
    input logic [PTR_W-1:0] rd_wr_sync,
    input logic [PTR_W-1:0] rd_wr_meta,
    input logic [     63:0] ram_head,
    input logic [      1:0] stage_count,
    input logic             fifo_enable,
    input logic             en_req,
    input logic             frame_valid,
    input logic             frame_ready,
    input logic [    127:0] frame_data,
    input logic             frame_entry,
    input logic             fifo_done
);

  localparam int LOG_W = PTR_W + 2;

  // The read side moves by whole frames
  wire [PTR_W-1:0] rd_ptr = {rd_frame, 1'b0};
  localparam int LOG_WORDS = 1 << LOG_W;
  localparam int EPOCHS = 16;
  localparam int EPOCH_SEARCH = 8;

  // Checks of the reset state wait for the first clock edge in reset, because
  // the flops start at random values and a reset that is low from time zero
  // gives them no falling edge.
  bit core_started;
  bit fabric_started;

  initial begin
    core_started   = 1'b0;
    fabric_started = 1'b0;
  end

  always @(posedge clk_core) begin
    if (!rst_core_n) core_started <= 1'b1;
  end

  always @(posedge clk_fabric) begin
    if (!rst_fabric_n) fabric_started <= 1'b1;
  end

  // WRITE SIDE
  // The encoder writes only into space that fifo_free reported. Its write
  // leaves a flop, so a word released just before a fabric reset arrives
  // in the reset's first cycle, when the FIFO refuses it with everything
  // else that the reset clears.
  a_no_overflow :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      fifo_wr_valid && !fabric_reset |-> fifo_free != 0);

  a_wr_within_depth :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_active |-> PTR_W'(wr_ptr - wr_rd_ptr) <= PTR_W'(DEPTH));

  a_wr_free_within_depth :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_active |-> 9'(wr_free) + 9'(PTR_W'(wr_ptr - wr_rd_ptr)) <= 9'(DEPTH));

  a_free_bound :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) fifo_free <= 8'(DEPTH));

  a_free_zero_restart :
  assert property (@(posedge clk_core) core_started && (!rst_core_n || fabric_reset) |->
      fifo_free == 0);

  a_wr_gray_code :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_gray == (wr_ptr ^ (wr_ptr >> 1)));

  // The candidates that the write valid selects between match the
  // registered pointers whenever a write can be accepted, so either choice
  // is a correct next state.
  a_wr_ptr_plus1 :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_active |-> wr_ptr_plus1 == PTR_W'(wr_ptr + 1'b1) &&
      wr_gray_plus1 == (wr_ptr_plus1 ^ (wr_ptr_plus1 >> 1)));

  a_wr_free_candidates :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_free_hold == PTR_W'(PTR_W'(DEPTH) - PTR_W'(wr_ptr - wr_rd_ptr)) &&
      wr_free_step == PTR_W'(wr_free_hold - 1'b1));

  // A word stored without the write valid never lands on a slot that the
  // read side still owes.
  a_wr_store_free_slot :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_store && rd_active |-> PTR_W'(wr_ptr - rd_ptr) < PTR_W'(DEPTH));

  // WRITE POWER
  // The store is gated by the back end's idle of the cycle before, so a
  // word offered under that gate would be lost. A hart whose records are
  // all filtered keeps its back end idle and leaves the macro unwritten.
  a_wr_valid_stored :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) fifo_wr_valid |-> !wr_back_idle);

  a_wr_accept_stored :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) wr_accept |-> wr_store);

  a_idle_no_store :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) back_idle && $past(
      back_idle
  ) |-> !ram_wr_enable);

  a_wr_gray_step :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) wr_peer_up && $past(
      wr_peer_up
  ) |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);

  // READ SIDE
  a_no_underflow :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      rd_active |-> PTR_W'(rd_wr_ptr - rd_ptr) <= PTR_W'(DEPTH));

  a_rd_gray_code :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      rd_gray == (rd_frame ^ (rd_frame >> 1)));

  a_rd_gray_step :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) rd_peer_up && $past(
      rd_peer_up
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);

  a_stage_bound :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) stage_count <= 2'd2);

  a_no_frame_in_reset :
  assert property (@(posedge clk_fabric) fabric_started && !rst_fabric_n |-> !frame_valid);

  // Both halves up, so both pointers belong to one session.
  a_occupancy :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      wr_active && rd_active |-> PTR_W'(wr_ptr - rd_ptr) <= PTR_W'(DEPTH));

  // While both halves are up, every synchronized pointer is a past value of
  // its source, so the pointers stay ordered around the ring. Each distance
  // is taken from the pointer furthest behind.
  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    for (int bit_index = 0; bit_index < PTR_W; bit_index++) begin
      gray_to_bin[bit_index] = ^(gray >> bit_index);
    end
  endfunction

  wire [PTR_W-1:0] rd_wr_sync_ahead = gray_to_bin(rd_wr_sync) - rd_ptr;
  wire [PTR_W-1:0] rd_wr_meta_ahead = gray_to_bin(rd_wr_meta) - rd_ptr;
  wire [PTR_W-1:0] rd_wr_ptr_ahead = rd_wr_ptr - rd_ptr;
  wire [PTR_W-1:0] rd_wr_source_ahead = wr_ptr - rd_ptr;
  function automatic logic [PTR_W-1:0] frame_gray_to_words(logic [PTR_W-2:0] gray);
    logic [PTR_W-2:0] frames;
    for (int bit_index = 0; bit_index < PTR_W - 1; bit_index++) begin
      frames[bit_index] = ^(gray >> bit_index);
    end
    return {frames, 1'b0};
  endfunction

  wire [PTR_W-1:0] wr_rd_sync_ahead = frame_gray_to_words(wr_rd_sync) - wr_rd_ptr;
  wire [PTR_W-1:0] wr_rd_meta_ahead = frame_gray_to_words(wr_rd_meta) - wr_rd_ptr;
  wire [PTR_W-1:0] wr_rd_source_ahead = rd_ptr - wr_rd_ptr;
  wire [PTR_W-1:0] wr_ptr_ahead = wr_ptr - wr_rd_ptr;

  a_rd_view_ordered :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      wr_active && rd_active |-> rd_wr_ptr_ahead <= rd_wr_sync_ahead &&
      rd_wr_sync_ahead <= rd_wr_meta_ahead && rd_wr_meta_ahead <= rd_wr_source_ahead);

  a_wr_view_ordered :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_active && rd_active |-> wr_rd_sync_ahead <= wr_rd_meta_ahead &&
      wr_rd_meta_ahead <= wr_rd_source_ahead && wr_rd_source_ahead <= wr_ptr_ahead);

  // A frame stays offered, unchanged, until it is taken or the core side
  // goes down.
  a_frame_hold :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      frame_valid && !frame_ready && rd_active |=> !rd_active ||
      (frame_valid && $stable(
      frame_data
  ) && $stable(
      frame_entry
  )));

  // WORD LOG
  // Every accepted word is logged with its epoch. An epoch starts at each
  // restart of the write side, which is a core reset or a fabric reset seen
  // through the handshake.
  wire         writer_restart = !rst_core_n || fabric_reset;
  logic [64:0] word_log                                     [LOG_WORDS];
  int          word_epoch                                   [LOG_WORDS];
  int          epoch_first                                  [   EPOCHS];
  int          epoch_number                                 [   EPOCHS];
  int          write_count;
  int          write_epoch;
  int          epoch_words;
  int          epoch_floor;
  bit          writer_owes_restart;

  initial begin
    write_count = 0;
    write_epoch = 0;
    epoch_words = 0;
    epoch_floor = 0;
    writer_owes_restart = 1'b0;
  end

  always @(posedge writer_restart) begin
    write_epoch <= write_epoch + 1;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      epoch_words <= 0;
    end else if (fabric_reset) begin
      epoch_words <= 0;
    end else if (wr_accept) begin
      word_log[write_count%LOG_WORDS]   <= {fifo_wr_entry, fifo_wr_data};
      word_epoch[write_count%LOG_WORDS] <= write_epoch;
      if (epoch_words == 0) begin
        epoch_first[write_epoch%EPOCHS]  <= write_count;
        epoch_number[write_epoch%EPOCHS] <= write_epoch;
      end
      write_count <= write_count + 1;
      epoch_words <= epoch_words + 1;
    end
  end

  // Words of the epoch open when the fabric side goes down never come out.
  always @(negedge rst_fabric_n) begin
    epoch_floor <= writer_restart ? write_epoch : write_epoch + 1;
  end

  always @(negedge rst_fabric_n or posedge writer_restart) begin
    writer_owes_restart <= !writer_restart;
  end

  a_epoch_count :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) PTR_W'(epoch_words) == wr_ptr);

  // The word at the read pointer is the oldest one the reader still owes.
  a_ram_head :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      wr_active && rd_active && wr_ptr != rd_ptr |->
      ram_head == word_log[(write_count-int'(PTR_W'(wr_ptr - rd_ptr)))%LOG_WORDS][63:0]);

  // FRAME ORDER
  // A frame is two consecutive words of one epoch, from an even word of it,
  // with the entry flag of the first. Within an epoch frames come in order
  // with nothing lost or repeated. The rest of an epoch can be lost at a
  // restart, and a newer epoch then starts at its first word.
  int   read_next;
  int   read_epoch;
  logic frame_continues;
  logic frame_starts_epoch;
  int   frame_first;

  initial begin
    read_next  = 0;
    read_epoch = -1;
  end

  function automatic logic frame_at(int first);
    logic [64:0] low_word;
    logic [63:0] high_word;
    low_word  = word_log[first%LOG_WORDS];
    high_word = word_log[(first+1)%LOG_WORDS][63:0];
    return first + 1 < write_count && word_epoch[first%LOG_WORDS] == word_epoch[(first+1)%LOG_WORDS]
        && low_word[63:0] == frame_data[63:0] && high_word == frame_data[127:64]
        && low_word[64] == frame_entry;
  endfunction

  always_comb begin
    frame_continues = read_epoch >= 0 && read_next < write_count &&
        word_epoch[read_next%LOG_WORDS] == read_epoch && read_epoch >= epoch_floor &&
        frame_at(read_next);
    frame_starts_epoch = 1'b0;
    frame_first = read_next;
    for (int back = 0; back < EPOCH_SEARCH; back++) begin
      int epoch;
      epoch = write_epoch - back;
      if (!frame_starts_epoch && epoch >= 0 && epoch > read_epoch && epoch >= epoch_floor &&
          epoch_number[epoch%EPOCHS] == epoch && frame_at(
              epoch_first[epoch%EPOCHS]
          )) begin
        frame_starts_epoch = 1'b1;
        frame_first = epoch_first[epoch%EPOCHS];
      end
    end
  end

  always @(posedge clk_fabric) begin
    if (rst_fabric_n && frame_valid && frame_ready) begin
      if (frame_continues) begin
        read_next <= read_next + 2;
      end else if (frame_starts_epoch) begin
        read_next  <= frame_first + 2;
        read_epoch <= word_epoch[frame_first%LOG_WORDS];
      end
    end
  end

  a_frame_order :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      frame_valid && frame_ready |-> frame_continues || frame_starts_epoch);

  // DONE
  // Done never comes ahead of data, so nothing follows a done until the
  // next enable. A writer that has not yet seen a fabric reset may still
  // hold data, which it discards when it does.
  logic done_seen;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      done_seen <= 1'b0;
    end else if (fifo_enable) begin
      done_seen <= 1'b0;
    end else if (fifo_done) begin
      done_seen <= 1'b1;
    end
  end

  a_done_empty :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      fifo_done && rd_active |-> !frame_valid);

  a_done_no_frame :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) done_seen |-> !frame_valid);

  a_done_idle :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      done_seen && !writer_restart && !writer_owes_restart |-> enc_idle);

  // ENABLE PROGRESS
  // A new enable waits only for the encoder's front end to stop, never for
  // its queues to be encoded or for the funnel to read what the session
  // before left in the FIFO. The count runs on fabric edges that find the
  // hart enabled, both halves up, the front end idle and the request still
  // low. Some tests stop clk_core, which the
  // proof's ratio monitor rules out, so a fabric edge that follows more than
  // CORE_GAP fabric edges without a core edge restarts the count.
  localparam int ENABLE_BOUND = 23;  // fabric cycles, the proved bound
  localparam int CORE_GAP = 2;  // longest run at a fabric to core ratio of 2.5

  bit  core_phase;
  bit  core_phase_seen;
  int  core_gap;
  int  enable_wait;
  wire core_moved = core_phase != core_phase_seen;
  wire core_stalled = !core_moved && core_gap >= CORE_GAP;

  always @(posedge clk_core) begin
    core_phase <= !core_phase;
  end

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      core_gap    <= 0;
      enable_wait <= 0;
    end else begin
      core_gap <= core_moved ? 0 : core_gap + 1;
      if (!fifo_enable || !wr_active || !rd_active || !front_idle || en_req || core_stalled) begin
        enable_wait <= 0;
      end else begin
        enable_wait <= enable_wait + 1;
      end
    end
  end

  always @(posedge clk_fabric) begin
    core_phase_seen <= core_phase;
  end

  a_enable_progress :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) enable_wait <= ENABLE_BOUND);

endmodule

// FUNNEL
module sbt_funnel_sva #(
    parameter NUM_HARTS = 8
) (
    input logic                 clk_fabric,
    input logic                 rst_fabric_n,
    input logic                 fun_start,
    input logic                 fun_discard,
    input logic                 fun_idle,
    input logic [NUM_HARTS-1:0] frame_valid,
    input logic [NUM_HARTS-1:0] frame_ready,
    input logic                 seg_valid,
    input logic                 seg_ready,
    input logic [        127:0] seg_data,
    input logic                 seg_last
);

  logic [5:0] frames_written;

  // One frame a cycle, and only from a hart that offers one.
  a_one_grant :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) !fun_discard |-> $onehot0(
      frame_ready
  ));

  a_grant_valid :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      (frame_ready & ~frame_valid) == '0);

  a_discard_drains :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      fun_discard |-> frame_ready == frame_valid);

  a_seg_hold :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_data
  ) && $stable(
      seg_last
  ));

  // SEGMENT LAYOUT
  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      frames_written <= '0;
    end else if (fun_start) begin
      frames_written <= '0;
    end else if (seg_valid && seg_ready) begin
      frames_written <= seg_last ? 6'd0 : frames_written + 6'd1;
    end
  end

  a_index_slot :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n || fun_discard)
      seg_valid && seg_ready |-> seg_last == (frames_written == 6'd31));

  a_idle_empty :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) fun_idle |-> !seg_valid);

  // SESSION START
  // The funnel proof assumes that a session starts only after an idle cycle
  // with no frame offered, which the register file must keep to.
  logic prev_idle;
  logic prev_offer;

  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      prev_idle  <= 1'b1;
      prev_offer <= 1'b0;
    end else begin
      prev_idle  <= fun_idle;
      prev_offer <= frame_valid != '0;
    end
  end

  a_start_after_idle :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      fun_start |-> prev_idle && !prev_offer);

  a_start_empty :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) fun_start |=> !seg_valid);

endmodule

// APB SLAVE
module sbt_apb_sva (
    input logic        clk_fabric,
    input logic        rst_fabric_n,
    input logic [16:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  // Master rules, checked so that a broken testbench is caught as well.
  a_setup_then_access :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      psel && !penable |=> psel && penable);

  a_access_hold :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Slave rules
  // PREADY is registered and holds its random start value until the first
  // edge inside the reset, so the check starts one edge later.
  bit apb_reset_seen = 1'b0;
  always @(posedge clk_fabric) apb_reset_seen <= !rst_fabric_n;
  a_no_ready_in_reset :
  assert property (@(posedge clk_fabric) !rst_fabric_n && apb_reset_seen |-> !pready);

  a_ready_in_transfer :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) pready |-> psel);

  // Every access phase ends within four cycles, which covers the buffer
  // window wait.
  a_bounded_wait :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) psel && penable && !$past(
      psel && penable && !pready
  ) |-> ##[0:4] pready);

  a_refused_read_zero :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      psel && penable && pready && pslverr && !pwrite |-> prdata == '0);

endmodule


// TIMESTAMP CROSSING
// The same properties as the timebase proof. The checks start six core
// cycles after reset, once the synchronizer and converter hold samples.
module sbt_timebase_sva #(
    parameter TIME_W = 64
) (
    input logic              clk_core,
    input logic              rst_core_n,
    input logic [TIME_W-1:0] time_gray,
    input logic [TIME_W-1:0] time_count
);

  localparam int LAG = 5;  // core cycles

  logic [TIME_W-1:0] source;
  int                core_cycles;

  always_comb begin
    for (int bit_index = 0; bit_index < TIME_W; bit_index++) begin
      source[bit_index] = ^(time_gray >> bit_index);
    end
  end

  realtime last_edge = 0.0;
  realtime period = 0.0;

  // A stopped core clock lets the timebase run on, so both checks start
  // again after a gap of more than two core periods.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_cycles <= 0;
    end else if (period > 0.0 && $realtime - last_edge > 2.0 * period) begin
      core_cycles <= 0;
    end else if (core_cycles < 6) begin
      core_cycles <= core_cycles + 1;
    end
    if (last_edge > 0.0 && (period == 0.0 || $realtime - last_edge < period)) begin
      period = $realtime - last_edge;
    end
    last_edge = $realtime;
  end

  a_time_step :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      core_cycles == 6 |-> TIME_W'(time_count - $past(
      time_count
  )) <= TIME_W'(1));

  a_time_window :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      core_cycles == 6 |-> TIME_W'(source - time_count) <= TIME_W'(source - $past(
      source, LAG
  )));

endmodule

// TRIGGER CROSSING
// The same properties as the pulse crossing proof. An output pulse needs a
// pulse on its bit since the far side's last reset that no earlier output
// pulse has used, and a pulse that the source carries is followed by an
// output pulse within DELIVERY fabric cycles unless the far side is reset.
// That bound holds for clock ratios down to 0.4, so at most three core edges
// a fabric cycle. A pulse carried in a longer fabric cycle, such as those of
// the bench's slowed drop phases, is written off instead.
module sbt_pulse_sync_sva #(
    parameter WIDTH = 1
) (
    input logic             clk_src,
    input logic             src_rst_n,
    input logic             src_up,
    input logic [WIDTH-1:0] pulse_src,
    input logic             clk_dst,
    input logic             rst_dst_n,
    input logic [WIDTH-1:0] pulse_dst
);

  localparam int DELIVERY = 5;
  localparam int RANGE_SRC_EDGES = 3;

  int steps[WIDTH];  // source pulses, written on clk_src only
  int carried[WIDTH];  // those with the source half up
  int used[WIDTH];  // pulses accounted for on the far side
  int waiting[WIDTH];  // fabric cycles since an undelivered carried pulse, or -1
  int seen[WIDTH];  // carried count at the last far-side edge
  int src_edges;  // clk_src edges, written on clk_src only
  int src_seen;  // src_edges at the last far-side edge
  logic slow_cycle;

  initial begin
    for (int b = 0; b < WIDTH; b++) begin
      steps[b]   = 0;
      carried[b] = 0;
      used[b]    = 0;
      waiting[b] = -1;
      seen[b]    = 0;
    end
    src_edges = 0;
    src_seen  = 0;
  end

  always @(posedge clk_src) begin
    src_edges <= src_edges + 1;
    for (int b = 0; b < WIDTH; b++) begin
      if (src_rst_n && pulse_src[b]) begin
        steps[b] <= steps[b] + 1;
        if (src_up) carried[b] <= carried[b] + 1;
      end
    end
  end

  // A reset of the far side writes off every earlier pulse.
  assign slow_cycle = src_edges - src_seen > RANGE_SRC_EDGES;

  always @(posedge clk_dst) begin
    src_seen <= src_edges;
    for (int b = 0; b < WIDTH; b++) begin
      if (!rst_dst_n) begin
        used[b]    <= steps[b];
        waiting[b] <= -1;
        seen[b]    <= carried[b];
      end else begin
        if (pulse_dst[b]) used[b] <= used[b] + 1;
        seen[b] <= carried[b];
        if (pulse_dst[b] || slow_cycle) waiting[b] <= -1;
        else if (waiting[b] >= 0) waiting[b] <= waiting[b] + 1;
        else if (carried[b] != seen[b]) waiting[b] <= 0;
      end
    end
  end

  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    a_pulse_not_extra :
    assert property (@(posedge clk_dst) disable iff (!rst_dst_n)
        pulse_dst[b] |-> used[b] < steps[b]);

    a_pulse_in_time :
    assert property (@(posedge clk_dst) disable iff (!rst_dst_n) waiting[b] < DELIVERY);
  end

endmodule

// OVERFLOW COUNT CROSSING
// The same properties as the count proof. Every value that OVF_COUNT takes
// is one of the last values of the encoder's count, and between two loads
// with both halves up it never goes down.
module sbt_ovf_count_sva #(
    parameter OVF_W = 32
) (
    input logic             clk_fabric,
    input logic             rst_fabric_n,
    input logic [OVF_W-1:0] ovf_count_gray,
    input logic             rd_active,
    input logic [OVF_W-1:0] ovf_count
);

  localparam int RECENT = 16;

  logic [OVF_W-1:0] source;
  logic [OVF_W-1:0] recent      [$];
  logic             recent_hit;
  logic             active_last;

  always_comb begin
    for (int bit_index = 0; bit_index < OVF_W; bit_index++) begin
      source[bit_index] = ^(ovf_count_gray >> bit_index);
    end
    recent_hit = ovf_count == source;
    foreach (recent[entry]) if (recent[entry] == ovf_count) recent_hit = 1'b1;
  end

  // A value can last less than a core cycle when a reset clears it, so
  // every change is recorded.
  always @(source) begin
    if (recent.size() == 0 || recent[$] != source) begin
      recent.push_back(source);
      if (recent.size() > RECENT) void'(recent.pop_front());
    end
  end

  logic [OVF_W-1:0] count_last;
  logic             active_before;
  wire  [OVF_W-1:0] count_step = ovf_count - count_last;

  always @(posedge clk_fabric) begin
    count_last    <= ovf_count;
    active_last   <= rd_active;
    active_before <= active_last;
  end

  a_ovf_recent :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      ovf_count != count_last |-> recent_hit);

  a_ovf_up :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      ovf_count != count_last && active_last && active_before |-> !count_step[OVF_W-1]);

endmodule

// QUASI-STATIC CONFIGURATION
// An encoder samples its configuration when its enable rises and reads it
// until it has drained, so the registers must hold it over that time.
module sbt_cfg_static_sva #(
    parameter NUM_HARTS = 8,
    parameter HART_W = 29,
    parameter DATA_W = 7
) (
    input logic                        clk_fabric,
    input logic                        rst_fabric_n,
    input logic [       NUM_HARTS-1:0] hart_enable,
    input logic [       NUM_HARTS-1:0] hart_done,
    input logic [HART_W*NUM_HARTS-1:0] cfg_hart,
    input logic [DATA_W*NUM_HARTS-1:0] cfg_data
);

  // Values of the cycle before
  logic [NUM_HARTS-1:0] busy_last;
  logic [HART_W*NUM_HARTS-1:0] cfg_hart_last;
  logic [DATA_W*NUM_HARTS-1:0] cfg_data_last;

  always @(posedge clk_fabric) begin
    busy_last <= hart_enable | ~hart_done;
    cfg_hart_last <= cfg_hart;
    cfg_data_last <= cfg_data;
  end

  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_hart
    a_hart_cfg_static :
    assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
        (hart_enable[hart] || !hart_done[hart]) && busy_last[hart] |->
        cfg_hart[hart*HART_W+:HART_W] == cfg_hart_last[hart*HART_W+:HART_W]);

    a_data_cfg_static :
    assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
        (hart_enable[hart] || !hart_done[hart]) && busy_last[hart] |->
        cfg_data[hart*DATA_W+:DATA_W] == cfg_data_last[hart*DATA_W+:DATA_W]);
  end

endmodule

// BINDINGS
// A unit build that holds only the funnel defines SBT_SVA_FUNNEL_ONLY.
`ifndef SBT_SVA_FUNNEL_ONLY
bind sbt_enc_fifo sbt_enc_fifo_sva #(
    .PTR_W(PTR_W),
    .DEPTH(DEPTH)
) u_enc_fifo_sva (
    .clk_core     (clk_core),
    .rst_core_n   (rst_core_n),
    .clk_fabric   (clk_fabric),
    .rst_fabric_n (rst_fabric_n),
    .fabric_reset (fabric_reset),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_wr_data (fifo_wr_data),
    .fifo_wr_entry(fifo_wr_entry),
    .enc_idle     (enc_idle),
    .front_idle   (enc_idle_front),
    .back_idle    (back_idle),
    .fifo_free    (fifo_free),
    .wr_accept    (sbt_fifo_wr_accept),
    .wr_active    (sbt_fifo_wr_active),
    .wr_peer_up   (sbt_fifo_wr_peer_up),
    .wr_ptr       (sbt_fifo_wr_ptr),
    .wr_gray      (sbt_fifo_wr_gray),
    .wr_rd_ptr    (sbt_fifo_wr_rd_ptr),
    .wr_rd_sync   (sbt_fifo_wr_rd_gray),
    .wr_rd_meta   (u_rd_ptr_sync.sync_meta),
    .wr_free      (sbt_fifo_wr_free),
    .wr_ptr_plus1 (sbt_fifo_wr_ptr_plus1),
    .wr_gray_plus1(sbt_fifo_wr_gray_plus1),
    .wr_free_hold (sbt_fifo_wr_free_hold),
    .wr_free_step (sbt_fifo_wr_free_step),
    .wr_store     (sbt_fifo_wr_store),
    .wr_back_idle (sbt_fifo_wr_back_idle),
    .ram_wr_enable(u_ram_even.u_macro.wen_in | u_ram_odd.u_macro.wen_in),
    .rd_active    (sbt_fifo_rd_active),
    .rd_peer_up   (sbt_fifo_rd_peer_up),
    .rd_frame     (sbt_fifo_rd_ptr),
    .rd_gray      (sbt_fifo_rd_gray),
    .rd_wr_ptr    (sbt_fifo_rd_wr_ptr),
    .rd_wr_sync   (sbt_fifo_rd_wr_gray),
    .rd_wr_meta   (u_wr_ptr_sync.sync_meta),
    .ram_head     (u_ram_even.u_macro.mem[sbt_fifo_rd_addr]),
    .stage_count  (sbt_fifo_stage_count),
    .fifo_enable  (fifo_enable),
    .en_req       (sbt_fifo_rd_en_req),
    .frame_valid  (frame_valid),
    .frame_ready  (frame_ready),
    .frame_data   (frame_data),
    .frame_entry  (frame_entry),
    .fifo_done    (fifo_done)
);

bind sbt_timebase sbt_timebase_sva #(
    .TIME_W(TIME_W)
) u_timebase_sva (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .time_gray (time_gray),
    .time_count(time_count)
);

bind sbt_pulse_sync sbt_pulse_sync_sva #(
    .WIDTH(WIDTH)
) u_pulse_sync_sva (
    .clk_src  (clk_src),
    .src_rst_n(pulse_src_rst_n),
    .src_up   (pulse_src_up),
    .pulse_src(pulse_src),
    .clk_dst  (clk_dst),
    .rst_dst_n(rst_dst_n),
    .pulse_dst(pulse_dst)
);

bind sbt_enc_fifo sbt_ovf_count_sva #(
    .OVF_W(OVF_W)
) u_ovf_count_sva (
    .clk_fabric    (clk_fabric),
    .rst_fabric_n  (rst_fabric_n),
    .ovf_count_gray(ovf_count_gray),
    .rd_active     (sbt_fifo_rd_active),
    .ovf_count     (ovf_count)
);
`endif

bind sbt_funnel sbt_funnel_sva #(
    .NUM_HARTS(NUM_HARTS)
) u_funnel_sva (
    .clk_fabric  (clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .fun_start   (fun_start),
    .fun_discard (fun_discard),
    .fun_idle    (fun_idle),
    .frame_valid (frame_valid),
    .frame_ready (frame_ready),
    .seg_valid   (seg_valid),
    .seg_ready   (seg_ready),
    .seg_data    (seg_data),
    .seg_last    (seg_last)
);

`ifndef SBT_SVA_FUNNEL_ONLY
bind sbt_regs sbt_apb_sva u_apb_sva (
    .clk_fabric  (clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr)
);

bind sbt_regs sbt_cfg_static_sva #(
    .NUM_HARTS(NUM_HARTS),
    .HART_W   (HART_W),
    .DATA_W   (DATA_W)
) u_cfg_static_sva (
    .clk_fabric  (clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .hart_enable (hart_enable),
    .hart_done   (hart_done),
    .cfg_hart    (cfg_hart),
    .cfg_data    (cfg_data)
);
`endif
