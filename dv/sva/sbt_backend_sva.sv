// FORMER CHECKER
module sbt_former_sva (
    input logic clk_core,
    input logic rst_core_n,
    input logic valid_s5,
    input logic have_s5,
    input logic finish_s5,
    input logic have0,
    input logic done0,
    input logic have1,
    input logic fit1,
    input logic have2,
    input logic fit2,
    input logic [3:0] total_s5,
    input logic [3:0] next_q
);

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n);

  // The window must agree with the step flags held in flops
  logic window_finish;
  assign window_finish = (!have0 || done0) && (!have1 || fit1) && (!have2 || fit2) &&
      ({1'b0, total_s5} <= {1'b0, next_q} + 5'd3);

  former_have_flag :
  assert property (valid_s5 |-> have_s5 == have0);
  former_finish_flag :
  assert property (valid_s5 |-> finish_s5 == window_finish);

  cover_finish_later_beat :
  cover property (valid_s5 && finish_s5 && next_q != 4'd0);

endmodule

// PACKER CHECKER
module sbt_packer_sva (
    input logic clk_core,
    input logic rst_core_n,
    input logic be_clear,
    input logic beat_valid,
    input logic [127:0] beat_data,
    input logic [4:0] beat_count,
    input logic beat_align,
    input logic beat_flush,
    input logic beat_ready,
    input logic [7:0] fifo_free,
    input logic fifo_wr_valid,
    input logic [31:0] carry_mask,
    input logic [5:0] fill,
    input logic pad_pending
);

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n);

  // Beat handshake
  beat_held :
  assert property (beat_valid && !beat_ready && !be_clear |=> beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_count
  ) && $stable(
      beat_align
  ) && $stable(
      beat_flush
  ));
  beat_size :
  assert property (beat_valid |-> beat_count <= 5'd16);
  beat_aligned_bytes :
  assert property (beat_valid && beat_align |-> beat_count != 5'd0);
  beat_empty_flush :
  assert property (beat_valid && beat_count == 5'd0 |-> beat_flush);

  // Fill level
  carry_thermometer :
  assert property ((carry_mask & (carry_mask + 32'd1)) == 32'd0);
  fill_limit :
  assert property (fill <= 6'd32);

  // FIFO write
  // A word released before a fabric reset can meet the FIFO already closed
  // in the reset's first cycle. The FIFO refuses it, and the packer clears
  // on the next edge, so a write without space is legal only then.
  write_has_space :
  assert property (fifo_wr_valid && fifo_free == 8'd0 |=> be_clear);
  write_not_in_clear :
  assert property (be_clear |-> !beat_ready);
  write_cleared :
  assert property (be_clear |=> !fifo_wr_valid);
  write_whole_word :
  assert property (fifo_wr_valid |-> $past(!be_clear && fill >= 6'd8));

  cover_full_carry :
  cover property (fill == 6'd32);
  cover_pad_stalled :
  cover property (pad_pending && !beat_valid && fill > 6'd24);

endmodule

// BACK-END CHECKER
module sbt_backend_sva (
    input logic clk_core,
    input logic rst_core_n,
    input logic fabric_reset,
    input logic evq_valid,
    input logic evq_pop,
    input logic bq_valid,
    input logic bq_pop,
    input logic advance,
    input logic former_ready,
    input logic skid_valid,
    input logic valid_s1,
    input logic [3:0] lanes_s1,
    input logic [3:0] has_barrier_s1,
    input logic barrier_s1,
    input logic last_s1,
    input logic valid_s4,
    input logic pass_load,
    input logic pass_first,
    input logic pass_last,
    input logic [3:0] pass_lanes,
    input logic [39:0] pass_ctrl,
    input logic [1:0] pass_op_valid,
    input logic [3:0] pass_op_lane,
    input logic beat_valid,
    input logic beat_ready,
    input logic fifo_wr_valid,
    input logic [7:0] fifo_free,
    input logic be_idle
);

  `include "sbt_defs.vh"

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n);

  // Lane classes of the pass at the former
  logic [3:0] lane_point;
  logic [3:0] lane_compress;
  logic [3:0] lane_barrier;
  logic [3:0] pass_compress;
  logic [3:0] pass_barrier;
  logic [1:0] op_lane[2];
  logic [2:0] pass_end;
  always_comb begin
    pass_end = 3'd0;
    for (int l = 0; l < 4; l++) begin
      logic [2:0] barrier;
      logic [1:0] tgt;
      barrier = pass_ctrl[l*SBT_ML_W+SBT_ML_BARRIER+:3];
      tgt = pass_ctrl[l*SBT_ML_W+SBT_ML_TGT+:2];
      lane_barrier[l] = barrier != SBT_BAR_NONE;
      lane_point[l] = barrier == SBT_BAR_TRAP || barrier == SBT_BAR_STOP || barrier == SBT_BAR_OVF;
      lane_compress[l] = lane_point[l] || tgt == SBT_TGT_ADDR || tgt == SBT_TGT_INDIRECT;
      if (pass_lanes[l]) pass_end = 3'(l + 1);
    end
    pass_compress = pass_lanes & lane_compress;
    pass_barrier = pass_lanes & lane_barrier;
    op_lane[0] = pass_op_lane[1:0];
    op_lane[1] = pass_op_lane[3:2];
  end

  // Lanes the next pass must start at, and payloads and entries in flight
  logic [2:0] next_lane;
  int payloads_owed;
  int entries_owed;
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      next_lane <= 3'd0;
      payloads_owed <= 0;
      entries_owed <= 0;
    end else if (fabric_reset) begin
      next_lane <= 3'd0;
      payloads_owed <= 0;
      entries_owed <= 0;
    end else begin
      if (pass_load) next_lane <= pass_last ? 3'd0 : pass_end;
      payloads_owed <= payloads_owed + int'(bq_pop) - int'(pass_load && pass_barrier != 4'd0);
      entries_owed  <= entries_owed + int'(evq_pop) - int'(pass_load && pass_last);
    end
  end

  // Queue heads
  pop_needs_entry :
  assert property (evq_pop |-> evq_valid);
  pop_needs_payload :
  assert property (bq_pop |-> bq_valid);
  pop_not_in_reset :
  assert property (fabric_reset |-> !evq_pop && !bq_pop && !pass_load);
  write_not_after_reset :
  assert property (fabric_reset |=> !fifo_wr_valid);
  pop_moves_pipe :
  assert property (evq_pop || bq_pop |-> advance);
  payloads_in_flight :
  assert property (payloads_owed >= 0 && payloads_owed <= 4);
  entries_in_flight :
  assert property (entries_owed >= 0 && entries_owed <= 5);
  idle_owes_nothing :
  assert property (be_idle |-> payloads_owed == 0 && entries_owed == 0);

  // Skid slot
  skid_holds_stages :
  assert property (!fabric_reset |-> advance == (!valid_s4 || !skid_valid));
  skid_fills :
  assert property (!fabric_reset && !skid_valid && valid_s4 && !former_ready |=> skid_valid);
  skid_waits :
  assert property (!fabric_reset && skid_valid && !former_ready |=> skid_valid);
  skid_drains :
  assert property (skid_valid && former_ready |=> !skid_valid);
  skid_ahead_of_s4 :
  assert property (skid_valid && former_ready && !fabric_reset |-> pass_load);

  // Registered flags of the pass in s1
  s1_last_flag :
  assert property (valid_s1 |-> last_s1 == lanes_s1[3]);
  s1_barrier_flag :
  assert property (valid_s1 |-> barrier_s1 == ((lanes_s1 & has_barrier_s1) != 4'd0));
  s1_flags_idle :
  assert property (!valid_s1 |-> !last_s1 && !barrier_s1);

  // Passes
  former_takes_pass :
  assert property (pass_load |-> former_ready);
  pass_not_empty :
  assert property (pass_load |-> pass_lanes != 4'd0);
  pass_lanes_in_order :
  assert property (pass_load |-> ((pass_lanes + (pass_lanes & -pass_lanes)) & pass_lanes) == 4'd0);
  pass_starts_after_last :
  assert property (pass_load |-> pass_lanes[next_lane[1:0]] && next_lane != 3'd4 &&
                   (pass_lanes & ((4'd1 << next_lane) - 4'd1)) == 4'd0);
  pass_first_lane :
  assert property (pass_load |-> pass_first == (next_lane == 3'd0));
  pass_last_lane :
  assert property (pass_load |-> pass_last == pass_lanes[3]);
  pass_two_compressions :
  assert property (pass_load |-> $countones(pass_compress) <= 2);
  pass_one_barrier :
  assert property (pass_load |-> $countones(pass_barrier) <= 1);
  pass_ops_match :
  assert property (pass_load |-> $countones(
      pass_op_valid
  ) == $countones(
      pass_compress
  ) && (pass_op_valid[0] || !pass_op_valid[1]));
  pass_op_lanes :
  assert property (pass_load && pass_op_valid[0] |-> pass_compress[op_lane[0]] &&
                   (pass_compress & ((4'd1 << op_lane[0]) - 4'd1)) == 4'd0);
  pass_op_order :
  assert property (pass_load && pass_op_valid[1] |-> pass_compress[op_lane[1]] && op_lane[1] > op_lane[0]);

  // Packer side, a write without space only as a fabric reset begins
  write_has_space :
  assert property (fifo_wr_valid && fifo_free == 8'd0 |=> fabric_reset);
  idle_means_quiet :
  assert property (be_idle |-> !beat_valid && !fifo_wr_valid);
  reset_clears :
  assert property (fabric_reset |=> !beat_valid);

  cover_beat_backpressure :
  cover property (beat_valid && !beat_ready);
  cover_multi_pass :
  cover property (pass_load && !pass_last);
  cover_two_ops :
  cover property (pass_load && pass_op_valid == 2'b11);
  cover_skid_full :
  cover property (skid_valid && valid_s4 && !former_ready);
  cover_skid_through :
  cover property (skid_valid && former_ready && valid_s4);

endmodule

// DATA PACKET CHECKER
module sbt_data_path_sva #(
    parameter int ENTRY_W = 77,
    parameter int DEPTH   = 16
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic fabric_reset,
    input logic be_clear,
    input logic [2:0] dp_push,
    input logic [4*ENTRY_W-1:0] dp_data,
    input logic [4:0] queue_count,
    input logic [1:0] queue_pop,
    input logic data_on,
    input logic token_take,
    input logic barrier_done,
    input logic data_grant,
    input logic [127:0] data_beat,
    input logic [4:0] data_count
);

  localparam int LEN_LSB = 72;
  localparam int TOKEN_BIT = 76;

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || fabric_reset || be_clear);

  // Credits of the output queue
  data_queue_no_overrun :
  assert property (32'(queue_count) + 32'(dp_push) - 32'(queue_pop) <= DEPTH);
  data_queue_pop_held :
  assert property ({3'b000, queue_pop} <= queue_count);

  // Token k before barrier k, and nothing past token k before barrier k
  int unsigned tokens_taken;
  int unsigned barriers_written;
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      tokens_taken <= 0;
      barriers_written <= 0;
    end else if (fabric_reset || be_clear) begin
      tokens_taken <= 0;
      barriers_written <= 0;
    end else begin
      if (token_take) tokens_taken <= tokens_taken + 1;
      if (barrier_done && data_on) barriers_written <= barriers_written + 1;
    end
  end

  token_before_barrier :
  assert property (barrier_done && data_on |-> tokens_taken == barriers_written + 1);
  nothing_past_token :
  assert property (queue_pop != 2'd0 |-> tokens_taken == barriers_written);
  token_only_with_data :
  assert property (token_take |-> data_on);

  cover_barrier_after_token :
  cover property (barrier_done && data_on);
  cover_data_beat :
  cover property (data_grant && data_count > 5'd8);

  // Every data byte pushed leaves in a data beat once, in order
  byte unsigned expected_q[$];
  always_ff @(posedge clk_core) begin
    if (!rst_core_n || fabric_reset || be_clear) begin
      expected_q.delete();
    end else begin
      if (data_grant) begin
        for (int i = 0; i < int'(data_count); i++) begin
          data_beat_matches :
          assert (expected_q.size() != 0 && expected_q[0] == data_beat[i*8+:8])
          else $error("data byte %02h leaves the former out of order", data_beat[i*8+:8]);
          if (expected_q.size() != 0) void'(expected_q.pop_front());
        end
      end
      for (int e = 0; e < int'(dp_push); e++) begin
        if (!dp_data[e*ENTRY_W+TOKEN_BIT]) begin
          for (int i = 0; i < int'(dp_data[e*ENTRY_W+LEN_LSB+:4]); i++)
          expected_q.push_back(dp_data[e*ENTRY_W+i*8+:8]);
        end
      end
    end
  end

endmodule

// SESSION CONFIGURATION
// A hart can be enabled again while entries of its last session are still
// queued. The register file holds the configuration from the enable until
// the hart has drained, so the values sampled at the new enable must be
// those the queued entries were written under.
module sbt_session_config_sva #(
    parameter int ConfigW = 1
) (
    input logic               clk_core,
    input logic               rst_core_n,
    input logic               enable_rise,
    input logic               busy,
    input logic [ConfigW-1:0] config_held
);

  a_config_kept :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) enable_rise && busy |=> $stable(
      config_held
  ));

  c_enable_while_busy :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) enable_rise && busy);

endmodule

bind sbt_enc_back sbt_session_config_sva #(
    .ConfigW(2 + SBT_MAP_CNT_W + 2 + SBT_HART_CFG_RAS_WIDTH + SBT_BE_DCFG_W)
) u_session_config_sva (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .enable_rise(hart_enable && !u_backend.sbt_be_enable_q),
    .busy(!(sbt_eb_evq_empty && sbt_eb_bq_empty && sbt_eb_be_idle) || me_push || bp_push != 0),
    .config_held({
      u_backend.sbt_be_va_code,
      u_backend.sbt_be_bmap,
      u_backend.sbt_be_jtc_code,
      u_backend.sbt_be_ras,
      u_backend.sbt_be_data_config
    })
);

bind sbt_enc_back sbt_data_path_sva u_data_path_sva (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .fabric_reset(fabric_reset),
    .be_clear(sbt_eb_clear_q),
    .dp_push(dp_push),
    .dp_data(dp_data),
    .queue_count(sbt_eb_dp_count),
    .queue_pop(sbt_eb_dp_pop),
    .data_on(u_backend.u_former.sbt_former_data_on),
    .token_take(u_backend.u_former.sbt_former_token_take),
    .barrier_done(u_backend.u_former.sbt_former_bar_done),
    .data_grant(u_backend.u_former.sbt_former_data_grant),
    .data_beat(u_backend.u_former.sbt_former_data_beat_q),
    .data_count(u_backend.u_former.sbt_former_data_count_q)
);

// The back-end unit bench replaces the former with a recorder of the same
// name, so this checker is bound at the unit that holds the real one.
bind sbt_enc_back sbt_former_sva u_former_sva (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .valid_s5(u_backend.u_former.sbt_former_valid_s5),
    .have_s5(u_backend.u_former.sbt_former_have_s5),
    .finish_s5(u_backend.u_former.sbt_former_finish_s5),
    .have0(u_backend.u_former.sbt_former_have0),
    .done0(u_backend.u_former.sbt_former_done0),
    .have1(u_backend.u_former.sbt_former_have1),
    .fit1(u_backend.u_former.sbt_former_fit1),
    .have2(u_backend.u_former.sbt_former_have2),
    .fit2(u_backend.u_former.sbt_former_fit2),
    .total_s5(u_backend.u_former.sbt_former_total_s5),
    .next_q(u_backend.u_former.sbt_former_next_q)
);

bind sbt_packer sbt_packer_sva u_packer_sva (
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
    .carry_mask(sbt_packer_mask_q),
    .fill(sbt_packer_fill),
    .pad_pending(sbt_packer_pad_q)
);

bind sbt_backend sbt_backend_sva u_backend_sva (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .fabric_reset(fabric_reset),
    .evq_valid(evq_valid),
    .evq_pop(evq_pop),
    .bq_valid(bq_valid),
    .bq_pop(bq_pop),
    .advance(sbt_be_advance),
    .former_ready(sbt_be_former_ready),
    .skid_valid(sbt_be_skid_valid),
    .valid_s1(sbt_be_valid_s1),
    .lanes_s1(sbt_be_lanes_s1),
    .has_barrier_s1(sbt_be_has_barrier_s1),
    .barrier_s1(sbt_be_barrier_s1),
    .last_s1(sbt_be_last_s1),
    .valid_s4(sbt_be_valid_s4),
    .pass_load(sbt_be_pass_load),
    .pass_first(sbt_be_pass_first),
    .pass_last(sbt_be_pass_last),
    .pass_lanes(sbt_be_pass_lanes),
    .pass_ctrl(sbt_be_pass_ctrl),
    .pass_op_valid(sbt_be_pass_op_valid),
    .pass_op_lane(sbt_be_pass_op_lane),
    .beat_valid(sbt_be_beat_valid),
    .beat_ready(sbt_be_beat_ready),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_free(fifo_free),
    .be_idle(be_idle)
);
