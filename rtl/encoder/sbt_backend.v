// Encoder back end from the queue heads to the hart FIFO.

module sbt_backend (
    clk_core,
    rst_core_n,
    cfg_hart,
    cfg_data,
    hart_enable,
    fabric_reset,
    evq_valid,
    evq_entry,
    evq_pop,
    bq_valid,
    bq_payload,
    bq_pop,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    dp_valid,
    dp_head,
    dp_take,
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
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  input wire hart_enable;
  input wire fabric_reset;
  input wire evq_valid;
  input wire [SBT_ME_W-1:0] evq_entry;
  output wire evq_pop;
  input wire bq_valid;
  input wire [SBT_BP_W-1:0] bq_payload;
  output wire bq_pop;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  output wire fifo_wr_valid;
  output wire [SBT_WORD_W-1:0] fifo_wr_data;
  output wire fifo_wr_entry;
  input wire [SBT_BE_DP_HEADS-1:0] dp_valid;
  input wire [SBT_BE_DP_HEADS*SBT_DP_W-1:0] dp_head;
  output wire [SBT_BE_DP_TAKE_W-1:0] dp_take;
  output wire be_idle;

  localparam CTRL_W = SBT_LANES * SBT_ML_W;
  localparam OPS = SBT_BE_LANES;
  localparam IDX_W = SBT_BE_LANE_IDX_W;
  localparam MAP_COUNT_W = SBT_ME_TARGET0 - SBT_ME_MAP_COUNT;

  // CONFIG SAMPLED AT ENABLE
  reg sbt_be_enable_q;
  reg [1:0] sbt_be_va_code;
  reg [SBT_MAP_CNT_W-1:0] sbt_be_bmap;
  reg [1:0] sbt_be_jtc_code;
  reg [SBT_HART_CFG_RAS_WIDTH-1:0] sbt_be_ras;
  wire [SBT_HART_CFG_VA_WIDTH-1:0] sbt_be_cfg_va = cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH];
  wire [SBT_HART_CFG_JTC_WIDTH-1:0] sbt_be_cfg_jtc = cfg_hart[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH];
  wire [SBT_MAP_CNT_W-2:0] sbt_be_bmap_less = sbt_be_bmap[SBT_MAP_CNT_W-2:0] - 1'b1;
  reg [SBT_BE_DCFG_W-1:0] sbt_be_data_config;  // zero while data trace is off
  wire sbt_be_data_on = sbt_be_data_config[SBT_CFG_DMODE_W-1:0] != SBT_DMODE_OFF;
  wire [SBT_BE_CFG_W-1:0] sbt_be_sync_config = {
    sbt_be_data_on, sbt_be_ras, sbt_be_jtc_code, sbt_be_bmap_less, sbt_be_va_code
  };
  wire [SBT_CFG_DTABLE_W-1:0] sbt_be_cfg_table = cfg_data[SBT_CFG_DTABLE_LSB+:SBT_CFG_DTABLE_W];
  reg [1:0] sbt_be_table_code;

  always @(*) begin
    case (sbt_be_cfg_table)
      5'd4: sbt_be_table_code = 2'd1;
      5'd8: sbt_be_table_code = 2'd2;
      5'd16: sbt_be_table_code = 2'd3;
      default: sbt_be_table_code = 2'd0;
    endcase
  end

  // Data config byte, sampled at enable like the rest
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_data_config <= {SBT_BE_DCFG_W{1'b0}};
    end else if (hart_enable && !sbt_be_enable_q) begin
      sbt_be_data_config <= {4'h0, sbt_be_table_code, cfg_data[SBT_CFG_DMODE_LSB+:SBT_CFG_DMODE_W]};
    end
  end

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
  // Stages s1 to s4 move together and stop only while the skid slot is full.
  wire sbt_be_advance;
  wire sbt_be_former_ready;
  reg sbt_be_skid_valid;  // a pass waits for the former
  wire sbt_be_pass_load;
  wire sbt_be_go_s1;
  reg sbt_be_valid_s1;
  reg sbt_be_valid_s2;
  reg sbt_be_valid_s3;
  reg sbt_be_valid_s4;
  wire [SBT_LANES-1:0] sbt_be_lanes_s1;
  reg sbt_be_barrier_s1;  // the pass holds a barrier lane
  reg sbt_be_last_s1;  // the pass ends the entry

  assign sbt_be_advance = !fabric_reset && (!sbt_be_valid_s4 || !sbt_be_skid_valid);
  assign sbt_be_pass_load = !fabric_reset && (sbt_be_skid_valid || sbt_be_valid_s4) && sbt_be_former_ready;
  assign sbt_be_go_s1 = sbt_be_valid_s1 && (!sbt_be_barrier_s1 || bq_valid);
  assign evq_pop = sbt_be_advance && evq_valid && (!sbt_be_valid_s1 || (sbt_be_go_s1 && sbt_be_last_s1));
  assign bq_pop = sbt_be_advance && sbt_be_go_s1 && sbt_be_barrier_s1;

  // S1 ENTRY
  reg [SBT_ME_W-1:0] sbt_be_entry_s1;
  reg [SBT_LANES-1:0] sbt_be_sent_s1;  // lanes of earlier passes
  wire [CTRL_W-1:0] sbt_be_ctrl_s1 = sbt_be_entry_s1[SBT_ME_LANES+:CTRL_W];
  wire [2*SBT_ADDR_W-1:0] sbt_be_slot_target_s1 = sbt_be_entry_s1[SBT_ME_TARGET0+:2*SBT_ADDR_W];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_valid_s1 <= 1'b0;
      sbt_be_sent_s1  <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_be_valid_s1 <= 1'b0;
      sbt_be_sent_s1  <= {SBT_LANES{1'b0}};
    end else if (sbt_be_advance) begin
      if (!sbt_be_valid_s1 || (sbt_be_go_s1 && sbt_be_last_s1)) begin
        sbt_be_valid_s1 <= evq_valid;
        sbt_be_sent_s1  <= {SBT_LANES{1'b0}};
      end else if (sbt_be_go_s1) begin
        sbt_be_sent_s1 <= sbt_be_sent_s1 | sbt_be_lanes_s1;
      end
    end
  end

  always @(posedge clk_core) begin
    if (evq_pop) sbt_be_entry_s1 <= evq_entry;
  end

  // PASS SELECTION
  // The pass takes the next lanes in program order and stops before a lane
  // that would make a third compression or a second barrier. The result is
  // {barrier, lanes}.
  function [SBT_LANES:0] pass_select;
    input [CTRL_W-1:0] ctrl;
    input [SBT_LANES-1:0] sent;
    reg [2:0] code;
    reg [1:0] tgt;
    reg has_barrier;
    reg compress;
    reg [1:0] count;
    reg open;
    integer i;
    begin
      pass_select = {(SBT_LANES + 1) {1'b0}};
      count = 2'd0;
      open = 1'b1;
      for (i = 0; i < SBT_LANES; i = i + 1) begin
        code = ctrl[i*SBT_ML_W+SBT_ML_BARRIER+:3];
        tgt = ctrl[i*SBT_ML_W+SBT_ML_TGT+:2];
        has_barrier = code != SBT_BAR_NONE;
        compress = code == SBT_BAR_TRAP || code == SBT_BAR_STOP || code == SBT_BAR_OVF ||
            tgt == SBT_TGT_ADDR || tgt == SBT_TGT_INDIRECT;
        if (!sent[i]) begin
          if ((compress && count == 2'd2) || (has_barrier && pass_select[SBT_LANES])) open = 1'b0;
          if (open) begin
            pass_select[i] = 1'b1;
            count = count + {1'b0, compress};
            pass_select[SBT_LANES] = pass_select[SBT_LANES] || has_barrier;
          end
        end
      end
    end
  endfunction

  reg [SBT_LANES*3-1:0] sbt_be_barrier_code_s1;
  reg [SBT_LANES*2-1:0] sbt_be_tgt_s1;
  reg [SBT_LANES-1:0] sbt_be_tsel_s1;
  reg [SBT_LANES-1:0] sbt_be_point_s1;  // compresses its barrier address
  reg [SBT_LANES-1:0] sbt_be_compress_s1;
  reg [SBT_LANES-1:0] sbt_be_has_barrier_s1;
  integer s;

  always @(*) begin
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_be_barrier_code_s1[s*3+:3] = sbt_be_ctrl_s1[s*SBT_ML_W+SBT_ML_BARRIER+:3];
      sbt_be_tgt_s1[s*2+:2] = sbt_be_ctrl_s1[s*SBT_ML_W+SBT_ML_TGT+:2];
      sbt_be_tsel_s1[s] = sbt_be_ctrl_s1[s*SBT_ML_W+SBT_ML_TSEL];
      sbt_be_has_barrier_s1[s] = sbt_be_barrier_code_s1[s*3+:3] != SBT_BAR_NONE;
      sbt_be_point_s1[s] = sbt_be_barrier_code_s1[s*3+:3] == SBT_BAR_TRAP ||
          sbt_be_barrier_code_s1[s*3+:3] == SBT_BAR_STOP || sbt_be_barrier_code_s1[s*3+:3] == SBT_BAR_OVF;
      sbt_be_compress_s1[s] = sbt_be_point_s1[s] || sbt_be_tgt_s1[s*2+:2] == SBT_TGT_ADDR ||
          sbt_be_tgt_s1[s*2+:2] == SBT_TGT_INDIRECT;
    end
  end

  // The barrier bit of this pass is read from its flop instead.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBT_LANES:0] sbt_be_select_s1 = pass_select(sbt_be_ctrl_s1, sbt_be_sent_s1);
  /* verilator lint_on UNUSEDSIGNAL */

  assign sbt_be_lanes_s1 = sbt_be_select_s1[SBT_LANES-1:0];

  // Next pass flags
  // The barrier and last flags of the pass in s1 are worked out a cycle
  // ahead and held in flops, because evq_pop loads the 206-bit entry and
  // must stay off the pass selection.
  wire [SBT_LANES:0] sbt_be_select_new = pass_select(
      evq_entry[SBT_ME_LANES+:CTRL_W], {SBT_LANES{1'b0}}
  );
  wire [SBT_LANES:0] sbt_be_select_next = pass_select(
      sbt_be_ctrl_s1, sbt_be_sent_s1 | sbt_be_lanes_s1
  );

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_barrier_s1 <= 1'b0;
      sbt_be_last_s1 <= 1'b0;
    end else if (fabric_reset) begin
      sbt_be_barrier_s1 <= 1'b0;
      sbt_be_last_s1 <= 1'b0;
    end else if (sbt_be_advance) begin
      // An empty queue's head is a RAM word never written, so the flags
      // load from it only when it holds an entry.
      if (!sbt_be_valid_s1 || (sbt_be_go_s1 && sbt_be_last_s1)) begin
        sbt_be_barrier_s1 <= evq_valid && sbt_be_select_new[SBT_LANES];
        sbt_be_last_s1 <= evq_valid && sbt_be_select_new[SBT_LANES-1];
      end else if (sbt_be_go_s1) begin
        sbt_be_barrier_s1 <= sbt_be_select_next[SBT_LANES];
        sbt_be_last_s1 <= sbt_be_select_next[SBT_LANES-1];
      end
    end
  end

  // Ops of the pass, the barrier lane and the cache clear
  reg [OPS-1:0] sbt_be_op_valid_s1;
  reg [OPS*IDX_W-1:0] sbt_be_op_lane_s1;
  reg [IDX_W-1:0] sbt_be_barrier_lane_s1;
  reg [OPS-1:0] sbt_be_op_after_s1;  // the op follows the pass's barrier
  reg [OPS-1:0] sbt_be_op_lookup_s1;
  reg [OPS*SBT_ADDR_W-1:0] sbt_be_op_target_s1;
  reg [OPS-1:0] sbt_be_op_clear_s1;
  reg sbt_be_pass_clear_s1;
  reg sbt_be_clear_s1;
  reg sbt_be_trap_s1;
  reg [IDX_W-1:0] sbt_be_lane;
  integer o;

  always @(*) begin
    sbt_be_op_valid_s1 = {OPS{1'b0}};
    sbt_be_op_lane_s1 = {OPS * IDX_W{1'b0}};
    sbt_be_barrier_lane_s1 = {IDX_W{1'b0}};
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      if (sbt_be_lanes_s1[s] && sbt_be_compress_s1[s]) begin
        if (!sbt_be_op_valid_s1[0]) begin
          sbt_be_op_valid_s1[0] = 1'b1;
          sbt_be_op_lane_s1[0+:IDX_W] = s[IDX_W-1:0];
        end else begin
          sbt_be_op_valid_s1[1] = 1'b1;
          sbt_be_op_lane_s1[IDX_W+:IDX_W] = s[IDX_W-1:0];
        end
      end
      if (sbt_be_lanes_s1[s] && sbt_be_has_barrier_s1[s]) sbt_be_barrier_lane_s1 = s[IDX_W-1:0];
    end

    sbt_be_clear_s1 = sbt_be_barrier_s1 &&
        (sbt_be_barrier_code_s1[sbt_be_barrier_lane_s1*3+:3] == SBT_BAR_SYNC ||
         sbt_be_barrier_code_s1[sbt_be_barrier_lane_s1*3+:3] == SBT_BAR_TRAP);
    sbt_be_trap_s1 = sbt_be_barrier_s1 && sbt_be_barrier_code_s1[sbt_be_barrier_lane_s1*3+:3] == SBT_BAR_TRAP;
    for (o = 0; o < OPS; o = o + 1) begin
      sbt_be_lane = sbt_be_op_lane_s1[o*IDX_W+:IDX_W];
      sbt_be_op_after_s1[o] = sbt_be_op_valid_s1[o] &&
          (sbt_be_lane > sbt_be_barrier_lane_s1 || (sbt_be_lane == sbt_be_barrier_lane_s1 && !sbt_be_point_s1[sbt_be_lane]));
      sbt_be_op_lookup_s1[o] = !sbt_be_point_s1[sbt_be_lane] && sbt_be_tgt_s1[sbt_be_lane*2+:2] == SBT_TGT_INDIRECT;
      sbt_be_op_target_s1[o*SBT_ADDR_W+:SBT_ADDR_W] = sbt_be_slot_target_s1[sbt_be_tsel_s1[sbt_be_lane]*SBT_ADDR_W+:SBT_ADDR_W];
    end

    // The one clear of a pass goes ahead of the first op that follows it
    sbt_be_op_clear_s1[0] = sbt_be_clear_s1 && sbt_be_op_after_s1[0];
    sbt_be_op_clear_s1[1] = sbt_be_clear_s1 && sbt_be_op_after_s1[1] && !sbt_be_op_after_s1[0];
    sbt_be_pass_clear_s1  = sbt_be_clear_s1 && !sbt_be_op_after_s1[0] && !sbt_be_op_after_s1[1];
  end

  // Payload for the former, with the handler in place of a TRAP's epc
  wire [SBT_ADDR_W-1:0] sbt_be_handler_s1 =
      sbt_be_slot_target_s1[sbt_be_tsel_s1[sbt_be_barrier_lane_s1]*SBT_ADDR_W+:SBT_ADDR_W];
  wire [SBT_BP_W-1:0] sbt_be_payload_s1 = {
    bq_payload[SBT_BP_W-1:SBT_BP_ADDR+SBT_ADDR_W],
    sbt_be_trap_s1 ? sbt_be_handler_s1 : bq_payload[SBT_BP_ADDR+:SBT_ADDR_W]
  };

  // S2 TO S4 PASS FIELDS
  reg sbt_be_first_s2;
  reg sbt_be_first_s3;
  reg sbt_be_first_s4;
  reg sbt_be_last_s2;
  reg sbt_be_last_s3;
  reg sbt_be_last_s4;
  reg sbt_be_flush_s2;
  reg sbt_be_flush_s3;
  reg sbt_be_flush_s4;
  reg [SBT_LANES-1:0] sbt_be_lanes_s2;
  reg [SBT_LANES-1:0] sbt_be_lanes_s3;
  reg [SBT_LANES-1:0] sbt_be_lanes_s4;
  reg [CTRL_W-1:0] sbt_be_ctrl_s2;
  reg [CTRL_W-1:0] sbt_be_ctrl_s3;
  reg [CTRL_W-1:0] sbt_be_ctrl_s4;
  reg [SBT_MAP_W-1:0] sbt_be_map_s2;
  reg [SBT_MAP_W-1:0] sbt_be_map_s3;
  reg [SBT_MAP_W-1:0] sbt_be_map_s4;
  reg [MAP_COUNT_W-1:0] sbt_be_map_count_s2;
  reg [MAP_COUNT_W-1:0] sbt_be_map_count_s3;
  reg [MAP_COUNT_W-1:0] sbt_be_map_count_s4;
  reg [OPS*IDX_W-1:0] sbt_be_op_lane_s2;
  reg [OPS*IDX_W-1:0] sbt_be_op_lane_s3;
  reg [OPS*IDX_W-1:0] sbt_be_op_lane_s4;
  reg [SBT_BP_W-1:0] sbt_be_payload_s2;
  reg [SBT_BP_W-1:0] sbt_be_payload_s3;
  reg [SBT_BP_W-1:0] sbt_be_payload_s4;
  reg [OPS-1:0] sbt_be_op_hit_s4;
  reg [OPS*SBT_BE_JTC_IDX_W-1:0] sbt_be_op_index_s4;
  wire [OPS-1:0] sbt_be_op_hit_s3;
  wire [OPS*SBT_BE_JTC_IDX_W-1:0] sbt_be_op_index_s3;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_valid_s2 <= 1'b0;
      sbt_be_valid_s3 <= 1'b0;
      sbt_be_valid_s4 <= 1'b0;
      sbt_be_first_s2 <= 1'b0;
      sbt_be_first_s3 <= 1'b0;
      sbt_be_first_s4 <= 1'b0;
      sbt_be_last_s2  <= 1'b0;
      sbt_be_last_s3  <= 1'b0;
      sbt_be_last_s4  <= 1'b0;
    end else if (fabric_reset) begin
      sbt_be_valid_s2 <= 1'b0;
      sbt_be_valid_s3 <= 1'b0;
      sbt_be_valid_s4 <= 1'b0;
      sbt_be_first_s2 <= 1'b0;
      sbt_be_first_s3 <= 1'b0;
      sbt_be_first_s4 <= 1'b0;
      sbt_be_last_s2  <= 1'b0;
      sbt_be_last_s3  <= 1'b0;
      sbt_be_last_s4  <= 1'b0;
    end else if (sbt_be_advance) begin
      sbt_be_valid_s2 <= sbt_be_go_s1;
      sbt_be_valid_s3 <= sbt_be_valid_s2;
      sbt_be_valid_s4 <= sbt_be_valid_s3;
      sbt_be_first_s2 <= sbt_be_sent_s1 == {SBT_LANES{1'b0}};
      sbt_be_first_s3 <= sbt_be_first_s2;
      sbt_be_first_s4 <= sbt_be_first_s3;
      sbt_be_last_s2  <= sbt_be_last_s1;
      sbt_be_last_s3  <= sbt_be_last_s2;
      sbt_be_last_s4  <= sbt_be_last_s3;
    end
  end

  always @(posedge clk_core) begin
    if (sbt_be_advance) begin
      sbt_be_flush_s2 <= sbt_be_entry_s1[SBT_ME_FLUSH] && sbt_be_last_s1;
      sbt_be_flush_s3 <= sbt_be_flush_s2;
      sbt_be_flush_s4 <= sbt_be_flush_s3;
      sbt_be_lanes_s2 <= sbt_be_lanes_s1;
      sbt_be_lanes_s3 <= sbt_be_lanes_s2;
      sbt_be_lanes_s4 <= sbt_be_lanes_s3;
      sbt_be_ctrl_s2 <= sbt_be_ctrl_s1;
      sbt_be_ctrl_s3 <= sbt_be_ctrl_s2;
      sbt_be_ctrl_s4 <= sbt_be_ctrl_s3;
      sbt_be_map_s2 <= sbt_be_entry_s1[SBT_ME_MAP+:SBT_MAP_W];
      sbt_be_map_s3 <= sbt_be_map_s2;
      sbt_be_map_s4 <= sbt_be_map_s3;
      sbt_be_map_count_s2 <= sbt_be_entry_s1[SBT_ME_MAP_COUNT+:MAP_COUNT_W];
      sbt_be_map_count_s3 <= sbt_be_map_count_s2;
      sbt_be_map_count_s4 <= sbt_be_map_count_s3;
      sbt_be_op_lane_s2 <= sbt_be_op_lane_s1;
      sbt_be_op_lane_s3 <= sbt_be_op_lane_s2;
      sbt_be_op_lane_s4 <= sbt_be_op_lane_s3;
      sbt_be_payload_s2 <= sbt_be_payload_s1;
      sbt_be_payload_s3 <= sbt_be_payload_s2;
      sbt_be_payload_s4 <= sbt_be_payload_s3;
      sbt_be_op_hit_s4 <= sbt_be_op_hit_s3;
      sbt_be_op_index_s4 <= sbt_be_op_index_s3;
    end
  end

  // COMPRESSOR AND CACHE
  wire [OPS-1:0] sbt_be_op_valid_s4;
  wire [OPS*SBT_ADDR_W-1:0] sbt_be_op_value_s4;
  wire [OPS*SBT_BE_ALEN_W-1:0] sbt_be_op_length_s4;
  wire [OPS-1:0] sbt_be_op_form_s4;

  sbt_addr u_addr (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(fabric_reset),
      .be_advance(sbt_be_advance),
      .cfg_va_code(sbt_be_va_code),
      .pass_valid_s1(sbt_be_go_s1),
      .pass_lanes_s1(sbt_be_lanes_s1),
      .lane_barrier_s1(sbt_be_barrier_code_s1),
      .lane_tgt_s1(sbt_be_tgt_s1),
      .lane_tsel_s1(sbt_be_tsel_s1),
      .slot_target_s1(sbt_be_slot_target_s1),
      .barrier_addr_s1(bq_payload[SBT_BP_ADDR+:SBT_ADDR_W]),
      .op_valid_s1(sbt_be_op_valid_s1 & {OPS{sbt_be_go_s1}}),
      .op_lane_s1(sbt_be_op_lane_s1),
      .op_valid_s4(sbt_be_op_valid_s4),
      .op_value_s4(sbt_be_op_value_s4),
      .op_length_s4(sbt_be_op_length_s4),
      .op_form_s4(sbt_be_op_form_s4)
  );

  sbt_jtc u_jtc (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(fabric_reset),
      .be_advance(sbt_be_advance),
      .cfg_jtc_code(sbt_be_jtc_code),
      .op_valid_s1(sbt_be_op_valid_s1 & {OPS{sbt_be_go_s1}}),
      .op_lookup_s1(sbt_be_op_lookup_s1),
      .op_clear_s1(sbt_be_op_clear_s1),
      .op_target_s1(sbt_be_op_target_s1),
      .pass_clear_s1(sbt_be_pass_clear_s1 && sbt_be_go_s1),
      .op_hit_s3(sbt_be_op_hit_s3),
      .op_index_s3(sbt_be_op_index_s3)
  );

  // SKID SLOT
  // The former's ready reaches only this slot and the former itself. A
  // pass that leaves s4 while the former is busy waits here, and the slot
  // goes to the former ahead of s4. Its load enable is a flop output.
  localparam PASS_W = 3 + SBT_LANES + CTRL_W + SBT_MAP_W + MAP_COUNT_W + OPS * (3 + IDX_W + SBT_ADDR_W +
      SBT_BE_ALEN_W + SBT_BE_JTC_IDX_W) + SBT_BP_W;

  reg [PASS_W-1:0] sbt_be_skid;
  wire [PASS_W-1:0] sbt_be_pass_s4;
  wire [PASS_W-1:0] sbt_be_pass;
  wire sbt_be_pass_first;
  wire sbt_be_pass_last;
  wire sbt_be_pass_flush;
  wire [SBT_LANES-1:0] sbt_be_pass_lanes;
  wire [CTRL_W-1:0] sbt_be_pass_ctrl;
  wire [SBT_MAP_W-1:0] sbt_be_pass_map;
  wire [MAP_COUNT_W-1:0] sbt_be_pass_map_count;
  wire [OPS-1:0] sbt_be_pass_op_valid;
  wire [OPS*IDX_W-1:0] sbt_be_pass_op_lane;
  wire [OPS*SBT_ADDR_W-1:0] sbt_be_pass_op_value;
  wire [OPS*SBT_BE_ALEN_W-1:0] sbt_be_pass_op_length;
  wire [OPS-1:0] sbt_be_pass_op_form;
  wire [OPS-1:0] sbt_be_pass_op_hit;
  wire [OPS*SBT_BE_JTC_IDX_W-1:0] sbt_be_pass_op_index;
  wire [SBT_BP_W-1:0] sbt_be_pass_payload;

  assign sbt_be_pass_s4 = {
    sbt_be_first_s4,
    sbt_be_last_s4,
    sbt_be_flush_s4,
    sbt_be_lanes_s4,
    sbt_be_ctrl_s4,
    sbt_be_map_s4,
    sbt_be_map_count_s4,
    sbt_be_op_valid_s4,
    sbt_be_op_lane_s4,
    sbt_be_op_value_s4,
    sbt_be_op_length_s4,
    sbt_be_op_form_s4,
    sbt_be_op_hit_s4,
    sbt_be_op_index_s4,
    sbt_be_payload_s4
  };
  assign sbt_be_pass = sbt_be_skid_valid ? sbt_be_skid : sbt_be_pass_s4;
  assign {sbt_be_pass_first,
          sbt_be_pass_last,
          sbt_be_pass_flush,
          sbt_be_pass_lanes,
          sbt_be_pass_ctrl,
          sbt_be_pass_map,
          sbt_be_pass_map_count,
          sbt_be_pass_op_valid,
          sbt_be_pass_op_lane,
          sbt_be_pass_op_value,
          sbt_be_pass_op_length,
          sbt_be_pass_op_form,
          sbt_be_pass_op_hit,
          sbt_be_pass_op_index,
          sbt_be_pass_payload} = sbt_be_pass;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_be_skid_valid <= 1'b0;
    end else if (fabric_reset) begin
      sbt_be_skid_valid <= 1'b0;
    end else if (sbt_be_skid_valid) begin
      sbt_be_skid_valid <= !sbt_be_former_ready;
    end else begin
      sbt_be_skid_valid <= sbt_be_valid_s4 && !sbt_be_former_ready;
    end
  end

  always @(posedge clk_core) begin
    if (!sbt_be_skid_valid) sbt_be_skid <= sbt_be_pass_s4;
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
      .cfg_data_config(sbt_be_data_config),
      .pass_load(sbt_be_pass_load),
      .pass_first(sbt_be_pass_first),
      .pass_last(sbt_be_pass_last),
      .pass_flush(sbt_be_pass_flush),
      .pass_lanes(sbt_be_pass_lanes),
      .pass_ctrl(sbt_be_pass_ctrl),
      .pass_map(sbt_be_pass_map),
      .pass_map_count(sbt_be_pass_map_count),
      .pass_op_valid(sbt_be_pass_op_valid),
      .pass_op_lane(sbt_be_pass_op_lane),
      .pass_op_value(sbt_be_pass_op_value),
      .pass_op_length(sbt_be_pass_op_length),
      .pass_op_form(sbt_be_pass_op_form),
      .pass_op_hit(sbt_be_pass_op_hit),
      .pass_op_index(sbt_be_pass_op_index),
      .pass_payload(sbt_be_pass_payload),
      .former_ready(sbt_be_former_ready),
      .beat_valid(sbt_be_beat_valid),
      .beat_data(sbt_be_beat_data),
      .beat_count(sbt_be_beat_count),
      .beat_align(sbt_be_beat_align),
      .beat_flush(sbt_be_beat_flush),
      .beat_ready(sbt_be_beat_ready),
      .dp_valid(dp_valid),
      .dp_head(dp_head),
      .dp_take(dp_take),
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
      !sbt_be_skid_valid && sbt_be_former_idle && sbt_be_packer_idle;

endmodule
