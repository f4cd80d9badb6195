// Per-hart trace encoder, front end and back end split at the event queue.

module sbt_encoder (
    clk_core,
    rst_core_n,
    rt_valid,
    rt_start,
    rt_count,
    rt_size,
    rt_kind,
    rt_taken,
    rt_target,
    rt_priv,
    rt_context,
    rt_cause,
    stall,
    trigger,
    time_count,
    cfg_hart,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    hart_enable,
    fabric_reset,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    enc_idle,
    ovf_count_gray
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_LANES-1:0] rt_valid;
  input wire [SBT_LANES*SBT_ADDR_W-1:0] rt_start;
  input wire [SBT_LANES*SBT_COUNT_W-1:0] rt_count;
  input wire [SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  input wire [SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  input wire [SBT_LANES-1:0] rt_taken;
  input wire [SBT_LANES*SBT_ADDR_W-1:0] rt_target;
  input wire [SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  input wire [SBT_LANES*SBT_CTX_W-1:0] rt_context;
  input wire [SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  output wire stall;
  output wire trigger;
  input wire [SBT_TIME_W-1:0] time_count;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire [SBT_SYNC_PER_PACKETS_WIDTH-1:0] cfg_sync_per;
  input wire [SBT_STALL_LIMIT_CYCLES_WIDTH-1:0] cfg_stall_limit;
  input wire [SBT_OVF_SPACE_WORDS_WIDTH-1:0] cfg_ovf_space;
  input wire hart_enable;
  input wire fabric_reset;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  output wire fifo_wr_valid;
  output wire [SBT_WORD_W-1:0] fifo_wr_data;
  output wire fifo_wr_entry;
  output wire enc_idle;
  output wire [SBT_OVF_COUNT_GAPS_WIDTH-1:0] ovf_count_gray;

  wire sbt_enc_evq_valid;
  wire [SBT_EV_W-1:0] sbt_enc_evq_entry;
  wire sbt_enc_evq_pop;
  wire sbt_enc_fe_idle;
  wire sbt_enc_be_idle;

  sbt_frontend u_frontend (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .rt_valid(rt_valid),
      .rt_start(rt_start),
      .rt_count(rt_count),
      .rt_size(rt_size),
      .rt_kind(rt_kind),
      .rt_taken(rt_taken),
      .rt_target(rt_target),
      .rt_priv(rt_priv),
      .rt_context(rt_context),
      .rt_cause(rt_cause),
      .stall(stall),
      .trigger(trigger),
      .time_count(time_count),
      .cfg_hart(cfg_hart),
      .cfg_sync_per(cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space(cfg_ovf_space),
      .hart_enable(hart_enable),
      .fabric_reset(fabric_reset),
      .fifo_free(fifo_free),
      .evq_valid(sbt_enc_evq_valid),
      .evq_entry(sbt_enc_evq_entry),
      .evq_pop(sbt_enc_evq_pop),
      .fe_idle(sbt_enc_fe_idle),
      .ovf_count_gray(ovf_count_gray)
  );

  sbt_backend u_backend (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart(cfg_hart),
      .hart_enable(hart_enable),
      .fabric_reset(fabric_reset),
      .evq_valid(sbt_enc_evq_valid),
      .evq_entry(sbt_enc_evq_entry),
      .evq_pop(sbt_enc_evq_pop),
      .fifo_free(fifo_free),
      .fifo_wr_valid(fifo_wr_valid),
      .fifo_wr_data(fifo_wr_data),
      .fifo_wr_entry(fifo_wr_entry),
      .be_idle(sbt_enc_be_idle)
  );

  assign enc_idle = sbt_enc_fe_idle && !sbt_enc_evq_valid && sbt_enc_be_idle;

endmodule
