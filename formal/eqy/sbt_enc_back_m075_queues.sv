// Both queues of the back-end unit from reset, with their macros removed.

module sbt_enc_back_m075_queues (
    clk_core,
    rst_core_n,
    clear,
    me_push,
    me_entry,
    evq_pop,
    bp_push,
    bp_data,
    bq_pop
);

  // Shared include files declare more constants than the proof uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire clear;
  input wire me_push;
  input wire [SBT_ME_W-1:0] me_entry;
  input wire evq_pop;
  input wire [SBT_BQ_PUSH_W-1:0] bp_push;
  input wire [SBT_LANES*SBT_BP_W-1:0] bp_data;
  input wire bq_pop;

  wire evq_valid;
  wire bq_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  sbt_evq u_evq (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clear     (clear),
      .push      (me_push),
      .push_entry(me_entry),
      .pop       (evq_pop),
      .head_valid(evq_valid),
      .head_entry(),
      .take      (),
      .empty     ()
  );

  sbt_bq u_bq (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .clear       (clear),
      .push        (bp_push),
      .push_data   (bp_data),
      .pop         (bq_pop),
      .head_valid  (bq_valid),
      .head_payload(),
      .take        (),
      .empty       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESET
  reg step_zero = 1'b1;
  reg core_released;  // a clock edge has passed out of reset

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_released <= 1'b0;
    end else begin
      core_released <= 1'b1;
    end
  end

  always @(*) begin
    if (step_zero) assume (!rst_core_n);
    if (!core_released) begin
      assert (!evq_valid);
      assert (!bq_valid);
    end
  end

endmodule
