// Trace filter, comparators and start/stop state for every presented block.

module sbt_filter (
    clk_core,
    rst_core_n,
    cfg_hart,
    cfg_cmp_addr,
    cfg_ctx_value,
    cfg_ctx_mask,
    cfg_cmp_ctrl,
    sbt_ing_valid_s1,
    sbt_ing_enable_s1,
    sbt_ing_priv_s1,
    sbt_ing_context_s1,
    sbt_ing_start_s1,
    sbt_ing_target_s1,
    sbt_ing_size_s1,
    sbt_ing_trap_kind_s1,
    sbt_ing_judge_s4,
    sbt_ing_en_rise_s4,
    sbt_flt_trace_s4,
    sbt_flt_on_q,
    sbt_flt_trigger_s3
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "sbt_canonical.vh"

  localparam HALF_W = SBT_ADDR_W / 2;
  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam LANE_CMP = SBT_LANES * SBT_CMP_ADDRS;
  localparam LANE_CTX = SBT_LANES * SBT_CMP_CTXS;
  localparam NEAR_W = HALF_W - SBT_SIZE_W;

  input wire clk_core;
  input wire rst_core_n;
  // Only the VA and privilege fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_CFG_W-1:0] cfg_hart;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SBT_CMP_ADDRS*SBT_ADDR_W-1:0] cfg_cmp_addr;
  input wire [SBT_CMP_CTXS*SBT_CTX_W-1:0] cfg_ctx_value;
  input wire [SBT_CMP_CTXS*SBT_CTX_W-1:0] cfg_ctx_mask;
  input wire [2*SBT_CMP_CODE_W*SBT_CMP_ADDRS-1:0] cfg_cmp_ctrl;
  input wire [SBT_LANES-1:0] sbt_ing_valid_s1;
  input wire sbt_ing_enable_s1;
  input wire [SBT_LANES*SBT_PRIV_W-1:0] sbt_ing_priv_s1;
  input wire [SBT_LANES*SBT_CTX_W-1:0] sbt_ing_context_s1;
  input wire [LANE_ADDR_W-1:0] sbt_ing_start_s1;
  input wire [LANE_ADDR_W-1:0] sbt_ing_target_s1;
  input wire [SBT_LANES*SBT_SIZE_W-1:0] sbt_ing_size_s1;
  input wire [SBT_LANES-1:0] sbt_ing_trap_kind_s1;
  input wire sbt_ing_judge_s4;
  input wire sbt_ing_en_rise_s4;
  output reg [SBT_LANES-1:0] sbt_flt_trace_s4;
  output reg sbt_flt_on_q;
  output wire sbt_flt_trigger_s3;

  // CONFIGURATION
  reg sbt_flt_enable_s2;
  reg sbt_flt_enable_s3;
  wire sbt_flt_cfg_load;
  reg [1:0] sbt_flt_cfg_va;
  reg [SBT_CFG_PRIV_W-1:0] sbt_flt_priv_mask;
  reg [1:0] sbt_flt_va;
  reg [SBT_CMP_ADDRS*SBT_ADDR_W-1:0] sbt_flt_cmp;
  reg [SBT_CMP_ADDRS*HALF_W-1:0] sbt_flt_cmp_dec;
  reg [SBT_CMP_CTXS*SBT_CTX_W-1:0] sbt_flt_ctx_value;
  reg [SBT_CMP_CTXS*SBT_CTX_W-1:0] sbt_flt_ctx_mask;

  // DECODED ACTIONS
  reg [SBT_CMP_ADDRS*SBT_CMP_CODE_W-1:0] sbt_flt_single_act;
  reg [SBT_CMP_PAIRS*SBT_CMP_CODE_W-1:0] sbt_flt_range_act;
  reg [SBT_CMP_CTXS*SBT_CMP_CODE_W-1:0] sbt_flt_ctx_act;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_include;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_exclude;
  reg sbt_flt_armed;
  reg [SBT_CMP_ADDRS*SBT_CMP_CODE_W-1:0] sbt_flt_single_act_q;
  reg [SBT_CMP_PAIRS*SBT_CMP_CODE_W-1:0] sbt_flt_range_act_q;
  reg [SBT_CMP_CTXS*SBT_CMP_CODE_W-1:0] sbt_flt_ctx_act_q;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_include_q;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_exclude_q;
  reg sbt_flt_armed_q;

  // STAGE 1
  reg [LANE_ADDR_W-1:0] sbt_flt_addr_s1;
  reg [SBT_LANES-1:0] sbt_flt_priv_s1;
  reg [LANE_CTX-1:0] sbt_flt_ctx_hit_s1;
  reg [LANE_CMP*(HALF_W+1)-1:0] sbt_flt_diff_s1;

  // STAGE 2
  reg [SBT_LANES-1:0] sbt_flt_valid_s2;
  reg [SBT_LANES-1:0] sbt_flt_trap_s2;
  reg [SBT_LANES-1:0] sbt_flt_priv_s2;
  reg [LANE_CTX-1:0] sbt_flt_ctx_hit_s2;
  reg [SBT_LANES*SBT_SIZE_W-1:0] sbt_flt_size_s2;
  reg [SBT_LANES*HALF_W-1:0] sbt_flt_high_s2;
  reg [LANE_CMP*(HALF_W+1)-1:0] sbt_flt_diff_s2;
  reg [LANE_CMP-1:0] sbt_flt_at_least_s2;
  reg [LANE_CMP-1:0] sbt_flt_near_s2;

  // STAGE 3
  reg [SBT_LANES-1:0] sbt_flt_valid_s3;
  reg [SBT_LANES-1:0] sbt_flt_trap_s3;
  reg [SBT_LANES-1:0] sbt_flt_priv_s3;
  reg [LANE_CTX-1:0] sbt_flt_ctx_hit_s3;
  reg [SBT_LANES*SBT_SIZE_W-1:0] sbt_flt_size_s3;
  reg [LANE_CMP-1:0] sbt_flt_at_least_s3;
  reg [LANE_CMP-1:0] sbt_flt_near_s3;
  reg [LANE_CMP*SBT_SIZE_W-1:0] sbt_flt_offset_s3;
  reg [SBT_LANES-1:0] sbt_flt_pass_s3;
  reg [SBT_LANES-1:0] sbt_flt_start_s3;
  reg [SBT_LANES-1:0] sbt_flt_stop_s3;
  reg [SBT_LANES-1:0] sbt_flt_trace_s3;
  reg sbt_flt_trig_s3;
  reg sbt_flt_on_s3;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_inside_s3;

  // STATE
  reg sbt_flt_on_s4;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_inside_s4;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_inside_q;
  reg sbt_flt_on_in;
  reg [SBT_CMP_PAIRS-1:0] sbt_flt_inside_in;

  // ===========================================================================
  // CONFIGURATION
  // ===========================================================================

  // The filter keeps its own copy of the configuration. It follows the
  // registers while the hart is off and holds from the cycle the enable
  // reaches stage 1 until the last group judged under it has left stage 3.
  // A fabric reset clears the registers some cycles before the enable
  // falls here, and the groups judged in those cycles must not see it.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_enable_s2 <= 1'b0;
      sbt_flt_enable_s3 <= 1'b0;
    end else begin
      sbt_flt_enable_s2 <= sbt_ing_enable_s1;
      sbt_flt_enable_s3 <= sbt_flt_enable_s2;
    end
  end

  assign sbt_flt_cfg_load = ~(sbt_ing_enable_s1 | sbt_flt_enable_s2 | sbt_flt_enable_s3);

  always @(*) begin
    case (cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH])
      SBT_VA_BITS_39: sbt_flt_cfg_va = SBT_VA_39;
      SBT_VA_BITS_48: sbt_flt_cfg_va = SBT_VA_48;
      SBT_VA_BITS_57: sbt_flt_cfg_va = SBT_VA_57;
      default: sbt_flt_cfg_va = SBT_VA_64;
    endcase
  end

  // The privilege mask is read in stage 1 only, so it is released as soon
  // as the enable falls there.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_priv_mask <= {SBT_CFG_PRIV_W{1'b1}};
    end else if (!sbt_ing_enable_s1) begin
      sbt_flt_priv_mask <= cfg_hart[SBT_HART_CFG_PRIV_LSB+:SBT_HART_CFG_PRIV_WIDTH];
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_va <= SBT_VA_64;
      sbt_flt_single_act_q <= {SBT_CMP_ADDRS * SBT_CMP_CODE_W{1'b0}};
      sbt_flt_range_act_q <= {SBT_CMP_PAIRS * SBT_CMP_CODE_W{1'b0}};
      sbt_flt_ctx_act_q <= {SBT_CMP_CTXS * SBT_CMP_CODE_W{1'b0}};
      sbt_flt_include_q <= {SBT_CMP_PAIRS{1'b0}};
      sbt_flt_exclude_q <= {SBT_CMP_PAIRS{1'b0}};
      sbt_flt_armed_q <= 1'b0;
    end else if (sbt_flt_cfg_load) begin
      sbt_flt_va <= sbt_flt_cfg_va;
      sbt_flt_single_act_q <= sbt_flt_single_act;
      sbt_flt_range_act_q <= sbt_flt_range_act;
      sbt_flt_ctx_act_q <= sbt_flt_ctx_act;
      sbt_flt_include_q <= sbt_flt_include;
      sbt_flt_exclude_q <= sbt_flt_exclude;
      sbt_flt_armed_q <= sbt_flt_armed;
    end
  end

  // Comparator addresses in canonical form, and the high half less one for
  // a low-half borrow. The data copies are loaded in every cycle of reset,
  // because the enable is low then.
  always @(posedge clk_core) begin : p_cmp_address
    integer index;
    reg [SBT_ADDR_W-1:0] address;
    if (sbt_flt_cfg_load) begin
      for (index = 0; index < SBT_CMP_ADDRS; index = index + 1) begin
        address = sbt_canonical(cfg_cmp_addr[index*SBT_ADDR_W+:SBT_ADDR_W], sbt_flt_cfg_va);
        sbt_flt_cmp[index*SBT_ADDR_W+:SBT_ADDR_W] <= address;
        sbt_flt_cmp_dec[index*HALF_W+:HALF_W] <= address[SBT_ADDR_W-1:HALF_W] - 1'b1;
      end
      sbt_flt_ctx_value <= cfg_ctx_value;
      sbt_flt_ctx_mask  <= cfg_ctx_mask;
    end
  end

  // Actions by comparator kind
  always @(*) begin : p_actions
    integer index;
    reg [SBT_CMP_CODE_W-1:0] mode;
    sbt_flt_armed = 1'b0;
    for (index = 0; index < SBT_CMP_PAIRS; index = index + 1) begin
      mode = cfg_cmp_ctrl[SBT_CMP_CTRL_RANGE01_LSB+index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W];
      sbt_flt_include[index] = mode == SBT_CMP_INCLUDE;
      sbt_flt_exclude[index] = mode == SBT_CMP_EXCLUDE;
      if (mode == SBT_CMP_SINGLE) begin
        sbt_flt_single_act[2*index*SBT_CMP_CODE_W+:2*SBT_CMP_CODE_W] =
            cfg_cmp_ctrl[2*index*SBT_CMP_CODE_W+:2*SBT_CMP_CODE_W];
        sbt_flt_range_act[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W] = SBT_CMP_OFF;
      end else begin
        sbt_flt_single_act[2*index*SBT_CMP_CODE_W+:2*SBT_CMP_CODE_W] = {2 * SBT_CMP_CODE_W{1'b0}};
        sbt_flt_range_act[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W] =
            cfg_cmp_ctrl[2*index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W];
      end
      sbt_flt_armed = sbt_flt_armed |
          (sbt_flt_range_act[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W] == SBT_CMP_START);
    end
    sbt_flt_ctx_act = cfg_cmp_ctrl[SBT_CMP_CTRL_CTX0_LSB+:SBT_CMP_CTXS*SBT_CMP_CODE_W];
    for (index = 0; index < SBT_CMP_ADDRS; index = index + 1) begin
      sbt_flt_armed = sbt_flt_armed |
          (sbt_flt_single_act[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W] == SBT_CMP_START);
    end
    for (index = 0; index < SBT_CMP_CTXS; index = index + 1) begin
      sbt_flt_armed = sbt_flt_armed |
          (sbt_flt_ctx_act[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W] == SBT_CMP_START);
    end
  end

  // ===========================================================================
  // STAGE 1
  // ===========================================================================

  // A trap record never matches a comparator, so its lane compares the
  // handler address for the range filter instead.
  always @(*) begin : p_stage1
    integer lane;
    integer index;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_flt_addr_s1[lane*SBT_ADDR_W+:SBT_ADDR_W] = sbt_ing_trap_kind_s1[lane] ?
          sbt_ing_target_s1[lane*SBT_ADDR_W+:SBT_ADDR_W] :
          sbt_ing_start_s1[lane*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_flt_priv_s1[lane] = sbt_ing_valid_s1[lane] &
          sbt_flt_priv_mask[sbt_ing_priv_s1[lane*SBT_PRIV_W+:SBT_PRIV_W]];
      for (index = 0; index < SBT_CMP_CTXS; index = index + 1) begin
        sbt_flt_ctx_hit_s1[lane*SBT_CMP_CTXS+index] =
            ~|((sbt_ing_context_s1[lane*SBT_CTX_W+:SBT_CTX_W] ^
                sbt_flt_ctx_value[index*SBT_CTX_W+:SBT_CTX_W]) &
               sbt_flt_ctx_mask[index*SBT_CTX_W+:SBT_CTX_W]);
      end
      // Low half of comparator minus address, with the borrow on top
      for (index = 0; index < SBT_CMP_ADDRS; index = index + 1) begin
        sbt_flt_diff_s1[(lane*SBT_CMP_ADDRS+index)*(HALF_W+1)+:HALF_W+1] =
            {1'b0, sbt_flt_cmp[index*SBT_ADDR_W+:HALF_W]} -
            {1'b0, sbt_flt_addr_s1[lane*SBT_ADDR_W+:HALF_W]};
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_valid_s2 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_flt_valid_s2 <= sbt_ing_valid_s1;
    end
  end

  always @(posedge clk_core) begin : p_stage2_regs
    integer lane;
    // The low half is unchanged by the canonical form.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SBT_ADDR_W-1:0] address;
    /* verilator lint_on UNUSEDSIGNAL */
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      address = sbt_canonical(sbt_flt_addr_s1[lane*SBT_ADDR_W+:SBT_ADDR_W], sbt_flt_va);
      sbt_flt_high_s2[lane*HALF_W+:HALF_W] <= address[SBT_ADDR_W-1:HALF_W];
    end
    sbt_flt_trap_s2 <= sbt_ing_trap_kind_s1;
    sbt_flt_priv_s2 <= sbt_flt_priv_s1;
    sbt_flt_ctx_hit_s2 <= sbt_flt_ctx_hit_s1;
    sbt_flt_size_s2 <= sbt_ing_size_s1;
    sbt_flt_diff_s2 <= sbt_flt_diff_s1;
  end

  // ===========================================================================
  // STAGE 2
  // ===========================================================================

  // High half of the compare. The address is at least the comparator when
  // its high half is above, or equal with no low-half borrow or an equal low
  // half. The comparator lies in the block when the difference is below the
  // block size, so its high half, less the borrow, must equal the address's.
  always @(*) begin : p_stage2
    integer lane;
    integer index;
    integer slot;
    reg [HALF_W-1:0] high;
    reg [HALF_W-1:0] cmp_high;
    reg borrow;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      high = sbt_flt_high_s2[lane*HALF_W+:HALF_W];
      for (index = 0; index < SBT_CMP_ADDRS; index = index + 1) begin
        slot = lane * SBT_CMP_ADDRS + index;
        cmp_high = sbt_flt_cmp[index*SBT_ADDR_W+HALF_W+:HALF_W];
        borrow = sbt_flt_diff_s2[slot*(HALF_W+1)+HALF_W];
        sbt_flt_at_least_s2[slot] = high > cmp_high ||
            (high == cmp_high && (borrow || ~|sbt_flt_diff_s2[slot*(HALF_W+1)+:HALF_W]));
        sbt_flt_near_s2[slot] = ~|sbt_flt_diff_s2[slot*(HALF_W+1)+SBT_SIZE_W+:NEAR_W] &&
            (borrow ? high == sbt_flt_cmp_dec[index*HALF_W+:HALF_W] : high == cmp_high);
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_valid_s3 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_flt_valid_s3 <= sbt_flt_valid_s2;
    end
  end

  always @(posedge clk_core) begin : p_stage3_regs
    integer slot;
    for (slot = 0; slot < LANE_CMP; slot = slot + 1) begin
      sbt_flt_offset_s3[slot*SBT_SIZE_W+:SBT_SIZE_W] <=
          sbt_flt_diff_s2[slot*(HALF_W+1)+:SBT_SIZE_W];
    end
    sbt_flt_trap_s3 <= sbt_flt_trap_s2;
    sbt_flt_priv_s3 <= sbt_flt_priv_s2;
    sbt_flt_ctx_hit_s3 <= sbt_flt_ctx_hit_s2;
    sbt_flt_size_s3 <= sbt_flt_size_s2;
    sbt_flt_at_least_s3 <= sbt_flt_at_least_s2;
    sbt_flt_near_s3 <= sbt_flt_near_s2;
  end

  // ===========================================================================
  // STAGE 3
  // ===========================================================================

  // The state and range history the stage 3 group starts from. They come
  // from the group in stage 4 when that group is judged, because it leaves
  // stage 4 in the same cycle.
  always @(*) begin
    if (sbt_ing_en_rise_s4) begin
      sbt_flt_on_in = ~sbt_flt_armed_q;
      sbt_flt_inside_in = {SBT_CMP_PAIRS{1'b0}};
    end else if (sbt_ing_judge_s4) begin
      sbt_flt_on_in = sbt_flt_on_s4;
      sbt_flt_inside_in = sbt_flt_inside_s4;
    end else begin
      sbt_flt_on_in = sbt_flt_on_q;
      sbt_flt_inside_in = sbt_flt_inside_q;
    end
  end

  // Matches, filters and the start/stop walk in lane order
  always @(*) begin : p_stage3
    integer lane;
    integer index;
    integer slot;
    reg block;
    reg in_range;
    reg included;
    reg excluded;
    reg [SBT_CMP_CODE_W-1:0] action;
    reg [3:0] hits;
    sbt_flt_inside_s3 = sbt_flt_inside_in;
    sbt_flt_on_s3 = sbt_flt_on_in;
    sbt_flt_trig_s3 = 1'b0;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      block = sbt_flt_valid_s3[lane] & ~sbt_flt_trap_s3[lane];
      hits  = 4'b0000;

      // Single address comparators
      for (index = 0; index < SBT_CMP_ADDRS; index = index + 1) begin
        slot   = lane * SBT_CMP_ADDRS + index;
        action = sbt_flt_single_act_q[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W];
        if (block && sbt_flt_near_s3[slot] &&
            sbt_flt_offset_s3[slot*SBT_SIZE_W+:SBT_SIZE_W] <
            sbt_flt_size_s3[lane*SBT_SIZE_W+:SBT_SIZE_W]) begin
          hits[action] = 1'b1;
        end
      end

      // Context comparators
      for (index = 0; index < SBT_CMP_CTXS; index = index + 1) begin
        action = sbt_flt_ctx_act_q[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W];
        if (block && sbt_flt_ctx_hit_s3[lane*SBT_CMP_CTXS+index]) begin
          hits[action] = 1'b1;
        end
      end

      // Ranges, entered and as filters
      included = 1'b0;
      excluded = 1'b0;
      for (index = 0; index < SBT_CMP_PAIRS; index = index + 1) begin
        slot = lane * SBT_CMP_ADDRS + 2 * index;
        in_range = sbt_flt_at_least_s3[slot] & ~sbt_flt_at_least_s3[slot+1];
        included = included | (sbt_flt_include_q[index] & in_range);
        excluded = excluded | (sbt_flt_exclude_q[index] & in_range);
        if (block) begin
          if (in_range && !sbt_flt_inside_s3[index]) begin
            hits[sbt_flt_range_act_q[index*SBT_CMP_CODE_W+:SBT_CMP_CODE_W]] = 1'b1;
          end
          sbt_flt_inside_s3[index] = in_range;
        end
      end
      sbt_flt_pass_s3[lane] = sbt_flt_priv_s3[lane] & ~excluded & (included | ~|sbt_flt_include_q);

      // A start turns the state on before the block and a stop after it.
      sbt_flt_start_s3[lane] = hits[SBT_CMP_START];
      sbt_flt_stop_s3[lane] = hits[SBT_CMP_STOP];
      sbt_flt_trig_s3 = sbt_flt_trig_s3 | hits[SBT_CMP_TRIGGER];
      if (sbt_flt_valid_s3[lane]) begin
        sbt_flt_on_s3 = sbt_flt_on_s3 | sbt_flt_start_s3[lane];
        sbt_flt_trace_s3[lane] = sbt_flt_pass_s3[lane] & sbt_flt_on_s3;
        sbt_flt_on_s3 = sbt_flt_on_s3 & ~sbt_flt_stop_s3[lane];
      end else begin
        sbt_flt_trace_s3[lane] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // STAGE 4 AND STATE
  // ===========================================================================

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_flt_trace_s4 <= {SBT_LANES{1'b0}};
      sbt_flt_on_s4 <= 1'b1;
      sbt_flt_inside_s4 <= {SBT_CMP_PAIRS{1'b0}};
      sbt_flt_on_q <= 1'b1;
      sbt_flt_inside_q <= {SBT_CMP_PAIRS{1'b0}};
    end else begin
      sbt_flt_trace_s4 <= sbt_flt_trace_s3;
      sbt_flt_on_s4 <= sbt_flt_on_s3;
      sbt_flt_inside_s4 <= sbt_flt_inside_s3;
      sbt_flt_on_q <= sbt_flt_on_in;
      sbt_flt_inside_q <= sbt_flt_inside_in;
    end
  end

  // The front end registers the match for the group that stage 4 judges
  // in the next cycle.
  assign sbt_flt_trigger_s3 = sbt_flt_trig_s3;

endmodule
