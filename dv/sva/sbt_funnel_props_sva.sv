module sbt_funnel_props_sva #(
    parameter int NUM_HARTS = 8
) (
    input logic                     clk_fabric,
    input logic                     rst_fabric_n,
    input logic                     fun_start,
    input logic                     fun_flush,
    input logic                     fun_discard,
    input logic [  4*NUM_HARTS-1:0] fun_weights,
    input logic                     fun_idle,
    input logic [    NUM_HARTS-1:0] frame_valid,
    input logic [    NUM_HARTS-1:0] frame_ready,
    input logic [128*NUM_HARTS-1:0] frame_data,
    input logic [    NUM_HARTS-1:0] frame_entry,
    input logic                     seg_valid,
    input logic                     seg_ready,
    input logic [            127:0] seg_data,
    input logic                     seg_last
);

  localparam int DATA_FRAMES = 31;
  localparam logic [4:0] INDEX_POS = 5'd31;
  localparam logic [3:0] FILLER_CODE = 4'b1000;
  localparam logic [127:0] PAD_FRAME = '0;
  localparam logic [7:0] FLUSH_BOUND = 8'd32;
  localparam int HART_W = NUM_HARTS > 1 ? $clog2(NUM_HARTS) : 1;

  default clocking cb @(posedge clk_fabric);
  endclocking
  default disable iff (!rst_fabric_n);

  // PORT EVENTS
  logic [NUM_HARTS-1:0] take;
  logic load;
  logic deliver;
  logic deliver_data;
  logic deliver_index;

  assign take = frame_valid & frame_ready;
  assign load = !seg_valid || seg_ready;
  assign deliver = seg_valid && seg_ready;
  assign deliver_data = deliver && !seg_last;
  assign deliver_index = deliver && seg_last;

  // SEGMENT POSITION
  logic [4:0] out_slot;  // frames delivered in the open segment
  logic [3:0] out_seq;
  logic [DATA_FRAMES-1:0] code_known;  // data frames whose code the checker knows
  logic [4*DATA_FRAMES-1:0] code_expected;
  logic [4*DATA_FRAMES-1:0] code_mismatch;
  logic [NUM_HARTS-1:0] hart_delivers;
  logic [4*NUM_HARTS-1:0] hart_codes;
  logic known_now;
  logic [3:0] code_now;

  always_comb begin
    known_now = deliver_data && seg_data == PAD_FRAME;
    code_now  = FILLER_CODE;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (hart_delivers[hart]) begin
        known_now = 1'b1;
        code_now  = hart_codes[4*hart+:4];
      end
    end
    for (int slot = 0; slot < DATA_FRAMES; slot++) begin
      code_mismatch[4*slot+:4] = code_known[slot] ? (seg_data[4*slot+:4] ^ code_expected[4*slot+:4])
          : 4'd0;
    end
  end

  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      out_slot   <= '0;
      out_seq    <= '0;
      code_known <= '0;
    end else if (fun_start) begin
      out_slot   <= '0;
      out_seq    <= '0;
      code_known <= '0;
    end else if (deliver_index) begin
      out_slot   <= '0;
      out_seq    <= out_seq + 4'd1;
      code_known <= '0;
    end else if (deliver_data) begin
      out_slot <= out_slot + 5'd1;
      if (known_now) begin
        code_known[out_slot] <= 1'b1;
        code_expected[4*out_slot+:4] <= code_now;
      end
    end
  end

  // PREVIOUS CYCLE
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

  // ENVIRONMENT
  // A session starts in the cycle after one in which the funnel was idle and
  // no hart offered a frame, as the register file starts it. The discard is
  // free to change in the start cycle. The weights change only after an idle
  // cycle.
  m_start_idle :
  assume property (fun_start |-> prev_idle && !prev_offer);

  m_weights_idle :
  assume property (!prev_idle |-> fun_weights == $past(fun_weights));

  // HANDSHAKE
  a_grant_offered :
  assert property ((frame_ready & ~frame_valid) == '0);

  a_one_grant :
  assert property (!fun_discard |-> $onehot0(frame_ready));

  a_taken_only :
  assert property (load && !(take != '0 && !fun_discard) |=>
      !(seg_valid && !seg_last && seg_data != PAD_FRAME));

  a_seg_hold :
  assert property (seg_valid && !seg_ready |=> seg_valid && $stable(seg_data) && $stable(seg_last));

  // SEGMENT LAYOUT
  a_index_every_32 :
  assert property (deliver |-> seg_last == (out_slot == INDEX_POS));

  a_index_sequence :
  assert property (deliver_index |-> seg_data[127:124] == out_seq);

  a_index_codes :
  assert property (deliver_index |-> code_mismatch == '0);

  a_filler_in_flush :
  assert property (load && !(fun_flush && !fun_discard) |=>
      !(seg_valid && !seg_last && seg_data == PAD_FRAME));

  // FLUSH DRAIN
  logic [7:0] flush_count;
  logic flush_waiting;

  assign flush_waiting = fun_flush && frame_valid == '0 && !fun_discard && !fun_start && !fun_idle;

  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) flush_count <= '0;
    else if (!flush_waiting) flush_count <= '0;
    else if (load) flush_count <= flush_count + 8'd1;
  end

  a_flush_bound :
  assert property (flush_count <= FLUSH_BOUND);

  a_idle_closed :
  assert property (fun_idle && !fun_discard |-> out_slot == '0 && !seg_valid);

  // DISCARD
  a_discard_takes_all :
  assert property (fun_discard |-> frame_ready == frame_valid);

  a_discard_no_output :
  assert property (load && fun_discard |=> !seg_valid);

  a_discard_idle :
  assert property (load && fun_discard |=> !fun_discard || fun_idle);

  // SESSION START
  // A start loads nothing, whatever the discard does in its cycle, so the
  // first frame of a session is never the index frame of an earlier one.
  a_start_empty :
  assert property (fun_start |=> !seg_valid);

  // WEIGHTED TURNS
  // Each hart in turn, from hart 0 upward, is granted up to its weight plus
  // one frames that are ready, one a cycle, and the turn passes to the next
  // hart with a frame as soon as the hart has none. A data slot that can be
  // loaded goes to a frame whenever one is offered.
  logic [4:0] out_slot_load;
  logic [HART_W-1:0] ref_turn;
  logic [4:0] ref_sent;
  logic [HART_W-1:0] ref_hart;
  logic ref_stay;
  logic data_slot;

  always_comb begin
    ref_stay = frame_valid[ref_turn] && ref_sent <= 5'(fun_weights[4*ref_turn+:4]);
    ref_hart = ref_turn;
    if (!ref_stay) begin
      for (int step = NUM_HARTS; step >= 1; step--) begin
        if (frame_valid[(int'(ref_turn)+step)%NUM_HARTS]) begin
          ref_hart = HART_W'((int'(ref_turn) + step) % NUM_HARTS);
        end
      end
    end
  end

  // The funnel's own slot counts the frames loaded into the open segment.
  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      out_slot_load <= '0;
    end else if (fun_start) begin
      out_slot_load <= '0;
    end else if (load && !fun_discard) begin
      if (out_slot_load == INDEX_POS) out_slot_load <= '0;
      else if (take != '0 || (fun_flush && out_slot_load != '0))
        out_slot_load <= out_slot_load + 5'd1;
    end
  end

  assign data_slot = load && out_slot_load != INDEX_POS && !fun_discard && !fun_start;

  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      ref_turn <= '0;
      ref_sent <= '0;
    end else if (fun_start) begin
      ref_turn <= '0;
      ref_sent <= '0;
    end else if (take != '0 && !fun_discard) begin
      if (ref_stay) begin
        ref_sent <= ref_sent + 5'd1;
      end else begin
        ref_turn <= ref_hart;
        ref_sent <= 5'd1;
      end
    end
  end

  a_weighted_turn :
  assert property (data_slot && frame_valid != '0 |-> frame_ready == NUM_HARTS'(1) << ref_hart);

  a_no_grant_outside_slot :
  assert property (!data_slot && !fun_discard |-> frame_ready == '0);

  // PER HART
  // Each hart tracks its next two taken frames, captured by value, and
  // starts a new pair once both have left or been dropped. No other frame
  // may carry the value of a tracked frame, which the funnel unit test
  // guarantees by putting the hart and its frame count in every frame.
  logic [7:0] weight_sum;

  always_comb begin
    weight_sum = '0;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      weight_sum = weight_sum + 8'(fun_weights[4*hart+:4]) + 8'd1;
    end
  end

  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_hart
    logic [127:0] data;
    logic [3:0] code;
    logic [1:0] captured;  // 0 none, 1 first, 2 both
    logic [127:0] first_symbol;
    logic [127:0] second_symbol;
    logic [3:0] first_code;
    logic [3:0] second_code;
    logic first_dropped;
    logic first_seen;
    logic second_dropped;
    logic second_seen;
    logic first_pending;
    logic second_pending;
    logic first_at_sink;
    logic second_at_sink;
    logic first_live;
    logic second_live;
    logic [7:0] others_turns;
    logic [7:0] progress_bound;
    logic [7:0] wait_count;
    logic progress_waiting;

    assign data = frame_data[128*hart+:128];
    assign code = {frame_entry[hart], 3'(hart)};
    assign first_live = captured != 2'd0;
    assign second_live = captured == 2'd2;
    assign first_pending = first_live && !first_dropped && !first_seen;
    assign second_pending = second_live && !second_dropped && !second_seen;
    assign first_at_sink = first_live && seg_valid && !seg_last && seg_data == first_symbol;
    assign second_at_sink = second_live && seg_valid && !seg_last && seg_data == second_symbol;
    assign hart_delivers[hart] = deliver && (first_at_sink || second_at_sink);
    assign hart_codes[4*hart+:4] = first_at_sink ? first_code : second_code;

    always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
      if (!rst_fabric_n) begin
        captured       <= 2'd0;
        first_dropped  <= 1'b0;
        first_seen     <= 1'b0;
        second_dropped <= 1'b0;
        second_seen    <= 1'b0;
      end else if (second_live && !second_pending && !first_pending) begin
        captured <= 2'd0;
      end else begin
        if (take[hart] && captured == 2'd0) begin
          captured      <= 2'd1;
          first_symbol  <= data;
          first_code    <= code;
          first_dropped <= fun_discard;
          first_seen    <= 1'b0;
        end
        if (take[hart] && captured == 2'd1) begin
          captured       <= 2'd2;
          second_symbol  <= data;
          second_code    <= code;
          second_dropped <= fun_discard;
          second_seen    <= 1'b0;
        end
        if (deliver && first_at_sink) first_seen <= 1'b1;
        if (deliver && second_at_sink) second_seen <= 1'b1;
      end
    end

    // Distinct values for the tracked frames
    for (genvar other = 0; other < NUM_HARTS; other++) begin : g_unique
      m_first_unique :
      assume property (frame_valid[other] && first_live |->
          frame_data[128*other+:128] != first_symbol);

      m_second_unique :
      assume property (frame_valid[other] && second_live |->
          frame_data[128*other+:128] != second_symbol);
    end

    // Taken frames
    a_first_at_sink :
    assert property (first_live |-> first_at_sink == first_pending);

    a_second_at_sink :
    assert property (second_live |-> second_at_sink == second_pending);

    a_in_order :
    assert property (deliver && second_at_sink |-> first_seen || first_dropped);

    a_no_repeat :
    assert property (deliver && first_at_sink |-> !first_seen);

    a_dropped_stays :
    assert property (first_dropped |-> !first_at_sink);

    // Progress within a bound of load cycles
    assign others_turns = weight_sum - 8'(fun_weights[4*hart+:4]) - 8'd1;
    assign progress_bound = others_turns + 8'd1 + 8'(others_turns >= 8'd31) +
        8'(others_turns >= 8'd62) + 8'(others_turns >= 8'd93);
    assign progress_waiting = frame_valid[hart] && !frame_ready[hart] && !fun_start;

    always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
      if (!rst_fabric_n) wait_count <= '0;
      else if (!progress_waiting) wait_count <= '0;
      else if (load) wait_count <= wait_count + 8'd1;
    end

    a_progress :
    assert property (wait_count <= progress_bound);
  end

endmodule

bind sbt_funnel sbt_funnel_props_sva #(
    .NUM_HARTS(NUM_HARTS)
) u_funnel_props_sva (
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
