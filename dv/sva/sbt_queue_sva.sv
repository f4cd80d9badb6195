// =============================================================================
// MAIN AND BARRIER QUEUES
// =============================================================================

module sbt_queue_sva #(
    parameter int Depth   = 32,
    parameter int PtrW    = 5,
    parameter int PushW   = 1,
    parameter int MaxPush = 1,
    parameter int HeadW   = 1
) (
    input logic             clk_core,
    input logic             rst_core_n,
    input logic             clear,
    input logic [PushW-1:0] push,
    input logic             pop,
    input logic             head_valid,
    input logic [HeadW-1:0] head,
    input logic             take,
    input logic             credit,
    input logic [   PtrW:0] count,
    input logic [   PtrW:0] rd_ptr,
    input logic [   PtrW:0] rd_plus
);

  int count_expected;

  always_ff @(posedge clk_core) begin
    count_expected <= int'(count) + int'(push) - int'(take);
  end

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n || clear);

  // OCCUPANCY
  // The front end pushes only against credits, so a push past the depth is
  // a credit fault upstream, not a case the queue handles.
  a_push_within_depth :
  assert property (int'(count) + int'(push) <= Depth);
  a_count_range :
  assert property (int'(count) <= Depth);
  a_push_limit :
  assert property (int'(push) <= MaxPush);
  a_take_not_empty :
  assert property (take |-> count != 0);
  a_count_step :
  assert property (1'b1 |=> int'(count) == count_expected);

  // HEAD
  a_take_rule :
  assert property (take == (pop && head_valid));

  // CREDIT RETURN
  // Each take leaves as a credit exactly one cycle later, and a clear drops
  // the credit in flight because the front end refills in that cycle.
  a_credit_late :
  assert property (credit == $past(take && !clear));
  a_credit_not_in_clear :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) clear |=> !credit);
  a_valid_has_entry :
  assert property (head_valid |-> count != 0);
  a_head_stable :
  assert property (head_valid && !pop |=> head_valid && $stable(head));
  a_head_arrives :
  assert property (!head_valid && count != 0 |=> head_valid);

  // READ AHEAD
  // The row after the head is addressed from this copy of rd_ptr + 1.
  a_plus_tracks :
  assert property (rd_plus == rd_ptr + 1'b1);

  c_full :
  cover property (int'(count) == Depth);
  c_full_take :
  cover property (int'(count) == Depth && take);
  c_push_and_take :
  cover property (push != 0 && take);
  c_most_pushed :
  cover property (int'(push) == MaxPush);

endmodule

bind sbt_evq sbt_queue_sva #(
    .Depth  (SBT_EVQ_DEPTH),
    .PtrW   (SBT_EVQ_PTR_W),
    .PushW  (1),
    .MaxPush(1),
    .HeadW  (SBT_ME_W)
) u_queue_sva (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .clear     (clear),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .head      (head_entry),
    .take      (sbt_evq_take),
    .credit    (take),
    .count     (sbt_evq_count),
    .rd_ptr    (sbt_evq_rd_ptr),
    .rd_plus   (sbt_evq_rd_plus)
);

bind sbt_bq sbt_queue_sva #(
    .Depth  (SBT_BQ_DEPTH),
    .PtrW   (SBT_BQ_PTR_W),
    .PushW  (SBT_BQ_PUSH_W),
    .MaxPush(SBT_BQ_BANKS),
    .HeadW  (SBT_BP_W)
) u_queue_sva (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .clear     (clear),
    .push      (sbt_bq_push_q),
    .pop       (pop),
    .head_valid(head_valid),
    .head      (head_payload),
    .take      (sbt_bq_take),
    .credit    (take),
    .count     (sbt_bq_count),
    .rd_ptr    (sbt_bq_rd_ptr),
    .rd_plus   (sbt_bq_rd_plus)
);
