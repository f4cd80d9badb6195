// Encoder back-end unit and its mutated copy from reset, queues and back end removed.

module sbt_enc_back_m074_miter (
    clk_core,
    rst_core_n,
    cfg_hart,
    hart_enable,
    fabric_reset,
    me_push,
    me_entry,
    bp_push,
    bp_data,
    fifo_free,
    evq_valid,
    evq_entry,
    evq_take,
    evq_empty,
    bq_valid,
    bq_payload,
    bq_take,
    bq_empty,
    evq_pop,
    bq_pop,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    be_idle
);

  // Shared include files declare more constants than the miter uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire hart_enable;
  input wire fabric_reset;
  input wire me_push;
  input wire [SBT_ME_W-1:0] me_entry;
  input wire [SBT_BQ_PUSH_W-1:0] bp_push;
  input wire [SBT_LANES*SBT_BP_W-1:0] bp_data;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;

  // OUTPUTS OF THE REMOVED UNITS
  input wire evq_valid;
  input wire [SBT_ME_W-1:0] evq_entry;
  input wire evq_take;
  input wire evq_empty;
  input wire bq_valid;
  input wire [SBT_BP_W-1:0] bq_payload;
  input wire bq_take;
  input wire bq_empty;
  input wire evq_pop;
  input wire bq_pop;
  input wire fifo_wr_valid;
  input wire [SBT_WORD_W-1:0] fifo_wr_data;
  input wire fifo_wr_entry;
  input wire be_idle;

  // GOLD AND GATE
  wire gold_evq_take;
  wire gold_bq_take;
  wire gold_fifo_wr_valid;
  wire [SBT_WORD_W-1:0] gold_fifo_wr_data;
  wire gold_fifo_wr_entry;
  wire gold_back_idle;
  wire gate_evq_take;
  wire gate_bq_take;
  wire gate_fifo_wr_valid;
  wire [SBT_WORD_W-1:0] gate_fifo_wr_data;
  wire gate_fifo_wr_entry;
  wire gate_back_idle;

  sbt_enc_back u_gold (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .me_push      (me_push),
      .me_entry     (me_entry),
      .bp_push      (bp_push),
      .bp_data      (bp_data),
      .evq_take     (gold_evq_take),
      .bq_take      (gold_bq_take),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(gold_fifo_wr_valid),
      .fifo_wr_data (gold_fifo_wr_data),
      .fifo_wr_entry(gold_fifo_wr_entry),
      .back_idle    (gold_back_idle)
  );

  sbt_enc_back_gate u_gate (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .me_push      (me_push),
      .me_entry     (me_entry),
      .bp_push      (bp_push),
      .bp_data      (bp_data),
      .evq_take     (gate_evq_take),
      .bq_take      (gate_bq_take),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(gate_fifo_wr_valid),
      .fifo_wr_data (gate_fifo_wr_data),
      .fifo_wr_entry(gate_fifo_wr_entry),
      .back_idle    (gate_back_idle)
  );

  // RESET
  // One reset at the first step. The gate's idle flop has no reset, so it
  // starts free and holds its value through the reset.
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
  end

  // INPUTS OF THE REMOVED UNITS
  // The queues take only shared inputs, and the back end takes them and
  // the delayed fabric reset, so only that flop is compared.
  always @(*) begin
    assert (u_gate.sbt_eb_clear_q == u_gold.sbt_eb_clear_q);
  end

  // OUTPUTS
  // The idle flags differ only while the reset lasts and in the first cycle
  // after it.
  always @(*) begin
    assert (gate_evq_take == gold_evq_take);
    assert (gate_bq_take == gold_bq_take);
    assert (gate_fifo_wr_valid == gold_fifo_wr_valid);
    assert (gate_fifo_wr_data == gold_fifo_wr_data);
    assert (gate_fifo_wr_entry == gold_fifo_wr_entry);
    if (core_released) assert (gate_back_idle == gold_back_idle);
  end

endmodule
