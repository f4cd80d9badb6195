// Timebase, front end and barrier queue of M085 against the mutated timebase, from reset.

module sbt_frontend_m085_miter (
    clk_core,
    rst_core_n,
    time_gray,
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
    dq_take,
    bq_pop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam HALF_W = SBT_TIME_W / 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_TIME_W-1:0] time_gray;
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
  input wire [SBT_DQ_PUSH_W-1:0] dq_take;
  input wire bq_pop;

  // GOLD
  wire [SBT_TIME_W-1:0] gold_time_count;
  wire gold_stall;
  wire gold_trigger;
  wire gold_me_push;
  wire [SBT_ME_W-1:0] gold_me_entry;
  wire [SBT_BQ_PUSH_W-1:0] gold_bp_push;
  wire [SBT_LANES*SBT_BP_W-1:0] gold_bp_data;
  wire gold_bq_take;
  wire [SBT_DQ_PUSH_W-1:0] gold_dq_push;
  wire [SBT_MEM_LANES*SBT_DE_W-1:0] gold_dq_data;
  wire gold_fe_idle;
  wire gold_fe_idle_pipe;
  wire [SBT_OVF_CNT_W-1:0] gold_ovf_count_gray;
  wire gold_bq_valid;
  wire gold_bq_empty;

  sbt_timebase u_gold_time (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .time_gray (time_gray),
      .time_count(gold_time_count)
  );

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
      .time_count     (gold_time_count),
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
      .bq_take        (gold_bq_take),
      .dq_push        (gold_dq_push),
      .dq_data        (gold_dq_data),
      .dq_take        (dq_take),
      .fe_idle        (gold_fe_idle),
      .fe_idle_pipe   (gold_fe_idle_pipe),
      .ovf_count_gray (gold_ovf_count_gray)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  sbt_bq u_gold_bq (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .clear       (fabric_reset),
      .push        (gold_bp_push),
      .push_data   (gold_bp_data),
      .pop         (bq_pop),
      .head_valid  (gold_bq_valid),
      .head_payload(),
      .take        (gold_bq_take),
      .empty       (gold_bq_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // GATE
  wire [SBT_TIME_W-1:0] gate_time_count;
  wire gate_stall;
  wire gate_trigger;
  wire gate_me_push;
  wire [SBT_ME_W-1:0] gate_me_entry;
  wire [SBT_BQ_PUSH_W-1:0] gate_bp_push;
  wire [SBT_LANES*SBT_BP_W-1:0] gate_bp_data;
  wire gate_bq_take;
  wire [SBT_DQ_PUSH_W-1:0] gate_dq_push;
  wire [SBT_MEM_LANES*SBT_DE_W-1:0] gate_dq_data;
  wire gate_fe_idle;
  wire gate_fe_idle_pipe;
  wire [SBT_OVF_CNT_W-1:0] gate_ovf_count_gray;
  wire gate_bq_valid;
  wire gate_bq_empty;

  sbt_timebase_gate u_gate_time (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .time_gray (time_gray),
      .time_count(gate_time_count)
  );

  sbt_frontend u_gate (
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
      .time_count     (gate_time_count),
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
      .bq_take        (gate_bq_take),
      .dq_push        (gate_dq_push),
      .dq_data        (gate_dq_data),
      .dq_take        (dq_take),
      .fe_idle        (gate_fe_idle),
      .fe_idle_pipe   (gate_fe_idle_pipe),
      .ovf_count_gray (gate_ovf_count_gray)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  sbt_bq u_gate_bq (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .clear       (fabric_reset),
      .push        (gate_bp_push),
      .push_data   (gate_bp_data),
      .pop         (bq_pop),
      .head_valid  (gate_bq_valid),
      .head_payload(),
      .take        (gate_bq_take),
      .empty       (gate_bq_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CORE EDGES SINCE RESET
  reg step_zero = 1'b1;
  reg [1:0] core_edges;  // counted up to 2

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_edges <= 2'd0;
    end else if (core_edges != 2'd2) begin
      core_edges <= core_edges + 2'd1;
    end
  end

  // TIMESTAMP STAGES THAT MAY DIFFER
  // One flag per stage of the timestamp's path, loaded as the stage is. The
  // stages have no reset, so neither have the flags, and a reset in the
  // middle of the path leaves a stale value moving down it.
  reg differ_s5 = 1'b0;  // sbt_syn_time_s5
  reg differ_s6 = 1'b0;  // sbt_syn_time_s6
  reg differ_s7 = 1'b0;  // sbt_syn_time_s7
  reg differ_out = 1'b0;  // bp_data
  reg differ_queue = 1'b0;  // sbt_bq_push_data_q

  always @(posedge clk_core) begin
    differ_s5 <= core_edges == 2'd1;
    differ_s6 <= differ_s5;
    differ_s7 <= differ_s6;
    differ_out <= differ_s7;
    differ_queue <= differ_out;
  end

  // EVERY OTHER FLOP
  // The list is made from the elaborated front end and queue before the
  // proof is run. Each pair is assumed equal at the first step, because the
  // flops without a reset power up alike in both copies, and asserted equal
  // at every step.
  `define SBT_M085_FRONT(path) \
    if (step_zero) assume (u_gold.path == u_gate.path); \
    assert (u_gold.path == u_gate.path);
  `define SBT_M085_QUEUE(path) \
    if (step_zero) assume (u_gold_bq.path == u_gate_bq.path); \
    assert (u_gold_bq.path == u_gate_bq.path);

  always @(*) begin
    if (step_zero) assume (!rst_core_n);
    `include "sbt_frontend_m085_pairs.svh"
  end

  `undef SBT_M085_FRONT
  `undef SBT_M085_QUEUE

  // TIMEBASE
  // As in the unit proof, the gate's upper half differs until the first
  // core edge and time_count only in the cycle after it.
  always @(*) begin
    assert (u_gate_time.u_gray_sync.sync_meta == u_gold_time.u_gray_sync.sync_meta);
    assert (u_gate_time.u_gray_sync.sync_out == u_gold_time.u_gray_sync.sync_out);
    assert (u_gate_time.sbt_tb_gray_lo_s1 == u_gold_time.sbt_tb_gray_lo_s1);
    assert (core_edges != 2'd3);
    if (core_edges != 2'd1) assert (gate_time_count == gold_time_count);
    if (core_edges == 2'd0) begin
      assert (u_gold_time.sbt_tb_hi_s1 == {HALF_W{1'b0}});
      assert (u_gate_time.sbt_tb_hi_s1 == {HALF_W{1'b1}});
      assert (u_gold_time.sbt_tb_hi_s2 == {HALF_W{1'b0}});
      assert (u_gate_time.sbt_tb_hi_s2 == {HALF_W{1'b0}});
      assert (u_gold_time.sbt_tb_lo_s2 == {HALF_W{1'b0}});
      assert (u_gate_time.sbt_tb_lo_s2 == {HALF_W{1'b0}});
      assert (u_gold_time.sbt_tb_gray_lo_s1 == {HALF_W{1'b0}});
    end else begin
      assert (u_gate_time.sbt_tb_hi_s1 == u_gold_time.sbt_tb_hi_s1);
    end
    if (core_edges == 2'd2) begin
      assert (u_gate_time.sbt_tb_hi_s2 == u_gold_time.sbt_tb_hi_s2);
      assert (u_gate_time.sbt_tb_lo_s2 == u_gold_time.sbt_tb_lo_s2);
    end
  end

  // TIMESTAMP PATH
  // Each stage matches unless its flag is set, and a set flag finds the
  // control stage beside it empty, so the differing timestamp is never
  // written to the queue. No session can open before the fifth core edge
  // after reset, because the enable passes four ingress stages first.
  always @(*) begin
    if (step_zero) begin
      assume (u_gold.u_sync.sbt_syn_time_s5 == u_gate.u_sync.sbt_syn_time_s5);
      assume (u_gold.u_sync.sbt_syn_time_s6 == u_gate.u_sync.sbt_syn_time_s6);
      assume (u_gold.u_sync_count.sbt_syn_time_s7 == u_gate.u_sync_count.sbt_syn_time_s7);
      assume (gold_bp_data == gate_bp_data);
      assume (u_gold_bq.sbt_bq_push_data_q == u_gate_bq.sbt_bq_push_data_q);
    end

    if (!differ_s5) assert (u_gold.u_sync.sbt_syn_time_s5 == u_gate.u_sync.sbt_syn_time_s5);
    if (!differ_s6) assert (u_gold.u_sync.sbt_syn_time_s6 == u_gate.u_sync.sbt_syn_time_s6);
    if (!differ_s7) begin
      assert (u_gold.u_sync_count.sbt_syn_time_s7 == u_gate.u_sync_count.sbt_syn_time_s7);
    end
    if (!differ_out) assert (gold_bp_data == gate_bp_data);
    if (!differ_queue) assert (u_gold_bq.sbt_bq_push_data_q == u_gate_bq.sbt_bq_push_data_q);

    if (core_edges != 2'd2) begin
      assert (!u_gold.u_ingress.sbt_ing_session_q);
      assert (!u_gold.u_ingress.sbt_ing_stop_pend_q);
      assert (!u_gold.u_ingress.sbt_ing_drop_q);
    end
    if (core_edges == 2'd0) assert (!u_gold.u_ingress.sbt_ing_enable_s4);
    if (differ_s5) begin
      assert (!u_gold.u_sync.sbt_syn_grp_s5);
      assert (u_gold.u_sync.sbt_syn_bar_s5 == {(SBT_LANES * 3) {1'b0}});
    end
    if (differ_s6) assert (u_gold.u_sync.sbt_syn_barrier_s6 == {(SBT_LANES * 3) {1'b0}});
    if (differ_s7) assert (u_gold.u_sync_count.sbt_syn_bp_push_s7 == {SBT_BQ_PUSH_W{1'b0}});
    if (differ_out) assert (gold_bp_push == {SBT_BQ_PUSH_W{1'b0}});
    if (differ_queue) assert (u_gold_bq.sbt_bq_push_q == {SBT_BQ_PUSH_W{1'b0}});
  end

  // PORTS AND MACRO PINS
  // The macros are removed, so their read data is free in both copies and
  // reaches only the queue head, which is not compared. Every write pin
  // matches, so the stored payloads match.
  always @(*) begin
    assert (gate_stall == gold_stall);
    assert (gate_trigger == gold_trigger);
    assert (gate_me_push == gold_me_push);
    assert (gate_me_entry == gold_me_entry);
    assert (gate_bp_push == gold_bp_push);
    assert (gate_fe_idle == gold_fe_idle);
    assert (gate_fe_idle_pipe == gold_fe_idle_pipe);
    assert (gate_ovf_count_gray == gold_ovf_count_gray);
    assert (gate_bq_valid == gold_bq_valid);
    assert (gate_bq_take == gold_bq_take);
    assert (gate_bq_empty == gold_bq_empty);
  end

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < SBT_BQ_BANKS; bank = bank + 1) begin : g_bank
      for (word = 0; word < SBT_BP_WORDS; word = word + 1) begin : g_word
        always @(*) begin
          assert (u_gate_bq.g_bank[bank].g_word[word].u_ram.wr_enable ==
                  u_gold_bq.g_bank[bank].g_word[word].u_ram.wr_enable);
          assert (u_gate_bq.g_bank[bank].g_word[word].u_ram.sbt_ram_wr_addr ==
                  u_gold_bq.g_bank[bank].g_word[word].u_ram.sbt_ram_wr_addr);
          assert (u_gate_bq.g_bank[bank].g_word[word].u_ram.sbt_ram_wr_data ==
                  u_gold_bq.g_bank[bank].g_word[word].u_ram.sbt_ram_wr_data);
          assert (u_gate_bq.g_bank[bank].g_word[word].u_ram.rd_enable ==
                  u_gold_bq.g_bank[bank].g_word[word].u_ram.rd_enable);
          assert (u_gate_bq.g_bank[bank].g_word[word].u_ram.rd_addr ==
                  u_gold_bq.g_bank[bank].g_word[word].u_ram.rd_addr);
        end
      end
    end
  endgenerate

  // DIFFERENCE
  // The timestamps offered to the queue do differ, so the proof rests on
  // the queue ignoring them.
  always @(*) begin
    cover (differ_out && gate_bp_data != gold_bp_data);
  end

endmodule
