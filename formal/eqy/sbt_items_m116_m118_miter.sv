// Front end of M116 or M118 against the copy with the mutated item stage, from reset.

module sbt_items_m116_m118_miter (
    clk_core,
    rst_core_n,
    time_count,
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
    cfg_hart,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    cfg_cmp_addr,
    cfg_ctx_value,
    cfg_ctx_mask,
    cfg_cmp_ctrl,
    cfg_data,
    hart_enable,
    fabric_reset,
    fifo_free,
    evq_take,
    bq_take,
    dq_take
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_TIME_W-1:0] time_count;
  input wire [SBT_LANES-1:0] rt_valid;
  input wire [LANE_ADDR_W-1:0] rt_start;
  input wire [SBT_LANES*SBT_COUNT_W-1:0] rt_count;
  input wire [SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  input wire [SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  input wire [SBT_LANES-1:0] rt_taken;
  input wire [LANE_ADDR_W-1:0] rt_target;
  input wire [SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  input wire [SBT_LANES*SBT_CTX_W-1:0] rt_context;
  input wire [SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  input wire [SBT_MEM_LANES-1:0] mr_valid;
  input wire [SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] mr_block;
  input wire [SBT_MEM_LANES*SBT_MEM_OFFSET_W-1:0] mr_offset;
  input wire [SBT_MEM_LANES-1:0] mr_store;
  input wire [SBT_MEM_LANES*SBT_ADDR_W-1:0] mr_addr;
  input wire [SBT_CFG_W-1:0] cfg_hart;
  input wire [SBT_SYNC_PER_W-1:0] cfg_sync_per;
  input wire [SBT_STALL_LIMIT_W-1:0] cfg_stall_limit;
  input wire [SBT_OVF_SPACE_W-1:0] cfg_ovf_space;
  input wire [SBT_CMP_ADDRS*SBT_ADDR_W-1:0] cfg_cmp_addr;
  input wire [SBT_CMP_CTXS*SBT_CTX_W-1:0] cfg_ctx_value;
  input wire [SBT_CMP_CTXS*SBT_CTX_W-1:0] cfg_ctx_mask;
  input wire [2*SBT_CMP_CODE_W*SBT_CMP_ADDRS-1:0] cfg_cmp_ctrl;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  input wire hart_enable;
  input wire fabric_reset;
  input wire [SBT_FIFO_FREE_W-1:0] fifo_free;
  input wire evq_take;
  input wire bq_take;
  input wire [SBT_DQ_PUSH_W-1:0] dq_take;

  // GOLD AND GATE
  wire gold_stall;
  wire gold_trigger;
  wire gold_me_push;
  wire [SBT_ME_W-1:0] gold_me_entry;
  wire [SBT_BQ_PUSH_W-1:0] gold_bp_push;
  wire [SBT_LANES*SBT_BP_W-1:0] gold_bp_data;
  wire [SBT_DQ_PUSH_W-1:0] gold_dq_push;
  wire [SBT_MEM_LANES*SBT_DE_W-1:0] gold_dq_data;
  wire gold_fe_idle;
  wire gold_fe_idle_pipe;
  wire [SBT_OVF_CNT_W-1:0] gold_ovf_count_gray;
  wire gate_stall;
  wire gate_trigger;
  wire gate_me_push;
  wire [SBT_ME_W-1:0] gate_me_entry;
  wire [SBT_BQ_PUSH_W-1:0] gate_bp_push;
  wire [SBT_LANES*SBT_BP_W-1:0] gate_bp_data;
  wire [SBT_DQ_PUSH_W-1:0] gate_dq_push;
  wire [SBT_MEM_LANES*SBT_DE_W-1:0] gate_dq_data;
  wire gate_fe_idle;
  wire gate_fe_idle_pipe;
  wire [SBT_OVF_CNT_W-1:0] gate_ovf_count_gray;

  sbt_frontend u_gold (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .rt_valid       (rt_valid),
      .rt_start       (rt_start),
      .rt_count       (rt_count),
      .rt_size        (rt_size),
      .rt_kind        (rt_kind),
      .rt_taken       (rt_taken),
      .rt_target      (rt_target),
      .rt_priv        (rt_priv),
      .rt_context     (rt_context),
      .rt_cause       (rt_cause),
      .mr_valid       (mr_valid),
      .mr_block       (mr_block),
      .mr_offset      (mr_offset),
      .mr_store       (mr_store),
      .mr_addr        (mr_addr),
      .stall          (gold_stall),
      .trigger        (gold_trigger),
      .time_count     (time_count),
      .cfg_hart       (cfg_hart),
      .cfg_sync_per   (cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space  (cfg_ovf_space),
      .cfg_cmp_addr   (cfg_cmp_addr),
      .cfg_ctx_value  (cfg_ctx_value),
      .cfg_ctx_mask   (cfg_ctx_mask),
      .cfg_cmp_ctrl   (cfg_cmp_ctrl),
      .cfg_data       (cfg_data),
      .hart_enable    (hart_enable),
      .fabric_reset   (fabric_reset),
      .fifo_free      (fifo_free),
      .me_push        (gold_me_push),
      .me_entry       (gold_me_entry),
      .bp_push        (gold_bp_push),
      .bp_data        (gold_bp_data),
      .evq_take       (evq_take),
      .bq_take        (bq_take),
      .dq_push        (gold_dq_push),
      .dq_data        (gold_dq_data),
      .dq_take        (dq_take),
      .fe_idle        (gold_fe_idle),
      .fe_idle_pipe   (gold_fe_idle_pipe),
      .ovf_count_gray (gold_ovf_count_gray)
  );

  sbt_frontend_gate u_gate (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .rt_valid       (rt_valid),
      .rt_start       (rt_start),
      .rt_count       (rt_count),
      .rt_size        (rt_size),
      .rt_kind        (rt_kind),
      .rt_taken       (rt_taken),
      .rt_target      (rt_target),
      .rt_priv        (rt_priv),
      .rt_context     (rt_context),
      .rt_cause       (rt_cause),
      .mr_valid       (mr_valid),
      .mr_block       (mr_block),
      .mr_offset      (mr_offset),
      .mr_store       (mr_store),
      .mr_addr        (mr_addr),
      .stall          (gate_stall),
      .trigger        (gate_trigger),
      .time_count     (time_count),
      .cfg_hart       (cfg_hart),
      .cfg_sync_per   (cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space  (cfg_ovf_space),
      .cfg_cmp_addr   (cfg_cmp_addr),
      .cfg_ctx_value  (cfg_ctx_value),
      .cfg_ctx_mask   (cfg_ctx_mask),
      .cfg_cmp_ctrl   (cfg_cmp_ctrl),
      .cfg_data       (cfg_data),
      .hart_enable    (hart_enable),
      .fabric_reset   (fabric_reset),
      .fifo_free      (fifo_free),
      .me_push        (gate_me_push),
      .me_entry       (gate_me_entry),
      .bp_push        (gate_bp_push),
      .bp_data        (gate_bp_data),
      .evq_take       (evq_take),
      .bq_take        (bq_take),
      .dq_push        (gate_dq_push),
      .dq_data        (gate_dq_data),
      .dq_take        (dq_take),
      .fe_idle        (gate_fe_idle),
      .fe_idle_pipe   (gate_fe_idle_pipe),
      .ovf_count_gray (gate_ovf_count_gray)
  );

  // CORE EDGES SINCE RESET
  reg step_zero = 1'b1;
  reg [1:0] core_edges;  // counted up to 3

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_edges <= 2'd0;
    end else if (core_edges != 2'd3) begin
      core_edges <= core_edges + 2'd1;
    end
  end

  // EVERY OTHER FLOP
  // The list is taken from the elaborated front end before the proof runs.
  // Each pair is assumed equal at the first step, because the flops without
  // a reset power up alike in both copies, and asserted equal at every step.
  `define SBT_ITEMS_PAIR(path) \
    if (step_zero) assume (u_gold.path == u_gate.path); \
    assert (u_gold.path == u_gate.path);

  always @(*) begin
    if (step_zero) assume (!rst_core_n);
    `include "sbt_items_m116_m118_pairs.svh"
  end

  `undef SBT_ITEMS_PAIR

  // PORTS
  always @(*) begin
    assert (gate_stall == gold_stall);
    assert (gate_trigger == gold_trigger);
    assert (gate_me_push == gold_me_push);
    assert (gate_me_entry == gold_me_entry);
    assert (gate_bp_push == gold_bp_push);
    assert (gate_bp_data == gold_bp_data);
    assert (gate_dq_push == gold_dq_push);
    assert (gate_fe_idle == gold_fe_idle);
    assert (gate_fe_idle_pipe == gold_fe_idle_pipe);
    assert (gate_ovf_count_gray == gold_ovf_count_gray);
  end

`ifdef SBT_ROW_M116

  // VALID BITS OF STAGES 3 AND 4
  // The gate's ones reach sbt_itm_valid_s4 at the first core edge and leave
  // it at the second. In that cycle the ingress's own stage 4 is still
  // empty, so no record lane is set and neither the traced items nor the
  // data-queue demand take the selection.
  always @(*) begin
    if (core_edges != 2'd0) assert (u_gold.u_items.sbt_itm_valid_s3 == u_gate.u_items.sbt_itm_valid_s3);
    if (core_edges != 2'd1) assert (u_gold.u_items.sbt_itm_valid_s4 == u_gate.u_items.sbt_itm_valid_s4);
    assert (gate_dq_data == gold_dq_data);
    if (core_edges == 2'd0) assert (u_gold.u_ingress.sbt_ing_valid_s3 == {SBT_LANES{1'b0}});
    if (core_edges == 2'd1) assert (u_gold.u_ingress.sbt_ing_valid_s4 == {SBT_LANES{1'b0}});
  end

`else

  // TRACED BITS OF STAGES 5 TO 7
  // The gate's ones reach sbt_itm_traced_s6 at the first core edge, and the
  // lane counts formed from them reach stage 7 at the second. The data mode
  // flag of stage 6 and the group hold of stage 7 are still low then, so
  // nothing is pushed and the sync counter keeps its state. The entries
  // formed in that cycle have no reset and may stay apart after a later
  // core reset, so the entry data of stage 7 and dq_data are compared under
  // their push counts, as the data queue reads them.
  always @(*) begin
    if (step_zero) begin
      assume (u_gold.u_items.sbt_itm_dq_data_s7 == u_gate.u_items.sbt_itm_dq_data_s7);
      assume (gold_dq_data == gate_dq_data);
    end

    if (core_edges != 2'd0) begin
      assert (u_gold.u_items.sbt_itm_traced_s5 == u_gate.u_items.sbt_itm_traced_s5);
    end
    if (core_edges != 2'd1) begin
      assert (u_gold.u_items.sbt_itm_traced_s6 == u_gate.u_items.sbt_itm_traced_s6);
    end
    if (core_edges != 2'd2) begin
      assert (u_gold.u_items.sbt_itm_lane_items_s7 == u_gate.u_items.sbt_itm_lane_items_s7);
    end
    if (u_gold.u_items.sbt_itm_dq_push_s7 != {SBT_DQ_PUSH_W{1'b0}}) begin
      assert (u_gold.u_items.sbt_itm_dq_data_s7 == u_gate.u_items.sbt_itm_dq_data_s7);
    end
    if (gold_dq_push != {SBT_DQ_PUSH_W{1'b0}}) assert (gate_dq_data == gold_dq_data);

    if (core_edges == 2'd0) begin
      assert (!u_gold.u_items.sbt_itm_on_s5 && !u_gold.u_items.sbt_itm_on_s6);
      assert (!u_gold.u_sync.sbt_syn_hold_s5 && !u_gold.u_sync.sbt_syn_grp_s5);
    end
    if (core_edges == 2'd1) begin
      assert (!u_gold.u_items.sbt_itm_on_s6);
      assert (!u_gold.u_sync.sbt_syn_hold_s6 && !u_gold.u_sync.sbt_syn_grp_s6);
    end
    if (core_edges == 2'd2) begin
      assert (!u_gold.u_sync_count.sbt_syn_hold_s7 && !u_gold.u_sync_count.sbt_syn_grp_s7);
    end
  end

`endif

endmodule
