module sbt_funnel_formal #(
    parameter NUM_HARTS  = 3,
    parameter WEIGHT_MAX = 15
) (
    input wire                     clk_fabric,
    input wire                     rst_fabric_n,
    input wire                     fun_start,
    input wire                     fun_flush,
    input wire                     fun_discard,
    input wire [  4*NUM_HARTS-1:0] fun_weights,
    input wire [    NUM_HARTS-1:0] frame_valid,
    input wire [128*NUM_HARTS-1:0] frame_data,
    input wire [    NUM_HARTS-1:0] frame_entry,
    input wire                     seg_ready,
    input wire [              2:0] track_hart,     // hart of the two tracked frames
    input wire [              3:0] first_index,    // frames of that hart taken before each
    input wire [              3:0] second_index,
    input wire [            127:0] first_symbol,   // data of each tracked frame
    input wire [            127:0] second_symbol,
    input wire [              4:0] check_slot      // data frame whose code is checked for a filler
);

  localparam FRAME_W = 128;
  localparam [3:0] INDEX_MAX = 4'd15;
  localparam [4:0] INDEX_POS = 5'd31;
  localparam [4:0] DATA_POS_LAST = 5'd30;
  localparam [3:0] FILLER_CODE = 4'b1000;
  localparam [FRAME_W-1:0] PAD_FRAME = {FRAME_W{1'b0}};
  localparam [7:0] FLUSH_BOUND = 8'd32;

  wire                 fun_idle;
  wire [NUM_HARTS-1:0] frame_ready;
  wire                 seg_valid;
  wire [  FRAME_W-1:0] seg_data;
  wire                 seg_last;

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

  // PORT EVENTS
  wire [NUM_HARTS-1:0] take = frame_valid & frame_ready;
  wire track_take = take[track_hart];
  wire load = ~seg_valid | seg_ready;
  wire deliver = seg_valid & seg_ready;
  wire deliver_data = deliver & ~seg_last;
  wire deliver_index = deliver & seg_last;
  wire [3:0] track_code = {frame_entry[track_hart], track_hart};

  // TRACKING STATE
  reg step_zero = 1'b1;
  reg [3:0] hart_count;  // frames taken from track_hart, saturating
  reg first_dropped;
  reg first_seen;
  reg first_code_due;
  reg [3:0] first_code;
  reg [4:0] first_pos;
  reg second_dropped;
  reg second_seen;
  reg second_code_due;
  reg [3:0] second_code;
  reg [4:0] second_pos;
  reg [4:0] out_slot;  // frames delivered in the open segment
  reg [3:0] out_seq;
  reg slot_seen;
  reg slot_pad;
  reg [7:0] wait_count;
  reg [7:0] flush_count;
  reg prev_load;
  reg prev_take;
  reg prev_idle;
  reg prev_offer;
  reg prev_start;
  reg prev_discard;
  reg prev_flush;
  reg prev_hold;
  reg [FRAME_W-1:0] prev_seg_data;
  reg prev_seg_last;
  reg [2:0] prev_track_hart;
  reg [3:0] prev_first_index;
  reg [3:0] prev_second_index;
  reg [FRAME_W-1:0] prev_first_symbol;
  reg [FRAME_W-1:0] prev_second_symbol;
  reg [4:0] prev_check_slot;
  reg [4*NUM_HARTS-1:0] prev_weights;

  wire first_taken = hart_count > first_index;
  wire second_taken = hart_count > second_index;
  wire first_pending = first_taken & ~first_dropped & ~first_seen;
  wire second_pending = second_taken & ~second_dropped & ~second_seen;
  wire first_at_sink = seg_valid & ~seg_last & (seg_data == first_symbol);
  wire second_at_sink = seg_valid & ~seg_last & (seg_data == second_symbol);
  wire take_first = track_take & (hart_count == first_index);
  wire take_second = track_take & (hart_count == second_index);

  // PROGRESS BOUND
  // Every other hart can use one whole turn ahead of the tracked hart, and
  // an index slot falls in every 32 output frames.
  reg [7:0] others_turns;
  wire [7:0] progress_bound = others_turns + 8'd1 + {7'd0, others_turns >= 8'd31} +
      {7'd0, others_turns >= 8'd62};

  always @(*) begin : p_others
    integer hart;
    others_turns = 8'd0;
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      if (hart[2:0] != track_hart) begin
        others_turns = others_turns + {4'd0, fun_weights[4*hart+:4]} + 8'd1;
      end
    end
  end

  wire progress_waiting = frame_valid[track_hart] & ~frame_ready[track_hart] & ~fun_start;
  wire flush_waiting = fun_flush & ~|frame_valid & ~fun_discard & ~fun_start & ~fun_idle;

  always @(posedge clk_fabric) begin
    step_zero          <= 1'b0;
    prev_track_hart    <= track_hart;
    prev_first_index   <= first_index;
    prev_second_index  <= second_index;
    prev_first_symbol  <= first_symbol;
    prev_second_symbol <= second_symbol;
    prev_check_slot    <= check_slot;
    prev_weights       <= fun_weights;
  end

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      hart_count      <= 4'd0;
      first_dropped   <= 1'b0;
      first_seen      <= 1'b0;
      first_code_due  <= 1'b0;
      first_code      <= 4'd0;
      first_pos       <= 5'd0;
      second_dropped  <= 1'b0;
      second_seen     <= 1'b0;
      second_code_due <= 1'b0;
      second_code     <= 4'd0;
      second_pos      <= 5'd0;
      out_slot        <= 5'd0;
      out_seq         <= 4'd0;
      slot_seen       <= 1'b0;
      slot_pad        <= 1'b0;
      wait_count      <= 8'd0;
      flush_count     <= 8'd0;
      prev_load       <= 1'b0;
      prev_take       <= 1'b0;
      prev_idle       <= 1'b1;
      prev_offer      <= 1'b0;
      prev_start      <= 1'b0;
      prev_discard    <= 1'b0;
      prev_flush      <= 1'b0;
      prev_hold       <= 1'b0;
      prev_seg_data   <= PAD_FRAME;
      prev_seg_last   <= 1'b0;
    end else begin
      // Tracked frames
      if (track_take && hart_count != INDEX_MAX) hart_count <= hart_count + 4'd1;
      if (take_first) begin
        first_dropped <= fun_discard;
        first_code    <= track_code;
      end
      if (take_second) begin
        second_dropped <= fun_discard;
        second_code    <= track_code;
      end
      if (deliver_data && seg_data == first_symbol) begin
        first_seen <= 1'b1;
        first_pos  <= out_slot;
      end
      if (deliver_data && seg_data == second_symbol) begin
        second_seen <= 1'b1;
        second_pos  <= out_slot;
      end

      // Segment position
      if (fun_start) begin
        out_slot        <= 5'd0;
        out_seq         <= 4'd0;
        first_code_due  <= 1'b0;
        second_code_due <= 1'b0;
        slot_seen       <= 1'b0;
      end else if (deliver_index) begin
        out_slot        <= 5'd0;
        out_seq         <= out_seq + 4'd1;
        first_code_due  <= 1'b0;
        second_code_due <= 1'b0;
        slot_seen       <= 1'b0;
      end else if (deliver_data) begin
        out_slot <= out_slot + 5'd1;
        if (seg_data == first_symbol) first_code_due <= 1'b1;
        if (seg_data == second_symbol) second_code_due <= 1'b1;
        if (out_slot == check_slot) begin
          slot_seen <= 1'b1;
          slot_pad  <= (seg_data == PAD_FRAME);
        end
      end

      // Waiting counters, in cycles in which the output register can load
      if (!progress_waiting) wait_count <= 8'd0;
      else if (load) wait_count <= wait_count + 8'd1;
      if (!flush_waiting) flush_count <= 8'd0;
      else if (load) flush_count <= flush_count + 8'd1;

      prev_load     <= load;
      prev_take     <= |take & ~fun_discard;
      prev_idle     <= fun_idle;
      prev_offer    <= |frame_valid;
      prev_start    <= fun_start;
      prev_discard  <= fun_discard;
      prev_flush    <= fun_flush;
      prev_hold     <= seg_valid & ~seg_ready;
      prev_seg_data <= seg_data;
      prev_seg_last <= seg_last;
    end
  end

  // FUNNEL STATE
  // The induction lemmas name the turn, slot, sequence and code registers,
  // so that a few steps of induction close the proofs.
  wire [4:0] slot = dut.sbt_fun_slot;
  wire [3:0] seq = dut.sbt_fun_seq;
  wire [123:0] codes = dut.sbt_fun_codes;
  wire [2:0] turn = dut.sbt_fun_turn;
  wire [4:0] turn_count = dut.sbt_fun_turn_count;
  wire [4:0] held_frames = out_slot + {4'd0, seg_valid};
  wire [4:0] first_nibble = INDEX_POS - slot + first_pos;
  wire [4:0] second_nibble = INDEX_POS - slot + second_pos;
  wire [4:0] check_nibble = INDEX_POS - slot + check_slot;
  wire [5:0] flush_left = (slot == 5'd0) ? {5'd0, seg_valid} : 6'd33 - {1'b0, slot};

  // Frames that other harts can still be granted ahead of the tracked hart,
  // and the index slots that fall among them.
  reg [7:0] others_left;
  reg [7:0] index_left;
  reg found_track;

  always @(*) begin : p_others_left
    integer step;
    reg [3:0] hart;
    reg [4:0] turn_weight;
    turn_weight = {1'b0, fun_weights[4*turn+:4]};
    others_left = 8'd0;
    found_track = 1'b0;
    if (turn == track_hart) begin
      if (turn_count > turn_weight) others_left = others_turns;
    end else begin
      if (turn_count <= turn_weight) others_left = {3'd0, turn_weight + 5'd1 - turn_count};
      for (step = 1; step < NUM_HARTS; step = step + 1) begin
        hart = {1'b0, turn} + step[3:0];
        if (hart >= NUM_HARTS) hart = hart - NUM_HARTS[3:0];
        if (hart[2:0] == track_hart) found_track = 1'b1;
        if (!found_track) others_left = others_left + {4'd0, fun_weights[4*hart+:4]} + 8'd1;
      end
    end
    if (slot == INDEX_POS) begin
      index_left = 8'd1 + {7'd0, others_left >= 8'd31} + {7'd0, others_left >= 8'd62};
    end else begin
      index_left = {7'd0, {3'd0, slot} + others_left >= 8'd31} +
          {7'd0, {3'd0, slot} + others_left >= 8'd62};
    end
  end

  // ENVIRONMENT
  // The tracked frames and the filler check slot are chosen once. Weights
  // change only after an idle cycle. A session starts in the cycle after one
  // in which the funnel was idle and no hart offered a frame, as the register
  // file starts it, and the discard is free in the start cycle.
  always @(*) begin
    if (step_zero) assume (!rst_fabric_n);
    if (!step_zero) begin
      assume (track_hart == prev_track_hart);
      assume (first_index == prev_first_index && second_index == prev_second_index);
      assume (first_symbol == prev_first_symbol && second_symbol == prev_second_symbol);
      assume (check_slot == prev_check_slot);
      if (!prev_idle) assume (fun_weights == prev_weights);
    end
    assume (track_hart < NUM_HARTS);
    assume (first_index < second_index && second_index < INDEX_MAX);
    assume (first_symbol != second_symbol);
    assume (first_symbol != PAD_FRAME && second_symbol != PAD_FRAME);
    assume (check_slot <= DATA_POS_LAST);
    if (fun_start) assume (prev_idle && !prev_offer);
  end

  // The funnel never looks at frame data, so each tracked frame can be given
  // a value that no other frame carries. An encoder never writes an all-PAD
  // frame, so an all-PAD data frame at the sink is a filler.
  genvar hart;
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_data
      wire [FRAME_W-1:0] data = frame_data[hart*FRAME_W+:FRAME_W];
      wire is_track = (track_hart == hart);

      always @(*) begin
        assume (fun_weights[4*hart+:4] <= WEIGHT_MAX);
        if (frame_valid[hart]) begin
          assume (data != PAD_FRAME);
          if (is_track && hart_count == first_index) begin
            assume (data == first_symbol);
          end else begin
            assume (data != first_symbol);
          end
          if (is_track && hart_count == second_index) begin
            assume (data == second_symbol);
          end else begin
            assume (data != second_symbol);
          end
        end
      end
    end
  endgenerate

  // TAKEN FRAMES
  // A tracked frame taken outside a discard is offered to the sink from the
  // next cycle until the sink accepts it, and at no other time.
  always @(*) begin
    if (rst_fabric_n) begin
      assert (first_at_sink == first_pending);
      assert (second_at_sink == second_pending);
    end
  end

  // HANDSHAKE
`ifdef FUNNEL_ORDER
  always @(*) begin
    if (rst_fabric_n) begin
      assert ((frame_ready & ~frame_valid) == {NUM_HARTS{1'b0}});
      if (!fun_discard) assert ((frame_ready & (frame_ready - 1'b1)) == {NUM_HARTS{1'b0}});
      if (prev_hold) assert (seg_valid && seg_data == prev_seg_data && seg_last == prev_seg_last);
    end
  end

  // ORDER, LOSS AND DUPLICATION
  always @(*) begin
    if (rst_fabric_n) begin
      if (deliver_data && seg_data == first_symbol) assert (first_taken && !first_seen);
      if (deliver_data && seg_data == second_symbol) assert (second_taken && !second_seen);
      if (deliver_data && seg_data == second_symbol) assert (first_seen || first_dropped);
      if (prev_load && !prev_take && seg_valid && !seg_last) assert (seg_data == PAD_FRAME);
    end
  end
`endif

  // SEGMENT LAYOUT
`ifdef FUNNEL_LAYOUT
  always @(*) begin
    if (rst_fabric_n) begin
      if (deliver) assert (seg_last == (out_slot == INDEX_POS));
      if (deliver_index) assert (seg_data[127:124] == out_seq);
      if (deliver_index && first_code_due) assert (seg_data[4*first_pos+:4] == first_code);
      if (deliver_index && second_code_due) assert (seg_data[4*second_pos+:4] == second_code);
      if (deliver_index && slot_seen && slot_pad) assert (seg_data[4*check_slot+:4] == FILLER_CODE);
      if (prev_load && seg_valid && !seg_last && seg_data == PAD_FRAME)
        assert (prev_flush && !prev_discard);
    end
  end
`endif

  // PROGRESS
`ifdef FUNNEL_PROGRESS
  always @(*) begin
    if (rst_fabric_n) assert (wait_count <= progress_bound);
  end
`endif

  // FLUSH DRAIN
`ifdef FUNNEL_FLUSH
  always @(*) begin
    if (rst_fabric_n) begin
      assert (flush_count <= FLUSH_BOUND);
      if (fun_idle && !fun_discard) assert (out_slot == 5'd0 && !seg_valid);
    end
  end
`endif

  // DISCARD
`ifdef FUNNEL_DISCARD
  always @(*) begin
    if (rst_fabric_n) begin
      if (fun_discard) assert (frame_ready == frame_valid);
      if (prev_load && prev_discard) assert (!seg_valid);
      if (prev_load && prev_discard && fun_discard) assert (fun_idle);
      if (first_dropped) assert (!first_at_sink);
      if (second_dropped) assert (!second_at_sink);
    end
  end
`endif

  // SESSION START
  // A start loads nothing, so the index of a discarded segment never leads
  // the new session.
`ifdef FUNNEL_START
  assert property (@(posedge clk_fabric) !(rst_fabric_n && prev_start && seg_valid));
`endif

  // WEIGHTED TURNS
  // A reference arbiter follows the rule at the ports: each hart in turn,
  // from hart 0 upward, is granted up to its weight plus one frames that
  // are ready, one a cycle, and the turn passes to the next hart with a
  // frame as soon as the hart has none. A data slot that can be loaded goes
  // to a frame whenever one is offered.
  reg [2:0] ref_turn;
  reg [4:0] ref_sent;
  reg [2:0] ref_next;
  reg ref_found;
  reg [4:0] run_frames;  // frames of the turn granted in consecutive cycles
  wire [4:0] ref_weight = {1'b0, fun_weights[4*ref_turn+:4]};
  wire ref_stay = frame_valid[ref_turn] && ref_sent <= ref_weight;
  wire [2:0] ref_hart = ref_stay ? ref_turn : ref_next;
  wire data_slot = load && slot != INDEX_POS && !fun_discard && !fun_start;
  wire granted = |take && !fun_discard;

  always @(*) begin : p_ref_next
    integer step;
    reg [3:0] hart;
    ref_next  = 3'd0;
    ref_found = 1'b0;
    for (step = NUM_HARTS; step >= 1; step = step - 1) begin
      hart = {1'b0, ref_turn} + step[3:0];
      if (hart >= NUM_HARTS) hart = hart - NUM_HARTS[3:0];
      if (frame_valid[hart[2:0]]) begin
        ref_next  = hart[2:0];
        ref_found = 1'b1;
      end
    end
  end

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      ref_turn   <= 3'd0;
      ref_sent   <= 5'd0;
      run_frames <= 5'd0;
    end else if (fun_start) begin
      ref_turn   <= 3'd0;
      ref_sent   <= 5'd0;
      run_frames <= 5'd0;
    end else if (granted) begin
      if (ref_stay) begin
        ref_sent   <= ref_sent + 5'd1;
        run_frames <= (prev_take && run_frames == ref_sent) ? run_frames + 5'd1 : 5'd1;
      end else begin
        ref_turn   <= ref_next;
        ref_sent   <= 5'd1;
        run_frames <= 5'd1;
      end
    end
  end

`ifdef FUNNEL_TURN
  always @(*) begin
    if (rst_fabric_n) begin
      if (data_slot && |frame_valid) assert (frame_ready == (1 << ref_hart));
      if (!data_slot && !fun_discard) assert (frame_ready == {NUM_HARTS{1'b0}});
    end
  end
`endif

  // REACHABILITY
`ifdef FUNNEL_COVER
  always @(*) begin
    if (rst_fabric_n) begin
      cover (deliver_index && first_code_due && second_code_due);
      cover (second_seen && first_pos + 5'd2 < second_pos && !first_dropped);
      cover (wait_count == progress_bound && others_turns == (NUM_HARTS - 1) * (WEIGHT_MAX + 1));
      cover (flush_count == FLUSH_BOUND);
      cover (deliver_index && slot_seen && slot_pad && first_code_due);
      cover (first_dropped && second_seen);
      cover (fun_discard && |take && prev_load && prev_discard);
      cover (fun_start && prev_discard && !fun_discard && slot == INDEX_POS);
      cover (granted && ref_stay && prev_take && run_frames == ref_weight &&
             ref_weight == WEIGHT_MAX && ref_turn != 3'd0);
    end
  end
`endif

  // INDUCTION LEMMAS
  always @(*) begin
    if (rst_fabric_n) begin
      assert (!(first_seen && first_dropped) && !(second_seen && second_dropped));
      if (first_seen) assert (first_taken);
      if (second_seen) assert (second_taken);
      if (first_code_due) assert (first_seen);
      if (second_code_due) assert (second_seen);
      assert (slot == held_frames);
      if (seg_last) assert (seg_valid);
      if (prev_idle && !prev_offer) assert (!seg_valid);
      if (seg_valid) assert (seg_last == (out_slot == INDEX_POS));
      assert (seq == out_seq + {3'd0, seg_valid && seg_last});
      if (first_code_due) assert (first_pos < held_frames || seg_last);
      if (second_code_due) assert (second_pos < held_frames || seg_last);
      if (slot_seen) assert (check_slot < held_frames || seg_last);
      if (seg_valid && seg_last) begin
        if (first_code_due) assert (seg_data[4*first_pos+:4] == first_code);
        if (second_code_due) assert (seg_data[4*second_pos+:4] == second_code);
        if (slot_seen && slot_pad) assert (seg_data[4*check_slot+:4] == FILLER_CODE);
        assert (seg_data[127:124] == out_seq);
      end else begin
        if (first_code_due) assert (codes[4*first_nibble+:4] == first_code);
        if (second_code_due) assert (codes[4*second_nibble+:4] == second_code);
        if (slot_seen && slot_pad) assert (codes[4*check_nibble+:4] == FILLER_CODE);
      end
      if (first_pending) assert (codes[123:120] == first_code);
      if (second_pending) assert (codes[123:120] == second_code);
      if (seg_valid && !seg_last && seg_data == PAD_FRAME) assert (codes[123:120] == FILLER_CODE);
      assert (turn < NUM_HARTS);
      assert (turn == ref_turn && turn_count == ref_sent);
      assert (run_frames <= ref_sent);
`ifdef FUNNEL_PROGRESS
      if (frame_valid[track_hart])
        assert ({2'd0, wait_count} + {2'd0, others_left} + {2'd0, index_left} <=
            {2'd0, progress_bound});
`endif
`ifdef FUNNEL_FLUSH
      assert ({1'b0, flush_count} + {3'd0, flush_left} <= {1'b0, FLUSH_BOUND});
`endif
    end
  end

endmodule
