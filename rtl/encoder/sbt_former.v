// Packet former turning the passes of an entry into packer beats.

module sbt_former (
    clk_core,
    rst_core_n,
    be_clear,
    cfg_va_code,
    cfg_bmap,
    cfg_sync_config,
    cfg_data_config,
    pass_load,
    pass_first,
    pass_last,
    pass_flush,
    pass_lanes,
    pass_ctrl,
    pass_map,
    pass_map_count,
    pass_op_valid,
    pass_op_lane,
    pass_op_value,
    pass_op_length,
    pass_op_form,
    pass_op_hit,
    pass_op_index,
    pass_payload,
    former_ready,
    beat_valid,
    beat_data,
    beat_count,
    beat_align,
    beat_flush,
    beat_ready,
    dp_valid,
    dp_head,
    dp_take,
    former_idle
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire be_clear;
  input wire [1:0] cfg_va_code;
  input wire [SBT_MAP_CNT_W-1:0] cfg_bmap;
  input wire [SBT_BE_CFG_W-1:0] cfg_sync_config;
  input wire [SBT_BE_DCFG_W-1:0] cfg_data_config;  // zero while data trace is off
  input wire pass_load;
  input wire pass_first;
  input wire pass_last;
  input wire pass_flush;
  input wire [SBT_LANES-1:0] pass_lanes;
  input wire [SBT_LANES*SBT_ML_W-1:0] pass_ctrl;
  input wire [SBT_MAP_W-1:0] pass_map;
  input wire [SBT_BE_PCNT_W-1:0] pass_map_count;
  input wire [SBT_BE_LANES-1:0] pass_op_valid;
  input wire [SBT_BE_LANES*SBT_BE_LANE_IDX_W-1:0] pass_op_lane;
  input wire [SBT_BE_LANES*SBT_ADDR_W-1:0] pass_op_value;
  input wire [SBT_BE_LANES*SBT_BE_ALEN_W-1:0] pass_op_length;
  input wire [SBT_BE_LANES-1:0] pass_op_form;
  input wire [SBT_BE_LANES-1:0] pass_op_hit;
  input wire [SBT_BE_LANES*SBT_BE_JTC_IDX_W-1:0] pass_op_index;
  input wire [SBT_BP_W-1:0] pass_payload;
  output wire former_ready;
  output reg beat_valid;
  output reg [SBT_BE_BEAT_W-1:0] beat_data;
  output reg [SBT_BE_BEAT_CNT_W-1:0] beat_count;
  output reg beat_align;
  output reg beat_flush;
  input wire beat_ready;
  input wire [SBT_BE_DP_HEADS-1:0] dp_valid;
  input wire [SBT_BE_DP_HEADS*SBT_DP_W-1:0] dp_head;
  output wire [SBT_BE_DP_TAKE_W-1:0] dp_take;
  output wire former_idle;

  localparam BAR_W = SBT_BE_BAR_BYTES * 8;
  localparam TAIL_W = SBT_BE_TAIL_BYTES * 8;
  localparam PIECE_W = SBT_BE_PIECE_BYTES * 8;
  localparam PMAP_W = SBT_BE_PMAP_BYTES * 8;
  localparam JCNT_W = SBT_BE_JCNT_BYTES * 8;
  localparam TGT_W = SBT_BE_TGT_BYTES * 8;
  localparam WIDE_W = (SBT_BE_MAP_BYTES - 1) * 8;  // first map packet past its header
  localparam LATER_W = 4;  // bits a later map can hold
  localparam LATER_CNT_W = 3;
  localparam ADDR39_W = (SBT_BE_VA39 + 7) / 8 * 8;  // full address field at VA 39
  localparam ADDR48_W = SBT_BE_VA48;
  localparam [SBT_BE_LEN_W-1:0] BEAT_LIMIT = SBT_BE_BEAT_BYTES;
  localparam BEAT_INFO_W = SBT_BE_BEAT_W + SBT_BE_BEAT_CNT_W + 2;  // data, count, align, flush
  localparam REMAIN_W = 7;  // bytes of a whole pass, at most 72
  localparam [REMAIN_W-1:0] REMAIN_LIMIT = SBT_BE_BEAT_BYTES;

  // Low bytes of a value, the rest cleared
  function [SBT_ADDR_W-1:0] low_bytes;
    input [SBT_ADDR_W-1:0] value;
    input [SBT_BE_ALEN_W-1:0] length;
    integer i;
    begin
      low_bytes = {SBT_ADDR_W{1'b0}};
      for (i = 0; i < SBT_BE_ADDR_BYTES; i = i + 1) begin
        low_bytes[i*8+:8] = value[i*8+:8] & {8{i < length}};
      end
    end
  endfunction

  // Low bits of a map, the rest cleared
  function [SBT_MAP_W-1:0] low_bits;
    input [SBT_MAP_W-1:0] value;
    input [SBT_MAP_CNT_W-1:0] count;
    integer i;
    begin
      low_bits = {SBT_MAP_W{1'b0}};
      for (i = 0; i < SBT_MAP_W; i = i + 1) begin
        low_bits[i] = (i < count) && value[i];
      end
    end
  endfunction

  // Explicit byte shifter for the sync contents of a TRAP, by 0 to 7 bytes
  function [BAR_W-1:0] shift_tail;
    input [TAIL_W-1:0] value;
    input [2:0] amount;
    reg [BAR_W-1:0] stage0;
    reg [BAR_W-1:0] stage1;
    begin
      stage0 = {{(BAR_W - TAIL_W - 24) {1'b0}}, value, 24'h000000};
      stage1 = amount[0] ? {stage0[BAR_W-9:0], 8'h00} : stage0;
      stage0 = amount[1] ? {stage1[BAR_W-17:0], 16'h0000} : stage1;
      shift_tail = amount[2] ? {stage0[BAR_W-33:0], 32'h0} : stage0;
    end
  endfunction

  // Explicit byte shifter placing a whole packet in the beat
  function [SBT_BE_BEAT_W-1:0] place_bytes;
    input [PIECE_W-1:0] value;
    input [3:0] amount;
    reg [SBT_BE_BEAT_W-1:0] stage0;
    reg [SBT_BE_BEAT_W-1:0] stage1;
    begin
      stage0 = {{(SBT_BE_BEAT_W - PIECE_W) {1'b0}}, value};
      stage1 = amount[0] ? {stage0[SBT_BE_BEAT_W-9:0], 8'h00} : stage0;
      stage0 = amount[1] ? {stage1[SBT_BE_BEAT_W-17:0], 16'h0000} : stage1;
      stage1 = amount[2] ? {stage0[SBT_BE_BEAT_W-33:0], 32'h0} : stage0;
      place_bytes = amount[3] ? {stage1[SBT_BE_BEAT_W-65:0], 64'h0} : stage1;
    end
  endfunction

  // LANE CONTROL
  reg [SBT_LANES-1:0] sbt_former_bit_s4;
  reg [SBT_LANES-1:0] sbt_former_value_s4;
  reg [SBT_LANES-1:0] sbt_former_pflag_s4;
  reg [SBT_LANES-1:0] sbt_former_mflag_s4;
  reg [SBT_LANES-1:0] sbt_former_has_bar_s4;
  reg [SBT_LANES-1:0] sbt_former_has_tgt_s4;
  reg [SBT_LANES-1:0] sbt_former_indirect_s4;
  reg [SBT_LANES-1:0] sbt_former_bar_hot_s4;  // first lane with a barrier
  reg [SBT_LANES-1:0] sbt_former_point_s4;  // barrier lane that sends an address
  reg [2:0] sbt_former_bar_code_s4;
  reg [SBT_ML_W-1:0] sbt_former_ctrl;
  reg [2:0] sbt_former_code;
  reg [1:0] sbt_former_tgt;
  integer l;

  always @(*) begin
    sbt_former_bar_code_s4 = SBT_BAR_NONE;
    for (l = 0; l < SBT_LANES; l = l + 1) begin
      sbt_former_ctrl = pass_ctrl[l*SBT_ML_W+:SBT_ML_W];
      sbt_former_code = sbt_former_ctrl[SBT_ML_BARRIER+:3];
      sbt_former_tgt = sbt_former_ctrl[SBT_ML_TGT+:2];
      sbt_former_bit_s4[l] = pass_lanes[l] && sbt_former_ctrl[SBT_ML_BIT];
      sbt_former_value_s4[l] = sbt_former_ctrl[SBT_ML_VALUE];
      sbt_former_mflag_s4[l] = pass_lanes[l] && sbt_former_ctrl[SBT_ML_MAP];
      sbt_former_has_bar_s4[l] = pass_lanes[l] && (sbt_former_code != SBT_BAR_NONE);
      sbt_former_has_tgt_s4[l] = pass_lanes[l] &&
          (sbt_former_tgt == SBT_TGT_ADDR || sbt_former_tgt == SBT_TGT_INDIRECT);
      sbt_former_indirect_s4[l] = sbt_former_tgt == SBT_TGT_INDIRECT;
      sbt_former_bar_hot_s4[l] = sbt_former_has_bar_s4[l] &&
          ((sbt_former_has_bar_s4 & ~({SBT_LANES{1'b1}} << l)) == {SBT_LANES{1'b0}});
      sbt_former_point_s4[l] = sbt_former_bar_hot_s4[l] && (sbt_former_code == SBT_BAR_TRAP ||
          sbt_former_code == SBT_BAR_STOP || sbt_former_code == SBT_BAR_OVF);
      sbt_former_pflag_s4[l] = sbt_former_bar_hot_s4[l] && sbt_former_ctrl[SBT_ML_PMAP];
      if (sbt_former_bar_hot_s4[l]) begin
        sbt_former_bar_code_s4 = sbt_former_code;
      end
    end
  end

  wire sbt_former_has_barrier_s4 = |sbt_former_bar_hot_s4;

  // OPS
  // An op of the barrier lane carries the epc or the stop address. Any
  // other op carries the target of its lane.
  reg [SBT_BE_LANES-1:0] sbt_former_op_bar_s4;
  reg [SBT_BE_LANES-1:0] sbt_former_op_tgt_s4;
  reg [SBT_ADDR_W-1:0] sbt_former_op_bytes_s4[0:SBT_BE_LANES-1];
  reg [SBT_BE_LANE_IDX_W-1:0] sbt_former_op_lane_s4[0:SBT_BE_LANES-1];
  reg [SBT_BE_ALEN_W-1:0] sbt_former_op_len_s4[0:SBT_BE_LANES-1];
  reg [SBT_ADDR_W-1:0] sbt_former_point_bytes_s4;
  reg [SBT_BE_ALEN_W-1:0] sbt_former_point_len_s4;
  reg sbt_former_point_form_s4;
  integer j;

  always @(*) begin
    sbt_former_point_bytes_s4 = {SBT_ADDR_W{1'b0}};
    sbt_former_point_len_s4   = {SBT_BE_ALEN_W{1'b0}};
    sbt_former_point_form_s4  = 1'b0;
    for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
      sbt_former_op_lane_s4[j] = pass_op_lane[j*SBT_BE_LANE_IDX_W+:SBT_BE_LANE_IDX_W];
      sbt_former_op_len_s4[j] = pass_op_length[j*SBT_BE_ALEN_W+:SBT_BE_ALEN_W];
      sbt_former_op_bytes_s4[j] =
          low_bytes(pass_op_value[j*SBT_ADDR_W+:SBT_ADDR_W], sbt_former_op_len_s4[j]);
      sbt_former_op_bar_s4[j] = pass_op_valid[j] && sbt_former_point_s4[sbt_former_op_lane_s4[j]];
      sbt_former_op_tgt_s4[j] = pass_op_valid[j] && !sbt_former_op_bar_s4[j] &&
          sbt_former_has_tgt_s4[sbt_former_op_lane_s4[j]];
      if (sbt_former_op_bar_s4[j]) begin
        sbt_former_point_bytes_s4 = sbt_former_point_bytes_s4 | sbt_former_op_bytes_s4[j];
        sbt_former_point_len_s4   = sbt_former_point_len_s4 | sbt_former_op_len_s4[j];
        sbt_former_point_form_s4  = sbt_former_point_form_s4 | pass_op_form[j];
      end
    end
  end

  // MAP STATE
  // The first map packet of an entry holds the entry's map. A later one
  // holds the bits added since the previous map packet, at most four.
  reg sbt_former_map_sent_q;
  reg [LATER_W-1:0] sbt_former_later_bits_q;
  reg [LATER_CNT_W-1:0] sbt_former_later_cnt_q;

  reg sbt_former_sent;
  reg [LATER_W-1:0] sbt_former_bits;
  reg [LATER_CNT_W-1:0] sbt_former_cnt;
  reg sbt_former_pmap_first_s4;
  reg [LATER_W-1:0] sbt_former_pmap_later_s4;
  reg [LATER_CNT_W-1:0] sbt_former_pmap_cnt_s4;
  reg [SBT_LANES-1:0] sbt_former_map_first_s4;
  reg [SBT_LANES*LATER_W-1:0] sbt_former_map_later_s4;

  always @(*) begin
    sbt_former_sent = !pass_first && sbt_former_map_sent_q;
    sbt_former_bits = pass_first ? {LATER_W{1'b0}} : sbt_former_later_bits_q;
    sbt_former_cnt = pass_first ? {LATER_CNT_W{1'b0}} : sbt_former_later_cnt_q;
    sbt_former_pmap_first_s4 = 1'b0;
    sbt_former_pmap_later_s4 = {LATER_W{1'b0}};
    sbt_former_pmap_cnt_s4 = {LATER_CNT_W{1'b0}};
    sbt_former_map_first_s4 = {SBT_LANES{1'b0}};
    sbt_former_map_later_s4 = {(SBT_LANES * LATER_W) {1'b0}};
    for (l = 0; l < SBT_LANES; l = l + 1) begin
      if (sbt_former_pflag_s4[l]) begin
        sbt_former_pmap_first_s4 = !sbt_former_sent;
        sbt_former_pmap_later_s4 = sbt_former_bits;
        sbt_former_pmap_cnt_s4 = sbt_former_cnt;
        sbt_former_sent = 1'b1;
        sbt_former_bits = {LATER_W{1'b0}};
        sbt_former_cnt = {LATER_CNT_W{1'b0}};
      end

      if (sbt_former_bit_s4[l]) begin
        sbt_former_bits = sbt_former_bits |
            ({{(LATER_W - 1) {1'b0}}, sbt_former_value_s4[l]} << sbt_former_cnt[1:0]);
        sbt_former_cnt = sbt_former_cnt + 3'd1;
      end

      if (sbt_former_mflag_s4[l]) begin
        sbt_former_map_first_s4[l] = !sbt_former_sent;
        sbt_former_map_later_s4[l*LATER_W+:LATER_W] = sbt_former_bits;
        sbt_former_sent = 1'b1;
        sbt_former_bits = {LATER_W{1'b0}};
        sbt_former_cnt = {LATER_CNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_former_map_sent_q   <= 1'b0;
      sbt_former_later_bits_q <= {LATER_W{1'b0}};
      sbt_former_later_cnt_q  <= {LATER_CNT_W{1'b0}};
    end else if (be_clear) begin
      sbt_former_map_sent_q   <= 1'b0;
      sbt_former_later_bits_q <= {LATER_W{1'b0}};
      sbt_former_later_cnt_q  <= {LATER_CNT_W{1'b0}};
    end else if (pass_load) begin
      sbt_former_map_sent_q   <= sbt_former_sent;
      sbt_former_later_bits_q <= sbt_former_bits;
      sbt_former_later_cnt_q  <= sbt_former_cnt;
    end
  end

  // MAP PACKETS
  // A partial map holds at most 31 bits, so its top bit is never sent.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SBT_MAP_W-1:0] sbt_former_pmap_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SBT_BE_PCNT_W-1:0] sbt_former_pmap_count;
  reg [SBT_BE_LEN_W-1:0] sbt_former_pmap_len_s4;
  reg [SBT_MAP_W-1:0] sbt_former_map_bits;
  reg [WIDE_W-1:0] sbt_former_wide_s4;
  reg [LATER_W-1:0] sbt_former_pmap_nibble_s4;
  reg [SBT_LANES*LATER_W-1:0] sbt_former_map_nibble_s4;
  reg [SBT_BE_LEN_W-1:0] sbt_former_map_len;

  always @(*) begin
    if (sbt_former_pmap_first_s4) begin
      sbt_former_pmap_bits  = low_bits(pass_map, {1'b0, pass_map_count});
      sbt_former_pmap_count = pass_map_count;
    end else begin
      sbt_former_pmap_bits  = {{(SBT_MAP_W - LATER_W) {1'b0}}, sbt_former_pmap_later_s4};
      sbt_former_pmap_count = {2'b00, sbt_former_pmap_cnt_s4};
    end
    sbt_former_pmap_nibble_s4 = sbt_former_pmap_bits[3:0];
    if (sbt_former_pmap_count <= 5'd7) sbt_former_pmap_len_s4 = 6'd2;
    else if (sbt_former_pmap_count <= 5'd15) sbt_former_pmap_len_s4 = 6'd3;
    else if (sbt_former_pmap_count <= 5'd23) sbt_former_pmap_len_s4 = 6'd4;
    else sbt_former_pmap_len_s4 = 6'd5;

    sbt_former_map_bits = low_bits(pass_map, cfg_bmap);
    for (l = 0; l < SBT_LANES; l = l + 1) begin
      sbt_former_map_nibble_s4[l*LATER_W+:LATER_W] = sbt_former_map_first_s4[l] ?
          sbt_former_map_bits[3:0] : sbt_former_map_later_s4[l*LATER_W+:LATER_W];
    end

    // A pass holds at most one first map packet, so one register takes
    // the bytes past the header of either kind.
    if (sbt_former_pmap_first_s4) begin
      sbt_former_wide_s4 = {
        sbt_former_pmap_bits[30:7], sbt_former_pmap_bits[6:4], sbt_former_pmap_count
      };
    end else begin
      sbt_former_wide_s4 = {4'h0, sbt_former_map_bits[SBT_MAP_W-1:4]};
    end
    if (cfg_bmap <= 6'd4) sbt_former_map_len = 6'd1;
    else if (cfg_bmap <= 6'd12) sbt_former_map_len = 6'd2;
    else if (cfg_bmap <= 6'd20) sbt_former_map_len = 6'd3;
    else if (cfg_bmap <= 6'd28) sbt_former_map_len = 6'd4;
    else sbt_former_map_len = 6'd5;
  end

  // JUMP COUNT
  wire [SBT_JCNT_W-1:0] sbt_former_jcnt = pass_payload[SBT_BP_JCNT+:SBT_JCNT_W];
  wire sbt_former_jshort = sbt_former_jcnt <= SBT_BE_JCNT_SHORT;
  wire [JCNT_W-1:0] sbt_former_jcnt_s4 = sbt_former_jshort ?
      {16'h0000, sbt_former_jcnt[3:0], SBT_PKT_JCOUNT} : {sbt_former_jcnt, 4'h0, SBT_PKT_JCOUNT};
  wire [SBT_BE_LEN_W-1:0] sbt_former_jcnt_len_s4 = sbt_former_jshort ? 6'd1 : 6'd3;

  // BARRIER
  wire [SBT_ADDR_W-1:0] sbt_former_address = pass_payload[SBT_BP_ADDR+:SBT_ADDR_W];
  wire [SBT_TIME_W-1:0] sbt_former_stamp = pass_payload[SBT_BP_TIME+:SBT_TIME_W];
  wire [SBT_CTX_W-1:0] sbt_former_context = pass_payload[SBT_BP_CONTEXT+:SBT_CTX_W];
  wire [SBT_CAUSE_W-1:0] sbt_former_cause = pass_payload[SBT_BP_CAUSE+:SBT_CAUSE_W];
  wire [3:0] sbt_former_reason = pass_payload[SBT_BP_REASON+:4];
  wire [SBT_PRIV_W-1:0] sbt_former_priv = pass_payload[SBT_BP_PRIV+:SBT_PRIV_W];
  reg [SBT_BE_LEN_W-1:0] sbt_former_abytes;
  reg [TAIL_W-1:0] sbt_former_tail;
  reg [BAR_W-1:0] sbt_former_bar_s4;
  reg [SBT_BE_LEN_W-1:0] sbt_former_bar_len_s4;
  reg sbt_former_aligned_s4;
  wire [3:0] sbt_former_point_head = {
    sbt_former_point_len_s4[2:0] - 3'd1, sbt_former_point_form_s4
  };

  // Sync contents from the config field to the timestamp
  always @(*) begin
    case (cfg_va_code)
      SBT_VA_39: begin
        sbt_former_abytes = 6'd5;
        sbt_former_tail = {
          {(TAIL_W - SBT_TIME_W - SBT_CTX_W - ADDR39_W - 24) {1'b0}},
          sbt_former_stamp,
          sbt_former_context,
          sbt_former_address[ADDR39_W-1:0],
          6'b000000,
          sbt_former_priv,
          cfg_sync_config
        };
      end
      SBT_VA_48: begin
        sbt_former_abytes = 6'd6;
        sbt_former_tail = {
          {(TAIL_W - SBT_TIME_W - SBT_CTX_W - ADDR48_W - 24) {1'b0}},
          sbt_former_stamp,
          sbt_former_context,
          sbt_former_address[ADDR48_W-1:0],
          6'b000000,
          sbt_former_priv,
          cfg_sync_config
        };
      end
      default: begin
        sbt_former_abytes = 6'd8;
        sbt_former_tail = {
          {(TAIL_W - SBT_TIME_W - SBT_CTX_W - SBT_ADDR_W - 24) {1'b0}},
          sbt_former_stamp,
          sbt_former_context,
          sbt_former_address,
          6'b000000,
          sbt_former_priv,
          cfg_sync_config
        };
      end
    endcase
  end

  // DATA CONFIG BYTE
  // With data trace on, the data config byte follows the two config bytes
  // and moves the rest of the sync contents up by one byte.
  wire sbt_former_data_on = cfg_data_config[SBT_CFG_DMODE_LSB+:SBT_CFG_DMODE_W] != SBT_DMODE_OFF;
  wire [TAIL_W-1:0] sbt_former_contents = sbt_former_data_on ?
      {sbt_former_tail[TAIL_W-9:SBT_BE_CFG_W], cfg_data_config, cfg_sync_config} : sbt_former_tail;
  wire [SBT_BE_LEN_W-1:0] sbt_former_cbytes = sbt_former_abytes +
      {{(SBT_BE_LEN_W - 1) {1'b0}}, sbt_former_data_on};

  always @(*) begin
    sbt_former_aligned_s4 = 1'b0;
    case (sbt_former_bar_code_s4)
      SBT_BAR_SYNC: begin
        sbt_former_bar_s4 = {
          {(BAR_W - TAIL_W - 8) {1'b0}}, sbt_former_contents, sbt_former_reason, SBT_PKT_SYNC
        };
        sbt_former_bar_len_s4 = SBT_BE_SYNC_FIXED[SBT_BE_LEN_W-1:0] + sbt_former_cbytes;
        sbt_former_aligned_s4 = (sbt_former_reason >= SBT_REASON_ENABLE) &&
            (sbt_former_reason <= SBT_REASON_RESTART);
      end
      SBT_BAR_TRAP: begin
        sbt_former_bar_s4 = shift_tail(sbt_former_contents, sbt_former_point_len_s4[2:0] - 3'd1) |
            {{(BAR_W - SBT_ADDR_W - 16) {1'b0}}, sbt_former_point_bytes_s4, 1'b0, sbt_former_cause,
             sbt_former_point_head, SBT_PKT_TRAP};
        sbt_former_bar_len_s4 = SBT_BE_TRAP_FIXED[SBT_BE_LEN_W-1:0] + sbt_former_cbytes +
            {2'b00, sbt_former_point_len_s4};
      end
      default: begin
        sbt_former_bar_s4 = {
          {(BAR_W - SBT_ADDR_W - 8) {1'b0}},
          sbt_former_point_bytes_s4,
          sbt_former_point_head,
          (sbt_former_bar_code_s4 == SBT_BAR_OVF) ? SBT_PKT_OVF : SBT_PKT_STOP
        };
        sbt_former_bar_len_s4 = 6'd1 + {2'b00, sbt_former_point_len_s4};
      end
    endcase
  end

  // TARGETS
  reg [TGT_W-1:0] sbt_former_tgt_s4[0:SBT_BE_LANES-1];
  reg [SBT_BE_LEN_W-1:0] sbt_former_tgt_len_s4[0:SBT_BE_LANES-1];

  always @(*) begin
    for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
      if (sbt_former_indirect_s4[sbt_former_op_lane_s4[j]] && pass_op_hit[j]) begin
        sbt_former_tgt_s4[j] = {
          64'h0, pass_op_index[j*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W], SBT_PKT_JTC
        };
        sbt_former_tgt_len_s4[j] = 6'd1;
      end else begin
        sbt_former_tgt_s4[j] = {
          sbt_former_op_bytes_s4[j],
          sbt_former_op_len_s4[j][2:0] - 3'd1,
          pass_op_form[j],
          SBT_PKT_ADDR
        };
        sbt_former_tgt_len_s4[j] = 6'd1 + {2'b00, sbt_former_op_len_s4[j]};
      end
    end
  end

  // ORDER OF THE CANDIDATES
  // A lane sends its PMAP, JCOUNT and barrier, then its MAP, then its
  // target, and the lanes go in order.
  wire sbt_former_pvalid_s4 = |sbt_former_pflag_s4;
  wire sbt_former_jvalid_s4 = sbt_former_has_barrier_s4 && (sbt_former_jcnt != {SBT_JCNT_W{1'b0}});
  reg [SBT_LANES-1:0] sbt_former_tgt_here;
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_front[0:SBT_LANES-1];  // barrier packets ahead of the MAP
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_base[0:SBT_LANES];
  reg [SBT_BE_CANDS-1:0] sbt_former_cvalid_s4;
  reg [SBT_BE_CANDS*SBT_BE_PKT_IDX_W-1:0] sbt_former_rank_s4;
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_bar_base;

  always @(*) begin
    sbt_former_tgt_here = {SBT_LANES{1'b0}};
    for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
      if (sbt_former_op_tgt_s4[j]) sbt_former_tgt_here[sbt_former_op_lane_s4[j]] = 1'b1;
    end

    sbt_former_base[0]  = {SBT_BE_PKT_IDX_W{1'b0}};
    sbt_former_bar_base = {SBT_BE_PKT_IDX_W{1'b0}};
    for (l = 0; l < SBT_LANES; l = l + 1) begin
      sbt_former_front[l] = sbt_former_bar_hot_s4[l] ?
          4'd1 + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_pvalid_s4} + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_jvalid_s4} : 4'd0;
      sbt_former_base[l+1] = sbt_former_base[l] + sbt_former_front[l] +
          {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_mflag_s4[l]} + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_tgt_here[l]};
      if (sbt_former_bar_hot_s4[l]) sbt_former_bar_base = sbt_former_base[l];
    end

    sbt_former_cvalid_s4[SBT_BE_CAND_PMAP] = sbt_former_pvalid_s4;
    sbt_former_cvalid_s4[SBT_BE_CAND_JCNT] = sbt_former_jvalid_s4;
    sbt_former_cvalid_s4[SBT_BE_CAND_BAR] = sbt_former_has_barrier_s4;
    sbt_former_rank_s4[SBT_BE_CAND_PMAP*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] = sbt_former_bar_base;
    sbt_former_rank_s4[SBT_BE_CAND_JCNT*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] =
        sbt_former_bar_base + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_pvalid_s4};
    sbt_former_rank_s4[SBT_BE_CAND_BAR*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] =
        sbt_former_bar_base + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_pvalid_s4} + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_jvalid_s4};
    for (l = 0; l < SBT_LANES; l = l + 1) begin
      sbt_former_cvalid_s4[SBT_BE_CAND_MAP+l] = sbt_former_mflag_s4[l];
      sbt_former_rank_s4[(SBT_BE_CAND_MAP+l)*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] =
          sbt_former_base[l] + sbt_former_front[l];
    end
    for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
      sbt_former_cvalid_s4[SBT_BE_CAND_TGT+j] = sbt_former_op_tgt_s4[j];
      sbt_former_rank_s4[(SBT_BE_CAND_TGT+j)*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] =
          sbt_former_base[{1'b0, sbt_former_op_lane_s4[j]}] + sbt_former_front[sbt_former_op_lane_s4[j]] +
          {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_mflag_s4[sbt_former_op_lane_s4[j]]};
    end
  end

  reg [SBT_BE_LEN_W-1:0] sbt_former_len_s4[0:SBT_BE_CANDS-1];

  always @(*) begin
    sbt_former_len_s4[SBT_BE_CAND_PMAP] = sbt_former_pmap_len_s4;
    sbt_former_len_s4[SBT_BE_CAND_JCNT] = sbt_former_jcnt_len_s4;
    sbt_former_len_s4[SBT_BE_CAND_BAR]  = sbt_former_bar_len_s4;
    for (l = 0; l < SBT_LANES; l = l + 1) begin
      sbt_former_len_s4[SBT_BE_CAND_MAP+l] = sbt_former_map_len;
    end
    for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
      sbt_former_len_s4[SBT_BE_CAND_TGT+j] = sbt_former_tgt_len_s4[j];
    end
  end

  // PASS HELD FOR THE FORMER
  reg sbt_former_valid_s5;
  reg sbt_former_flush_s5;
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_total_s5;
  reg [SBT_BE_CANDS-1:0] sbt_former_cvalid_s5;
  reg [SBT_BE_CANDS*SBT_BE_PKT_IDX_W-1:0] sbt_former_rank_s5;
  reg [SBT_BE_LEN_W-1:0] sbt_former_len_s5[0:SBT_BE_CANDS-1];
  reg sbt_former_aligned_s5;
  reg sbt_former_pmap_first_s5;
  reg [LATER_W-1:0] sbt_former_pmap_nibble_s5;
  reg [LATER_CNT_W-1:0] sbt_former_pmap_cnt_s5;  // bits of a later PMAP
  reg [JCNT_W-1:0] sbt_former_jcnt_s5;
  reg [BAR_W-1:0] sbt_former_bar_s5;
  reg [WIDE_W-1:0] sbt_former_wide_s5;
  reg [SBT_LANES-1:0] sbt_former_map_first_s5;
  reg [SBT_LANES*LATER_W-1:0] sbt_former_map_nibble_s5;
  reg [TGT_W-1:0] sbt_former_tgt_s5[0:SBT_BE_LANES-1];
  reg sbt_former_have_s5;  // a packet is left
  reg sbt_former_finish_s5;  // the next beat ends the pass
  reg sbt_former_bar_ahead_s5;  // an aligned barrier waits behind the head
  reg [REMAIN_W-1:0] sbt_former_remain_s5;  // bytes not yet sent

  // Next packet in order and the slice of it already sent
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_next_q;
  reg [1:0] sbt_former_slice_q;

  // PICK UP TO THREE PACKETS
  // Every packet but a SYNC or TRAP fits in a piece, so only the head
  // takes the wide barrier window.
  reg [SBT_BE_CANDS-1:0] sbt_former_pick[0:SBT_BE_PIECES-1];
  reg [SBT_BE_LEN_W-1:0] sbt_former_plen[0:SBT_BE_PIECES-1];
  reg [SBT_BE_PIECES-1:0] sbt_former_palign;
  reg [PIECE_W-1:0] sbt_former_piece[0:SBT_BE_PIECES-1];
  reg [SBT_BE_BEAT_W-1:0] sbt_former_head;
  reg [SBT_BE_BEAT_W-1:0] sbt_former_bar_window;
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_want;
  reg sbt_former_wide_pick;
  reg sbt_former_later_pick;
  reg [7:0] sbt_former_map_byte;
  integer p;
  integer c;

  always @(*) begin
    case (sbt_former_slice_q)
      2'd1: sbt_former_bar_window = sbt_former_bar_s5[SBT_BE_BEAT_W+:SBT_BE_BEAT_W];
      2'd2:
      sbt_former_bar_window = {
        {(SBT_BE_BEAT_W * 3 - BAR_W) {1'b0}}, sbt_former_bar_s5[BAR_W-1:SBT_BE_BEAT_W*2]
      };
      default: sbt_former_bar_window = sbt_former_bar_s5[SBT_BE_BEAT_W-1:0];
    endcase

    for (p = 0; p < SBT_BE_PIECES; p = p + 1) begin
      sbt_former_want = sbt_former_next_q + p[SBT_BE_PKT_IDX_W-1:0];
      sbt_former_plen[p] = {SBT_BE_LEN_W{1'b0}};
      for (c = 0; c < SBT_BE_CANDS; c = c + 1) begin
        sbt_former_pick[p][c] = sbt_former_cvalid_s5[c] &&
            (sbt_former_rank_s5[c*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] == sbt_former_want);
        sbt_former_plen[p] = sbt_former_plen[p] | (sbt_former_len_s5[c] & {SBT_BE_LEN_W{sbt_former_pick[p][c]}});
      end
      sbt_former_palign[p] = sbt_former_pick[p][SBT_BE_CAND_BAR] && sbt_former_aligned_s5;

      // Map packets
      sbt_former_wide_pick = (sbt_former_pick[p][SBT_BE_CAND_PMAP] && sbt_former_pmap_first_s5) ||
          ((sbt_former_pick[p][SBT_BE_CAND_MAP+:SBT_LANES] & sbt_former_map_first_s5) != {SBT_LANES{1'b0}});
      sbt_former_later_pick = sbt_former_pick[p][SBT_BE_CAND_PMAP] && !sbt_former_pmap_first_s5;
      sbt_former_map_byte = {sbt_former_pmap_nibble_s5, SBT_PKT_PMAP} & {8{sbt_former_pick[p][SBT_BE_CAND_PMAP]}};
      for (c = 0; c < SBT_LANES; c = c + 1) begin
        sbt_former_map_byte = sbt_former_map_byte |
            ({sbt_former_map_nibble_s5[c*LATER_W+:LATER_W], SBT_PKT_MAP} & {8{sbt_former_pick[p][SBT_BE_CAND_MAP+c]}});
      end
      sbt_former_piece[p] = {
        {(PIECE_W - PMAP_W) {1'b0}},
        sbt_former_wide_s5 & {WIDE_W{sbt_former_wide_pick}},
        sbt_former_map_byte
      };
      sbt_former_piece[p][15:8] = sbt_former_piece[p][15:8] |
          ({{(8 - LATER_CNT_W) {1'b0}}, sbt_former_pmap_cnt_s5} & {8{sbt_former_later_pick}});

      // Jump count, targets and a short barrier
      sbt_former_piece[p] = sbt_former_piece[p] |
          ({{(PIECE_W - JCNT_W) {1'b0}}, sbt_former_jcnt_s5} & {PIECE_W{sbt_former_pick[p][SBT_BE_CAND_JCNT]}});
      for (c = 0; c < SBT_BE_LANES; c = c + 1) begin
        sbt_former_piece[p] = sbt_former_piece[p] |
            (sbt_former_tgt_s5[c] & {PIECE_W{sbt_former_pick[p][SBT_BE_CAND_TGT+c]}});
      end
      if (p > 0) begin
        sbt_former_piece[p] = sbt_former_piece[p] |
            (sbt_former_bar_s5[PIECE_W-1:0] & {PIECE_W{sbt_former_pick[p][SBT_BE_CAND_BAR]}});
      end
    end

    sbt_former_head = {{(SBT_BE_BEAT_W - PIECE_W) {1'b0}}, sbt_former_piece[0]} |
        (sbt_former_bar_window & {SBT_BE_BEAT_W{sbt_former_pick[0][SBT_BE_CAND_BAR]}});
  end

  reg sbt_former_skid_valid;
  reg [BEAT_INFO_W-1:0] sbt_former_skid;

  // BEAT SIZE
  // Only the head packet is sliced. Others go whole, and an aligned SYNC
  // always starts its own beat so the packer can pad in front of it.
  wire sbt_former_have0 = |sbt_former_pick[0];
  wire sbt_former_have1 = |sbt_former_pick[1];
  wire sbt_former_have2 = |sbt_former_pick[2];
  wire [SBT_BE_LEN_W-1:0] sbt_former_rest0 = sbt_former_plen[0] - {sbt_former_slice_q, 4'b0000};
  wire sbt_former_done0 = sbt_former_rest0 <= BEAT_LIMIT;
  wire [SBT_BE_BEAT_CNT_W-1:0] sbt_former_take0 = sbt_former_done0 ? sbt_former_rest0[SBT_BE_BEAT_CNT_W-1:0] :
      BEAT_LIMIT[SBT_BE_BEAT_CNT_W-1:0];
  wire [SBT_BE_LEN_W-1:0] sbt_former_end1 = sbt_former_rest0 + sbt_former_plen[1];
  wire [SBT_BE_LEN_W-1:0] sbt_former_end2 = sbt_former_end1 + sbt_former_plen[2];
  wire sbt_former_fit1 = sbt_former_have0 && sbt_former_done0 && sbt_former_have1 && !sbt_former_palign[1] &&
      (sbt_former_end1 <= BEAT_LIMIT);
  wire sbt_former_fit2 = sbt_former_fit1 && sbt_former_have2 && !sbt_former_palign[2] && (sbt_former_end2 <= BEAT_LIMIT);
  wire [SBT_BE_PKT_IDX_W-1:0] sbt_former_next = sbt_former_next_q + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_have0 && sbt_former_done0} +
      {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_fit1} + {{(SBT_BE_PKT_IDX_W - 1) {1'b0}}, sbt_former_fit2};
  wire sbt_former_slicing = sbt_former_have0 && !sbt_former_done0;
  wire [SBT_BE_BEAT_CNT_W-1:0] sbt_former_count = sbt_former_take0 +
      (sbt_former_fit1 ? sbt_former_plen[1][SBT_BE_BEAT_CNT_W-1:0] : {SBT_BE_BEAT_CNT_W{1'b0}}) +
      (sbt_former_fit2 ? sbt_former_plen[2][SBT_BE_BEAT_CNT_W-1:0] : {SBT_BE_BEAT_CNT_W{1'b0}});

  // DATA PACKETS
  // A data beat is built from the queue head into its own register, so the
  // choice between it and the pass beat depends on flops only.
  reg sbt_former_token_q;  // token taken, its barrier not yet written
  reg sbt_former_data_full_q;
  reg sbt_former_data_turn_q;  // the data beat wins the next contest
  reg [SBT_BE_BEAT_W-1:0] sbt_former_data_beat_q;
  reg [SBT_BE_BEAT_CNT_W-1:0] sbt_former_data_count_q;
  reg [SBT_DP_W-1:0] sbt_former_entry[0:SBT_BE_DP_HEADS-1];
  reg [SBT_BE_BEAT_CNT_W-1:0] sbt_former_entry_len[0:SBT_BE_DP_HEADS-1];
  reg [SBT_BE_DP_HEADS-1:0] sbt_former_entry_data;
  integer d;

  always @(*) begin
    for (d = 0; d < SBT_BE_DP_HEADS; d = d + 1) begin
      sbt_former_entry[d] = dp_head[d*SBT_DP_W+:SBT_DP_W];
      sbt_former_entry_len[d] = {1'b0, sbt_former_entry[d][SBT_DP_LEN+:4]};
      sbt_former_entry_data[d] = dp_valid[d] && !sbt_former_entry[d][SBT_DP_TOKEN];
    end
  end

  wire [SBT_BE_BEAT_CNT_W-1:0] sbt_former_data_end1 = sbt_former_entry_len[0] + sbt_former_entry_len[1];
  wire [SBT_BE_BEAT_CNT_W:0] sbt_former_data_end2 = {1'b0, sbt_former_data_end1} +
      {1'b0, sbt_former_entry_len[2]};
  wire sbt_former_data_fit1 = sbt_former_entry_data[0] && sbt_former_entry_data[1] &&
      (sbt_former_data_end1 <= BEAT_LIMIT[SBT_BE_BEAT_CNT_W-1:0]);
  wire sbt_former_data_fit2 = sbt_former_data_fit1 && sbt_former_entry_data[2] &&
      (sbt_former_data_end2 <= {1'b0, BEAT_LIMIT[SBT_BE_BEAT_CNT_W-1:0]});
  wire [SBT_BE_BEAT_W-1:0] sbt_former_data_beat = place_bytes(
      sbt_former_entry[0][SBT_DP_DATA+:PIECE_W], 4'd0
  ) | (place_bytes(
      sbt_former_entry[1][SBT_DP_DATA+:PIECE_W], sbt_former_entry_len[0][3:0]
  ) & {SBT_BE_BEAT_W{sbt_former_data_fit1}}) | (place_bytes(
      sbt_former_entry[2][SBT_DP_DATA+:PIECE_W], sbt_former_data_end1[3:0]
  ) & {SBT_BE_BEAT_W{sbt_former_data_fit2}});
  wire [SBT_BE_BEAT_CNT_W-1:0] sbt_former_data_count = sbt_former_data_fit2 ?
      sbt_former_data_end2[SBT_BE_BEAT_CNT_W-1:0] :
      (sbt_former_data_fit1 ? sbt_former_data_end1 : sbt_former_entry_len[0]);

  // A pass with a barrier waits for its token and for the data beat ahead
  // of the token. Data and tokens wait while a token is held.
  wire sbt_former_wait_s5 = sbt_former_data_on && sbt_former_cvalid_s5[SBT_BE_CAND_BAR] &&
      (!sbt_former_token_q || sbt_former_data_full_q);
  wire sbt_former_emit = sbt_former_have_s5 || (sbt_former_finish_s5 && sbt_former_flush_s5);
  wire sbt_former_pass_want = sbt_former_valid_s5 && !sbt_former_wait_s5 && sbt_former_emit;
  wire sbt_former_data_grant = sbt_former_data_full_q && !sbt_former_skid_valid &&
      (!sbt_former_pass_want || sbt_former_data_turn_q);
  wire sbt_former_data_open = sbt_former_data_on && !sbt_former_token_q && !be_clear;
  wire sbt_former_data_load = sbt_former_data_open && sbt_former_entry_data[0] &&
      (!sbt_former_data_full_q || sbt_former_data_grant);
  wire sbt_former_token_take = sbt_former_data_open && dp_valid[0] &&
      sbt_former_entry[0][SBT_DP_TOKEN];

  assign dp_take = sbt_former_data_load ?
      2'd1 + {1'b0, sbt_former_data_fit1} + {1'b0, sbt_former_data_fit2} :
      {1'b0, sbt_former_token_take};

  // The step and the end of the pass come from flops, so former_ready and
  // the pass register enables stay off the packet window.
  wire sbt_former_step = sbt_former_valid_s5 && !sbt_former_wait_s5 &&
      (!sbt_former_emit || (!sbt_former_skid_valid && !sbt_former_data_grant));
  wire sbt_former_bar_done = sbt_former_step && sbt_former_finish_s5 &&
      sbt_former_cvalid_s5[SBT_BE_CAND_BAR];

  // BEAT DATA
  wire [SBT_BE_BEAT_W-1:0] sbt_former_place1 = place_bytes(
      sbt_former_piece[1], sbt_former_rest0[3:0]
  );
  wire [SBT_BE_BEAT_W-1:0] sbt_former_place2 = place_bytes(
      sbt_former_piece[2], sbt_former_end1[3:0]
  );

  wire [BEAT_INFO_W-1:0] sbt_former_beat = {
    sbt_former_head | (sbt_former_fit1 ? sbt_former_place1 : {SBT_BE_BEAT_W{1'b0}}) |
        (sbt_former_fit2 ? sbt_former_place2 : {SBT_BE_BEAT_W{1'b0}}),
    sbt_former_count,
    sbt_former_palign[0] && (sbt_former_slice_q == 2'd0),
    sbt_former_finish_s5 && sbt_former_flush_s5
  };

  // REGISTERS
  // A pass with no packet and no flush is taken and dropped in the same
  // edge, so it costs the former no cycle.
  wire [SBT_BE_PKT_IDX_W-1:0] sbt_former_total_s4 = sbt_former_base[SBT_LANES];
  wire sbt_former_flush_s4 = pass_flush && pass_last;
  wire sbt_former_busy_s4 = (sbt_former_total_s4 != {SBT_BE_PKT_IDX_W{1'b0}}) || sbt_former_flush_s4;

  assign former_ready = !sbt_former_valid_s5 || (sbt_former_step && sbt_former_finish_s5);
  assign former_idle = !sbt_former_valid_s5 && !beat_valid && !sbt_former_skid_valid &&
      !sbt_former_data_full_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_former_valid_s5 <= 1'b0;
      sbt_former_next_q   <= {SBT_BE_PKT_IDX_W{1'b0}};
      sbt_former_slice_q  <= 2'd0;
    end else if (be_clear) begin
      sbt_former_valid_s5 <= 1'b0;
      sbt_former_next_q   <= {SBT_BE_PKT_IDX_W{1'b0}};
      sbt_former_slice_q  <= 2'd0;
    end else begin
      if (pass_load) begin
        sbt_former_valid_s5 <= sbt_former_busy_s4;
        sbt_former_next_q   <= {SBT_BE_PKT_IDX_W{1'b0}};
        sbt_former_slice_q  <= 2'd0;
      end else if (sbt_former_step) begin
        if (sbt_former_finish_s5) begin
          sbt_former_valid_s5 <= 1'b0;
        end
        if (sbt_former_slicing) begin
          sbt_former_slice_q <= sbt_former_slice_q + 2'd1;
        end else begin
          sbt_former_slice_q <= 2'd0;
          sbt_former_next_q  <= sbt_former_next;
        end
      end
    end
  end

  // WINDOW STATE OF THE NEXT BEAT
  // The next beat ends the pass when at most three packets and 16 bytes are
  // left and no aligned barrier waits behind the head, because an aligned
  // barrier always starts a beat of its own.

  // The bytes of a new pass load right behind the back end's skid select.
  // They are summed in a short tree of terms that each depend on few pass
  // bits, not from the candidate lengths, to keep that path in margin.
  reg [REMAIN_W-1:0] sbt_former_map_size[0:SBT_LANES];  // MAP bytes by packet count
  reg [2:0] sbt_former_map_total_s4;
  reg [REMAIN_W-1:0] sbt_former_pmap_size_s4;
  reg [REMAIN_W-1:0] sbt_former_jcnt_size_s4;
  reg [REMAIN_W-1:0] sbt_former_bar_size_s4;  // barrier bytes besides its address
  reg [REMAIN_W-1:0] sbt_former_op_size_s4[0:SBT_BE_LANES-1];
  reg [SBT_BE_LANE_IDX_W-1:0] sbt_former_lane;
  reg sbt_former_op_address;
  wire [REMAIN_W-1:0] sbt_former_remain_s4;

  always @(*) begin
    sbt_former_map_size[0]  = {REMAIN_W{1'b0}};
    sbt_former_map_total_s4 = 3'd0;
    for (l = 0; l < SBT_LANES; l = l + 1) begin
      sbt_former_map_size[l+1] = sbt_former_map_size[l] + {1'b0, sbt_former_map_len};
      sbt_former_map_total_s4  = sbt_former_map_total_s4 + {2'b00, sbt_former_mflag_s4[l]};
    end

    // A later PMAP holds at most seven bits
    if (!sbt_former_pvalid_s4) sbt_former_pmap_size_s4 = {REMAIN_W{1'b0}};
    else if (!sbt_former_pmap_first_s4) sbt_former_pmap_size_s4 = 7'd2;
    else sbt_former_pmap_size_s4 = 7'd2 + {5'd0, pass_map_count[4:3]};

    sbt_former_jcnt_size_s4 = sbt_former_jvalid_s4 ? {1'b0, sbt_former_jcnt_len_s4} : {REMAIN_W{1'b0}};

    case (sbt_former_bar_code_s4)
      SBT_BAR_NONE: sbt_former_bar_size_s4 = {REMAIN_W{1'b0}};
      SBT_BAR_SYNC:
      sbt_former_bar_size_s4 = SBT_BE_SYNC_FIXED[REMAIN_W-1:0] + {1'b0, sbt_former_cbytes};
      SBT_BAR_TRAP:
      sbt_former_bar_size_s4 = SBT_BE_TRAP_FIXED[REMAIN_W-1:0] + {1'b0, sbt_former_cbytes};
      default: sbt_former_bar_size_s4 = 7'd1;
    endcase

    // Each op sends its trimmed bytes unless it is a cache hit
    for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
      sbt_former_lane = sbt_former_op_lane_s4[j];
      sbt_former_op_address = sbt_former_op_bar_s4[j] || (sbt_former_op_tgt_s4[j] &&
          !(sbt_former_indirect_s4[sbt_former_lane] && pass_op_hit[j]));
      sbt_former_op_size_s4[j] = {{(REMAIN_W - 1) {1'b0}}, sbt_former_op_tgt_s4[j]} +
          ({{(REMAIN_W - SBT_BE_ALEN_W) {1'b0}}, sbt_former_op_len_s4[j]} & {REMAIN_W{sbt_former_op_address}});
    end
  end

  assign sbt_former_remain_s4 = (sbt_former_map_size[sbt_former_map_total_s4] + sbt_former_pmap_size_s4) +
      (sbt_former_jcnt_size_s4 + sbt_former_bar_size_s4) + (sbt_former_op_size_s4[0] + sbt_former_op_size_s4[1]);

  wire sbt_former_bar_ahead_s4 = sbt_former_cvalid_s4[SBT_BE_CAND_BAR] && sbt_former_aligned_s4 &&
      (sbt_former_rank_s4[SBT_BE_CAND_BAR*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] != {SBT_BE_PKT_IDX_W{1'b0}});
  wire sbt_former_finish_s4 = (sbt_former_total_s4 <= 4'd3) && (sbt_former_remain_s4 <= REMAIN_LIMIT) &&
      !sbt_former_bar_ahead_s4;

  wire [SBT_BE_PKT_IDX_W-1:0] sbt_former_next_at = sbt_former_slicing ? sbt_former_next_q : sbt_former_next;
  wire [REMAIN_W-1:0] sbt_former_remain_step = sbt_former_remain_s5 -
      {{(REMAIN_W - SBT_BE_BEAT_CNT_W) {1'b0}}, sbt_former_count};
  wire sbt_former_bar_ahead_step = sbt_former_bar_ahead_s5 &&
      (sbt_former_next_at != sbt_former_rank_s5[SBT_BE_CAND_BAR*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W]);
  wire sbt_former_finish_step = ({1'b0, sbt_former_total_s5} <= {1'b0, sbt_former_next_at} + 5'd3) &&
      (sbt_former_remain_step <= REMAIN_LIMIT) && !sbt_former_bar_ahead_step;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_former_have_s5 <= 1'b0;
      sbt_former_finish_s5 <= 1'b0;
      sbt_former_bar_ahead_s5 <= 1'b0;
      sbt_former_remain_s5 <= {REMAIN_W{1'b0}};
    end else if (former_ready) begin
      // Without a pass the stage 4 values come from registers never
      // loaded, so the flags clear instead.
      sbt_former_have_s5 <= pass_load && (sbt_former_total_s4 != {SBT_BE_PKT_IDX_W{1'b0}});
      sbt_former_finish_s5 <= pass_load && sbt_former_finish_s4;
      sbt_former_bar_ahead_s5 <= pass_load && sbt_former_bar_ahead_s4;
      sbt_former_remain_s5 <= sbt_former_remain_s4 & {REMAIN_W{pass_load}};
    end else if (sbt_former_step) begin
      sbt_former_have_s5 <= sbt_former_next_at < sbt_former_total_s5;
      sbt_former_finish_s5 <= sbt_former_finish_step;
      sbt_former_bar_ahead_s5 <= sbt_former_bar_ahead_step;
      sbt_former_remain_s5 <= sbt_former_remain_step;
    end
  end

  // The pass registers follow former_ready rather than pass_load, to keep
  // the back end's load decision off their enables. They are read only
  // while a loaded pass is valid.
  always @(posedge clk_core) begin
    if (former_ready) begin
      sbt_former_flush_s5 <= sbt_former_flush_s4;
      sbt_former_total_s5 <= sbt_former_total_s4;
      sbt_former_cvalid_s5 <= sbt_former_cvalid_s4;
      sbt_former_rank_s5 <= sbt_former_rank_s4;
      sbt_former_aligned_s5 <= sbt_former_aligned_s4;
      sbt_former_pmap_first_s5 <= sbt_former_pmap_first_s4;
      sbt_former_pmap_nibble_s5 <= sbt_former_pmap_nibble_s4;
      sbt_former_pmap_cnt_s5 <= sbt_former_pmap_cnt_s4;
      sbt_former_jcnt_s5 <= sbt_former_jcnt_s4;
      sbt_former_bar_s5 <= sbt_former_bar_s4;
      sbt_former_wide_s5 <= sbt_former_wide_s4;
      sbt_former_map_first_s5 <= sbt_former_map_first_s4;
      sbt_former_map_nibble_s5 <= sbt_former_map_nibble_s4;
      for (c = 0; c < SBT_BE_CANDS; c = c + 1) begin
        sbt_former_len_s5[c] <= sbt_former_len_s4[c];
      end
      for (j = 0; j < SBT_BE_LANES; j = j + 1) begin
        sbt_former_tgt_s5[j] <= sbt_former_tgt_s4[j];
      end
    end
  end

  // OUTPUT AND SKID
  // The second register takes a beat while the packer holds the first, so
  // the former never waits on the packer's ready in the same cycle.
  wire sbt_former_push = sbt_former_step && sbt_former_emit;
  wire sbt_former_send = sbt_former_push || sbt_former_data_grant;
  wire [BEAT_INFO_W-1:0] sbt_former_sent_beat = sbt_former_data_grant ?
      {sbt_former_data_beat_q, sbt_former_data_count_q, 2'b00} : sbt_former_beat;
  wire sbt_former_out_open = !beat_valid || beat_ready;
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      beat_valid <= 1'b0;
      sbt_former_skid_valid <= 1'b0;
    end else if (be_clear) begin
      beat_valid <= 1'b0;
      sbt_former_skid_valid <= 1'b0;
    end else if (sbt_former_out_open) begin
      beat_valid <= sbt_former_skid_valid || sbt_former_send;
      sbt_former_skid_valid <= 1'b0;
    end else if (sbt_former_send) begin
      sbt_former_skid_valid <= 1'b1;
    end
  end

  always @(posedge clk_core) begin
    if (sbt_former_out_open) begin
      {beat_data, beat_count, beat_align, beat_flush} <= sbt_former_skid_valid ? sbt_former_skid : sbt_former_sent_beat;
    end
    if (sbt_former_send) sbt_former_skid <= sbt_former_sent_beat;
  end

  // DATA STATE
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_former_token_q <= 1'b0;
      sbt_former_data_full_q <= 1'b0;
      sbt_former_data_turn_q <= 1'b0;
    end else if (be_clear) begin
      sbt_former_token_q <= 1'b0;
      sbt_former_data_full_q <= 1'b0;
      sbt_former_data_turn_q <= 1'b0;
    end else begin
      if (sbt_former_token_take) begin
        sbt_former_token_q <= 1'b1;
      end else if (sbt_former_bar_done) begin
        sbt_former_token_q <= 1'b0;
      end

      if (sbt_former_data_load) begin
        sbt_former_data_full_q <= 1'b1;
      end else if (sbt_former_data_grant) begin
        sbt_former_data_full_q <= 1'b0;
      end

      if (sbt_former_data_grant) begin
        sbt_former_data_turn_q <= 1'b0;
      end else if (sbt_former_push && sbt_former_data_full_q) begin
        sbt_former_data_turn_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_core) begin
    if (sbt_former_data_load) begin
      sbt_former_data_beat_q  <= sbt_former_data_beat;
      sbt_former_data_count_q <= sbt_former_data_count;
    end
  end

endmodule
