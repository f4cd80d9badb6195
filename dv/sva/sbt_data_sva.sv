module sbt_data_sva (
    input logic clk_core,
    input logic rst_core_n,
    input logic fabric_reset,
    input logic [2:0] dq_push,
    input logic [4*75-1:0] dq_data,
    input logic [2:0] dq_take,
    input logic [2:0] dp_push,
    input logic [4*77-1:0] dp_data,
    input logic [2:0] dp_take,
    input logic data_idle,
    input logic [6:0] dq_count,
    input logic [4:0] dp_credit,
    input logic enable_rise,
    input logic [3:0] config_held
);

  localparam int DQ_DEPTH = 64;
  localparam int DP_DEPTH = 16;
  localparam int DE_W = 75;
  localparam int DP_W = 77;
  localparam int DE_BEFORE = 69;
  localparam int DE_AFTER = 72;
  localparam int DP_TOKEN = 76;

  // BOOKKEEPING
  int barriers;
  int tokens;
  int dq_held;
  int dp_held;
  int pushed_barriers;
  int pushed_tokens;

  always_comb begin
    pushed_barriers = 0;
    pushed_tokens   = 0;
    for (int k = 0; k < 4; k++) begin
      if (k < int'(dq_push)) begin
        pushed_barriers += int'(dq_data[k*DE_W+DE_BEFORE+:3]) + int'(dq_data[k*DE_W+DE_AFTER+:3]);
      end
      if (k < int'(dp_push) && dp_data[k*DP_W+DP_TOKEN]) pushed_tokens++;
    end
  end

  // The front end's credits and the back end's queue are modelled here, both
  // emptied by the fabric reset.
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      barriers <= 0;
      tokens   <= 0;
      dq_held  <= 0;
      dp_held  <= 0;
    end else if (fabric_reset || $past(fabric_reset)) begin
      barriers <= fabric_reset ? 0 : pushed_barriers;
      tokens   <= 0;
      dq_held  <= fabric_reset ? 0 : int'(dq_push);
      dp_held  <= 0;
    end else begin
      barriers <= barriers + pushed_barriers;
      tokens   <= tokens + pushed_tokens;
      dq_held  <= dq_held + int'(dq_push) - int'(dq_take);
      dp_held  <= dp_held + int'(dp_push) - int'(dp_take);
    end
  end

  // PUSH AND TAKE COUNTS
  a_dq_push_range :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) dq_push <= 3'd4);

  a_dq_take_range :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) dq_take <= 3'd4);

  a_dp_push_range :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) dp_push <= 3'd4);

  // QUEUE AND CREDITS
  a_dq_not_over_filled :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) dq_count <= 7'(DQ_DEPTH));

  a_dq_credits :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) dq_held >= 0 && dq_held <= DQ_DEPTH);

  a_dp_credit_range :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) dp_credit <= 5'(DP_DEPTH));

  a_dp_never_over :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) dp_held >= 0 && dp_held <= DP_DEPTH);

  // TOKENS
  a_tokens_match_barriers :
  assert property (@(posedge clk_core) disable iff (!rst_core_n || fabric_reset)
      data_idle && !$past(
      fabric_reset
  ) |-> tokens == barriers);

  a_tokens_never_ahead :
  assert property (@(posedge clk_core) disable iff (!rst_core_n || fabric_reset) tokens <= barriers);

  // FABRIC RESET
  a_quiet_after_reset :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) $past(
      fabric_reset
  ) |-> dp_push == 3'd0 && dq_take == 3'd0);

  // SESSION CONFIGURATION
  // An enable can find entries of the last session still here. The codes
  // it samples must be those the entries were written under, which the
  // register file's hold until the hart has drained guarantees. A push in
  // the cycle of the enable may already belong to the new session.
  a_config_kept :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) enable_rise && !data_idle |=> $stable(
      config_held
  ));

endmodule

bind sbt_enc_data sbt_data_sva u_data_sva (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .fabric_reset(fabric_reset),
    .dq_push(dq_push),
    .dq_data(dq_data),
    .dq_take(dq_take),
    .dp_push(dp_push),
    .dp_data(dp_data),
    .dp_take(dp_take),
    .data_idle(data_idle),
    .dq_count(u_dq.sbt_dq_count),
    .dp_credit(u_dcmp.sbt_dc_credit_q),
    .enable_rise(hart_enable && !sbt_ed_enable_q),
    .config_held({sbt_ed_va_code, sbt_ed_table_code})
);

