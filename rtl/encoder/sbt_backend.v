// Encoder back end from the event queue head to the hart FIFO.

module sbt_backend (
    clk_core,
    rst_core_n,
    cfg_hart,
    hart_enable,
    fabric_reset,
    evq_valid,
    evq_entry,
    evq_pop,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    be_idle
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  // PRIV and STALL_EN belong to the front end.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hart_enable;
  input wire fabric_reset;
  input wire evq_valid;
  input wire [SBT_EV_W-1:0] evq_entry;
  output wire evq_pop;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  output wire fifo_wr_valid;
  output wire [SBT_WORD_W-1:0] fifo_wr_data;
  output wire fifo_wr_entry;
  output wire be_idle;

  localparam SLOTS_W = SBT_LANES * SBT_LN_W;
  localparam LW = SBT_BE_LANES;

  // CONFIG SAMPLED AT ENABLE
  reg sbt_be_enable_q;
  reg [1:0] sbt_be_va_code;
  reg [SBT_MAP_CNT_W-1:0] sbt_be_bmap;
  reg [1:0] sbt_be_jtc_code;
  reg [SBT_HART_CFG_RAS_WIDTH-1:0] sbt_be_ras;
  wire [SBT_HART_CFG_VA_WIDTH-1:0] sbt_be_cfg_va = cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH];
  wire [SBT_HART_CFG_JTC_WIDTH-1:0] sbt_be_cfg_jtc = cfg_hart[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH];
  wire [SBT_MAP_CNT_W-2:0] sbt_be_bmap_less = sbt_be_bmap[SBT_MAP_CNT_W-2:0] - 1'b1;
  wire [SBT_BE_CFG_W-1:0] sbt_be_sync_config = {
    1'b0, sbt_be_ras, sbt_be_jtc_code, sbt_be_bmap_less, sbt_be_va_code
  };

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_enable_q <= 1'b0;
      sbt_be_va_code <= SBT_VA_64;
      sbt_be_bmap <= SBT_MAP_W[SBT_MAP_CNT_W-1:0];
      sbt_be_jtc_code <= SBT_BE_JTC_SIZE_0;
      sbt_be_ras <= {SBT_HART_CFG_RAS_WIDTH{1'b0}};
    end else begin
      sbt_be_enable_q <= hart_enable;
      if (hart_enable && !sbt_be_enable_q) begin
        case (sbt_be_cfg_va)
          SBT_BE_VA39[SBT_HART_CFG_VA_WIDTH-1:0]: sbt_be_va_code <= SBT_VA_39;
          SBT_BE_VA48[SBT_HART_CFG_VA_WIDTH-1:0]: sbt_be_va_code <= SBT_VA_48;
          SBT_BE_VA57[SBT_HART_CFG_VA_WIDTH-1:0]: sbt_be_va_code <= SBT_VA_57;
          default: sbt_be_va_code <= SBT_VA_64;
        endcase
        case (sbt_be_cfg_jtc)
          5'd4: sbt_be_jtc_code <= SBT_BE_JTC_SIZE_4;
          5'd8: sbt_be_jtc_code <= SBT_BE_JTC_SIZE_8;
          5'd16: sbt_be_jtc_code <= SBT_BE_JTC_SIZE_16;
          default: sbt_be_jtc_code <= SBT_BE_JTC_SIZE_0;
        endcase
        sbt_be_bmap <= cfg_hart[SBT_HART_CFG_BMAP_LSB+:SBT_HART_CFG_BMAP_WIDTH];
        sbt_be_ras  <= cfg_hart[SBT_HART_CFG_RAS_LSB+:SBT_HART_CFG_RAS_WIDTH];
      end
    end
  end

  // PIPELINE CONTROL
  // Stages s1 to s4 move together. An entry leaves s1 after its last
  // compressor pass, and only that pass carries it into the former.
  wire sbt_be_advance;
  wire sbt_be_former_ready;
  reg  sbt_be_valid_s1;
  reg  sbt_be_valid_s2;
  reg  sbt_be_valid_s3;
  reg  sbt_be_valid_s4;
  reg  sbt_be_last_s2;
  reg  sbt_be_last_s3;
  reg  sbt_be_last_s4;
  wire sbt_be_done_s1;
  wire sbt_be_load_s4;

  assign sbt_be_advance = !fabric_reset && (!(sbt_be_valid_s4 && sbt_be_last_s4) || sbt_be_former_ready);
  assign sbt_be_load_s4 = sbt_be_advance && sbt_be_valid_s4 && sbt_be_last_s4;
  assign evq_pop = sbt_be_advance && evq_valid && (!sbt_be_valid_s1 || sbt_be_done_s1);

  // S1 ENTRY AND OPS
  reg [SBT_EV_W-1:0] sbt_be_entry_s1;
  reg [SBT_BE_OPS-1:0] sbt_be_issued_s1;
  reg [SBT_BE_OPS-1:0] sbt_be_ops_s1;
  reg [SBT_LANES-1:0] sbt_be_clear_at_s1;  // SYNC or TRAP between the slot's two ops
  reg [SBT_LANES-1:0] sbt_be_slot_valid_s1;
  reg [SBT_LANES*3-1:0] sbt_be_slot_barrier_s1;
  reg [SBT_LANES*2-1:0] sbt_be_slot_tgt_s1;
  reg [SBT_LANES*SBT_ADDR_W-1:0] sbt_be_slot_target_s1;
  reg [SBT_LANES*SBT_ADDR_W-1:0] sbt_be_slot_point_s1;
  integer s;

  always @(*) begin
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_be_slot_valid_s1[s] = sbt_be_entry_s1[s*SBT_LN_W+SBT_LN_VALID];
      sbt_be_slot_barrier_s1[s*3+:3] = sbt_be_entry_s1[s*SBT_LN_W+SBT_LN_BARRIER+:3];
      sbt_be_slot_tgt_s1[s*2+:2] = sbt_be_entry_s1[s*SBT_LN_W+SBT_LN_TGT+:2];
      sbt_be_slot_target_s1[s*SBT_ADDR_W+:SBT_ADDR_W] = sbt_be_entry_s1[s*SBT_LN_W+SBT_LN_TARGET+:SBT_ADDR_W];
      sbt_be_slot_point_s1[s*SBT_ADDR_W+:SBT_ADDR_W] = sbt_be_entry_s1[s*SBT_LN_W+SBT_LN_POINT+:SBT_ADDR_W];
      sbt_be_ops_s1[s*2+SBT_BE_OP_POINT] = sbt_be_slot_valid_s1[s] &&
          (sbt_be_slot_barrier_s1[s*3+:3] == SBT_BAR_TRAP || sbt_be_slot_barrier_s1[s*3+:3] == SBT_BAR_STOP ||
           sbt_be_slot_barrier_s1[s*3+:3] == SBT_BAR_OVF);
      sbt_be_ops_s1[s*2+SBT_BE_OP_TARGET] = sbt_be_slot_valid_s1[s] &&
          (sbt_be_slot_tgt_s1[s*2+:2] == SBT_TGT_ADDR || sbt_be_slot_tgt_s1[s*2+:2] == SBT_TGT_INDIRECT);
      sbt_be_clear_at_s1[s] = sbt_be_slot_valid_s1[s] &&
          (sbt_be_slot_barrier_s1[s*3+:3] == SBT_BAR_SYNC || sbt_be_slot_barrier_s1[s*3+:3] == SBT_BAR_TRAP);
    end
  end

  // Two ops a pass, in program order
  wire [SBT_BE_OPS-1:0] sbt_be_pending_s1 = sbt_be_ops_s1 & ~sbt_be_issued_s1;
  wire [SBT_BE_OPS-1:0] sbt_be_first_s1 = sbt_be_pending_s1 & (~sbt_be_pending_s1 + 1'b1);
  wire [SBT_BE_OPS-1:0] sbt_be_rest_s1 = sbt_be_pending_s1 & ~sbt_be_first_s1;
  wire [SBT_BE_OPS-1:0] sbt_be_second_s1 = sbt_be_rest_s1 & (~sbt_be_rest_s1 + 1'b1);
  wire [SBT_BE_OPS-1:0] sbt_be_left_s1 = sbt_be_rest_s1 & ~sbt_be_second_s1;
  wire [LW-1:0] sbt_be_lane_valid_s1 = {|sbt_be_second_s1, |sbt_be_first_s1} & {LW{sbt_be_valid_s1}};
  reg [LW*SBT_BE_OP_W-1:0] sbt_be_lane_op_s1;
  reg [LW-1:0] sbt_be_lane_lookup_s1;
  reg [LW-1:0] sbt_be_lane_clear_s1;
  reg [LW*SBT_ADDR_W-1:0] sbt_be_lane_target_s1;
  reg sbt_be_pass_clear_s1;
  reg [SBT_BE_OP_W-1:0] sbt_be_op_a;
  reg [SBT_BE_OP_W-1:0] sbt_be_op_b;
  reg [SBT_BE_OP_W-1:0] sbt_be_clear_pos;  // point op of the slot
  integer o;

  assign sbt_be_done_s1 = sbt_be_valid_s1 && (sbt_be_left_s1 == {SBT_BE_OPS{1'b0}});

  always @(*) begin
    sbt_be_op_a = {SBT_BE_OP_W{1'b0}};
    sbt_be_op_b = {SBT_BE_OP_W{1'b0}};
    for (o = 0; o < SBT_BE_OPS; o = o + 1) begin
      if (sbt_be_first_s1[o]) sbt_be_op_a = sbt_be_op_a | o[SBT_BE_OP_W-1:0];
      if (sbt_be_second_s1[o]) sbt_be_op_b = sbt_be_op_b | o[SBT_BE_OP_W-1:0];
    end
    sbt_be_lane_op_s1 = {sbt_be_op_b, sbt_be_op_a};

    // Cache clears placed against the lane ops
    sbt_be_lane_clear_s1 = {LW{1'b0}};
    sbt_be_pass_clear_s1 = 1'b0;
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_be_clear_pos = {s[SBT_BE_OP_W-2:0], 1'b0};
      if (sbt_be_clear_at_s1[s] && ((sbt_be_issued_s1 >> (s * 2 + 1)) == {SBT_BE_OPS{1'b0}})) begin
        if (sbt_be_lane_valid_s1[0] && sbt_be_op_a > sbt_be_clear_pos)
          sbt_be_lane_clear_s1[0] = 1'b1;
        if (sbt_be_lane_valid_s1[0] && sbt_be_op_a <= sbt_be_clear_pos && sbt_be_lane_valid_s1[1] &&
            sbt_be_op_b > sbt_be_clear_pos) begin
          sbt_be_lane_clear_s1[1] = 1'b1;
        end
        if (sbt_be_done_s1 && (!sbt_be_lane_valid_s1[0] || sbt_be_op_a <= sbt_be_clear_pos) &&
            (!sbt_be_lane_valid_s1[1] || sbt_be_op_b <= sbt_be_clear_pos)) begin
          sbt_be_pass_clear_s1 = 1'b1;
        end
      end
    end

    sbt_be_lane_lookup_s1[0] = sbt_be_op_a[0] == SBT_BE_OP_TARGET[0] &&
        sbt_be_slot_tgt_s1[sbt_be_op_a[SBT_BE_OP_W-1:1]*2+:2] == SBT_TGT_INDIRECT;
    sbt_be_lane_lookup_s1[1] = sbt_be_op_b[0] == SBT_BE_OP_TARGET[0] &&
        sbt_be_slot_tgt_s1[sbt_be_op_b[SBT_BE_OP_W-1:1]*2+:2] == SBT_TGT_INDIRECT;
    sbt_be_lane_target_s1 = {
      sbt_be_slot_target_s1[sbt_be_op_b[SBT_BE_OP_W-1:1]*SBT_ADDR_W+:SBT_ADDR_W],
      sbt_be_slot_target_s1[sbt_be_op_a[SBT_BE_OP_W-1:1]*SBT_ADDR_W+:SBT_ADDR_W]
    };
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_valid_s1  <= 1'b0;
      sbt_be_issued_s1 <= {SBT_BE_OPS{1'b0}};
    end else if (fabric_reset) begin
      sbt_be_valid_s1  <= 1'b0;
      sbt_be_issued_s1 <= {SBT_BE_OPS{1'b0}};
    end else if (sbt_be_advance) begin
      if (!sbt_be_valid_s1 || sbt_be_done_s1) begin
        sbt_be_valid_s1  <= evq_valid;
        sbt_be_issued_s1 <= {SBT_BE_OPS{1'b0}};
      end else begin
        sbt_be_issued_s1 <= sbt_be_issued_s1 | sbt_be_first_s1 | sbt_be_second_s1;
      end
    end
  end

  always @(posedge clk_core) begin
    if (evq_pop) sbt_be_entry_s1 <= evq_entry;
  end

  // S2 TO S4 ENTRY
  reg [SBT_EV_W-1:0] sbt_be_entry_s2;
  reg [SBT_EV_W-1:0] sbt_be_entry_s3;
  reg [SBT_EV_W-1:0] sbt_be_entry_s4;
  reg [LW*SBT_BE_OP_W-1:0] sbt_be_lane_op_s2;
  reg [LW*SBT_BE_OP_W-1:0] sbt_be_lane_op_s3;
  reg [LW*SBT_BE_OP_W-1:0] sbt_be_lane_op_s4;
  reg [LW-1:0] sbt_be_lane_hit_s4;
  reg [LW*SBT_BE_JTC_IDX_W-1:0] sbt_be_lane_index_s4;
  wire [LW-1:0] sbt_be_lane_hit_s3;
  wire [LW*SBT_BE_JTC_IDX_W-1:0] sbt_be_lane_index_s3;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_valid_s2 <= 1'b0;
      sbt_be_valid_s3 <= 1'b0;
      sbt_be_valid_s4 <= 1'b0;
      sbt_be_last_s2  <= 1'b0;
      sbt_be_last_s3  <= 1'b0;
      sbt_be_last_s4  <= 1'b0;
    end else if (fabric_reset) begin
      sbt_be_valid_s2 <= 1'b0;
      sbt_be_valid_s3 <= 1'b0;
      sbt_be_valid_s4 <= 1'b0;
      sbt_be_last_s2  <= 1'b0;
      sbt_be_last_s3  <= 1'b0;
      sbt_be_last_s4  <= 1'b0;
    end else if (sbt_be_advance) begin
      sbt_be_valid_s2 <= sbt_be_valid_s1;
      sbt_be_valid_s3 <= sbt_be_valid_s2;
      sbt_be_valid_s4 <= sbt_be_valid_s3;
      sbt_be_last_s2  <= sbt_be_done_s1;
      sbt_be_last_s3  <= sbt_be_last_s2;
      sbt_be_last_s4  <= sbt_be_last_s3;
    end
  end

  always @(posedge clk_core) begin
    if (sbt_be_advance) begin
      sbt_be_entry_s2 <= sbt_be_entry_s1;
      sbt_be_entry_s3 <= sbt_be_entry_s2;
      sbt_be_entry_s4 <= sbt_be_entry_s3;
      sbt_be_lane_op_s2 <= sbt_be_lane_op_s1;
      sbt_be_lane_op_s3 <= sbt_be_lane_op_s2;
      sbt_be_lane_op_s4 <= sbt_be_lane_op_s3;
      sbt_be_lane_hit_s4 <= sbt_be_lane_hit_s3;
      sbt_be_lane_index_s4 <= sbt_be_lane_index_s3;
    end
  end

  // COMPRESSOR AND CACHE
  wire [LW-1:0] sbt_be_lane_valid_s4;
  wire [LW*SBT_ADDR_W-1:0] sbt_be_lane_value_s4;
  wire [LW*SBT_BE_ALEN_W-1:0] sbt_be_lane_length_s4;
  wire [LW-1:0] sbt_be_lane_form_s4;

  sbt_addr u_addr (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(fabric_reset),
      .be_advance(sbt_be_advance),
      .cfg_va_code(sbt_be_va_code),
      .slot_valid_s1(sbt_be_slot_valid_s1),
      .slot_barrier_s1(sbt_be_slot_barrier_s1),
      .slot_tgt_s1(sbt_be_slot_tgt_s1),
      .slot_target_s1(sbt_be_slot_target_s1),
      .slot_point_s1(sbt_be_slot_point_s1),
      .lane_valid_s1(sbt_be_lane_valid_s1),
      .lane_op_s1(sbt_be_lane_op_s1),
      .entry_done_s1(sbt_be_done_s1),
      .lane_valid_s4(sbt_be_lane_valid_s4),
      .lane_value_s4(sbt_be_lane_value_s4),
      .lane_length_s4(sbt_be_lane_length_s4),
      .lane_form_s4(sbt_be_lane_form_s4)
  );

  sbt_jtc u_jtc (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(fabric_reset),
      .be_advance(sbt_be_advance),
      .cfg_jtc_code(sbt_be_jtc_code),
      .lane_valid_s1(sbt_be_lane_valid_s1),
      .lane_lookup_s1(sbt_be_lane_lookup_s1),
      .lane_clear_s1(sbt_be_lane_clear_s1),
      .lane_target_s1(sbt_be_lane_target_s1),
      .pass_clear_s1(sbt_be_pass_clear_s1 && sbt_be_valid_s1),
      .lane_hit_s3(sbt_be_lane_hit_s3),
      .lane_index_s3(sbt_be_lane_index_s3)
  );

  // S4 RESULTS BY OP
  // Earlier passes of an entry park their results here until the last
  // pass arrives.
  reg [SBT_ADDR_W-1:0] sbt_be_park_value[0:SBT_BE_OPS-1];
  reg [SBT_BE_ALEN_W-1:0] sbt_be_park_length[0:SBT_BE_OPS-1];
  reg [SBT_BE_OPS-1:0] sbt_be_park_form;
  reg [SBT_BE_OPS-1:0] sbt_be_park_hit;
  reg [SBT_BE_JTC_IDX_W-1:0] sbt_be_park_index[0:SBT_BE_OPS-1];
  reg [SBT_BE_OPS*SBT_ADDR_W-1:0] sbt_be_op_value_s4;
  reg [SBT_BE_OPS*SBT_BE_ALEN_W-1:0] sbt_be_op_length_s4;
  reg [SBT_BE_OPS-1:0] sbt_be_op_form_s4;
  reg [SBT_BE_OPS-1:0] sbt_be_op_hit_s4;
  reg [SBT_BE_OPS*SBT_BE_JTC_IDX_W-1:0] sbt_be_op_index_s4;
  reg [SBT_LANES-1:0] sbt_be_slot_hit_s4;
  reg [SBT_LANES*SBT_BE_JTC_IDX_W-1:0] sbt_be_slot_index_s4;
  integer l;

  always @(*) begin
    for (o = 0; o < SBT_BE_OPS; o = o + 1) begin
      sbt_be_op_value_s4[o*SBT_ADDR_W+:SBT_ADDR_W] = sbt_be_park_value[o];
      sbt_be_op_length_s4[o*SBT_BE_ALEN_W+:SBT_BE_ALEN_W] = sbt_be_park_length[o];
      sbt_be_op_form_s4[o] = sbt_be_park_form[o];
      sbt_be_op_hit_s4[o] = sbt_be_park_hit[o];
      sbt_be_op_index_s4[o*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W] = sbt_be_park_index[o];
      for (l = 0; l < LW; l = l + 1) begin
        if (sbt_be_lane_valid_s4[l] && sbt_be_lane_op_s4[l*SBT_BE_OP_W+:SBT_BE_OP_W] == o[SBT_BE_OP_W-1:0]) begin
          sbt_be_op_value_s4[o*SBT_ADDR_W+:SBT_ADDR_W] = sbt_be_lane_value_s4[l*SBT_ADDR_W+:SBT_ADDR_W];
          sbt_be_op_length_s4[o*SBT_BE_ALEN_W+:SBT_BE_ALEN_W] = sbt_be_lane_length_s4[l*SBT_BE_ALEN_W+:SBT_BE_ALEN_W];
          sbt_be_op_form_s4[o] = sbt_be_lane_form_s4[l];
          sbt_be_op_hit_s4[o] = sbt_be_lane_hit_s4[l];
          sbt_be_op_index_s4[o*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W] =
              sbt_be_lane_index_s4[l*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W];
        end
      end
    end
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_be_slot_hit_s4[s] = sbt_be_op_hit_s4[s*2+SBT_BE_OP_TARGET];
      sbt_be_slot_index_s4[s*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W] =
          sbt_be_op_index_s4[(s*2+SBT_BE_OP_TARGET)*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W];
    end
  end

  always @(posedge clk_core) begin
    if (sbt_be_advance && sbt_be_valid_s4) begin
      for (o = 0; o < SBT_BE_OPS; o = o + 1) begin
        sbt_be_park_value[o] <= sbt_be_op_value_s4[o*SBT_ADDR_W+:SBT_ADDR_W];
        sbt_be_park_length[o] <= sbt_be_op_length_s4[o*SBT_BE_ALEN_W+:SBT_BE_ALEN_W];
        sbt_be_park_form[o] <= sbt_be_op_form_s4[o];
        sbt_be_park_hit[o] <= sbt_be_op_hit_s4[o];
        sbt_be_park_index[o] <= sbt_be_op_index_s4[o*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W];
      end
    end
  end

  // FORMER AND PACKER
  wire sbt_be_beat_valid;
  wire [SBT_BE_BEAT_W-1:0] sbt_be_beat_data;
  wire [SBT_BE_BEAT_CNT_W-1:0] sbt_be_beat_count;
  wire sbt_be_beat_align;
  wire sbt_be_beat_flush;
  wire sbt_be_beat_ready;
  wire sbt_be_former_idle;
  wire sbt_be_packer_idle;

  sbt_former u_former (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(fabric_reset),
      .cfg_va_code(sbt_be_va_code),
      .cfg_bmap(sbt_be_bmap),
      .cfg_sync_config(sbt_be_sync_config),
      .entry_load_s4(sbt_be_load_s4),
      .entry_slots_s4(sbt_be_entry_s4[SBT_EV_LANES+:SLOTS_W]),
      .entry_time_s4(sbt_be_entry_s4[SBT_EV_TIME+:SBT_TIME_W]),
      .entry_flush_s4(sbt_be_entry_s4[SBT_EV_FLUSH]),
      .op_value_s4(sbt_be_op_value_s4),
      .op_length_s4(sbt_be_op_length_s4),
      .op_form_s4(sbt_be_op_form_s4),
      .slot_hit_s4(sbt_be_slot_hit_s4),
      .slot_index_s4(sbt_be_slot_index_s4),
      .former_ready(sbt_be_former_ready),
      .beat_valid(sbt_be_beat_valid),
      .beat_data(sbt_be_beat_data),
      .beat_count(sbt_be_beat_count),
      .beat_align(sbt_be_beat_align),
      .beat_flush(sbt_be_beat_flush),
      .beat_ready(sbt_be_beat_ready),
      .former_idle(sbt_be_former_idle)
  );

  sbt_packer u_packer (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(fabric_reset),
      .beat_valid(sbt_be_beat_valid),
      .beat_data(sbt_be_beat_data),
      .beat_count(sbt_be_beat_count),
      .beat_align(sbt_be_beat_align),
      .beat_flush(sbt_be_beat_flush),
      .beat_ready(sbt_be_beat_ready),
      .fifo_free(fifo_free),
      .fifo_wr_valid(fifo_wr_valid),
      .fifo_wr_data(fifo_wr_data),
      .fifo_wr_entry(fifo_wr_entry),
      .packer_idle(sbt_be_packer_idle)
  );

  assign be_idle = !sbt_be_valid_s1 && !sbt_be_valid_s2 && !sbt_be_valid_s3 && !sbt_be_valid_s4 &&
      sbt_be_former_idle && sbt_be_packer_idle;

endmodule
