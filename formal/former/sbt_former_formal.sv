module sbt_former_formal #(
    parameter QUEUE_DEPTH = 4,
    parameter PROGRESS_BOUND = 12
) (
    input wire         clk_core,
    input wire         rst_core_n,
    input wire         be_clear,
    input wire [  1:0] cfg_va_code,
    input wire [  5:0] cfg_bmap,
    input wire [ 15:0] cfg_sync_config,
    input wire [  7:0] cfg_data_config,
    input wire         pass_offer,
    input wire         pass_first,
    input wire         pass_last,
    input wire         pass_flush,
    input wire [  3:0] pass_lanes,
    input wire [ 39:0] pass_ctrl,
    input wire [ 31:0] pass_map,
    input wire [  4:0] pass_map_count,
    input wire [  1:0] pass_op_valid,
    input wire [  3:0] pass_op_lane,
    input wire [127:0] pass_op_value,
    input wire [  7:0] pass_op_length,
    input wire [  1:0] pass_op_form,
    input wire [  1:0] pass_op_hit,
    input wire [  7:0] pass_op_index,
    input wire [188:0] pass_payload,
    input wire         beat_ready,
    input wire         push_offer,       // one output queue entry a cycle
    input wire         push_token,
    input wire [  3:0] push_len
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HEADS = SBT_BE_DP_HEADS;

  // DATA BYTE CODE
  // The former never looks inside a data packet, so the bench fills every
  // byte of one with a code that the checks read back where the beat is
  // sent. A data byte is 1ttt11ss, where t is its interval (tokens pushed
  // ahead of it, modulo 8) and s its packet's number modulo 4.
  function [7:0] data_code;
    input [2:0] interval;
    input [1:0] number;
    begin
      data_code = {1'b1, interval, 2'b11, number};
    end
  endfunction

  function is_data_byte;
    input [7:0] value;
    begin
      is_data_byte = value[7] && (value[3:2] == 2'b11);
    end
  endfunction

  wire former_ready;
  wire pass_load = pass_offer && former_ready;

  wire beat_valid;
  wire [SBT_BE_BEAT_W-1:0] beat_data;
  wire [SBT_BE_BEAT_CNT_W-1:0] beat_count;
  wire beat_align;
  wire beat_flush;
  wire former_idle;

  // OUTPUT QUEUE MODEL
  reg [3:0] queue_len[0:QUEUE_DEPTH-1];
  reg queue_token[0:QUEUE_DEPTH-1];
  reg [2:0] queue_interval[0:QUEUE_DEPTH-1];
  reg [1:0] queue_number[0:QUEUE_DEPTH-1];
  reg [2:0] queue_count;
  reg [HEADS-1:0] dp_valid;
  reg [HEADS*SBT_DP_W-1:0] dp_head;
  wire [SBT_BE_DP_TAKE_W-1:0] dp_take;
  integer head;
  integer byte_pos;

  always @(*) begin
    for (head = 0; head < HEADS; head = head + 1) begin
      dp_valid[head] = queue_count > head;
      dp_head[head*SBT_DP_W+:SBT_DP_W] = {SBT_DP_W{1'b0}};
      dp_head[head*SBT_DP_W+SBT_DP_TOKEN] = queue_token[head];
      dp_head[head*SBT_DP_W+SBT_DP_LEN+:4] = queue_len[head];
      for (byte_pos = 0; byte_pos < SBT_DADDR_BYTES; byte_pos = byte_pos + 1) begin
        if (byte_pos < queue_len[head]) begin
          dp_head[head*SBT_DP_W+SBT_DP_DATA+8*byte_pos+:8] =
              data_code(queue_interval[head], queue_number[head]);
        end
      end
    end
  end

  sbt_former dut (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .be_clear       (be_clear),
      .cfg_va_code    (cfg_va_code),
      .cfg_bmap       (cfg_bmap),
      .cfg_sync_config(cfg_sync_config),
      .cfg_data_config(cfg_data_config),
      .pass_load      (pass_load),
      .pass_first     (pass_first),
      .pass_last      (pass_last),
      .pass_flush     (pass_flush),
      .pass_lanes     (pass_lanes),
      .pass_ctrl      (pass_ctrl),
      .pass_map       (pass_map),
      .pass_map_count (pass_map_count),
      .pass_op_valid  (pass_op_valid),
      .pass_op_lane   (pass_op_lane),
      .pass_op_value  (pass_op_value),
      .pass_op_length (pass_op_length),
      .pass_op_form   (pass_op_form),
      .pass_op_hit    (pass_op_hit),
      .pass_op_index  (pass_op_index),
      .pass_payload   (pass_payload),
      .former_ready   (former_ready),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .beat_count     (beat_count),
      .beat_align     (beat_align),
      .beat_flush     (beat_flush),
      .beat_ready     (beat_ready),
      .dp_valid       (dp_valid),
      .dp_head        (dp_head),
      .dp_take        (dp_take),
      .former_idle    (former_idle)
  );

  // FORMER EVENTS
  // Beats are checked where the former sends them, because a pass beat and
  // a data beat are told apart there. The skid and output registers behind
  // keep their order. A barrier is written when the beat that holds its
  // header is sent, and it is done when its pass ends.
  wire barrier_done = dut.sbt_former_bar_done;
  wire data_send = dut.sbt_former_data_grant;
  wire pass_send = dut.sbt_former_push;
  wire [SBT_BE_BEAT_W-1:0] data_beat = dut.sbt_former_data_beat_q;
  wire [SBT_BE_BEAT_CNT_W-1:0] data_count = dut.sbt_former_data_count_q;
  wire barrier_send = pass_send && ((dut.sbt_former_pick[0][SBT_BE_CAND_BAR] &&
      dut.sbt_former_slice_q == 2'd0) ||
      (dut.sbt_former_fit1 && dut.sbt_former_pick[1][SBT_BE_CAND_BAR]) ||
      (dut.sbt_former_fit2 && dut.sbt_former_pick[2][SBT_BE_CAND_BAR]));
  wire push = push_offer && queue_count < QUEUE_DEPTH;

  // TRACKING STATE
  // The counts are kept as differences, which stay small.
  reg step_zero = 1'b1;
  reg [2:0] push_interval;  // tokens pushed, modulo 8
  reg [1:0] push_number;  // data entries pushed, modulo 4
  reg [2:0] taken_interval;  // tokens taken, modulo 8
  reg [2:0] sent_interval;  // barrier headers sent, modulo 8
  reg [1:0] sent_number;  // packet of the last data byte sent
  reg sent_started;
  reg [1:0] held_tokens;  // taken, barrier not yet done
  reg [1:0] ahead_tokens;  // taken, barrier header not yet sent
  reg [5:0] pending_bytes;  // taken, not yet sent
  reg [4:0] wait_count;
  reg [1:0] prev_va_code;
  reg [5:0] prev_bmap;
  reg [15:0] prev_sync_config;
  reg [7:0] prev_data_config;

  // TAKEN ENTRIES
  reg [HEADS-1:0] taken;
  reg [5:0] take_bytes;
  reg [1:0] take_tokens;
  reg [1:0] tokens_ahead[0:HEADS-1];  // held tokens and tokens taken ahead of the head

  always @(*) begin
    take_bytes  = 6'd0;
    take_tokens = 2'd0;
    for (head = 0; head < HEADS; head = head + 1) begin
      taken[head] = head < dp_take;
      tokens_ahead[head] = held_tokens + take_tokens;
      if (taken[head]) begin
        take_bytes  = take_bytes + {2'd0, queue_len[head]};
        take_tokens = take_tokens + {1'b0, queue_token[head]};
      end
    end
  end

  // DATA BEAT CONTENTS
  reg [SBT_BE_BEAT_BYTES-1:0] beat_used;
  reg [1:0] number_before[0:SBT_BE_BEAT_BYTES-1];  // packet of the data byte ahead
  reg started_before[0:SBT_BE_BEAT_BYTES-1];
  reg [1:0] beat_number;
  reg beat_started;
  reg token_offered;  // a token among the heads

  always @(*) begin
    beat_number  = sent_number;
    beat_started = sent_started;
    for (byte_pos = 0; byte_pos < SBT_BE_BEAT_BYTES; byte_pos = byte_pos + 1) begin
      beat_used[byte_pos] = byte_pos < data_count;
      number_before[byte_pos] = beat_number;
      started_before[byte_pos] = beat_started;
      if (beat_used[byte_pos]) begin
        beat_number  = data_beat[8*byte_pos+:2];
        beat_started = 1'b1;
      end
    end

    token_offered = 1'b0;
    for (head = 0; head < HEADS; head = head + 1) begin
      if (dp_valid[head] && queue_token[head]) token_offered = 1'b1;
    end
  end

  // A token waits on the former while every earlier barrier has been sent
  // and the packer takes beats.
  wire token_waiting = token_offered && ahead_tokens == 2'd0 && !be_clear;

  // BOOKKEEPING
  integer slot;
  reg [2:0] kept;

  always @(posedge clk_core) begin
    step_zero        <= 1'b0;
    prev_va_code     <= cfg_va_code;
    prev_bmap        <= cfg_bmap;
    prev_sync_config <= cfg_sync_config;
    prev_data_config <= cfg_data_config;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      queue_count   <= 3'd0;
      push_interval <= 3'd0;
      push_number   <= 2'd0;
      taken_interval <= 3'd0;
      sent_interval <= 3'd0;
      sent_number   <= 2'd0;
      sent_started  <= 1'b0;
      held_tokens   <= 2'd0;
      ahead_tokens  <= 2'd0;
      pending_bytes <= 6'd0;
      wait_count    <= 5'd0;
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        queue_len[slot]      <= 4'd0;
        queue_token[slot]    <= 1'b0;
        queue_interval[slot] <= 3'd0;
        queue_number[slot]   <= 2'd0;
      end
    end else if (be_clear) begin
      queue_count   <= 3'd0;
      push_interval <= 3'd0;
      push_number   <= 2'd0;
      taken_interval <= 3'd0;
      sent_interval <= 3'd0;
      sent_number   <= 2'd0;
      sent_started  <= 1'b0;
      held_tokens   <= 2'd0;
      ahead_tokens  <= 2'd0;
      pending_bytes <= 6'd0;
      wait_count    <= 5'd0;
    end else begin
      // Queue, taken from the head and written at the tail
      kept = queue_count - {1'b0, dp_take};
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        if (slot + dp_take < QUEUE_DEPTH) begin
          queue_len[slot]      <= queue_len[slot+dp_take];
          queue_token[slot]    <= queue_token[slot+dp_take];
          queue_interval[slot] <= queue_interval[slot+dp_take];
          queue_number[slot]   <= queue_number[slot+dp_take];
        end
        if (push && slot == kept) begin
          queue_len[slot]      <= push_token ? 4'd0 : push_len;
          queue_token[slot]    <= push_token;
          queue_interval[slot] <= push_interval;
          queue_number[slot]   <= push_number;
        end
      end
      queue_count <= kept + {2'd0, push};
      if (push && push_token) push_interval <= push_interval + 3'd1;
      if (push && !push_token) push_number <= push_number + 2'd1;

      // Former side
      held_tokens <= held_tokens + take_tokens - {1'b0, barrier_done};
      ahead_tokens <= ahead_tokens + take_tokens - {1'b0, barrier_send};
      taken_interval <= taken_interval + {1'b0, take_tokens};
      pending_bytes <= pending_bytes + take_bytes - (data_send ? {1'b0, data_count} : 6'd0);
      if (barrier_send) sent_interval <= sent_interval + 3'd1;
      if (data_send) begin
        sent_number  <= beat_number;
        sent_started <= beat_started;
      end

      if (!token_waiting || take_tokens != 2'd0) wait_count <= 5'd0;
      else if (beat_ready && wait_count != 5'd31) wait_count <= wait_count + 5'd1;
    end
  end

  // ENVIRONMENT
  // The configuration is quasi-static and the data mode is on. A pass has
  // at most one barrier lane and at most one op a lane, and an op holds 1
  // to 8 bytes. The packer takes nothing while the back end clears. The
  // output queue takes one entry a cycle, in any mix of data packets and
  // tokens, so a token can come before or after its barrier's pass.
  integer lane;
  integer op;
  reg [SBT_ML_W-1:0] lane_ctrl;
  reg [2:0] barrier_lanes;

  always @(*) begin
    if (step_zero) assume (!rst_core_n);
    if (!step_zero) begin
      assume (cfg_va_code == prev_va_code && cfg_bmap == prev_bmap);
      assume (cfg_sync_config == prev_sync_config && cfg_data_config == prev_data_config);
    end
    assume (cfg_bmap >= 6'd1 && cfg_bmap <= 6'd32);
    assume (cfg_data_config[SBT_CFG_DMODE_LSB+:SBT_CFG_DMODE_W] != SBT_DMODE_OFF);
    if (be_clear) assume (!beat_ready);

    barrier_lanes = 3'd0;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      lane_ctrl = pass_ctrl[lane*SBT_ML_W+:SBT_ML_W];
      assume (lane_ctrl[SBT_ML_BARRIER+:3] <= SBT_BAR_OVF);
      if (pass_lanes[lane] && lane_ctrl[SBT_ML_BARRIER+:3] != SBT_BAR_NONE) begin
        barrier_lanes = barrier_lanes + 3'd1;
      end
    end
    assume (barrier_lanes <= 3'd1);
    if (pass_op_valid == 2'b11) assume (pass_op_lane[1:0] != pass_op_lane[3:2]);
    for (op = 0; op < SBT_BE_LANES; op = op + 1) begin
      assume (pass_op_length[4*op+:4] >= 4'd1 && pass_op_length[4*op+:4] <= 4'd8);
    end

    if (!push_token) assume (push_len >= 4'd1 && push_len <= SBT_DADDR_BYTES);
  end

  // PORT RULE
  always @(*) begin
    if (rst_core_n) assert ({1'b0, dp_take} <= queue_count);
  end

  // INTERVAL RULE AT THE TAKE
  // Token k is taken before the pass of barrier k ends, and no entry
  // behind token k is taken until then.
`ifdef FORMER_TAKE
  always @(*) begin
    if (rst_core_n && !be_clear) begin
      assert (held_tokens <= 2'd1);
      if (barrier_done) assert (held_tokens == 2'd1);
      for (head = 0; head < HEADS; head = head + 1) begin
        if (taken[head]) assert (tokens_ahead[head] == 2'd0);
      end
    end
  end
`endif

  // INTERVAL RULE IN THE STREAM
  // Every data byte is sent in the interval of its token count, and a
  // barrier header is sent only after its token was taken. Empty intervals
  // are covered, because the interval count then steps by more than one
  // between two data bytes.
  //
  // The checks and their induction lemmas form one assertion, so that the
  // prover uses the lemmas as its invariant. The data beat register holds
  // the interval of the tokens taken before it, and the pass of a barrier
  // waits while that register is full and a token is held. A barrier
  // header has been sent once the pass position is past its rank.
`ifdef FORMER_STREAM
  wire data_full = dut.sbt_former_data_full_q;
  wire token_held = dut.sbt_former_token_q;
  wire [2:0] held_interval = taken_interval - {1'b0, held_tokens};
  wire barrier_in_pass = dut.sbt_former_valid_s5 && dut.sbt_former_cvalid_s5[SBT_BE_CAND_BAR];
  wire [SBT_BE_PKT_IDX_W-1:0] barrier_rank =
      dut.sbt_former_rank_s5[SBT_BE_CAND_BAR*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W];
  wire header_sent = barrier_in_pass && (dut.sbt_former_next_q > barrier_rank ||
      (dut.sbt_former_next_q == barrier_rank && dut.sbt_former_slice_q != 2'd0));
  reg sent_in_interval;
  reg held_in_interval;
  reg queue_in_order;
  integer entry;

  always @(*) begin
    sent_in_interval = 1'b1;
    held_in_interval = 1'b1;
    for (entry = 0; entry < SBT_BE_BEAT_BYTES; entry = entry + 1) begin
      if (beat_used[entry]) begin
        if (!is_data_byte(data_beat[8*entry+:8]) || data_beat[8*entry+4+:3] != sent_interval) begin
          sent_in_interval = 1'b0;
        end
        if (!is_data_byte(data_beat[8*entry+:8]) || data_beat[8*entry+4+:3] != held_interval) begin
          held_in_interval = 1'b0;
        end
      end
    end

    queue_in_order = queue_count <= QUEUE_DEPTH;
    if (queue_count != 3'd0 && queue_interval[0] != taken_interval) queue_in_order = 1'b0;
    for (entry = 1; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (entry < queue_count &&
          queue_interval[entry] != queue_interval[entry-1] + {2'd0, queue_token[entry-1]}) begin
        queue_in_order = 1'b0;
      end
    end
    if (queue_count == 3'd0 && push_interval != taken_interval) queue_in_order = 1'b0;
    if (queue_count != 3'd0 && push_interval != queue_interval[queue_count-1] +
        {2'd0, queue_token[queue_count-1]}) begin
      queue_in_order = 1'b0;
    end
  end

  wire stream_rule = (!data_send || sent_in_interval) &&
      (!barrier_send || ahead_tokens != 2'd0) && ahead_tokens <= 2'd1;
  wire stream_lemmas = (!data_full || held_in_interval) &&
      held_tokens == {1'b0, token_held} && ahead_tokens <= held_tokens &&
      taken_interval == sent_interval + {1'b0, ahead_tokens} &&
      (!(data_full && token_held) || ahead_tokens == 2'd1) && queue_in_order &&
      (!header_sent || token_held) &&
      ahead_tokens == held_tokens - {1'b0, header_sent};

  always @(*) begin
    if (rst_core_n && !be_clear) assert (stream_rule && stream_lemmas);
  end
`endif

  // ORDER, LOSS AND DUPLICATION
  // A data byte belongs to the packet of the byte before it or to the next
  // one, a pass beat is never dropped for a data beat, no byte is sent
  // before it is taken, and an idle former has sent every byte that it
  // took. As in the stream rule, the checks and their lemmas form one
  // assertion. Taken bytes wait only in the data beat register.
`ifdef FORMER_ORDER
  reg beat_in_order;
  integer entry;

  always @(*) begin
    beat_in_order = data_count != 5'd0;
    for (entry = 0; entry < SBT_BE_BEAT_BYTES; entry = entry + 1) begin
      if (beat_used[entry] && started_before[entry] &&
          data_beat[8*entry+:2] != number_before[entry] &&
          data_beat[8*entry+:2] != number_before[entry] + 2'd1) begin
        beat_in_order = 1'b0;
      end
    end
  end

  wire order_rule = !(data_send && pass_send) &&
      (!data_send || (beat_in_order && {1'b0, data_count} <= pending_bytes)) &&
      (!former_idle || pending_bytes == 6'd0);
  wire order_lemmas = pending_bytes == (dut.sbt_former_data_full_q ? {1'b0, data_count} : 6'd0) &&
      (!dut.sbt_former_data_full_q || beat_in_order);

  always @(*) begin
    if (rst_core_n && !be_clear) assert (order_rule && order_lemmas);
  end
`endif

  // PROGRESS
  // A token that the former may take is taken within PROGRESS_BOUND cycles
  // in which the packer is ready.
`ifdef FORMER_PROGRESS
  always @(*) begin
    if (rst_core_n) assert (wait_count <= PROGRESS_BOUND);
  end
`endif

  // REACHABILITY
`ifdef FORMER_COVER
  reg [3:0] seen_kinds;
  reg middle_seen;  // a data byte of interval 1
  reg late_seen;  // a data byte of interval 2
  wire [3:0] header_code = dut.sbt_former_bar_s5[3:0];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      seen_kinds  <= 4'd0;
      middle_seen <= 1'b0;
      late_seen   <= 1'b0;
    end else begin
      if (barrier_send && header_code == SBT_PKT_SYNC) seen_kinds[0] <= 1'b1;
      if (barrier_send && header_code == SBT_PKT_TRAP) seen_kinds[1] <= 1'b1;
      if (barrier_send && header_code == SBT_PKT_STOP) seen_kinds[2] <= 1'b1;
      if (barrier_send && header_code == SBT_PKT_OVF) seen_kinds[3] <= 1'b1;
      if (data_send && sent_interval == 3'd1) middle_seen <= 1'b1;
      if (data_send && sent_interval == 3'd2) late_seen <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_core_n && !be_clear) begin
      cover (seen_kinds == 4'b1111);
      cover (late_seen && !middle_seen && sent_number != 2'd0);
      cover (barrier_send && dut.sbt_former_aligned_s5 && sent_started);
      cover (data_send && dut.sbt_former_valid_s5 && !dut.sbt_former_wait_s5);
      cover (wait_count == 5'd6);
    end
  end
`endif

endmodule
