// Retire ingress with credit admission, overflow and stop markers, and stall.

module sbt_ingress (
    clk_core,
    rst_core_n,
    fabric_reset,
    rt_valid,
    rt_start,
    rt_size,
    rt_kind,
    rt_taken,
    rt_target,
    rt_priv,
    rt_context,
    rt_cause,
    hart_enable,
    cfg_hart,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    fifo_free,
    sbt_evq_take,
    sbt_syn_release_s5,
    stall,
    sbt_ing_lane_s1,
    sbt_ing_pass_s1,
    sbt_ing_start_s1,
    sbt_ing_kind_s1,
    sbt_ing_taken_s1,
    sbt_ing_target_s1,
    sbt_ing_priv_s1,
    sbt_ing_context_s1,
    sbt_ing_cause_s1,
    sbt_ing_fall_s2,
    sbt_ing_admit_s1,
    sbt_ing_mark_ovf_s1,
    sbt_ing_mark_stop_s1,
    sbt_ing_en_rise_s1,
    sbt_ing_va,
    sbt_ing_bmap,
    sbt_ing_ras,
    sbt_ing_sync_per,
    sbt_ing_credits,
    sbt_ing_busy
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam HALF_W = SBT_ADDR_W / 2;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire [SBT_LANES-1:0] rt_valid;
  input wire [LANE_ADDR_W-1:0] rt_start;
  input wire [SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  input wire [SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  input wire [SBT_LANES-1:0] rt_taken;
  input wire [LANE_ADDR_W-1:0] rt_target;
  input wire [SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  input wire [SBT_LANES*SBT_CTX_W-1:0] rt_context;
  input wire [SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  input wire hart_enable;
  input wire [SBT_CFG_W-1:0] cfg_hart;
  input wire [SBT_SYNC_PER_W-1:0] cfg_sync_per;
  input wire [SBT_STALL_LIMIT_W-1:0] cfg_stall_limit;
  input wire [SBT_OVF_SPACE_W-1:0] cfg_ovf_space;
  input wire [SBT_FIFO_FREE_W-1:0] fifo_free;
  input wire sbt_evq_take;
  input wire sbt_syn_release_s5;
  output wire stall;
  output wire [SBT_LANES-1:0] sbt_ing_lane_s1;
  output reg [SBT_LANES-1:0] sbt_ing_pass_s1;
  output wire [LANE_ADDR_W-1:0] sbt_ing_start_s1;
  output wire [SBT_LANES*SBT_KIND_W-1:0] sbt_ing_kind_s1;
  output wire [SBT_LANES-1:0] sbt_ing_taken_s1;
  output wire [LANE_ADDR_W-1:0] sbt_ing_target_s1;
  output wire [SBT_LANES*SBT_PRIV_W-1:0] sbt_ing_priv_s1;
  output wire [SBT_LANES*SBT_CTX_W-1:0] sbt_ing_context_s1;
  output wire [SBT_LANES*SBT_CAUSE_W-1:0] sbt_ing_cause_s1;
  output reg [LANE_ADDR_W-1:0] sbt_ing_fall_s2;
  wire sbt_ing_present_s1;
  output wire sbt_ing_admit_s1;
  wire sbt_ing_drop_s1;
  output wire sbt_ing_mark_ovf_s1;
  output wire sbt_ing_mark_stop_s1;
  // Watched by the testbench decision monitor only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sbt_ing_restart_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire sbt_ing_en_rise_s1;
  output reg [1:0] sbt_ing_va;
  output reg [SBT_CFG_BMAP_W-1:0] sbt_ing_bmap;
  output reg [SBT_CFG_RAS_W-1:0] sbt_ing_ras;
  output reg [SBT_SYNC_PER_W-1:0] sbt_ing_sync_per;
  output reg [SBT_CREDIT_W-1:0] sbt_ing_credits;
  output wire sbt_ing_busy;

  // RECORD REGISTERS
  reg [SBT_LANES-1:0] sbt_ing_valid_s1;
  reg sbt_ing_enable_s1;
  reg [LANE_ADDR_W-1:0] sbt_ing_start_q_s1;
  reg [SBT_LANES*SBT_SIZE_W-1:0] sbt_ing_size_s1;
  reg [SBT_LANES*SBT_KIND_W-1:0] sbt_ing_kind_q_s1;
  reg [SBT_LANES-1:0] sbt_ing_taken_q_s1;
  reg [LANE_ADDR_W-1:0] sbt_ing_target_q_s1;
  reg [SBT_LANES*SBT_PRIV_W-1:0] sbt_ing_priv_q_s1;
  reg [SBT_LANES*SBT_CTX_W-1:0] sbt_ing_context_q_s1;
  reg [SBT_LANES*SBT_CAUSE_W-1:0] sbt_ing_cause_q_s1;

  // SESSION AND DROP STATE
  reg sbt_ing_first_q;
  reg sbt_ing_session_q;
  reg sbt_ing_stop_pend_q;
  reg sbt_ing_drop_q;
  reg [SBT_CREDIT_W-1:0] sbt_ing_credits_next;

  // SAMPLED CONFIGURATION
  reg [SBT_CFG_PRIV_W-1:0] sbt_ing_priv_mask;
  reg sbt_ing_stall_en;
  reg [SBT_STALL_LIMIT_W-1:0] sbt_ing_stall_limit;
  reg [SBT_OVF_SPACE_W-1:0] sbt_ing_ovf_space;

  // STALL STATE
  reg sbt_ing_stall_q;
  reg sbt_ing_stall_block_q;
  reg [SBT_STALL_LIMIT_W-1:0] sbt_ing_stall_run_q;
  wire sbt_ing_stall_want;
  wire sbt_ing_stall_expire;
  wire sbt_ing_stall_next;

  // FALL-THROUGH ADD
  reg [SBT_LANES*(HALF_W+1)-1:0] sbt_ing_fall_lo_s1;
  reg [SBT_LANES*(HALF_W+1)-1:0] sbt_ing_fall_lo_s2;
  reg [SBT_LANES*HALF_W-1:0] sbt_ing_start_hi_s2;

  wire sbt_ing_credit_any;
  wire sbt_ing_credit_ovf;
  wire sbt_ing_fifo_ok;
  wire sbt_ing_promise_s1;
  wire sbt_ing_en_fall_s1;

  // INPUT STAGE
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_valid_s1  <= {SBT_LANES{1'b0}};
      sbt_ing_enable_s1 <= 1'b0;
      sbt_ing_first_q   <= 1'b1;
    end else begin
      sbt_ing_valid_s1  <= rt_valid;
      sbt_ing_enable_s1 <= hart_enable & ~fabric_reset;
      sbt_ing_first_q   <= 1'b0;
    end
  end

  always @(posedge clk_core) begin
    sbt_ing_start_q_s1   <= rt_start;
    sbt_ing_size_s1      <= rt_size;
    sbt_ing_kind_q_s1    <= rt_kind;
    sbt_ing_taken_q_s1   <= rt_taken;
    sbt_ing_target_q_s1  <= rt_target;
    sbt_ing_priv_q_s1    <= rt_priv;
    sbt_ing_context_q_s1 <= rt_context;
    sbt_ing_cause_q_s1   <= rt_cause;
  end

  // ADMISSION DECISION
  assign sbt_ing_credit_any = sbt_ing_credits != {SBT_CREDIT_W{1'b0}};
  assign sbt_ing_credit_ovf = sbt_ing_credits >= SBT_OVF_CREDITS;
  assign sbt_ing_fifo_ok = fifo_free >= sbt_ing_ovf_space;

  // A group that meets a fabric reset is still decided, as not traced, so the
  // decision log pairs with every presented group.
  assign sbt_ing_present_s1 = |sbt_ing_valid_s1;
  assign sbt_ing_admit_s1 = sbt_ing_present_s1 & sbt_ing_session_q & ~sbt_ing_drop_q &
      sbt_ing_credit_any & ~fabric_reset;
  assign sbt_ing_drop_s1 = sbt_ing_present_s1 & sbt_ing_session_q &
      (sbt_ing_drop_q | ~sbt_ing_credit_any) & ~fabric_reset;
  assign sbt_ing_mark_ovf_s1 = sbt_ing_drop_q & sbt_ing_credit_ovf & sbt_ing_fifo_ok &
      ~fabric_reset;
  assign sbt_ing_mark_stop_s1 = sbt_ing_stop_pend_q & ~sbt_ing_drop_q & sbt_ing_credit_any &
      ~fabric_reset;
  assign sbt_ing_restart_s1 = sbt_ing_first_q;

  // A new session waits for the stop marker of the old one, so the marker
  // always reaches the queue ahead of the first group of the new session.
  assign sbt_ing_en_rise_s1 = sbt_ing_enable_s1 & ~sbt_ing_session_q & ~sbt_ing_stop_pend_q;
  assign sbt_ing_en_fall_s1 = ~sbt_ing_enable_s1 & sbt_ing_session_q;

  assign sbt_ing_promise_s1 = sbt_ing_admit_s1 | sbt_ing_mark_ovf_s1 | sbt_ing_mark_stop_s1;
  assign sbt_ing_busy = sbt_ing_stop_pend_q | sbt_ing_drop_q;

  // CREDITS
  always @(*) begin
    sbt_ing_credits_next = sbt_ing_credits;
    if (sbt_ing_promise_s1) begin
      sbt_ing_credits_next = sbt_ing_credits_next - 1'b1;
    end
    if (sbt_evq_take) begin
      sbt_ing_credits_next = sbt_ing_credits_next + 1'b1;
    end
    if (sbt_syn_release_s5) begin
      sbt_ing_credits_next = sbt_ing_credits_next + 1'b1;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_credits <= SBT_EVQ_DEPTH[SBT_CREDIT_W-1:0];
      sbt_ing_session_q <= 1'b0;
      sbt_ing_stop_pend_q <= 1'b0;
      sbt_ing_drop_q <= 1'b0;
    end else if (fabric_reset) begin
      sbt_ing_credits <= SBT_EVQ_DEPTH[SBT_CREDIT_W-1:0];
      sbt_ing_session_q <= 1'b0;
      sbt_ing_stop_pend_q <= 1'b0;
      sbt_ing_drop_q <= 1'b0;
    end else begin
      sbt_ing_credits <= sbt_ing_credits_next;
      sbt_ing_session_q <= sbt_ing_enable_s1 & (sbt_ing_session_q | ~sbt_ing_stop_pend_q);
      sbt_ing_stop_pend_q <= (sbt_ing_stop_pend_q & ~sbt_ing_mark_stop_s1) | sbt_ing_en_fall_s1;
      sbt_ing_drop_q <= sbt_ing_drop_q ? ~sbt_ing_mark_ovf_s1 : sbt_ing_drop_s1;
    end
  end

  // CONFIGURATION SAMPLE
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_va <= SBT_VA_64;
      sbt_ing_bmap <= SBT_MAP_W[SBT_CFG_BMAP_W-1:0];
      sbt_ing_ras <= {SBT_CFG_RAS_W{1'b0}};
      sbt_ing_priv_mask <= {SBT_CFG_PRIV_W{1'b1}};
      sbt_ing_stall_en <= 1'b0;
      sbt_ing_sync_per <= SBT_RST_SYNC_PER[SBT_SYNC_PER_W-1:0];
      sbt_ing_stall_limit <= SBT_RST_STALL_LIMIT[SBT_STALL_LIMIT_W-1:0];
      sbt_ing_ovf_space <= SBT_RST_OVF_SPACE[SBT_OVF_SPACE_W-1:0];
    end else if (sbt_ing_en_rise_s1) begin
      case (cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH])
        SBT_VA_BITS_39: sbt_ing_va <= SBT_VA_39;
        SBT_VA_BITS_48: sbt_ing_va <= SBT_VA_48;
        SBT_VA_BITS_57: sbt_ing_va <= SBT_VA_57;
        default: sbt_ing_va <= SBT_VA_64;
      endcase
      sbt_ing_bmap <= cfg_hart[SBT_HART_CFG_BMAP_LSB+:SBT_HART_CFG_BMAP_WIDTH];
      sbt_ing_ras <= cfg_hart[SBT_HART_CFG_RAS_LSB+:SBT_HART_CFG_RAS_WIDTH];
      sbt_ing_priv_mask <= cfg_hart[SBT_HART_CFG_PRIV_LSB+:SBT_HART_CFG_PRIV_WIDTH];
      sbt_ing_stall_en <= cfg_hart[SBT_HART_CFG_STALL_EN_LSB];
      sbt_ing_sync_per <= cfg_sync_per;
      sbt_ing_stall_limit <= cfg_stall_limit;
      sbt_ing_ovf_space <= cfg_ovf_space;
    end
  end

  // PRIVILEGE FILTER
  always @(*) begin : p_priv_filter
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_pass_s1[lane] = sbt_ing_priv_mask[sbt_ing_priv_q_s1[lane*SBT_PRIV_W+:SBT_PRIV_W]];
    end
  end

  assign sbt_ing_lane_s1 = sbt_ing_valid_s1 & {SBT_LANES{sbt_ing_admit_s1}};
  assign sbt_ing_start_s1 = sbt_ing_start_q_s1;
  assign sbt_ing_kind_s1 = sbt_ing_kind_q_s1;
  assign sbt_ing_taken_s1 = sbt_ing_taken_q_s1;
  assign sbt_ing_target_s1 = sbt_ing_target_q_s1;
  assign sbt_ing_priv_s1 = sbt_ing_priv_q_s1;
  assign sbt_ing_context_s1 = sbt_ing_context_q_s1;
  assign sbt_ing_cause_s1 = sbt_ing_cause_q_s1;

  // FALL-THROUGH LOW HALF
  always @(*) begin : p_fall_lo
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_fall_lo_s1[lane*(HALF_W+1)+:HALF_W+1] =
          {1'b0, sbt_ing_start_q_s1[lane*SBT_ADDR_W+:HALF_W]} +
          {{(HALF_W + 1 - SBT_SIZE_W) {1'b0}}, sbt_ing_size_s1[lane*SBT_SIZE_W+:SBT_SIZE_W]};
    end
  end

  always @(posedge clk_core) begin : p_fall_hi_reg
    integer lane;
    sbt_ing_fall_lo_s2 <= sbt_ing_fall_lo_s1;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_start_hi_s2[lane*HALF_W+:HALF_W] <=
          sbt_ing_start_q_s1[lane*SBT_ADDR_W+HALF_W+:HALF_W];
    end
  end

  // FALL-THROUGH HIGH HALF
  always @(*) begin : p_fall_hi
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ing_fall_s2[lane*SBT_ADDR_W+:HALF_W] = sbt_ing_fall_lo_s2[lane*(HALF_W+1)+:HALF_W];
      sbt_ing_fall_s2[lane*SBT_ADDR_W+HALF_W+:HALF_W] =
          sbt_ing_start_hi_s2[lane*HALF_W+:HALF_W] +
          {{(HALF_W - 1) {1'b0}}, sbt_ing_fall_lo_s2[lane*(HALF_W+1)+HALF_W]};
    end
  end

  // STALL
  assign sbt_ing_stall_want = sbt_ing_session_q & sbt_ing_stall_en & ~fabric_reset &
      (sbt_ing_credits_next <= SBT_STALL_LATENCY);
  assign sbt_ing_stall_expire = sbt_ing_stall_q & (sbt_ing_stall_run_q == sbt_ing_stall_limit);
  assign sbt_ing_stall_next = sbt_ing_stall_want & ~sbt_ing_stall_block_q & ~sbt_ing_stall_expire;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ing_stall_q <= 1'b0;
      sbt_ing_stall_block_q <= 1'b0;
      sbt_ing_stall_run_q <= {SBT_STALL_LIMIT_W{1'b0}};
    end else begin
      sbt_ing_stall_q <= sbt_ing_stall_next;
      sbt_ing_stall_block_q <= sbt_ing_stall_want & (sbt_ing_stall_block_q | sbt_ing_stall_expire);
      if (!sbt_ing_stall_next) begin
        sbt_ing_stall_run_q <= {SBT_STALL_LIMIT_W{1'b0}};
      end else begin
        sbt_ing_stall_run_q <= sbt_ing_stall_run_q + 1'b1;
      end
    end
  end

  assign stall = sbt_ing_stall_q;

endmodule
