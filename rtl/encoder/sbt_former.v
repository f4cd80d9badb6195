// Packet former turning the slots of one entry into packer beats.

module sbt_former (
    clk_core,
    rst_core_n,
    be_clear,
    cfg_va_code,
    cfg_bmap,
    cfg_sync_config,
    entry_load_s4,
    entry_slots_s4,
    entry_time_s4,
    entry_flush_s4,
    op_value_s4,
    op_length_s4,
    op_form_s4,
    slot_hit_s4,
    slot_index_s4,
    former_ready,
    beat_valid,
    beat_data,
    beat_count,
    beat_align,
    beat_flush,
    beat_ready,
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
  input wire entry_load_s4;
  input wire [SBT_LANES*SBT_LN_W-1:0] entry_slots_s4;
  input wire [SBT_TIME_W-1:0] entry_time_s4;
  input wire entry_flush_s4;
  input wire [SBT_BE_OPS*SBT_ADDR_W-1:0] op_value_s4;
  input wire [SBT_BE_OPS*SBT_BE_ALEN_W-1:0] op_length_s4;
  input wire [SBT_BE_OPS-1:0] op_form_s4;
  input wire [SBT_LANES-1:0] slot_hit_s4;
  input wire [SBT_LANES*SBT_BE_JTC_IDX_W-1:0] slot_index_s4;
  output wire former_ready;
  output reg beat_valid;
  output reg [SBT_BE_BEAT_W-1:0] beat_data;
  output reg [SBT_BE_BEAT_CNT_W-1:0] beat_count;
  output reg beat_align;
  output reg beat_flush;
  input wire beat_ready;
  output wire former_idle;

  localparam BAR_W = SBT_BE_BAR_BYTES * 8;
  localparam TAIL_BYTES = SBT_BE_SYNC_FIXED - 1 + SBT_BE_ADDR_BYTES;  // config to timestamp
  localparam TAIL_W = TAIL_BYTES * 8;
  localparam ADDR39_W = (SBT_BE_VA39 + 7) / 8 * 8;  // full address field at VA 39
  localparam ADDR48_W = SBT_BE_VA48;
  localparam [SBT_BE_LEN_W-1:0] BEAT_LIMIT = SBT_BE_BEAT_BYTES;
  localparam BEAT_INFO_W = SBT_BE_BEAT_W + SBT_BE_BEAT_CNT_W + 2;  // data, count, align, flush

  // Low bytes of a value, the rest cleared
  function [SBT_ADDR_W-1:0] low_bytes;
    input [SBT_ADDR_W-1:0] value;
    input [SBT_BE_ALEN_W-1:0] length;
    integer i;
    begin
      low_bytes = {SBT_ADDR_W{1'b0}};
      for (i = 0; i < SBT_BE_ADDR_BYTES; i = i + 1) begin
        low_bytes[i*8+:8] = (i < length) ? value[i*8+:8] : 8'h00;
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
        low_bits[i] = (i < count) ? value[i] : 1'b0;
      end
    end
  endfunction

  // ADDRESS LENGTH
  reg [SBT_BE_ALEN_W-1:0] sbt_former_abytes;

  always @(*) begin
    case (cfg_va_code)
      SBT_VA_39: sbt_former_abytes = 4'd5;
      SBT_VA_48: sbt_former_abytes = 4'd6;
      default:   sbt_former_abytes = 4'd8;
    endcase
  end

  // Sync contents from the config field to the timestamp
  function [TAIL_W-1:0] sync_tail;
    input [SBT_ADDR_W-1:0] address;
    input [SBT_PRIV_W-1:0] priv;
    input [SBT_CTX_W-1:0] context_id;
    input [SBT_TIME_W-1:0] stamp;
    input [SBT_BE_CFG_W-1:0] sync_config;
    input [1:0] va_code;
    begin
      case (va_code)
        SBT_VA_39:
        sync_tail = {
          {(SBT_ADDR_W - ADDR39_W) {1'b0}},
          stamp,
          context_id,
          address[ADDR39_W-1:0],
          6'b000000,
          priv,
          sync_config
        };
        SBT_VA_48:
        sync_tail = {
          {(SBT_ADDR_W - ADDR48_W) {1'b0}},
          stamp,
          context_id,
          address[ADDR48_W-1:0],
          6'b000000,
          priv,
          sync_config
        };
        default: sync_tail = {stamp, context_id, address, 6'b000000, priv, sync_config};
      endcase
    end
  endfunction

  // Explicit byte shifter for the tail of a TRAP
  function [BAR_W-1:0] shift_bytes;
    input [BAR_W-1:0] value;
    input [SBT_BE_ALEN_W-1:0] amount;
    reg [BAR_W-1:0] stage0;
    reg [BAR_W-1:0] stage1;
    begin
      stage0 = amount[0] ? {value[BAR_W-9:0], 8'h00} : value;
      stage1 = amount[1] ? {stage0[BAR_W-17:0], 16'h0000} : stage0;
      stage0 = amount[2] ? {stage1[BAR_W-33:0], 32'h0} : stage1;
      shift_bytes = amount[3] ? {stage0[BAR_W-65:0], 64'h0} : stage0;
    end
  endfunction

  // Explicit byte shifter placing a whole packet in the beat
  function [SBT_BE_BEAT_W-1:0] place_bytes;
    input [SBT_BE_BEAT_W-1:0] value;
    input [3:0] amount;
    reg [SBT_BE_BEAT_W-1:0] stage0;
    reg [SBT_BE_BEAT_W-1:0] stage1;
    begin
      stage0 = amount[0] ? {value[SBT_BE_BEAT_W-9:0], 8'h00} : value;
      stage1 = amount[1] ? {stage0[SBT_BE_BEAT_W-17:0], 16'h0000} : stage0;
      stage0 = amount[2] ? {stage1[SBT_BE_BEAT_W-33:0], 32'h0} : stage1;
      place_bytes = amount[3] ? {stage0[SBT_BE_BEAT_W-65:0], 64'h0} : stage0;
    end
  endfunction

  // BUILD THE CANDIDATES
  reg [SBT_BE_PMAP_BYTES*8-1:0] sbt_former_pmap_s4[0:SBT_LANES-1];
  reg [SBT_BE_JCNT_BYTES*8-1:0] sbt_former_jcnt_s4[0:SBT_LANES-1];
  reg [BAR_W-1:0] sbt_former_bar_s4[0:SBT_LANES-1];
  reg [SBT_BE_MAP_BYTES*8-1:0] sbt_former_map_s4[0:SBT_LANES-1];
  reg [SBT_BE_TGT_BYTES*8-1:0] sbt_former_tgt_s4[0:SBT_LANES-1];
  reg [SBT_BE_PKTS*SBT_BE_LEN_W-1:0] sbt_former_len_s4;
  reg [SBT_BE_PKTS-1:0] sbt_former_pvalid_s4;
  reg [SBT_LANES-1:0] sbt_former_aligned_s4;
  reg [SBT_BE_LEN_W-1:0] sbt_former_map_len;
  reg [SBT_MAP_W-1:0] sbt_former_map_bits;
  // A partial map holds at most 31 bits, so its top bit is never sent.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SBT_MAP_W-1:0] sbt_former_pmap_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SBT_LN_W-1:0] sbt_former_slot;
  reg [SBT_ADDR_W-1:0] sbt_former_point_value;
  reg [SBT_BE_ALEN_W-1:0] sbt_former_point_len;
  reg [SBT_ADDR_W-1:0] sbt_former_target_value;
  reg [SBT_BE_ALEN_W-1:0] sbt_former_target_len;
  reg [4:0] sbt_former_pmap_count;
  reg [2:0] sbt_former_barrier;
  reg [3:0] sbt_former_reason;
  reg [1:0] sbt_former_tgt;
  reg [SBT_JCNT_W-1:0] sbt_former_jcnt;
  reg [TAIL_W-1:0] sbt_former_tail;
  reg [BAR_W-1:0] sbt_former_trap_tail;
  reg [SBT_ADDR_W-1:0] sbt_former_point_bytes;
  reg [3:0] sbt_former_point_head;  // length minus 1, then form
  reg [SBT_CAUSE_W-1:0] sbt_former_cause;
  integer s;

  always @(*) begin
    if (cfg_bmap <= 6'd4) sbt_former_map_len = 6'd1;
    else if (cfg_bmap <= 6'd12) sbt_former_map_len = 6'd2;
    else if (cfg_bmap <= 6'd20) sbt_former_map_len = 6'd3;
    else if (cfg_bmap <= 6'd28) sbt_former_map_len = 6'd4;
    else sbt_former_map_len = 6'd5;

    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_former_slot = entry_slots_s4[s*SBT_LN_W+:SBT_LN_W];
      sbt_former_pmap_count = sbt_former_slot[SBT_LN_PMAP_COUNT+:5];
      sbt_former_barrier = sbt_former_slot[SBT_LN_BARRIER+:3];
      sbt_former_reason = sbt_former_slot[SBT_LN_REASON+:4];
      sbt_former_tgt = sbt_former_slot[SBT_LN_TGT+:2];
      sbt_former_jcnt = sbt_former_slot[SBT_LN_JCNT+:SBT_JCNT_W];
      sbt_former_point_value = op_value_s4[(s*2+SBT_BE_OP_POINT)*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_former_point_len = op_length_s4[(s*2+SBT_BE_OP_POINT)*SBT_BE_ALEN_W+:SBT_BE_ALEN_W];
      sbt_former_target_value = op_value_s4[(s*2+SBT_BE_OP_TARGET)*SBT_ADDR_W+:SBT_ADDR_W];
      sbt_former_target_len = op_length_s4[(s*2+SBT_BE_OP_TARGET)*SBT_BE_ALEN_W+:SBT_BE_ALEN_W];

      // Partial map
      sbt_former_pmap_bits =
          low_bits(sbt_former_slot[SBT_LN_PMAP_BITS+:SBT_MAP_W], {1'b0, sbt_former_pmap_count});
      sbt_former_pmap_s4[s] = {
        sbt_former_pmap_bits[30:7],
        sbt_former_pmap_bits[6:4],
        sbt_former_pmap_count,
        sbt_former_pmap_bits[3:0],
        SBT_PKT_PMAP
      };
      if (sbt_former_pmap_count <= 5'd7)
        sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_PMAP)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd2;
      else if (sbt_former_pmap_count <= 5'd15)
        sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_PMAP)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd3;
      else if (sbt_former_pmap_count <= 5'd23)
        sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_PMAP)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd4;
      else sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_PMAP)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd5;

      // Jump count
      if (sbt_former_jcnt != 16'd0 && sbt_former_jcnt <= SBT_BE_JCNT_SHORT) begin
        sbt_former_jcnt_s4[s] = {16'h0000, sbt_former_jcnt[3:0], SBT_PKT_JCOUNT};
        sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_JCNT)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd1;
      end else begin
        sbt_former_jcnt_s4[s] = {sbt_former_jcnt, 4'h0, SBT_PKT_JCOUNT};
        sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_JCNT)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd3;
      end

      // Barrier
      sbt_former_tail = sync_tail(
        (sbt_former_barrier == SBT_BAR_TRAP) ? sbt_former_slot[SBT_LN_TARGET+:SBT_ADDR_W] :
                                                 sbt_former_slot[SBT_LN_POINT+:SBT_ADDR_W],
        sbt_former_slot[SBT_LN_PRIV+:SBT_PRIV_W],
        sbt_former_slot[SBT_LN_CONTEXT+:SBT_CTX_W],
        entry_time_s4,
        cfg_sync_config,
        cfg_va_code
      );
      sbt_former_cause = sbt_former_slot[SBT_LN_CAUSE+:SBT_CAUSE_W];
      sbt_former_point_bytes = low_bytes(sbt_former_point_value, sbt_former_point_len);
      sbt_former_point_head = {sbt_former_point_len[2:0] - 3'd1, op_form_s4[s*2+SBT_BE_OP_POINT]};
      sbt_former_trap_tail = shift_bytes({{(BAR_W - TAIL_W - 16) {1'b0}}, sbt_former_tail,
                                          16'h0000}, sbt_former_point_len);
      sbt_former_aligned_s4[s] = 1'b0;
      case (sbt_former_barrier)
        SBT_BAR_SYNC: begin
          sbt_former_bar_s4[s] = {
            {(BAR_W - TAIL_W - 8) {1'b0}}, sbt_former_tail, sbt_former_reason, SBT_PKT_SYNC
          };
          sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_BAR)*SBT_BE_LEN_W+:SBT_BE_LEN_W] =
              SBT_BE_SYNC_FIXED[SBT_BE_LEN_W-1:0] + {2'b00, sbt_former_abytes};
          sbt_former_aligned_s4[s] = (sbt_former_reason >= SBT_REASON_ENABLE) && (sbt_former_reason <= SBT_REASON_RESTART);
        end
        SBT_BAR_TRAP: begin
          sbt_former_bar_s4[s] = sbt_former_trap_tail |
              {{(BAR_W - SBT_ADDR_W - 16) {1'b0}}, sbt_former_point_bytes, 1'b0, sbt_former_cause,
               sbt_former_point_head, SBT_PKT_TRAP};
          sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_BAR)*SBT_BE_LEN_W+:SBT_BE_LEN_W] =
              SBT_BE_TRAP_FIXED[SBT_BE_LEN_W-1:0] + {2'b00, sbt_former_abytes} + {2'b00, sbt_former_point_len};
        end
        default: begin
          sbt_former_bar_s4[s] = {
            {(BAR_W - SBT_ADDR_W - 8) {1'b0}},
            sbt_former_point_bytes,
            sbt_former_point_head,
            (sbt_former_barrier == SBT_BAR_OVF) ? SBT_PKT_OVF : SBT_PKT_STOP
          };
          sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_BAR)*SBT_BE_LEN_W+:SBT_BE_LEN_W] =
              6'd1 + {2'b00, sbt_former_point_len};
        end
      endcase

      // Full map
      sbt_former_map_bits = low_bits(sbt_former_slot[SBT_LN_MAP_BITS+:SBT_MAP_W], cfg_bmap);
      sbt_former_map_s4[s] = {4'h0, sbt_former_map_bits, SBT_PKT_MAP};
      sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_MAP)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = sbt_former_map_len;

      // Target, a cache hit or an address
      if (sbt_former_tgt == SBT_TGT_INDIRECT && slot_hit_s4[s]) begin
        sbt_former_tgt_s4[s] = {
          64'h0, slot_index_s4[s*SBT_BE_JTC_IDX_W+:SBT_BE_JTC_IDX_W], SBT_PKT_JTC
        };
        sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_TGT)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd1;
      end else begin
        sbt_former_tgt_s4[s] = {
          low_bytes(sbt_former_target_value, sbt_former_target_len),
          sbt_former_target_len[2:0] - 3'd1,
          op_form_s4[s*2+SBT_BE_OP_TARGET],
          SBT_PKT_ADDR
        };
        sbt_former_len_s4[(s*SBT_BE_KINDS+SBT_BE_KIND_TGT)*SBT_BE_LEN_W+:SBT_BE_LEN_W] = 6'd1 + {2'b00, sbt_former_target_len};
      end

      // Which candidates are sent
      sbt_former_pvalid_s4[s*SBT_BE_KINDS+SBT_BE_KIND_PMAP] = sbt_former_slot[SBT_LN_VALID] && sbt_former_slot[SBT_LN_PMAP_VALID];
      sbt_former_pvalid_s4[s*SBT_BE_KINDS+SBT_BE_KIND_JCNT] = sbt_former_slot[SBT_LN_VALID] && sbt_former_slot[SBT_LN_JCNT_VALID];
      sbt_former_pvalid_s4[s*SBT_BE_KINDS+SBT_BE_KIND_BAR] = sbt_former_slot[SBT_LN_VALID] && (sbt_former_barrier != SBT_BAR_NONE);
      sbt_former_pvalid_s4[s*SBT_BE_KINDS+SBT_BE_KIND_MAP] = sbt_former_slot[SBT_LN_VALID] && sbt_former_slot[SBT_LN_MAP_VALID];
      sbt_former_pvalid_s4[s*SBT_BE_KINDS+SBT_BE_KIND_TGT] = sbt_former_slot[SBT_LN_VALID] &&
          (sbt_former_tgt == SBT_TGT_ADDR || sbt_former_tgt == SBT_TGT_INDIRECT);
    end
  end

  // Order of each candidate, counted per slot to keep the adder chain short
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_base_s4[0:SBT_LANES];
  reg [SBT_BE_PKTS*SBT_BE_PKT_IDX_W-1:0] sbt_former_order_s4;
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_within;
  integer k;

  always @(*) begin
    sbt_former_base_s4[0] = {SBT_BE_PKT_IDX_W{1'b0}};
    for (s = 0; s < SBT_LANES; s = s + 1) begin
      sbt_former_within = {SBT_BE_PKT_IDX_W{1'b0}};
      for (k = 0; k < SBT_BE_KINDS; k = k + 1) begin
        sbt_former_order_s4[(s*SBT_BE_KINDS+k)*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] = sbt_former_base_s4[s] + sbt_former_within;
        sbt_former_within = sbt_former_within + {4'd0, sbt_former_pvalid_s4[s*SBT_BE_KINDS+k]};
      end
      sbt_former_base_s4[s+1] = sbt_former_base_s4[s] + sbt_former_within;
    end
  end

  // ENTRY HELD FOR THE FORMER
  reg sbt_former_valid_s5;
  reg sbt_former_flush_s5;
  reg [SBT_BE_PKTS-1:0] sbt_former_pvalid_s5;
  reg [SBT_BE_PKTS*SBT_BE_LEN_W-1:0] sbt_former_len_s5;
  reg [SBT_BE_PKTS*SBT_BE_PKT_IDX_W-1:0] sbt_former_order_s5;
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_total_s5;
  reg [SBT_LANES-1:0] sbt_former_aligned_s5;
  reg [SBT_BE_PMAP_BYTES*8-1:0] sbt_former_pmap_s5[0:SBT_LANES-1];
  reg [SBT_BE_JCNT_BYTES*8-1:0] sbt_former_jcnt_s5[0:SBT_LANES-1];
  reg [BAR_W-1:0] sbt_former_bar_s5[0:SBT_LANES-1];
  reg [SBT_BE_MAP_BYTES*8-1:0] sbt_former_map_s5[0:SBT_LANES-1];
  reg [SBT_BE_TGT_BYTES*8-1:0] sbt_former_tgt_s5[0:SBT_LANES-1];

  // Next packet in order and the slice of it already sent
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_next_q;
  reg [1:0] sbt_former_slice_q;

  // PICK UP TO THREE PACKETS
  reg [SBT_BE_PKTS-1:0] sbt_former_pick[0:SBT_BE_PIECES-1];
  reg [SBT_BE_LEN_W-1:0] sbt_former_plen[0:SBT_BE_PIECES-1];
  reg [SBT_BE_PIECES-1:0] sbt_former_palign;
  reg [BAR_W-1:0] sbt_former_head;
  reg [SBT_BE_BEAT_W-1:0] sbt_former_piece[1:SBT_BE_PIECES-1];
  reg [BAR_W-1:0] sbt_former_cand;
  reg [SBT_BE_PKT_IDX_W-1:0] sbt_former_want;
  integer p;
  integer c;

  always @(*) begin
    sbt_former_head   = {BAR_W{1'b0}};
    sbt_former_palign = {SBT_BE_PIECES{1'b0}};
    for (p = 0; p < SBT_BE_PIECES; p = p + 1) begin
      sbt_former_want = sbt_former_next_q + p[SBT_BE_PKT_IDX_W-1:0];
      sbt_former_plen[p] = {SBT_BE_LEN_W{1'b0}};
      if (p > 0) sbt_former_piece[p] = {SBT_BE_BEAT_W{1'b0}};
      for (c = 0; c < SBT_BE_PKTS; c = c + 1) begin
        sbt_former_pick[p][c] = sbt_former_pvalid_s5[c] &&
            (sbt_former_order_s5[c*SBT_BE_PKT_IDX_W+:SBT_BE_PKT_IDX_W] == sbt_former_want);
        case (c % SBT_BE_KINDS)
          SBT_BE_KIND_PMAP:
          sbt_former_cand = {
            {(BAR_W - SBT_BE_PMAP_BYTES * 8) {1'b0}}, sbt_former_pmap_s5[c/SBT_BE_KINDS]
          };
          SBT_BE_KIND_JCNT:
          sbt_former_cand = {
            {(BAR_W - SBT_BE_JCNT_BYTES * 8) {1'b0}}, sbt_former_jcnt_s5[c/SBT_BE_KINDS]
          };
          SBT_BE_KIND_BAR: sbt_former_cand = sbt_former_bar_s5[c/SBT_BE_KINDS];
          SBT_BE_KIND_MAP:
          sbt_former_cand = {
            {(BAR_W - SBT_BE_MAP_BYTES * 8) {1'b0}}, sbt_former_map_s5[c/SBT_BE_KINDS]
          };
          default:
          sbt_former_cand = {
            {(BAR_W - SBT_BE_TGT_BYTES * 8) {1'b0}}, sbt_former_tgt_s5[c/SBT_BE_KINDS]
          };
        endcase
        if (sbt_former_pick[p][c]) begin
          sbt_former_plen[p] = sbt_former_plen[p] | sbt_former_len_s5[c*SBT_BE_LEN_W+:SBT_BE_LEN_W];
          if (p == 0) sbt_former_head = sbt_former_head | sbt_former_cand;
          else sbt_former_piece[p] = sbt_former_piece[p] | sbt_former_cand[SBT_BE_BEAT_W-1:0];
          if (c % SBT_BE_KINDS == SBT_BE_KIND_BAR && sbt_former_aligned_s5[c/SBT_BE_KINDS]) begin
            sbt_former_palign[p] = 1'b1;
          end
        end
      end
    end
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
  wire [SBT_BE_PKT_IDX_W-1:0] sbt_former_next = sbt_former_next_q + {4'd0, sbt_former_have0 && sbt_former_done0} +
      {4'd0, sbt_former_fit1} + {4'd0, sbt_former_fit2};
  wire sbt_former_finish = sbt_former_next == sbt_former_total_s5;
  wire sbt_former_emit = sbt_former_have0 || (sbt_former_finish && sbt_former_flush_s5);
  wire sbt_former_step = sbt_former_valid_s5 && (!sbt_former_emit || !sbt_former_skid_valid);

  // BEAT DATA
  reg [SBT_BE_BEAT_W-1:0] sbt_former_slice;
  wire [SBT_BE_BEAT_W-1:0] sbt_former_place1;
  wire [SBT_BE_BEAT_W-1:0] sbt_former_place2;

  always @(*) begin
    case (sbt_former_slice_q)
      2'd1: sbt_former_slice = sbt_former_head[SBT_BE_BEAT_W+:SBT_BE_BEAT_W];
      2'd2:
      sbt_former_slice = {
        {(SBT_BE_BEAT_W * 3 - BAR_W) {1'b0}}, sbt_former_head[BAR_W-1:SBT_BE_BEAT_W*2]
      };
      default: sbt_former_slice = sbt_former_head[SBT_BE_BEAT_W-1:0];
    endcase
  end

  assign sbt_former_place1 = place_bytes(sbt_former_piece[1], sbt_former_rest0[3:0]);
  assign sbt_former_place2 = place_bytes(sbt_former_piece[2], sbt_former_end1[3:0]);

  wire [BEAT_INFO_W-1:0] sbt_former_beat = {
    sbt_former_slice | (sbt_former_fit1 ? sbt_former_place1 : {SBT_BE_BEAT_W{1'b0}}) |
        (sbt_former_fit2 ? sbt_former_place2 : {SBT_BE_BEAT_W{1'b0}}),
    sbt_former_take0 +
        (sbt_former_fit1 ? sbt_former_plen[1][SBT_BE_BEAT_CNT_W-1:0] : {SBT_BE_BEAT_CNT_W{1'b0}}) +
        (sbt_former_fit2 ? sbt_former_plen[2][SBT_BE_BEAT_CNT_W-1:0] : {SBT_BE_BEAT_CNT_W{1'b0}}),
    sbt_former_have0 && sbt_former_palign[0] && (sbt_former_slice_q == 2'd0),
    sbt_former_finish && sbt_former_flush_s5
  };

  // REGISTERS
  assign former_ready = !sbt_former_valid_s5 || (sbt_former_step && sbt_former_finish);
  assign former_idle  = !sbt_former_valid_s5 && !beat_valid && !sbt_former_skid_valid;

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
      if (entry_load_s4) begin
        sbt_former_valid_s5 <= 1'b1;
        sbt_former_next_q   <= {SBT_BE_PKT_IDX_W{1'b0}};
        sbt_former_slice_q  <= 2'd0;
      end else if (sbt_former_step) begin
        if (sbt_former_finish) begin
          sbt_former_valid_s5 <= 1'b0;
        end
        if (sbt_former_have0 && !sbt_former_done0) begin
          sbt_former_slice_q <= sbt_former_slice_q + 2'd1;
        end else begin
          sbt_former_slice_q <= 2'd0;
          sbt_former_next_q  <= sbt_former_next;
        end
      end
    end
  end

  always @(posedge clk_core) begin
    if (entry_load_s4) begin
      sbt_former_flush_s5 <= entry_flush_s4;
      sbt_former_pvalid_s5 <= sbt_former_pvalid_s4;
      sbt_former_len_s5 <= sbt_former_len_s4;
      sbt_former_order_s5 <= sbt_former_order_s4;
      sbt_former_total_s5 <= sbt_former_base_s4[SBT_LANES];
      sbt_former_aligned_s5 <= sbt_former_aligned_s4;
      for (s = 0; s < SBT_LANES; s = s + 1) begin
        sbt_former_pmap_s5[s] <= sbt_former_pmap_s4[s];
        sbt_former_jcnt_s5[s] <= sbt_former_jcnt_s4[s];
        sbt_former_bar_s5[s]  <= sbt_former_bar_s4[s];
        sbt_former_map_s5[s]  <= sbt_former_map_s4[s];
        sbt_former_tgt_s5[s]  <= sbt_former_tgt_s4[s];
      end
    end
  end

  // OUTPUT AND SKID
  // The second register takes a beat while the packer holds the first, so
  // the former never waits on the packer's ready in the same cycle.
  wire sbt_former_push = sbt_former_step && sbt_former_emit;
  wire sbt_former_out_open = !beat_valid || beat_ready;
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      beat_valid <= 1'b0;
      sbt_former_skid_valid <= 1'b0;
    end else if (be_clear) begin
      beat_valid <= 1'b0;
      sbt_former_skid_valid <= 1'b0;
    end else if (sbt_former_out_open) begin
      beat_valid <= sbt_former_skid_valid || sbt_former_push;
      sbt_former_skid_valid <= 1'b0;
    end else if (sbt_former_push) begin
      sbt_former_skid_valid <= 1'b1;
    end
  end

  always @(posedge clk_core) begin
    if (sbt_former_out_open) begin
      {beat_data, beat_count, beat_align, beat_flush} <= sbt_former_skid_valid ? sbt_former_skid : sbt_former_beat;
    end
    if (sbt_former_push) sbt_former_skid <= sbt_former_beat;
  end

endmodule
