// Per-hart trace encoder, the front-end, data and back-end layout units.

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
    mr_valid,
    mr_block,
    mr_offset,
    mr_store,
    mr_addr,
    stall,
    trigger,
    time_count,
    cfg_hart,
    cfg_data,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    cfg_cmp_addr,
    cfg_ctx_value,
    cfg_ctx_mask,
    cfg_cmp_ctrl,
    hart_enable,
    fabric_reset,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    enc_idle,
    enc_idle_front,
    back_idle,
    ovf_count_gray
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fab_defs.vh"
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
  input wire [SBT_MEM_LANES-1:0] mr_valid;
  input wire [SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] mr_block;
  input wire [SBT_MEM_LANES*SBT_MEM_OFFSET_W-1:0] mr_offset;
  input wire [SBT_MEM_LANES-1:0] mr_store;
  input wire [SBT_MEM_LANES*SBT_ADDR_W-1:0] mr_addr;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  output wire stall;
  output wire trigger;
  input wire [SBT_TIME_W-1:0] time_count;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire [SBT_SYNC_PER_PACKETS_WIDTH-1:0] cfg_sync_per;
  input wire [SBT_STALL_LIMIT_CYCLES_WIDTH-1:0] cfg_stall_limit;
  input wire [SBT_OVF_SPACE_WORDS_WIDTH-1:0] cfg_ovf_space;
  input wire [SBT_FAB_CMP_ADDR_N*SBT_ADDR_W-1:0] cfg_cmp_addr;
  input wire [SBT_FAB_CMP_CTX_N*SBT_CTX_W-1:0] cfg_ctx_value;
  input wire [SBT_FAB_CMP_CTX_N*SBT_CTX_W-1:0] cfg_ctx_mask;
  input wire [SBT_FAB_CMP_CTRL_W-1:0] cfg_cmp_ctrl;
  input wire hart_enable;
  input wire fabric_reset;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  output wire fifo_wr_valid;
  output wire [SBT_WORD_W-1:0] fifo_wr_data;
  output wire fifo_wr_entry;
  output wire enc_idle;
  output wire enc_idle_front;  // queued entries not counted
  output wire back_idle;
  output wire [SBT_OVF_COUNT_GAPS_WIDTH-1:0] ovf_count_gray;

  // FRONT END TO BACK END
  wire sbt_enc_me_push;
  wire [SBT_ME_W-1:0] sbt_enc_me_entry;
  wire [SBT_BQ_PUSH_W-1:0] sbt_enc_bp_push;
  wire [SBT_LANES*SBT_BP_W-1:0] sbt_enc_bp_data;
  wire sbt_enc_evq_take;
  wire sbt_enc_bq_take;
  wire sbt_enc_fe_idle;
  wire sbt_enc_fe_idle_pipe;
  wire sbt_enc_back_idle;

  // FRONT END TO DATA UNIT
  wire [SBT_DQ_PUSH_W-1:0] sbt_enc_dq_push;
  wire [SBT_MEM_LANES*SBT_DE_W-1:0] sbt_enc_dq_data;
  wire [SBT_DQ_PUSH_W-1:0] sbt_enc_dq_take;

  // DATA UNIT TO BACK END
  wire [SBT_DP_PUSH_W-1:0] sbt_enc_dp_push;
  wire [SBT_DP_LANES*SBT_DP_W-1:0] sbt_enc_dp_data;
  wire [SBT_DP_PUSH_W-1:0] sbt_enc_dp_take;
  wire sbt_enc_data_idle;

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
      .mr_valid(mr_valid),
      .mr_block(mr_block),
      .mr_offset(mr_offset),
      .mr_store(mr_store),
      .mr_addr(mr_addr),
      .stall(stall),
      .trigger(trigger),
      .time_count(time_count),
      .cfg_hart(cfg_hart),
      .cfg_sync_per(cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space(cfg_ovf_space),
      .cfg_cmp_addr(cfg_cmp_addr),
      .cfg_ctx_value(cfg_ctx_value),
      .cfg_ctx_mask(cfg_ctx_mask),
      .cfg_cmp_ctrl(cfg_cmp_ctrl),
      .cfg_data(cfg_data),
      .hart_enable(hart_enable),
      .fabric_reset(fabric_reset),
      .fifo_free(fifo_free),
      .me_push(sbt_enc_me_push),
      .me_entry(sbt_enc_me_entry),
      .bp_push(sbt_enc_bp_push),
      .bp_data(sbt_enc_bp_data),
      .evq_take(sbt_enc_evq_take),
      .bq_take(sbt_enc_bq_take),
      .dq_push(sbt_enc_dq_push),
      .dq_data(sbt_enc_dq_data),
      .dq_take(sbt_enc_dq_take),
      .fe_idle(sbt_enc_fe_idle),
      .fe_idle_pipe(sbt_enc_fe_idle_pipe),
      .ovf_count_gray(ovf_count_gray)
  );

  sbt_enc_data u_data (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart(cfg_hart),
      .cfg_data(cfg_data),
      .hart_enable(hart_enable),
      .fabric_reset(fabric_reset),
      .dq_push(sbt_enc_dq_push),
      .dq_data(sbt_enc_dq_data),
      .dq_take(sbt_enc_dq_take),
      .dp_push(sbt_enc_dp_push),
      .dp_data(sbt_enc_dp_data),
      .dp_take(sbt_enc_dp_take),
      .data_idle(sbt_enc_data_idle)
  );

  sbt_enc_back u_back (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart(cfg_hart),
      .cfg_data(cfg_data),
      .hart_enable(hart_enable),
      .fabric_reset(fabric_reset),
      .me_push(sbt_enc_me_push),
      .me_entry(sbt_enc_me_entry),
      .bp_push(sbt_enc_bp_push),
      .bp_data(sbt_enc_bp_data),
      .evq_take(sbt_enc_evq_take),
      .bq_take(sbt_enc_bq_take),
      .fifo_free(fifo_free),
      .fifo_wr_valid(fifo_wr_valid),
      .fifo_wr_data(fifo_wr_data),
      .fifo_wr_entry(fifo_wr_entry),
      .dp_push(sbt_enc_dp_push),
      .dp_data(sbt_enc_dp_data),
      .dp_take(sbt_enc_dp_take),
      .data_idle(sbt_enc_data_idle),
      .back_idle(sbt_enc_back_idle)
  );

  // The front end counts every queue's credits, so it is idle only when
  // every entry it wrote has been read. The back end's idle already waits
  // for the data unit. A new session needs only the front end to have
  // stopped, because its entries queue behind those of the session before.
  assign enc_idle = sbt_enc_fe_idle && sbt_enc_back_idle;
  assign enc_idle_front = sbt_enc_fe_idle_pipe;
  assign back_idle = sbt_enc_back_idle;

endmodule
