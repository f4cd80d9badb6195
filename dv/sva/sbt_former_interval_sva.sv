// INTERVAL RULE OF THE FORMER
module sbt_former_interval_sva #(
    parameter int PROGRESS_BOUND = 12
) (
    input logic         clk_core,
    input logic         rst_core_n,
    input logic         be_clear,
    input logic [  2:0] dp_valid,
    input logic [230:0] dp_head,
    input logic [  1:0] dp_take,
    input logic         beat_ready,
    input logic         former_idle,
    input logic         barrier_done,  // the pass of a barrier ends
    input logic         barrier_send,  // a beat with a barrier header is sent
    input logic         pass_send,
    input logic         data_send,
    input logic [127:0] data_beat,
    input logic [  4:0] data_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int HEADS = SBT_BE_DP_HEADS;
  localparam int ENTRY_W = SBT_DP_W;
  localparam int PACKET_W = 8 * SBT_DADDR_BYTES;
  localparam int PENDING = 8;  // taken data packets not yet sent

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || be_clear);

  // TAKEN ENTRIES
  logic [HEADS-1:0] taken;
  logic [HEADS-1:0] taken_data;
  logic [1:0] tokens_ahead[HEADS];  // held tokens and tokens taken ahead of the head
  logic [1:0] take_tokens;
  logic [1:0] held_tokens;  // taken, barrier not yet done
  logic [1:0] ahead_tokens;  // taken, barrier header not yet sent
  logic [2:0] taken_interval;  // tokens taken, modulo 8
  logic [2:0] sent_interval;  // barrier headers sent, modulo 8
  logic take_ok;

  always_comb begin
    take_tokens = '0;
    take_ok = 1'b1;
    for (int head = 0; head < HEADS; head++) begin
      taken[head] = head < dp_take;
      taken_data[head] = taken[head] && !dp_head[head*ENTRY_W+SBT_DP_TOKEN];
      tokens_ahead[head] = held_tokens + take_tokens;
      if (taken[head] && (!dp_valid[head] || tokens_ahead[head] != 2'd0)) take_ok = 1'b0;
      if (taken[head]) take_tokens = take_tokens + {1'b0, dp_head[head*ENTRY_W+SBT_DP_TOKEN]};
    end
  end

  // PENDING DATA PACKETS
  // Every taken data packet is kept with its interval until a data beat
  // sends it. A data beat holds whole packets.
  logic [PACKET_W-1:0] pending_bytes[PENDING];
  logic [3:0] pending_len[PENDING];
  logic [2:0] pending_interval[PENDING];
  logic [2:0] pending_read;
  logic [2:0] pending_write;
  logic [3:0] pending_count;
  logic [127:0] expected_beat;
  logic [4:0] expected_count;
  logic [2:0] send_packets;
  logic send_interval_ok;

  always_comb begin
    expected_beat = '0;
    expected_count = '0;
    send_packets = '0;
    send_interval_ok = 1'b1;
    for (int packet = 0; packet < HEADS; packet++) begin
      logic [2:0] slot;
      slot = pending_read + packet[2:0];
      if (packet < pending_count && expected_count < data_count) begin
        for (int index = 0; index < SBT_DADDR_BYTES; index++) begin
          if (index < pending_len[slot]) begin
            expected_beat[8*(int'(expected_count)+index)+:8] = pending_bytes[slot][8*index+:8];
          end
        end
        expected_count = expected_count + {1'b0, pending_len[slot]};
        send_packets   = send_packets + 3'd1;
        if (pending_interval[slot] != sent_interval) send_interval_ok = 1'b0;
      end
    end
  end

  // The beat's unused bytes are not compared.
  logic [127:0] used_mask;
  always_comb begin
    for (int index = 0; index < SBT_BE_BEAT_BYTES; index++) begin
      used_mask[8*index+:8] = (index < data_count) ? 8'hff : 8'h00;
    end
  end

  // EMPTY INTERVALS
  logic barrier_seen;
  logic data_since_barrier;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      barrier_seen <= 1'b0;
      data_since_barrier <= 1'b0;
    end else if (barrier_done) begin
      barrier_seen <= 1'b1;
      data_since_barrier <= 1'b0;
    end else if (data_send) begin
      data_since_barrier <= 1'b1;
    end
  end

  // WAITING FOR A TOKEN
  logic token_offered;
  logic [4:0] wait_count;

  always_comb begin
    token_offered = 1'b0;
    for (int head = 0; head < HEADS; head++) begin
      if (dp_valid[head] && dp_head[head*ENTRY_W+SBT_DP_TOKEN]) token_offered = 1'b1;
    end
  end

  // BOOKKEEPING
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      held_tokens <= '0;
      ahead_tokens <= '0;
      taken_interval <= '0;
      sent_interval <= '0;
      pending_read <= '0;
      pending_write <= '0;
      pending_count <= '0;
      wait_count <= '0;
    end else if (be_clear) begin
      held_tokens <= '0;
      ahead_tokens <= '0;
      taken_interval <= '0;
      sent_interval <= '0;
      pending_read <= '0;
      pending_write <= '0;
      pending_count <= '0;
      wait_count <= '0;
    end else begin
      logic [2:0] write_slot;
      logic [2:0] interval;
      logic [3:0] count;
      write_slot = pending_write;
      interval = taken_interval;
      count = pending_count;
      for (int head = 0; head < HEADS; head++) begin
        if (taken_data[head]) begin
          pending_bytes[write_slot] <= dp_head[head*ENTRY_W+:PACKET_W];
          pending_len[write_slot] <= dp_head[head*ENTRY_W+SBT_DP_LEN+:4];
          pending_interval[write_slot] <= interval;
          write_slot = write_slot + 3'd1;
          count = count + 4'd1;
        end
        if (taken[head] && dp_head[head*ENTRY_W+SBT_DP_TOKEN]) interval = interval + 3'd1;
      end
      if (data_send) begin
        pending_read <= pending_read + send_packets;
        count = count - {1'b0, send_packets};
      end
      pending_write <= write_slot;
      pending_count <= count;
      taken_interval <= interval;
      held_tokens <= held_tokens + take_tokens - {1'b0, barrier_done};
      ahead_tokens <= ahead_tokens + take_tokens - {1'b0, barrier_send};
      if (barrier_send) sent_interval <= sent_interval + 3'd1;

      if (!token_offered || ahead_tokens != 2'd0 || take_tokens != 2'd0) wait_count <= '0;
      else if (beat_ready && wait_count != 5'd31) wait_count <= wait_count + 5'd1;
    end
  end

  // INTERVAL RULE AT THE TAKE
  former_take_offered_only :
  assert property (dp_take != 2'd0 |-> take_ok);
  former_token_held_once :
  assert property (held_tokens <= 2'd1);
  former_token_before_barrier :
  assert property (barrier_done |-> held_tokens == 2'd1);

  // INTERVAL RULE IN THE STREAM
  former_header_after_token :
  assert property (barrier_send |-> ahead_tokens != 2'd0);
  former_header_once :
  assert property (ahead_tokens <= 2'd1);
  former_data_in_interval :
  assert property (data_send |-> send_interval_ok);

  // ORDER, LOSS AND DUPLICATION
  former_data_whole_packets :
  assert property (data_send |-> data_count != 5'd0 && expected_count == data_count);
  former_data_in_order :
  assert property (data_send |-> ((data_beat ^ expected_beat) & used_mask) == '0);
  former_pass_beat_kept :
  assert property (!(data_send && pass_send));
  former_pending_limit :
  assert property (pending_count <= 4'd4);
  former_idle_drained :
  assert property (former_idle |-> pending_count == 4'd0);

  // PROGRESS
  former_token_reached :
  assert property (wait_count <= 5'(PROGRESS_BOUND));

  // REACHABILITY
  cover_empty_interval :
  cover property (barrier_done && barrier_seen && !data_since_barrier);
  cover_data_ahead_of_token :
  cover property (data_send && held_tokens == 2'd1);
  cover_three_packets :
  cover property (data_send && send_packets == 3'd3);

endmodule

// The checker reads the former's own events, so it is bound at the former.
// With data trace off no barrier waits for a token, so its barriers are
// not counted.
bind sbt_former sbt_former_interval_sva u_interval_sva (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .be_clear(be_clear),
    .dp_valid(dp_valid),
    .dp_head(dp_head),
    .dp_take(dp_take),
    .beat_ready(beat_ready),
    .former_idle(former_idle),
    .barrier_done(sbt_former_data_on && sbt_former_bar_done),
    .barrier_send(sbt_former_data_on && sbt_former_push && ((sbt_former_pick[0][SBT_BE_CAND_BAR] &&
        sbt_former_slice_q == 2'd0) || (sbt_former_fit1 && sbt_former_pick[1][SBT_BE_CAND_BAR]) ||
        (sbt_former_fit2 && sbt_former_pick[2][SBT_BE_CAND_BAR]))),
    .pass_send(sbt_former_push),
    .data_send(sbt_former_data_grant),
    .data_beat(sbt_former_data_beat_q),
    .data_count(sbt_former_data_count_q)
);
