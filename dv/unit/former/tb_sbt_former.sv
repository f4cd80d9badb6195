`timescale 1ns / 1ps

module tb_sbt_former;

  // Entry and payload layouts are the shared contract, so they come from the
  // include file. Packet bytes below are written from the packet format.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_BYTES = 16;
  localparam OPS = 2;
  localparam logic [2:0] BAR_NONE = 3'd0;
  localparam logic [2:0] BAR_SYNC = 3'd1;
  localparam logic [2:0] BAR_TRAP = 3'd2;
  localparam logic [2:0] BAR_STOP = 3'd3;
  localparam logic [2:0] BAR_OVF = 3'd4;
  localparam logic [1:0] TGT_NONE = 2'd0;
  localparam logic [1:0] TGT_ADDR = 2'd1;
  localparam logic [1:0] TGT_INDIRECT = 2'd2;
  localparam logic [1:0] TGT_REF = 2'd3;

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic be_clear = 1'b0;
  logic [1:0] cfg_va_code = 2'd3;
  logic [5:0] cfg_bmap = 6'd32;
  logic [15:0] cfg_sync_config = '0;
  logic pass_load = 1'b0;
  logic pass_first = 1'b0;
  logic pass_last = 1'b0;
  logic pass_flush = 1'b0;
  logic [3:0] pass_lanes = '0;
  logic [SBT_LANES*SBT_ML_W-1:0] pass_ctrl = '0;
  logic [31:0] pass_map = '0;
  logic [4:0] pass_map_count = '0;
  logic [OPS-1:0] pass_op_valid = '0;
  logic [OPS*2-1:0] pass_op_lane = '0;
  logic [OPS*64-1:0] pass_op_value = '0;
  logic [OPS*4-1:0] pass_op_length = '0;
  logic [OPS-1:0] pass_op_form = '0;
  logic [OPS-1:0] pass_op_hit = '0;
  logic [OPS*4-1:0] pass_op_index = '0;
  logic [SBT_BP_W-1:0] pass_payload = '0;
  wire former_ready;
  wire beat_valid;
  wire [127:0] beat_data;
  wire [4:0] beat_count;
  wire beat_align;
  wire beat_flush;
  logic beat_ready = 1'b0;
  wire former_idle;
  logic [7:0] cfg_data_config = '0;
  logic [2:0] dp_valid = '0;
  logic [3*SBT_DP_W-1:0] dp_head = '0;
  wire [1:0] dp_take;

  always #1 clk_core = ~clk_core;

  sbt_former dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .be_clear(be_clear),
      .cfg_va_code(cfg_va_code),
      .cfg_bmap(cfg_bmap),
      .cfg_sync_config(cfg_sync_config),
      .cfg_data_config(cfg_data_config),
      .pass_load(pass_load),
      .pass_first(pass_first),
      .pass_last(pass_last),
      .pass_flush(pass_flush),
      .pass_lanes(pass_lanes),
      .pass_ctrl(pass_ctrl),
      .pass_map(pass_map),
      .pass_map_count(pass_map_count),
      .pass_op_valid(pass_op_valid),
      .pass_op_lane(pass_op_lane),
      .pass_op_value(pass_op_value),
      .pass_op_length(pass_op_length),
      .pass_op_form(pass_op_form),
      .pass_op_hit(pass_op_hit),
      .pass_op_index(pass_op_index),
      .pass_payload(pass_payload),
      .former_ready(former_ready),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .beat_count(beat_count),
      .beat_align(beat_align),
      .beat_flush(beat_flush),
      .beat_ready(beat_ready),
      .dp_valid(dp_valid),
      .dp_head(dp_head),
      .dp_take(dp_take),
      .former_idle(former_idle)
  );

  // STIMULUS TYPES
  typedef struct {
    bit present;
    bit bit_en;
    bit value;
    logic [2:0] barrier;
    logic [1:0] tgt;
    logic [63:0] op_value;  // trimmed value, bytes past op_len hold junk
    int op_len;
    bit op_form;
    bit op_hit;
    logic [3:0] op_index;
    logic [63:0] addr;  // SYNC address or TRAP handler
    logic [63:0] stamp;
    logic [31:0] context_id;
    logic [15:0] jcnt;
    logic [6:0] cause;
    logic [3:0] reason;
    logic [1:0] priv;
  } lane_t;

  typedef struct {
    bit first;
    bit last;
    bit flush;
    logic [3:0] lanes;
    logic [SBT_LANES*SBT_ML_W-1:0] ctrl;
    logic [31:0] map;
    logic [4:0] map_count;
    logic [OPS-1:0] op_valid;
    logic [OPS*2-1:0] op_lane;
    logic [OPS*64-1:0] op_value;
    logic [OPS*4-1:0] op_length;
    logic [OPS-1:0] op_form;
    logic [OPS-1:0] op_hit;
    logic [OPS*4-1:0] op_index;
    logic [SBT_BP_W-1:0] payload;
  } pass_t;

  typedef struct {
    int offset;
    bit strict;  // the entry's last pass has packets, so its last beat flushes
  } flush_mark_t;

  pass_t pass_q[$];
  int pass_beats_total;
  int pass_count;

  // REFERENCE STREAM
  byte unsigned exp_bytes[$];
  bit exp_start[$];  // a packet starts at this byte
  bit exp_aligned[$];  // an aligned SYNC starts at this byte
  flush_mark_t flush_q[$];
  int lens_of_pass[$];  // packet lengths of the entry or pass being built
  bit aligned_of_pass[$];
  int lane_of_packet[$];
  int lane_now;

  int va_bits;
  bit data_mode;
  int unsigned longest_data_traps;
  int addr_bytes;
  int bmap;
  logic [31:0] open_bits;  // front-end map state across entries
  int open_count;
  int unsigned errors;
  int unsigned packets_sent;
  int unsigned kind_seen[16];
  int unsigned maps_at_bmap[33];  // full MAP packets by BMAP
  int unsigned aligned_seen;
  int unsigned longest_traps;
  int unsigned later_maps;
  int unsigned multi_pass_entries;
  int unsigned sliced_beats;
  int unsigned flush_beats;
  int unsigned empty_flush_beats;
  int unsigned stall_cycles;
  int unsigned beats_checked;
  longint unsigned bytes_checked;

  function automatic logic [63:0] canonical(input logic [63:0] value, input int bits);
    logic [63:0] mask;
    if (bits >= 64) return value;
    mask = (64'd1 << bits) - 64'd1;
    return value[bits-1] ? (value | ~mask) : (value & mask);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // An address of the canonical range, often near one end of a half
  function automatic logic [63:0] random_address();
    logic [63:0] value = random64();
    int pick = $urandom_range(3);
    case (pick)
      0: value = value & 64'h0000_0000_ffff_ffff;
      1: value = ~(value & 64'h0000_0000_00ff_ffff);
      default: ;
    endcase
    return canonical(value, va_bits);
  endfunction

  function automatic void put_packet(input byte unsigned packet[$], input bit aligned);
    for (int i = 0; i < packet.size(); i++) begin
      exp_bytes.push_back(packet[i]);
      exp_start.push_back(i == 0);
      exp_aligned.push_back(aligned && i == 0);
    end
    lens_of_pass.push_back(packet.size());
    aligned_of_pass.push_back(aligned);
    lane_of_packet.push_back(lane_now);
    kind_seen[packet[0][3:0]]++;
    if (aligned) aligned_seen++;
    packets_sent++;
  endfunction

  // PACKETS FROM THE PACKET FORMAT
  function automatic void put_map(input logic [31:0] bits);
    byte unsigned packet[$];
    int extra = (bmap + 3) / 8;  // ceil((BMAP-4)/8)
    logic [31:0] upper = bits >> 4;
    packet.push_back({bits[3:0], 4'h1});
    for (int i = 0; i < extra; i++) packet.push_back(upper[i*8+:8]);
    put_packet(packet, 1'b0);
    maps_at_bmap[bmap]++;
  endfunction

  function automatic void put_pmap(input logic [31:0] bits, input int count);
    byte unsigned packet[$];
    logic [31:0] upper = bits >> 7;
    packet.push_back({bits[3:0], 4'h2});
    packet.push_back({bits[6:4], 5'(count)});
    for (int i = 0; i < count / 8; i++) packet.push_back(upper[i*8+:8]);
    put_packet(packet, 1'b0);
  endfunction

  function automatic void put_jcount(input logic [15:0] count);
    byte unsigned packet[$];
    if (count <= 15) packet.push_back({count[3:0], 4'h9});
    else begin
      packet.push_back(8'h09);
      packet.push_back(count[7:0]);
      packet.push_back(count[15:8]);
    end
    put_packet(packet, 1'b0);
  endfunction

  function automatic void put_address(input logic [3:0] kind, input lane_t lane);
    byte unsigned packet[$];
    packet.push_back({3'(lane.op_len - 1), lane.op_form, kind});
    for (int i = 0; i < lane.op_len; i++) packet.push_back(lane.op_value[i*8+:8]);
    put_packet(packet, 1'b0);
  endfunction

  function automatic void put_contents(inout byte unsigned packet[$], input lane_t lane);
    packet.push_back(cfg_sync_config[7:0]);
    packet.push_back(cfg_sync_config[15:8]);
    if (data_mode) packet.push_back(cfg_data_config);
    packet.push_back({6'd0, lane.priv});
    for (int i = 0; i < addr_bytes; i++) packet.push_back(lane.addr[i*8+:8]);
    for (int i = 0; i < 4; i++) packet.push_back(lane.context_id[i*8+:8]);
    for (int i = 0; i < 8; i++) packet.push_back(lane.stamp[i*8+:8]);
  endfunction

  function automatic void put_barrier(input lane_t lane);
    byte unsigned packet[$];
    case (lane.barrier)
      BAR_SYNC: begin
        packet.push_back({lane.reason, 4'h5});
        put_contents(packet, lane);
        put_packet(packet, lane.reason >= 1 && lane.reason <= 5);
      end
      BAR_TRAP: begin
        packet.push_back({3'(lane.op_len - 1), lane.op_form, 4'h6});
        packet.push_back({1'b0, lane.cause});
        for (int i = 0; i < lane.op_len; i++) packet.push_back(lane.op_value[i*8+:8]);
        put_contents(packet, lane);
        if (packet.size() == 33) longest_traps++;
        if (packet.size() == 34) longest_data_traps++;
        put_packet(packet, 1'b0);
      end
      BAR_STOP: put_address(4'h8, lane);
      default:  put_address(4'h7, lane);
    endcase
  endfunction

  // Beats a pass needs: up to three packets and 16 bytes a beat, only the
  // head packet sliced, an aligned SYNC at the start of a beat
  function automatic int beats_needed();
    int beats = 0;
    int i = 0;
    while (i < lens_of_pass.size()) begin
      int fill = lens_of_pass[i];
      int held = 1;
      while (fill > BEAT_BYTES) begin
        beats++;
        fill -= BEAT_BYTES;
      end
      i++;
      while (i < lens_of_pass.size() && held < 3 && !aligned_of_pass[i] &&
             fill + lens_of_pass[i] <= BEAT_BYTES) begin
        fill += lens_of_pass[i];
        held++;
        i++;
      end
      beats++;
    end
    return beats;
  endfunction

  // ENTRY BUILDER
  // Models the front end's map, writes the reference packets of every lane,
  // and splits the lanes into passes of at most two ops and one barrier.
  function automatic int lane_ops(input lane_t lane);
    int ops = 0;
    if (lane.barrier == BAR_TRAP || lane.barrier == BAR_STOP || lane.barrier == BAR_OVF) ops++;
    if (lane.tgt == TGT_ADDR || lane.tgt == TGT_INDIRECT) ops++;
    return ops;
  endfunction

  function automatic void build_entry(input lane_t lanes[4], input bit flush,
                                      input int split_percent, input bit junk_flush);
    int pass_of[4];
    int passes = 0;
    int ops = 0;
    int bars = 0;
    bit first_map_seen = 1'b0;
    logic [31:0] entry_map = $urandom;
    logic [4:0] entry_count = 5'($urandom);
    logic [SBT_ML_W-1:0] ctrl[4];
    int entry_lens[$];
    bit entry_aligned[$];
    int last_pass_packets = 0;

    // Split
    for (int l = 0; l < 4; l++) begin
      bit split = $urandom_range(99) < split_percent;
      int lane_bars = int'(lanes[l].barrier != BAR_NONE);
      pass_of[l] = -1;
      if (!lanes[l].present && $urandom_range(3) != 0) continue;
      if (passes == 0 || ops + lane_ops(lanes[l]) > 2 || bars + lane_bars > 1 || split) begin
        passes++;
        ops  = 0;
        bars = 0;
      end
      pass_of[l] = passes - 1;
      ops += lane_ops(lanes[l]);
      bars += lane_bars;
    end
    if (passes == 0) passes = 1;
    if (passes > 1) multi_pass_entries++;

    // Packets in lane order
    lens_of_pass.delete();
    aligned_of_pass.delete();
    lane_of_packet.delete();
    for (int l = 0; l < 4; l++) begin
      lane_t lane = lanes[l];
      lane_now = l;
      ctrl[l]  = '0;
      if (!lane.present) begin
        // Junk in a lane that no pass holds
        if (pass_of[l] < 0) ctrl[l] = SBT_ML_W'($urandom);
        continue;
      end
      ctrl[l][SBT_ML_BIT] = lane.bit_en;
      ctrl[l][SBT_ML_VALUE] = lane.bit_en ? lane.value : 1'($urandom);
      ctrl[l][SBT_ML_BARRIER+:3] = lane.barrier;
      ctrl[l][SBT_ML_TGT+:2] = lane.tgt;
      ctrl[l][SBT_ML_TSEL] = 1'($urandom);

      // PMAP, JCOUNT and barrier
      if (lane.barrier != BAR_NONE) begin
        if (open_count > 0) begin
          if (!first_map_seen) begin
            entry_map = open_bits | ($urandom << open_count);
            entry_count = 5'(open_count);
            first_map_seen = 1'b1;
          end else later_maps++;
          put_pmap(open_bits, open_count);
          ctrl[l][SBT_ML_PMAP] = 1'b1;
          open_bits = '0;
          open_count = 0;
        end
        if (lane.jcnt != 0) put_jcount(lane.jcnt);
        put_barrier(lane);
      end

      // Map bit and MAP
      if (lane.bit_en) begin
        open_bits[open_count] = lane.value;
        open_count++;
        if (open_count == bmap) begin
          if (!first_map_seen) begin
            entry_map = open_bits | (bmap < 32 ? $urandom << bmap : 32'd0);
            first_map_seen = 1'b1;
          end else later_maps++;
          put_map(open_bits);
          ctrl[l][SBT_ML_MAP] = 1'b1;
          open_bits = '0;
          open_count = 0;
        end
      end

      // Target
      if (lane.tgt == TGT_INDIRECT && lane.op_hit) begin
        byte unsigned packet[$];
        packet.push_back({lane.op_index, 4'h4});
        put_packet(packet, 1'b0);
      end else if (lane.tgt == TGT_ADDR || lane.tgt == TGT_INDIRECT) begin
        put_address(4'h3, lane);
      end
    end
    entry_lens = lens_of_pass;
    entry_aligned = aligned_of_pass;

    // Passes
    for (int p = 0; p < passes; p++) begin
      pass_t pass;
      int op_slot = 0;
      bit swap = 1'($urandom);
      pass.first = p == 0;
      pass.last = p == passes - 1;
      pass.flush = flush && (pass.last || junk_flush);
      pass.lanes = '0;
      pass.ctrl = {ctrl[3], ctrl[2], ctrl[1], ctrl[0]};
      pass.map = entry_map;
      pass.map_count = entry_count;
      pass.op_valid = '0;
      pass.op_lane = 4'($urandom);
      pass.op_value = {random64(), random64()};
      pass.op_length = 8'($urandom);
      pass.op_form = 2'($urandom);
      pass.op_hit = 2'($urandom);
      pass.op_index = 8'($urandom);
      pass.payload = SBT_BP_W'({$urandom, random64(), random64(), random64()});
      for (int l = 0; l < 4; l++) begin
        lane_t lane = lanes[l];
        int slot;
        if (pass_of[l] != p) continue;
        pass.lanes[l] = 1'b1;
        if (lane.barrier != BAR_NONE) begin
          pass.payload[SBT_BP_ADDR+:64] = lane.addr;
          pass.payload[SBT_BP_TIME+:64] = lane.stamp;
          pass.payload[SBT_BP_CONTEXT+:32] = lane.context_id;
          pass.payload[SBT_BP_JCNT+:16] = lane.jcnt;
          pass.payload[SBT_BP_CAUSE+:7] = lane.cause;
          pass.payload[SBT_BP_REASON+:4] = lane.reason;
          pass.payload[SBT_BP_PRIV+:2] = lane.priv;
        end
        if (lane_ops(lane) != 0) begin
          slot = swap ? 1 - op_slot : op_slot;
          op_slot++;
          pass.op_valid[slot] = 1'b1;
          pass.op_lane[slot*2+:2] = 2'(l);
          pass.op_value[slot*64+:64] = lane.op_value;
          pass.op_length[slot*4+:4] = 4'(lane.op_len);
          pass.op_form[slot] = lane.op_form;
          pass.op_hit[slot] = lane.op_hit;
          pass.op_index[slot*4+:4] = lane.op_index;
        end
      end

      lens_of_pass.delete();
      aligned_of_pass.delete();
      foreach (entry_lens[i]) begin
        if (pass_of[lane_of_packet[i]] == p) begin
          lens_of_pass.push_back(entry_lens[i]);
          aligned_of_pass.push_back(entry_aligned[i]);
        end
      end
      if (pass.last) last_pass_packets = lens_of_pass.size();
      pass_beats_total += (lens_of_pass.size() == 0) ? 1 : beats_needed();
      pass_q.push_back(pass);
      pass_count++;
    end

    if (flush) begin
      flush_mark_t mark;
      mark.offset = exp_bytes.size();
      mark.strict = last_pass_packets != 0;
      flush_q.push_back(mark);
    end
  endfunction

  // RANDOM LANES
  function automatic lane_t random_lane(input int barrier_percent);
    lane_t lane;
    int pick;
    lane.present = $urandom_range(99) < 85;
    lane.bit_en = 1'b0;
    lane.value = 1'($urandom);
    lane.barrier = BAR_NONE;
    lane.tgt = TGT_NONE;
    lane.op_len = $urandom_range(3) == 0 ? 8 : $urandom_range(8, 1);
    lane.op_value = random64();
    lane.op_form = 1'($urandom);
    lane.op_hit = 1'($urandom);
    lane.op_index = 4'($urandom);
    lane.addr = random_address();
    lane.stamp = random64();
    lane.context_id = $urandom;
    pick = $urandom_range(9);
    lane.jcnt = pick < 5 ? 16'd0 :
        pick < 8 ? 16'($urandom_range(15, 1)) : 16'($urandom_range(65535, 16));
    lane.cause = 7'($urandom);
    lane.reason = 4'($urandom_range(6, 1));
    lane.priv = 2'($urandom);
    if (!lane.present) return lane;

    if ($urandom_range(99) < barrier_percent) begin
      pick = $urandom_range(9);
      lane.barrier = pick < 4 ? BAR_SYNC : pick < 7 ? BAR_TRAP : pick < 8 ? BAR_STOP : BAR_OVF;
    end
    lane.bit_en = 1'($urandom);
    pick = $urandom_range(9);
    if (lane.barrier == BAR_NONE || lane.barrier == BAR_SYNC)
      lane.tgt = pick < 4 ? TGT_NONE : pick < 6 ? TGT_ADDR : pick < 9 ? TGT_INDIRECT : TGT_REF;
    else lane.tgt = pick < 8 ? TGT_NONE : TGT_REF;
    return lane;
  endfunction

  function automatic lane_t empty_lane();
    lane_t lane = random_lane(0);
    lane.present = 1'b0;
    lane.bit_en = 1'b0;
    lane.barrier = BAR_NONE;
    lane.tgt = TGT_NONE;
    return lane;
  endfunction

  function automatic void random_entry(input int barrier_percent, input int split_percent);
    lane_t lanes[4];
    int pick = $urandom_range(99);
    for (int l = 0; l < 4; l++) lanes[l] = random_lane(barrier_percent);
    if (pick < 4) begin
      // Flush marker with its STOP
      for (int l = 1; l < 4; l++) lanes[l] = empty_lane();
      lanes[0].present = 1'b1;
      lanes[0].barrier = BAR_STOP;
      lanes[0].bit_en = 1'b0;
      lanes[0].tgt = TGT_NONE;
      build_entry(lanes, 1'b1, split_percent, 1'($urandom));
    end else if (pick < 6) begin
      // Flush with nothing else
      for (int l = 0; l < 4; l++) lanes[l] = empty_lane();
      build_entry(lanes, 1'b1, split_percent, 1'b0);
    end else if (pick < 8) begin
      // Overflow marker
      for (int l = 1; l < 4; l++) lanes[l] = empty_lane();
      lanes[0].present = 1'b1;
      lanes[0].barrier = BAR_OVF;
      lanes[0].bit_en = 1'b0;
      lanes[0].tgt = TGT_NONE;
      build_entry(lanes, 1'b0, split_percent, 1'b0);
    end else begin
      build_entry(lanes, $urandom_range(99) < 3, split_percent, 1'($urandom));
    end
  endfunction

  // DIRECTED ENTRIES
  // TRAP at VA 64 with an 8-byte epc after a long JCOUNT and a PMAP, then an
  // aligned SYNC in the next lane, which also closes a MAP.
  function automatic void trap_entry();
    lane_t lanes[4];
    for (int l = 0; l < 4; l++) lanes[l] = empty_lane();
    lanes[0].present = 1'b1;
    lanes[0].bit_en = 1'b1;
    lanes[1] = random_lane(0);
    lanes[1].present = 1'b1;
    lanes[1].barrier = BAR_TRAP;
    lanes[1].bit_en = 1'b0;
    lanes[1].tgt = TGT_NONE;
    lanes[1].op_len = 8;
    lanes[1].op_value = 64'h8000_0000_1234_5678;
    lanes[1].addr = 64'hffff_ffff_ffff_f000;
    lanes[1].jcnt = 16'hfeff;
    lanes[2] = random_lane(0);
    lanes[2].present = 1'b1;
    lanes[2].barrier = BAR_SYNC;
    lanes[2].reason = 4'd3;
    lanes[2].jcnt = 16'd7;
    lanes[2].bit_en = 1'b1;
    lanes[2].tgt = TGT_NONE;
    lanes[3] = random_lane(0);
    lanes[3].present = 1'b1;
    lanes[3].tgt = TGT_INDIRECT;
    lanes[3].op_hit = 1'b0;
    lanes[3].op_len = 8;
    build_entry(lanes, 1'b0, 0, 1'b0);
  endfunction

  // Four map bits at a small BMAP, one lane a pass, so later maps are rebuilt
  function automatic void map_entry(input bit with_barrier);
    lane_t lanes[4];
    for (int l = 0; l < 4; l++) begin
      lanes[l] = random_lane(0);
      lanes[l].present = 1'b1;
      lanes[l].bit_en = 1'b1;
      lanes[l].tgt = TGT_NONE;
    end
    if (with_barrier) begin
      lanes[2].barrier = BAR_SYNC;
      lanes[2].reason  = 4'd6;
      lanes[3].barrier = BAR_TRAP;
      lanes[3].bit_en  = 1'b0;
    end
    build_entry(lanes, 1'b0, 100, 1'b0);
  endfunction

  // Four map bits and no barrier, so maps fill at the largest BMAP too
  function automatic void fill_entry();
    lane_t lanes[4];
    for (int l = 0; l < 4; l++) begin
      lanes[l] = random_lane(0);
      lanes[l].present = 1'b1;
      lanes[l].bit_en = 1'b1;
    end
    build_entry(lanes, 1'b0, 20, 1'b0);
  endfunction

  // Short packets only: maps and cache hits, for the throughput figure
  function automatic void short_entry();
    lane_t lanes[4];
    for (int l = 0; l < 4; l++) begin
      lanes[l] = random_lane(0);
      lanes[l].present = 1'b1;
      lanes[l].bit_en = 1'b1;
      lanes[l].tgt = (l < 2) ? TGT_INDIRECT : TGT_NONE;
      lanes[l].op_hit = 1'b1;
    end
    build_entry(lanes, 1'b0, 0, 1'b0);
  endfunction

  // PASS DRIVER
  // Passes change on the falling edge and are taken on the rising edge,
  // only while former_ready is high.
  int gap_percent;
  int ready_percent;
  bit driving;

  task automatic drive_idle_pass();
    pass_load <= 1'b0;
    pass_first <= 1'($urandom);
    pass_last <= 1'($urandom);
    pass_flush <= 1'($urandom);
    pass_lanes <= 4'($urandom);
    pass_ctrl <= (SBT_LANES * SBT_ML_W)'({$urandom, $urandom});
    pass_map <= $urandom;
    pass_map_count <= 5'($urandom);
    pass_op_valid <= 2'($urandom);
    pass_op_lane <= 4'($urandom);
    pass_op_value <= {random64(), random64()};
    pass_op_length <= 8'($urandom);
    pass_op_form <= 2'($urandom);
    pass_op_hit <= 2'($urandom);
    pass_op_index <= 8'($urandom);
    pass_payload <= SBT_BP_W'({$urandom, random64(), random64(), random64()});
  endtask

  always @(negedge clk_core) begin
    automatic bit offer = $urandom_range(99) >= gap_percent;
    beat_ready <= !be_clear && ($urandom_range(99) < ready_percent);
    if (driving && rst_core_n && !be_clear && former_ready && pass_q.size() != 0 && offer) begin
      pass_t pass;
      pass = pass_q.pop_front();
      pass_load <= 1'b1;
      pass_first <= pass.first;
      pass_last <= pass.last;
      pass_flush <= pass.flush;
      pass_lanes <= pass.lanes;
      pass_ctrl <= pass.ctrl;
      pass_map <= pass.map;
      pass_map_count <= pass.map_count;
      pass_op_valid <= pass.op_valid;
      pass_op_lane <= pass.op_lane;
      pass_op_value <= pass.op_value;
      pass_op_length <= pass.op_length;
      pass_op_form <= pass.op_form;
      pass_op_hit <= pass.op_hit;
      pass_op_index <= pass.op_index;
      pass_payload <= pass.payload;
    end else begin
      drive_idle_pass();
    end
  end

  // BEAT MONITOR
  int cursor;
  int cycle;
  int first_load_cycle;
  int last_beat_cycle;
  logic [127:0] held_data;
  logic [4:0] held_count;
  logic held_align;
  logic held_flush;
  bit held;

  function automatic void check_beat(input logic [127:0] data, input int count, input bit align,
                                     input bit flush);
    int stop = cursor + count;
    int packets = 0;
    if (count > BEAT_BYTES) begin
      $error("beat of %0d bytes", count);
      errors++;
      return;
    end
    if (stop > exp_bytes.size()) begin
      $error("beat at offset %0d runs %0d bytes past the reference stream", cursor,
             stop - exp_bytes.size());
      errors++;
      return;
    end
    for (int i = 0; i < count; i++) begin
      if (data[i*8+:8] !== exp_bytes[cursor+i]) begin
        $error("byte %0d: got %02h, expected %02h", cursor + i, data[i*8+:8], exp_bytes[cursor+i]);
        errors++;
        return;
      end
      if (exp_start[cursor+i] || i == 0) packets++;
      if (i > 0 && exp_aligned[cursor+i]) begin
        $error("aligned SYNC at offset %0d starts inside a beat", cursor + i);
        errors++;
      end
    end

    // Beat rules
    if (packets > 3) begin
      $error("beat at offset %0d holds %0d packets", cursor, packets);
      errors++;
    end
    if (count != 0 && stop < exp_bytes.size() && !exp_start[stop]) begin
      if (packets != 1 || count != BEAT_BYTES) begin
        $error("beat at offset %0d ends inside a packet that is not its head", cursor);
        errors++;
      end
      sliced_beats++;
    end
    if (count == 0 && !flush) begin
      $error("empty beat without flush at offset %0d", cursor);
      errors++;
    end
    if (align !== (count != 0 && cursor < exp_bytes.size() && exp_aligned[cursor])) begin
      $error("beat at offset %0d: align %0b, expected %0b", cursor, align, !align);
      errors++;
    end

    // Flush at the end of its entry
    if (flush_q.size() != 0 && stop > flush_q[0].offset) begin
      $error("flush owed at offset %0d, beat runs to %0d", flush_q[0].offset, stop);
      errors++;
      void'(flush_q.pop_front());
    end else if (flush) begin
      if (flush_q.size() == 0 || stop != flush_q[0].offset) begin
        $error("unexpected flush at offset %0d", stop);
        errors++;
      end else begin
        if (!flush_q[0].strict && count != 0) begin
          $error("flush at offset %0d should ride an empty beat", stop);
          errors++;
        end
        void'(flush_q.pop_front());
      end
      flush_beats++;
      if (count == 0) empty_flush_beats++;
    end else if (flush_q.size() != 0 && stop == flush_q[0].offset && flush_q[0].strict &&
               count != 0) begin
      $error("last beat of a flushed entry at offset %0d has no flush", stop);
      errors++;
      void'(flush_q.pop_front());
    end
    cursor = stop;
    beats_checked++;
    bytes_checked += longint'(count);
  endfunction

  // NO BEAT BEFORE A PASS
  // A beat may be offered only once a pass has been loaded since the last
  // core reset or clear. The check also runs while reset is asserted. Reset
  // is low from time 0 without an edge, so the flops are trusted only once a
  // clock edge has seen it.
  bit pass_since_reset;
  bit reset_taken;
  int unsigned quiet_cycles;  // cycles checked with no pass since the reset

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) pass_since_reset <= 1'b0;
    else if (be_clear) pass_since_reset <= 1'b0;
    else if (pass_load) pass_since_reset <= 1'b1;
  end

  always @(posedge clk_core) begin
    if (!rst_core_n) reset_taken <= 1'b1;
    if (reset_taken && !pass_since_reset) begin
      quiet_cycles++;
      if (beat_valid !== 1'b0) begin
        $error("beat offered after reset before any pass (reset %0b, clear %0b)", !rst_core_n,
               be_clear);
        errors++;
      end
    end
  end

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (pass_load && !former_ready) begin
      $error("pass loaded while former_ready is low");
      errors++;
    end
    if (pass_load && first_load_cycle < 0) first_load_cycle <= cycle;
    if (rst_core_n && !be_clear && held) begin
      if (!beat_valid || beat_data !== held_data || beat_count !== held_count ||
          beat_align !== held_align || beat_flush !== held_flush) begin
        $error("beat changed while the packer held it");
        errors++;
      end
    end
    held <= rst_core_n && !be_clear && beat_valid && !beat_ready;
    held_data <= beat_data;
    held_count <= beat_count;
    held_align <= beat_align;
    held_flush <= beat_flush;
    if (beat_valid && !beat_ready) stall_cycles++;
    if (rst_core_n && beat_valid && beat_ready) begin
      if (data_mode) check_data_beat(beat_data, int'(beat_count), beat_align, beat_flush);
      else check_beat(beat_data, int'(beat_count), beat_align, beat_flush);
      last_beat_cycle <= cycle;
    end
  end

  // DATA PACKET ENTRIES
  // The bench holds the output queue. Entries are released into it at a
  // random pace, and a token can be held back to arrive late.
  typedef struct {
    byte unsigned bytes[$];
    int interval;
    bit token;
  } data_entry_t;

  data_entry_t feed_q[$];  // not yet in the output queue
  data_entry_t visible_q[$];  // in the output queue
  data_entry_t exp_data[$];  // data packets in stream order
  int feed_percent;
  int token_delay;
  int token_wait;
  bit token_armed;
  int barriers_seen;
  int unsigned tokens_taken;
  int unsigned data_checked;
  int unsigned empty_intervals;
  int unsigned token_waits;  // cycles a pass waited for its token
  int unsigned data_only_beats;
  int packet_left;  // bytes left of the packet being parsed
  bit packet_is_data;
  data_entry_t packet_now;
  int packet_pos;

  always @(negedge clk_core) begin
    automatic int moved = 0;
    if (token_wait > 0) token_wait--;
    while (feed_q.size() != 0 && visible_q.size() < SBT_DP_DEPTH && moved < 4 && $urandom_range(
        99
    ) < feed_percent) begin
      if (feed_q[0].token && !token_armed && token_delay > 0) begin
        token_armed = 1'b1;
        token_wait  = token_delay;
        break;
      end
      if (feed_q[0].token && token_wait > 0) break;
      if (feed_q[0].token) token_armed = 1'b0;
      visible_q.push_back(feed_q.pop_front());
      moved++;
    end
    for (int e = 0; e < 3; e++) begin
      dp_valid[e] <= e < visible_q.size();
      if (e < visible_q.size()) begin
        automatic logic [SBT_DP_W-1:0] word = '0;
        foreach (visible_q[e].bytes[i]) word[SBT_DP_DATA+i*8+:8] = visible_q[e].bytes[i];
        word[SBT_DP_LEN+:4] = 4'(visible_q[e].bytes.size());
        word[SBT_DP_TOKEN]  = visible_q[e].token;
        dp_head[e*SBT_DP_W+:SBT_DP_W] <= word;
      end else begin
        dp_head[e*SBT_DP_W+:SBT_DP_W] <= SBT_DP_W'({$urandom, $urandom, $urandom});
      end
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_n && !be_clear) begin
      if (int'(dp_take) > visible_q.size() || (!data_mode && dp_take != 2'd0)) begin
        $error("took %0d data entries with %0d in the queue", dp_take, visible_q.size());
        errors++;
      end else begin
        for (int e = 0; e < int'(dp_take); e++) begin
          if (visible_q[0].token) tokens_taken++;
          void'(visible_q.pop_front());
        end
      end
      if (dut.sbt_former_valid_s5 && dut.sbt_former_wait_s5) token_waits++;
    end
  end

  function automatic data_entry_t random_data_packet(input int interval);
    data_entry_t entry;
    int pick = $urandom_range(2);
    entry.interval = interval;
    entry.token = 1'b0;
    case (pick)
      0: begin
        entry.bytes.push_back({4'($urandom), SBT_PKT_DMAP});
        repeat (3) entry.bytes.push_back(8'($urandom));
      end
      1: begin
        int count = $urandom_range(1, 27);
        entry.bytes.push_back({4'($urandom), SBT_PKT_DPMAP});
        entry.bytes.push_back({3'($urandom), 5'(count)});
        for (int i = 0; i < (count + 1) / 8; i++) entry.bytes.push_back(8'($urandom));
      end
      default: begin
        int length = $urandom_range(1, 8);
        entry.bytes.push_back({3'(length - 1), 1'b0, SBT_PKT_DADDR});
        repeat (length) entry.bytes.push_back(8'($urandom));
      end
    endcase
    return entry;
  endfunction

  // Data packets for every interval of the reference stream, a token after
  // each interval that a barrier closes
  function automatic void build_data(input int most, input int empty_percent);
    int barriers = 0;
    data_entry_t token;
    for (int i = 0; i < exp_bytes.size(); i++) begin
      if (exp_start[i] && exp_bytes[i][3:0] >= SBT_PKT_SYNC && exp_bytes[i][3:0] <= SBT_PKT_STOP)
        barriers++;
    end
    for (int k = 0; k <= barriers; k++) begin
      int count = ($urandom_range(99) < empty_percent) ? 0 : $urandom_range(1, most);
      if (count == 0) empty_intervals++;
      for (int n = 0; n < count; n++) begin
        data_entry_t entry = random_data_packet(k);
        feed_q.push_back(entry);
        exp_data.push_back(entry);
      end
      if (k < barriers) begin
        token.bytes.delete();
        token.interval = k;
        token.token = 1'b1;
        feed_q.push_back(token);
      end
    end
  endfunction

  // Per interval: instruction packets in order, data packets in order, and
  // every barrier at the same place among the instruction packets.
  function automatic void check_data_beat(input logic [127:0] data, input int count,
                                          input bit align, input bit flush);
    bit want_align = 1'b0;
    int packets = 0;
    if (count > BEAT_BYTES || (count == 0 && !flush)) begin
      $error("data mode beat of %0d bytes, flush %0b", count, flush);
      errors++;
      return;
    end
    for (int i = 0; i < count; i++) begin
      byte unsigned value = data[i*8+:8];
      byte unsigned expected;
      if (packet_left == 0) begin
        packets++;
        packet_pos = 0;
        if (value[3:0] >= SBT_PKT_DMAP && value[3:0] <= SBT_PKT_DADDR) begin
          if (exp_data.size() == 0) begin
            $error("data packet %02h beyond the reference", value);
            errors++;
            return;
          end
          packet_now = exp_data.pop_front();
          packet_is_data = 1'b1;
          packet_left = packet_now.bytes.size();
          if (packet_now.interval != barriers_seen) begin
            $error("data packet of interval %0d written after barrier %0d", packet_now.interval,
                   barriers_seen);
            errors++;
          end
          data_checked++;
        end else begin
          if (cursor >= exp_bytes.size() || !exp_start[cursor]) begin
            $error("instruction packet %02h at offset %0d outside the reference", value, cursor);
            errors++;
            return;
          end
          packet_is_data = 1'b0;
          packet_left = 1;
          while (cursor + packet_left < exp_bytes.size() && !exp_start[cursor+packet_left])
          packet_left++;
          if (i == 0) want_align = exp_aligned[cursor];
          else if (exp_aligned[cursor]) begin
            $error("aligned SYNC at offset %0d starts inside a beat", cursor);
            errors++;
          end
          if (value[3:0] >= SBT_PKT_SYNC && value[3:0] <= SBT_PKT_STOP) begin
            barriers_seen++;
            if (tokens_taken < barriers_seen) begin
              $error("barrier %0d written with %0d tokens taken", barriers_seen, tokens_taken);
              errors++;
            end
            if (exp_data.size() != 0 && exp_data[0].interval < barriers_seen) begin
              $error("barrier %0d written before a data packet of interval %0d", barriers_seen,
                     exp_data[0].interval);
              errors++;
            end
          end
        end
      end
      expected = packet_is_data ? packet_now.bytes[packet_pos] : exp_bytes[cursor];
      if (value !== expected) begin
        $error("data mode byte: got %02h, expected %02h (%s packet)", value, expected,
               packet_is_data ? "data" : "instruction");
        errors++;
        return;
      end
      packet_pos++;
      packet_left--;
      if (!packet_is_data) cursor++;
    end
    if (packet_is_data && packet_left != 0) begin
      $error("data packet cut at a beat boundary");
      errors++;
    end
    if (packets > 3) begin
      $error("data mode beat holds %0d packets", packets);
      errors++;
    end
    if (align !== want_align) begin
      $error("data mode beat: align %0b, expected %0b", align, want_align);
      errors++;
    end
    beats_checked++;
    bytes_checked += longint'(count);
  endfunction

  function automatic void set_data(input bit on);
    int table_code = $urandom_range(3);
    int mode = $urandom_range(1, 3);
    data_mode = on;
    cfg_data_config = on ? {4'h0, 2'(table_code), 2'(mode)} : 8'h00;
    cfg_sync_config[15] = on;
  endfunction

  task automatic run_data_phase(input int ready, input int gap, input int feed, input int delay);
    int guard = 0;
    ready_percent = ready;
    gap_percent = gap;
    feed_percent = feed;
    token_delay = delay;
    driving = 1'b1;
    while ((pass_q.size() != 0 || !former_idle || cursor != exp_bytes.size() || exp_data.size() != 0 ||
            feed_q.size() != 0 || visible_q.size() != 0) && guard < 200000) begin
      @(negedge clk_core);
      guard++;
    end
    driving = 1'b0;
    if (guard == 200000 || packet_left != 0) begin
      $error(
          "data phase stuck: %0d passes, %0d of %0d bytes, %0d data packets, %0d fed, %0d queued",
          pass_q.size(), cursor, exp_bytes.size(), exp_data.size(), feed_q.size(),
          visible_q.size());
      errors++;
    end
    repeat (2) @(negedge clk_core);
  endtask

  task automatic start_data_phase(input int va, input int map_bits);
    reset_reference();
    set_config(va, map_bits);
    set_data(1'b1);
    barriers_seen = 0;
    tokens_taken  = 0;
    packet_left   = 0;
  endtask

  // PHASES
  function automatic void set_config(input int va, input int map_bits);
    int jtc = $urandom_range(3);
    int ras = $urandom_range(32);
    va_bits = va;
    bmap = map_bits;
    case (va)
      39: cfg_va_code = 2'd0;
      48: cfg_va_code = 2'd1;
      57: cfg_va_code = 2'd2;
      default: cfg_va_code = 2'd3;
    endcase
    addr_bytes = (va + 7) / 8;
    cfg_bmap = 6'(map_bits);
    cfg_sync_config = {1'b0, 6'(ras), 2'(jtc), 5'(map_bits - 1), cfg_va_code};
    open_bits = '0;
    open_count = 0;
  endfunction

  task automatic run_phase(input int ready, input int gap);
    int guard = 0;
    ready_percent = ready;
    gap_percent = gap;
    driving = 1'b1;
    while ((pass_q.size() != 0 || !former_idle || cursor != exp_bytes.size() || flush_q.size() != 0)
           && guard < 200000) begin
      @(negedge clk_core);
      guard++;
    end
    driving = 1'b0;
    if (guard == 200000) begin
      $error("phase timed out: %0d passes left, %0d of %0d bytes seen, idle %0b", pass_q.size(),
             cursor, exp_bytes.size(), former_idle);
      errors++;
    end
    repeat (2) @(negedge clk_core);
  endtask

  task automatic reset_reference();
    pass_q.delete();
    exp_bytes.delete();
    exp_start.delete();
    exp_aligned.delete();
    flush_q.delete();
    cursor = 0;
    open_bits = '0;
    open_count = 0;
  endtask

  int unsigned seed;
  int va_list[4] = '{39, 48, 57, 64};
  int bmap_list[14] = '{1, 2, 7, 32, 3, 4, 5, 12, 13, 20, 21, 28, 29, 31};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    first_load_cycle = -1;
    ready_percent = 100;
    gap_percent = 0;
    driving = 1'b0;
    held = 1'b0;
    set_config(64, 32);
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;
    @(negedge clk_core);

    // Directed: flush alone, STOP with flush, the large TRAP, later maps
    begin
      lane_t lanes[4];
      for (int l = 0; l < 4; l++) lanes[l] = empty_lane();
      build_entry(lanes, 1'b1, 0, 1'b0);
      build_entry(lanes, 1'b1, 0, 1'b0);
      lanes[0].present = 1'b1;
      lanes[0].bit_en  = 1'b1;
      build_entry(lanes, 1'b0, 0, 1'b0);
      lanes[0].bit_en = 1'b0;
      lanes[0].barrier = BAR_STOP;
      lanes[0].jcnt = 16'd20;
      build_entry(lanes, 1'b1, 0, 1'b0);
    end
    trap_entry();
    run_phase(100, 0);
    foreach (bmap_list[i]) begin
      if (bmap_list[i] > 3) continue;
      set_config(va_list[i%4], bmap_list[i]);
      for (int n = 0; n < 40; n++) map_entry(1'(n % 2));
      run_phase(60, 10);
    end

    // Random over the configurations, with and without backpressure
    foreach (va_list[v]) begin
      foreach (bmap_list[b]) begin
        if (b >= 4 && $urandom_range(2) != 0) continue;
        set_config(va_list[v], bmap_list[b]);
        trap_entry();
        for (int n = 0; n < 400; n++) random_entry(15, 20);
        run_phase((b % 2 != 0) ? 40 : 100, (b % 3 != 0) ? 0 : 30);
      end
    end

    // Full maps at every listed BMAP. Barriers in the random traffic close
    // most maps early above BMAP 16, which hides the length steps there.
    foreach (bmap_list[i]) begin
      set_config(va_list[(i+seed)%4], bmap_list[i]);
      for (int n = 0; n < 60; n++) fill_entry();
      run_phase((i % 2 != 0) ? 60 : 100, 10);
    end

    // Barrier-heavy traffic at the widest sizes
    set_config(64, 1);
    for (int n = 0; n < 400; n++) random_entry(60, 30);
    run_phase(50, 5);

    // Throughput with short packets, no backpressure and no gaps
    begin
      int cycles;
      set_config(48, 32);
      pass_beats_total = 0;
      first_load_cycle = -1;
      for (int n = 0; n < 200; n++) short_entry();
      run_phase(100, 0);
      cycles = last_beat_cycle - first_load_cycle;
      $display("throughput: %0d passes in %0d cycles, %0d beats needed", 200, cycles,
               pass_beats_total);
      if (cycles > pass_beats_total + 2) begin
        $error("short passes took %0d cycles for %0d beats", cycles, pass_beats_total);
        errors++;
      end
      pass_beats_total = 0;
      first_load_cycle = -1;
      for (int n = 0; n < 300; n++) random_entry(20, 20);
      run_phase(100, 0);
      cycles = last_beat_cycle - first_load_cycle;
      $display("throughput: random passes in %0d cycles, %0d beats needed", cycles,
               pass_beats_total);
      if (cycles > pass_beats_total + 2) begin
        $error("random passes took %0d cycles for %0d beats", cycles, pass_beats_total);
        errors++;
      end
    end

    // Clear in mid-traffic, then a pass in the first cycle after it.
    // Controls change between a rising edge and the falling edge on which
    // the pass driver looks at them.
    set_config(57, 7);
    for (int n = 0; n < 100; n++) random_entry(30, 20);
    ready_percent = 50;
    gap_percent = 0;
    driving = 1'b1;
    repeat (40) @(negedge clk_core);
    @(posedge clk_core);
    #0.5;
    driving  = 1'b0;
    be_clear = 1'b1;
    @(posedge clk_core);
    #0.5;
    be_clear = 1'b0;
    reset_reference();
    if (!former_idle || beat_valid) begin
      $error("former not idle after be_clear");
      errors++;
    end
    for (int n = 0; n < 100; n++) random_entry(30, 20);
    first_load_cycle = -1;
    driving = 1'b1;
    @(posedge clk_core);
    if (!pass_load) begin
      $error("no pass in the first cycle after be_clear");
      errors++;
    end
    run_phase(70, 0);

    // Core reset in mid-traffic, then a pass in the first cycle after it
    for (int n = 0; n < 100; n++) random_entry(30, 20);
    driving = 1'b1;
    repeat (30) @(negedge clk_core);
    @(posedge clk_core);
    #0.5;
    driving = 1'b0;
    rst_core_n = 1'b0;
    reset_reference();
    #0.1;
    if (!former_idle || beat_valid) begin
      $error("former not idle in reset");
      errors++;
    end
    @(posedge clk_core);
    #0.5;
    rst_core_n = 1'b1;
    for (int n = 0; n < 100; n++) random_entry(30, 20);
    driving = 1'b1;
    @(posedge clk_core);
    if (!pass_load) begin
      $error("no pass in the first cycle after reset");
      errors++;
    end
    run_phase(70, 0);

    // Core reset with the clear held low and no pass for a while. The
    // packer side is ready in every cycle, so any beat would be taken.
    rst_core_n = 1'b0;
    reset_reference();
    repeat (2) @(negedge clk_core);
    rst_core_n = 1'b1;
    quiet_cycles = 0;
    ready_percent = 100;
    repeat (20) @(negedge clk_core);
    if (quiet_cycles < 20) begin
      $error("no-beat check ran %0d cycles after reset", quiet_cycles);
      errors++;
    end
    for (int n = 0; n < 20; n++) random_entry(30, 20);
    run_phase(100, 0);

    // DATA TRACE
    // Interleaved data and instruction packets at every VA, the data config
    // byte in SYNC and TRAP, and empty intervals
    foreach (va_list[v]) begin
      start_data_phase(va_list[v], bmap_list[(v+seed)%14]);
      trap_entry();
      for (int n = 0; n < 200; n++) random_entry(25, 20);
      trap_entry();
      build_data(4, 30);
      run_data_phase((v % 2 != 0) ? 50 : 100, 10, 70, 0);
    end

    // Tokens that arrive late, so barriers wait while data keeps flowing
    start_data_phase(48, 5);
    for (int n = 0; n < 150; n++) random_entry(50, 20);
    build_data(3, 40);
    run_data_phase(100, 0, 100, 25);

    // Barriers only, so every interval is empty
    start_data_phase(39, 32);
    for (int n = 0; n < 60; n++) begin
      lane_t lanes[4];
      for (int l = 0; l < 4; l++) lanes[l] = empty_lane();
      lanes[0].present = 1'b1;
      lanes[0].barrier = (n % 3 == 0) ? BAR_SYNC : ((n % 3 == 1) ? BAR_STOP : BAR_OVF);
      lanes[0].reason = 4'($urandom_range(1, 7));
      lanes[0].addr = random_address();
      lanes[0].op_value = random64();
      lanes[0].op_len = $urandom_range(1, 8);
      build_entry(lanes, 1'b0, 0, 1'b0);
    end
    build_data(1, 100);
    run_data_phase(80, 0, 100, 3);

    // Data packets with no main entry, then output back-pressure
    begin
      int start_cycle;
      start_data_phase(64, 32);
      for (int n = 0; n < 400; n++) begin
        automatic data_entry_t entry = random_data_packet(0);
        feed_q.push_back(entry);
        exp_data.push_back(entry);
      end
      start_cycle = cycle;
      run_data_phase(100, 0, 100, 0);
      $display("data only: 400 packets in %0d cycles", cycle - start_cycle);
      data_only_beats = beats_checked;
      start_data_phase(57, 9);
      for (int n = 0; n < 200; n++) random_entry(30, 20);
      build_data(4, 10);
      run_data_phase(25, 20, 40, 5);
    end
    set_data(1'b0);

    $display(
        "data packets %0d, tokens %0d, empty intervals %0d, token waits %0d, data TRAPs of 34 bytes %0d",
        data_checked, tokens_taken, empty_intervals, token_waits, longest_data_traps);
    if (data_checked == 0 || empty_intervals == 0 || token_waits == 0 || longest_data_traps == 0 ||
        data_only_beats == 0) begin
      $error("a data trace case was not reached");
      errors++;
    end

    $display("packets %0d, passes %0d, multi-pass entries %0d, later maps %0d, aligned %0d",
             packets_sent, pass_count, multi_pass_entries, later_maps, aligned_seen);
    $display("sliced beats %0d, flush beats %0d (empty %0d), stalled cycles %0d", sliced_beats,
             flush_beats, empty_flush_beats, stall_cycles);
    $display(
        "packets by type: MAP %0d PMAP %0d ADDR %0d JTC %0d SYNC %0d TRAP %0d OVF %0d STOP %0d JCOUNT %0d",
        kind_seen[1], kind_seen[2], kind_seen[3], kind_seen[4], kind_seen[5], kind_seen[6],
        kind_seen[7], kind_seen[8], kind_seen[9]);
    foreach (bmap_list[i]) begin
      if (maps_at_bmap[bmap_list[i]] == 0) begin
        $error("no full map at BMAP %0d", bmap_list[i]);
        errors++;
      end
    end
    for (int k = 1; k <= 9; k++) begin
      if (kind_seen[k] == 0) begin
        $error("no packet of type %0d was sent", k);
        errors++;
      end
    end
    if (later_maps == 0 || aligned_seen == 0 || longest_traps == 0 || empty_flush_beats == 0 || sliced_beats == 0 ||
        stall_cycles == 0 || multi_pass_entries == 0) begin
      $error("a directed case was not reached");
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS sbt_former seed %0d: %0d packets, %0d beats, %0d bytes",
          seed,
          packets_sent,
          beats_checked,
          bytes_checked
      );
    else $fatal(1, "FAIL sbt_former seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL sbt_former: time-out");
  end

endmodule
