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
  write_has_space :
  assert property (fifo_wr_valid |-> fifo_free != 8'd0);
  write_whole_word :
  assert property (fifo_wr_valid |-> fill >= 6'd8);
  write_not_in_clear :
  assert property (be_clear |-> !fifo_wr_valid && !beat_ready);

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
    input logic advance,
    input logic former_ready,
    input logic valid_s4,
    input logic last_s4,
    input logic beat_valid,
    input logic beat_ready,
    input logic fifo_wr_valid,
    input logic [7:0] fifo_free,
    input logic be_idle
);

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n); pop_needs_entry :
  assert property (evq_pop |-> evq_valid);
  pop_not_in_reset :
  assert property (fabric_reset |-> !evq_pop && !fifo_wr_valid);
  pop_moves_pipe :
  assert property (evq_pop |-> advance);
  former_takes_last_pass :
  assert property (valid_s4 && last_s4 && advance |-> former_ready);
  write_has_space :
  assert property (fifo_wr_valid |-> fifo_free != 8'd0);
  idle_means_quiet :
  assert property (be_idle |-> !beat_valid && !fifo_wr_valid);
  reset_clears :
  assert property (fabric_reset |=> !beat_valid);

  cover_beat_backpressure :
  cover property (beat_valid && !beat_ready);
  cover_multi_pass :
  cover property (valid_s4 && !last_s4);

endmodule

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
    .advance(sbt_be_advance),
    .former_ready(sbt_be_former_ready),
    .valid_s4(sbt_be_valid_s4),
    .last_s4(sbt_be_last_s4),
    .beat_valid(sbt_be_beat_valid),
    .beat_ready(sbt_be_beat_ready),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_free(fifo_free),
    .be_idle(be_idle)
);
