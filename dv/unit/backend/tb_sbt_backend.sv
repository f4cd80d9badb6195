`timescale 1ns / 1ps

module tb_sbt_backend;

  import tb_backend_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart = SBT_RST_HART_CFG[SBT_HART_CFG_STALL_EN_LSB:0];
  logic [SBT_CFG_DATA_W-1:0] cfg_data = SBT_RST_HART_DCFG[SBT_CFG_DATA_W-1:0];
  logic hart_enable = 1'b0;
  logic fabric_reset = 1'b0;
  logic evq_valid = 1'b0;
  logic [SBT_ME_W-1:0] evq_entry = '0;
  wire evq_pop;
  logic bq_valid = 1'b0;
  logic [SBT_BP_W-1:0] bq_payload = '0;
  wire bq_pop;
  wire fifo_wr_valid;
  wire [63:0] fifo_wr_data;
  wire fifo_wr_entry;
  wire be_idle;

  always #1 clk_core = ~clk_core;

  sbt_backend dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart(cfg_hart),
      .cfg_data(cfg_data),
      .hart_enable(hart_enable),
      .fabric_reset(fabric_reset),
      .evq_valid(evq_valid),
      .evq_entry(evq_entry),
      .evq_pop(evq_pop),
      .bq_valid(bq_valid),
      .bq_payload(bq_payload),
      .bq_pop(bq_pop),
      .fifo_free(8'd128),
      .fifo_wr_valid(fifo_wr_valid),
      .fifo_wr_data(fifo_wr_data),
      .fifo_wr_entry(fifo_wr_entry),
      .dp_valid(3'd0),
      .dp_head('0),
      .dp_take(),
      .be_idle(be_idle)
  );

  // ENTRIES AND PAYLOADS
  typedef struct {
    logic [3:0] map_bit;
    logic [3:0] value;
    logic [3:0] pmap;
    logic [3:0] full_map;
    logic [3:0][2:0] barrier;
    logic [3:0][1:0] tgt;
    logic [3:0] tsel;
    logic [31:0] map;
    logic [4:0] map_count;
    logic [1:0][63:0] target;
    bit flush;
  } entry_t;

  typedef struct {
    logic [63:0] addr;
    logic [63:0] stamp;
    logic [31:0] context_id;
    logic [15:0] jcnt;
    logic [6:0]  cause;
    logic [3:0]  reason;
    logic [1:0]  priv;
  } payload_t;

  function automatic entry_t empty_entry();
    entry_t entry;
    entry.map_bit = '0;
    entry.value = '0;
    entry.pmap = '0;
    entry.full_map = '0;
    entry.barrier = '0;
    entry.tgt = '0;
    entry.tsel = '0;
    entry.map = '0;
    entry.map_count = '0;
    entry.target = '0;
    entry.flush = 1'b0;
    return entry;
  endfunction

  // A lane's target kind and slot, and the address in that slot
  function automatic void add_target(inout entry_t entry, input int lane, input bit slot,
                                     input logic [1:0] kind, input logic [63:0] address);
    entry.tgt[lane] = kind;
    entry.tsel[lane] = slot;
    entry.target[slot] = address;
  endfunction

  function automatic payload_t new_payload(input logic [63:0] addr, input logic [3:0] reason);
    payload_t payload;
    payload.addr = addr;
    payload.stamp = {$urandom, $urandom};
    payload.context_id = $urandom;
    payload.jcnt = 16'($urandom_range(3) == 0 ? $urandom_range(65535) : 0);
    payload.cause = 7'($urandom);
    payload.reason = reason;
    payload.priv = 2'($urandom);
    return payload;
  endfunction

  function automatic logic [SBT_ME_W-1:0] pack_entry(input entry_t entry);
    logic [SBT_ME_W-1:0] bits = '0;
    for (int l = 0; l < 4; l++) begin
      int base = SBT_ME_LANES + l * SBT_ML_W;
      bits[base+SBT_ML_BIT] = entry.map_bit[l];
      bits[base+SBT_ML_VALUE] = entry.value[l];
      bits[base+SBT_ML_PMAP] = entry.pmap[l];
      bits[base+SBT_ML_MAP] = entry.full_map[l];
      bits[base+SBT_ML_BARRIER+:3] = entry.barrier[l];
      bits[base+SBT_ML_TGT+:2] = entry.tgt[l];
      bits[base+SBT_ML_TSEL] = entry.tsel[l];
    end
    bits[SBT_ME_MAP+:32] = entry.map;
    bits[SBT_ME_MAP_COUNT+:5] = entry.map_count;
    bits[SBT_ME_TARGET0+:64] = entry.target[0];
    bits[SBT_ME_TARGET1+:64] = entry.target[1];
    bits[SBT_ME_FLUSH] = entry.flush;
    return bits;
  endfunction

  function automatic logic [SBT_BP_W-1:0] pack_payload(input payload_t payload);
    logic [SBT_BP_W-1:0] bits = '0;
    bits[SBT_BP_ADDR+:64] = payload.addr;
    bits[SBT_BP_TIME+:64] = payload.stamp;
    bits[SBT_BP_CONTEXT+:32] = payload.context_id;
    bits[SBT_BP_JCNT+:16] = payload.jcnt;
    bits[SBT_BP_CAUSE+:7] = payload.cause;
    bits[SBT_BP_REASON+:4] = payload.reason;
    bits[SBT_BP_PRIV+:2] = payload.priv;
    return bits;
  endfunction

  // REFERENCE MODEL
  // Rules of the packet format: reference chain, trim, cache, and the pass
  // split of the encoder's back end.
  int va = 64;
  int cache_size = 0;
  logic [63:0] model_ref;
  logic [63:0] cache_entry[16];
  bit cache_valid[16];
  int cache_ptr;
  pass_t made_q[$];  // passes of the last entry modelled

  function automatic logic [63:0] canonical(input logic [63:0] value, input int bits);
    logic [63:0] result = value;
    for (int i = bits; i < 64; i++) result[i] = value[bits-1];
    return result;
  endfunction

  function automatic int fewest_bytes(input logic [63:0] value);
    for (int bytes = 1; bytes < 8; bytes++) begin
      if (canonical(value, bytes * 8) == value) return bytes;
    end
    return 8;
  endfunction

  function automatic void compress(input logic [63:0] target, input logic [63:0] reference,
                                   output logic [63:0] value, output logic [3:0] length,
                                   output bit form);
    logic [63:0] delta = canonical(target - reference, va);
    logic [63:0] flip = canonical(target ^ reference, va);
    int delta_len = fewest_bytes(delta);
    int flip_len = fewest_bytes(flip);
    form   = flip_len < delta_len;
    value  = form ? flip : delta;
    length = 4'(form ? flip_len : delta_len);
  endfunction

  function automatic void cache_clear();
    for (int e = 0; e < 16; e++) cache_valid[e] = 1'b0;
    cache_ptr = 0;
  endfunction

  function automatic void cache_lookup(input logic [63:0] target, output bit hit,
                                       output logic [3:0] index);
    hit   = 1'b0;
    index = '0;
    if (cache_size == 0) return;
    for (int e = 0; e < cache_size; e++) begin
      if (cache_valid[e] && cache_entry[e] == target) begin
        hit   = 1'b1;
        index = 4'(e);
      end
    end
    if (!hit) begin
      cache_entry[cache_ptr] = target;
      cache_valid[cache_ptr] = 1'b1;
      cache_ptr = (cache_ptr + 1) % cache_size;
    end
  endfunction

  function automatic bit lane_point(input entry_t entry, input int l);
    return entry.barrier[l] == SBT_BAR_TRAP || entry.barrier[l] == SBT_BAR_STOP || entry.barrier[l] == SBT_BAR_OVF;
  endfunction

  function automatic bit lane_compress(input entry_t entry, input int l);
    return lane_point(entry, l) || entry.tgt[l] == SBT_TGT_ADDR || entry.tgt[l] == SBT_TGT_INDIRECT;
  endfunction

  // Passes of one entry, in the order the former must see them
  function automatic void model_entry(input entry_t entry, input payload_t payloads[$],
                                      input string name);
    logic [SBT_ME_W-1:0] bits = pack_entry(entry);
    int start = 0;
    made_q.delete();
    while (start < 4) begin
      pass_t pass;
      int compressions = 0;
      int barriers = 0;
      int ops = 0;
      pass.name = $sformatf("%s pass %0d", name, made_q.size());
      pass.first = start == 0;
      pass.lanes = '0;
      pass.ctrl = bits[SBT_ME_LANES+:40];
      pass.map = entry.map;
      pass.map_count = entry.map_count;
      pass.op_valid = '0;
      pass.op_lane = '0;
      pass.op_value = '0;
      pass.op_length = '0;
      pass.op_form = '0;
      pass.op_hit = '0;
      pass.op_index = '0;
      pass.has_payload = 1'b0;
      pass.payload = '0;
      for (int l = start; l < 4; l++) begin
        bit compresses = lane_compress(entry, l);
        bit barrier = entry.barrier[l] != SBT_BAR_NONE;
        logic [63:0] target = entry.target[entry.tsel[l]];
        if ((compresses && compressions == 2) || (barrier && barriers == 1)) break;
        pass.lanes[l] = 1'b1;
        compressions += int'(compresses);
        barriers += int'(barrier);
        start = l + 1;

        // Barrier first, then the lane's target
        if (barrier) begin
          payload_t payload = payloads.pop_front();
          pass.has_payload = 1'b1;
          if (entry.barrier[l] == SBT_BAR_TRAP) begin
            pass.payload = pack_payload(payload);
            pass.payload[SBT_BP_ADDR+:64] = target;
          end else begin
            pass.payload = pack_payload(payload);
          end
          if (lane_point(entry, l)) begin
            pass.op_valid[ops] = 1'b1;
            pass.op_lane[ops]  = 2'(l);
            compress(payload.addr, model_ref, pass.op_value[ops], pass.op_length[ops],
                     pass.op_form[ops]);
            ops++;
          end
          if (entry.barrier[l] == SBT_BAR_SYNC) model_ref = payload.addr;
          if (entry.barrier[l] == SBT_BAR_TRAP) model_ref = target;
          if (entry.barrier[l] == SBT_BAR_SYNC || entry.barrier[l] == SBT_BAR_TRAP) cache_clear();
        end
        if (!lane_point(entry, l) && entry.tgt[l] != SBT_TGT_NONE) begin
          if (entry.tgt[l] != SBT_TGT_REF) begin
            pass.op_valid[ops] = 1'b1;
            pass.op_lane[ops]  = 2'(l);
            compress(target, model_ref, pass.op_value[ops], pass.op_length[ops], pass.op_form[ops]);
            if (entry.tgt[l] == SBT_TGT_INDIRECT)
              cache_lookup(target, pass.op_hit[ops], pass.op_index[ops]);
            ops++;
          end
          model_ref = target;
        end
      end
      pass.last  = start == 4;
      pass.flush = entry.flush && pass.last;
      made_q.push_back(pass);
    end
    if (payloads.size() != 0)
      $fatal(1, "%s: %0d payloads left over in the model", name, payloads.size());
  endfunction

  // QUEUE HEADS
  logic [SBT_ME_W-1:0] evq_model[$];
  logic [SBT_BP_W-1:0] bq_model[$];
  int evq_gap_percent = 0;
  int bq_gap_percent = 0;
  int unsigned bq_waits;
  int unsigned pass_count_seen[5];

  always @(negedge clk_core) begin
    evq_valid  = evq_model.size() != 0 && $urandom_range(99) >= evq_gap_percent;
    evq_entry  = evq_valid ? evq_model[0] : SBT_ME_W'({7{$urandom}});
    bq_valid   = bq_model.size() != 0 && $urandom_range(99) >= bq_gap_percent;
    bq_payload = bq_valid ? bq_model[0] : SBT_BP_W'({6{$urandom}});
  end

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      if (evq_pop) begin
        if (!evq_valid) fail("evq_pop without a head");
        else void'(evq_model.pop_front());
      end
      if (bq_pop) begin
        if (!bq_valid) fail("bq_pop without a head");
        else void'(bq_model.pop_front());
      end
      if (dut.sbt_be_valid_s1 && dut.sbt_be_barrier_s1 && !bq_valid && !fabric_reset) bq_waits++;
    end
  end

  // SKID SLOT EVENTS
  // Stimulus timing only. The passes themselves are still held against the
  // model.
  int unsigned skid_fills;  // a pass went into the slot
  int unsigned skid_holds;  // the slot and s4 both held a pass
  int unsigned ready_fell_on_arrival;
  int unsigned ready_rose_on_arrival;
  int unsigned ready_rose_behind_skid;  // and the slot went first
  bit arrived_q;
  bit ready_q;

  always_comb pass_arriving = dut.sbt_be_advance && dut.sbt_be_valid_s3;

  always @(posedge clk_core) begin
    if (rst_core_n && !fabric_reset) begin
      if (!dut.sbt_be_skid_valid && dut.sbt_be_valid_s4 && !dut.sbt_be_former_ready) skid_fills++;
      if (dut.sbt_be_skid_valid && dut.sbt_be_valid_s4 && !dut.sbt_be_former_ready) skid_holds++;
      if (arrived_q && ready_q && !dut.sbt_be_former_ready) ready_fell_on_arrival++;
      if (arrived_q && !ready_q && dut.sbt_be_former_ready) ready_rose_on_arrival++;
      if (arrived_q && !ready_q && dut.sbt_be_former_ready && dut.sbt_be_skid_valid)
        ready_rose_behind_skid++;
    end
    arrived_q <= pass_arriving;
    ready_q   <= dut.sbt_be_former_ready;
  end

  // Model the entry, then hand it and its payloads to the queues
  task automatic send(input entry_t entry, input payload_t payloads[$], input string name);
    model_entry(entry, payloads, name);
    foreach (made_q[p]) expect_q.push_back(made_q[p]);
    pass_count_seen[made_q.size()]++;
    evq_model.push_back(pack_entry(entry));
    foreach (payloads[p]) bq_model.push_back(pack_payload(payloads[p]));
  endtask

  task automatic drain(input string name);
    int cycles = 0;
    while ((evq_model.size() != 0 || expect_q.size() != 0 || !be_idle) && cycles < 20000) begin
      @(negedge clk_core);
      cycles++;
    end
    if (cycles >= 20000) begin
      fail($sformatf(
           "%s: no drain, %0d entries and %0d passes left", name, evq_model.size(), expect_q.size()
           ));
      expect_q.delete();
    end
    if (bq_model.size() != 0)
      fail($sformatf("%s: %0d payloads never popped", name, bq_model.size()));
    repeat (3) @(negedge clk_core);
    if (!be_idle) fail($sformatf("%s: be_idle low after the drain", name));
  endtask

  // CONFIGURATION
  function automatic logic [1:0] va_code(input int bits);
    case (bits)
      39: return SBT_VA_39;
      48: return SBT_VA_48;
      57: return SBT_VA_57;
      default: return SBT_VA_64;
    endcase
  endfunction

  function automatic logic [1:0] jtc_code(input int entries);
    case (entries)
      4: return 2'd1;
      8: return 2'd2;
      16: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Register values and the configuration the passes must carry
  function automatic void set_config(input int bits, input int bmap, input int jtc, input int ras,
                                     input int mode = 0, input int table_size = 0);
    cfg_hart = '0;
    cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH] = 7'(bits);
    cfg_hart[SBT_HART_CFG_BMAP_LSB+:SBT_HART_CFG_BMAP_WIDTH] = 6'(bmap);
    cfg_hart[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH] = 5'(jtc);
    cfg_hart[SBT_HART_CFG_RAS_LSB+:SBT_HART_CFG_RAS_WIDTH] = 6'(ras);
    cfg_hart[SBT_HART_CFG_PRIV_LSB+:SBT_HART_CFG_PRIV_WIDTH] = 4'hf;
    cfg_data = '0;
    cfg_data[SBT_CFG_DMODE_LSB+:SBT_CFG_DMODE_W] = 2'(mode);
    cfg_data[SBT_CFG_DTABLE_LSB+:SBT_CFG_DTABLE_W] = 5'(table_size);
    va = bits;
    cache_size = jtc;
    expect_va_code = va_code(bits);
    expect_bmap = 6'(bmap);
    expect_sync_config = {mode != 0, 6'(ras), jtc_code(jtc), 5'(bmap - 1), va_code(bits)};
    expect_data_config = {4'h0, jtc_code(table_size), 2'(mode)};
  endfunction

  // The back end samples the configuration as the enable rises.
  task automatic configure(input int bits, input int bmap, input int jtc, input int ras,
                           input int mode = 0, input int table_size = 0);
    hart_enable = 1'b0;
    repeat (2) @(negedge clk_core);
    set_config(bits, bmap, jtc, ras, mode, table_size);
    hart_enable = 1'b1;
    repeat (2) @(negedge clk_core);
  endtask

  // What the register file resets to
  task automatic reset_registers();
    cfg_hart = SBT_RST_HART_CFG[SBT_HART_CFG_STALL_EN_LSB:0];
    cfg_data = SBT_RST_HART_DCFG[SBT_CFG_DATA_W-1:0];
  endtask

  // The configuration that the back end holds out of reset
  task automatic check_reset_config(input string name);
    if (dut.u_former.cfg_va_code !== SBT_VA_64 || dut.u_former.cfg_bmap !== 6'd32 ||
        dut.u_former.cfg_sync_config !== {1'b0, 6'd0, 2'd0, 5'd31, SBT_VA_64} ||
        dut.u_former.cfg_data_config !== 8'h00 || dut.u_jtc.cfg_jtc_code !== 2'd0 ||
        dut.u_addr.cfg_va_code !== SBT_VA_64)
      fail($sformatf(
           "%s: configuration va %0d bmap %0d sync %h data %h jtc %0d out of reset",
           name,
           dut.u_former.cfg_va_code,
           dut.u_former.cfg_bmap,
           dut.u_former.cfg_sync_config,
           dut.u_former.cfg_data_config,
           dut.u_jtc.cfg_jtc_code
           ));
  endtask

  task automatic clear_back_end();
    @(negedge clk_core);
    fabric_reset = 1'b1;
    repeat (3) @(negedge clk_core);
    evq_model.delete();
    bq_model.delete();
    expect_q.delete();
    model_ref = '0;
    cache_clear();
    fabric_reset = 1'b0;
    @(negedge clk_core);
  endtask

  // DIRECTED ENTRIES
  // Each entry's expected ops are also held against values worked out by
  // hand, which pins the model to the reference it must use.
  function automatic void hand(input int pass, input int op, input logic [63:0] value,
                               input int length, input bit form, input bit hit, input int index);
    string where;
    if (pass >= made_q.size()) begin
      fail($sformatf("hand check of pass %0d, model made %0d", pass, made_q.size()));
      return;
    end
    where = made_q[pass].name;
    if (!made_q[pass].op_valid[op] || made_q[pass].op_length[op] != 4'(length) || made_q[pass].op_form[op] != form ||
        low_bytes(
            made_q[pass].op_value[op], length
        ) != low_bytes(
            value, length
        ) || made_q[pass].op_hit[op] != hit ||
            (hit && made_q[pass].op_index[op] != 4'(index))) begin
      fail($sformatf(
           "%s op %0d: model gives %h length %0d form %0b hit %0b index %0d, by hand %h %0d %0b %0b %0d",
           where,
           op,
           made_q[pass].op_value[op],
           made_q[pass].op_length[op],
           made_q[pass].op_form[op],
           made_q[pass].op_hit[op],
           made_q[pass].op_index[op],
           value,
           length,
           form,
           hit,
           index
           ));
    end
  endfunction

  function automatic void hand_lanes(input logic [3:0] lanes[$]);
    if (lanes.size() != made_q.size()) begin
      fail($sformatf(
           "%s: model made %0d passes, %0d by hand", made_q[0].name, made_q.size(), lanes.size()));
      return;
    end
    foreach (lanes[p]) begin
      if (made_q[p].lanes != lanes[p])
        fail($sformatf("%s: lanes %b, by hand %b", made_q[p].name, made_q[p].lanes, lanes[p]));
    end
  endfunction

  localparam logic [63:0] S0 = 64'h0000_0000_8000_0000;
  localparam logic [63:0] OVF_AT = 64'h0000_0000_8000_0456;
  localparam logic [63:0] S1 = 64'h0000_0000_8000_1000;
  localparam logic [63:0] S2 = 64'h0000_7fff_f000_0000;
  localparam logic [63:0] E = 64'h0000_7fff_f000_0024;
  localparam logic [63:0] H = 64'hffff_8000_0000_0100;
  localparam logic [63:0] T = 64'hffff_8000_0000_1334;

  task automatic directed_set(input string tag);
    entry_t   entry;
    payload_t payloads[$];

    // Known reference
    entry = empty_entry();
    entry.barrier[0] = SBT_BAR_SYNC;
    entry.map_bit[0] = 1'b1;
    payloads = '{new_payload(S0, SBT_REASON_ENABLE)};
    send(entry, payloads, {tag, " enable"});

    // Largest group: the OVF marker
    entry = empty_entry();
    entry.pmap[0] = 1'b1;
    entry.barrier[0] = SBT_BAR_OVF;
    entry.map = 32'h5;
    entry.map_count = 5'd3;
    payloads = '{new_payload(OVF_AT, 4'd0)};
    send(entry, payloads, {tag, " ovf marker"});
    hand_lanes('{4'b1111});
    hand(0, 0, 64'h456, 2, 1'b0, 1'b0, 0);

    // Largest group: overflow SYNC, context SYNC to S2, TRAP at E to H,
    // indirect jump to T in the handler
    entry = empty_entry();
    entry.map_bit = 4'b0011;
    entry.value = 4'b0001;
    entry.pmap[1] = 1'b1;
    entry.barrier[0] = SBT_BAR_SYNC;
    entry.barrier[1] = SBT_BAR_SYNC;
    entry.barrier[2] = SBT_BAR_TRAP;
    entry.tsel[2] = 1'b0;
    entry.target[0] = H;
    add_target(entry, 3, 1'b1, SBT_TGT_INDIRECT, T);
    entry.map = 32'h1;
    entry.map_count = 5'd1;
    payloads = '{
        new_payload(S1, SBT_REASON_OVERFLOW),
        new_payload(S2, SBT_REASON_CONTEXT),
        new_payload(E, 4'd0)
    };
    send(entry, payloads, {tag, " largest group"});
    hand_lanes('{4'b0001, 4'b0010, 4'b1100});
    hand(2, 0, 64'h24, 1, 1'b0, 1'b0, 0);
    hand(2, 1, 64'h1234, 2, 1'b0, 1'b0, 0);

    // Periodic SYNC and an indirect jump in one lane. The entry before it
    // fills the cache with the same target, which the SYNC must invalidate.
    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_4000_2000);
    add_target(entry, 1, 1'b1, SBT_TGT_INDIRECT, 64'h0000_0000_4000_2000);
    payloads.delete();
    send(entry, payloads, {tag, " fill"});
    hand(0, 1, 64'h0, 1, 1'b0, 1'b1, 1);

    entry = empty_entry();
    entry.barrier[0] = SBT_BAR_SYNC;
    add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_4000_2000);
    add_target(entry, 1, 1'b1, SBT_TGT_INDIRECT, 64'h0000_0000_4000_2000);
    payloads = '{new_payload(64'h0000_0000_4000_0000, SBT_REASON_PERIODIC)};
    send(entry, payloads, {tag, " periodic sync and jump"});
    hand_lanes('{4'b1111});
    hand(0, 0, 64'h2000, 2, 1'b0, 1'b0, 0);
    hand(0, 1, 64'h0, 1, 1'b0, 1'b1, 0);

    // Return-stack hit, then a TRAP against its target
    entry = empty_entry();
    entry.map_bit[0] = 1'b1;
    entry.value[0] = 1'b1;
    add_target(entry, 0, 1'b0, SBT_TGT_REF, 64'h0000_0000_4000_3000);
    entry.barrier[1] = SBT_BAR_TRAP;
    entry.tsel[1] = 1'b1;
    entry.target[1] = 64'h0000_0000_0000_0800;
    payloads = '{new_payload(64'h0000_0000_4000_2ffc, 4'd0)};
    send(entry, payloads, {tag, " ras hit and trap"});
    hand_lanes('{4'b1111});
    hand(0, 0, 64'hfc, 1, 1'b0, 1'b0, 0);

    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_ADDR, 64'h0000_0000_0000_0810);
    payloads.delete();
    send(entry, payloads, {tag, " xret"});
    hand(0, 0, 64'h10, 1, 1'b0, 1'b0, 0);

    // Four targets over two entries. The second entry's first lookup hits
    // what the previous pass inserted.
    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_4001_0000);
    entry.map_bit[1] = 1'b1;
    add_target(entry, 2, 1'b1, SBT_TGT_ADDR, 64'h0000_0000_4001_0040);
    send(entry, payloads, {tag, " targets 1 and 2"});
    hand(0, 0, 64'h4000_f7f0, 4, 1'b0, 1'b0, 0);
    hand(0, 1, 64'h40, 1, 1'b0, 1'b0, 0);

    entry = empty_entry();
    add_target(entry, 1, 1'b1, SBT_TGT_INDIRECT, 64'h0000_0000_4001_0000);
    add_target(entry, 3, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_4001_1000);
    send(entry, payloads, {tag, " targets 3 and 4"});
    hand(0, 0, 64'hc0, 1, 1'b0, 1'b1, 0);
    hand(0, 1, 64'h1000, 2, 1'b0, 1'b0, 0);

    // Hits on the entries the previous pass inserted, from either op
    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_4002_0000);
    send(entry, payloads, {tag, " insert b1"});
    hand(0, 0, 64'hf000, 3, 1'b0, 1'b0, 0);

    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_4002_0100);
    add_target(entry, 1, 1'b1, SBT_TGT_INDIRECT, 64'h0000_0000_4002_0000);
    send(entry, payloads, {tag, " insert b2, hit b1"});
    hand(0, 0, 64'h100, 2, 1'b0, 1'b0, 0);
    hand(0, 1, 64'hff00, 2, 1'b0, 1'b1, 2);

    entry = empty_entry();
    add_target(entry, 2, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_4002_0100);
    send(entry, payloads, {tag, " hit b2"});
    hand(0, 0, 64'h100, 2, 1'b0, 1'b1, 3);

    // Three passes: SYNC and a target, a TRAP, a STOP
    entry = empty_entry();
    entry.barrier[0] = SBT_BAR_SYNC;
    add_target(entry, 1, 1'b0, SBT_TGT_ADDR, 64'h0000_1000_0000_0100);
    entry.barrier[2] = SBT_BAR_TRAP;
    entry.tsel[2] = 1'b1;
    entry.target[1] = 64'hffff_ffff_ffff_f000;
    entry.barrier[3] = SBT_BAR_STOP;
    entry.flush = 1'b1;
    payloads = '{
        new_payload(64'h0000_1000_0000_0000, SBT_REASON_CONTEXT),
        new_payload(64'h0000_1000_0000_0108, 4'd0),
        new_payload(64'hffff_ffff_ffff_f030, 4'd0)
    };
    send(entry, payloads, {tag, " three passes"});
    hand_lanes('{4'b0011, 4'b0100, 4'b1000});
    hand(0, 0, 64'h100, 2, 1'b0, 1'b0, 0);
    hand(1, 0, 64'h8, 1, 1'b0, 1'b0, 0);
    hand(2, 0, 64'h30, 1, 1'b0, 1'b0, 0);

    // Three passes split by compressions and barriers together
    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_ADDR, 64'h0000_1000_0000_0200);
    entry.barrier[1] = SBT_BAR_TRAP;
    entry.tsel[1] = 1'b1;
    entry.target[1] = 64'h0000_0000_0000_4000;
    entry.barrier[2] = SBT_BAR_OVF;
    entry.barrier[3] = SBT_BAR_STOP;
    payloads = '{
        new_payload(64'h0000_1000_0000_0204, 4'd0),
        new_payload(64'h0000_0000_0000_4010, 4'd0),
        new_payload(64'h0000_0000_0000_3ff0, 4'd0)
    };
    send(entry, payloads, {tag, " trap ovf stop"});
    hand_lanes('{4'b0011, 4'b0100, 4'b1000});
    hand(0, 1, 64'h4, 1, 1'b0, 1'b0, 0);
    hand(1, 0, 64'h10, 1, 1'b0, 1'b0, 0);
    hand(2, 0, 64'hf0, 1, 1'b0, 1'b0, 0);

    // Four barriers, four passes
    entry = empty_entry();
    entry.barrier = {SBT_BAR_STOP, SBT_BAR_SYNC, SBT_BAR_TRAP, SBT_BAR_SYNC};
    entry.target[0] = 64'h0000_0000_0001_0000;
    payloads = '{
        new_payload(64'h0000_0000_2000_0000, SBT_REASON_START),
        new_payload(64'h0000_0000_2000_0010, 4'd0),
        new_payload(64'h0000_0000_3000_0000, SBT_REASON_CONTEXT),
        new_payload(64'h0000_0000_3000_0020, 4'd0)
    };
    send(entry, payloads, {tag, " four barriers"});
    hand_lanes('{4'b0001, 4'b0010, 4'b0100, 4'b1000});
    hand(1, 0, 64'h10, 1, 1'b0, 1'b0, 0);
    hand(3, 0, 64'h20, 1, 1'b0, 1'b0, 0);

    // A flush marker pads only
    entry = empty_entry();
    entry.flush = 1'b1;
    payloads.delete();
    send(entry, payloads, {tag, " flush only"});
    hand_lanes('{4'b1111});
  endtask

  // Eviction at four entries. The second op of a pass misses on the entry
  // its first op evicted, and the next pass misses on the one it evicted.
  task automatic eviction_set();
    entry_t   entry;
    payload_t payloads[$];
    entry = empty_entry();
    entry.barrier[0] = SBT_BAR_SYNC;
    payloads = '{new_payload(64'h0000_0000_5000_0000, SBT_REASON_ENABLE)};
    send(entry, payloads, "evict sync");
    payloads.delete();
    for (int n = 0; n < 2; n++) begin
      entry = empty_entry();
      add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_5000_0100 + 64'(n * 2 * 'h100));
      add_target(entry, 2, 1'b1, SBT_TGT_INDIRECT, 64'h0000_0000_5000_0200 + 64'(n * 2 * 'h100));
      send(entry, payloads, $sformatf("evict fill %0d", n));
    end
    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_5000_0500);
    add_target(entry, 1, 1'b1, SBT_TGT_INDIRECT, 64'h0000_0000_5000_0100);
    send(entry, payloads, "evict first");
    hand(0, 0, 64'h100, 2, 1'b0, 1'b0, 0);
    hand(0, 1, 64'hfc00, 2, 1'b0, 1'b0, 0);
    entry = empty_entry();
    add_target(entry, 0, 1'b0, SBT_TGT_INDIRECT, 64'h0000_0000_5000_0200);
    add_target(entry, 3, 1'b1, SBT_TGT_INDIRECT, 64'h0000_0000_5000_0500);
    send(entry, payloads, "evict second");
    hand(0, 0, 64'h100, 2, 1'b0, 1'b0, 0);
    hand(0, 1, 64'h300, 2, 1'b0, 1'b1, 0);
  endtask

  // RANDOM ENTRIES
  logic [63:0] walk;
  logic [63:0] pool[6];  // indirect targets that come back
  int pool_percent = 60;
  int barrier_percent = 7;

  function automatic logic [63:0] near_address();
    logic [63:0] value;
    int span = $urandom_range(va);
    case ($urandom_range(
        6
    ))
      0: value = {$urandom, $urandom};
      1: value = walk + (64'({$urandom, $urandom}) >> (64 - span));
      2: value = walk - (64'({$urandom, $urandom}) >> (64 - span));
      3: value = walk ^ (64'({$urandom, $urandom}) >> (64 - span));
      4: value = walk;
      5: value = pool[$urandom_range(5)];
      default: value = walk ^ (64'd1 << (va - 1));
    endcase
    value = canonical(value, va);
    walk  = value;
    return value;
  endfunction

  task automatic random_entry(input string name);
    entry_t entry = empty_entry();
    payload_t payloads[$];
    int slots = 0;
    bit reverse = $urandom_range(1) == 1;
    entry.map = $urandom;
    entry.map_count = 5'($urandom);
    entry.flush = $urandom_range(15) == 0;
    entry.target[0] = $urandom_range(99) < pool_percent ? pool[$urandom_range(5)] : near_address();
    entry.target[1] = $urandom_range(99) < pool_percent ? pool[$urandom_range(5)] : near_address();
    if ($urandom_range(9) == 0) begin
      // Marker
      entry.pmap[0] = 1'($urandom);
      entry.barrier[0] = $urandom_range(1) == 1 ? SBT_BAR_OVF : SBT_BAR_STOP;
      payloads.push_back(new_payload(near_address(), 4'd0));
      send(entry, payloads, name);
      return;
    end
    for (int l = 0; l < 4; l++) begin
      int pick = $urandom_range(99);
      entry.map_bit[l] = 1'($urandom);
      entry.value[l] = 1'($urandom);
      entry.pmap[l] = 1'($urandom);
      entry.full_map[l] = 1'($urandom);
      if (pick < 2 * barrier_percent) entry.barrier[l] = SBT_BAR_SYNC;
      else if (pick < 3 * barrier_percent && slots < 2) entry.barrier[l] = SBT_BAR_TRAP;
      else if (pick < 4 * barrier_percent) entry.barrier[l] = pick[0] ? SBT_BAR_STOP : SBT_BAR_OVF;
      if (entry.barrier[l] == SBT_BAR_NONE || entry.barrier[l] == SBT_BAR_SYNC) begin
        if (slots < 2 && $urandom_range(99) < 55) begin
          int kind = $urandom_range(3);
          entry.tgt[l] = kind == 0 ? SBT_TGT_ADDR : kind == 1 ? SBT_TGT_REF : SBT_TGT_INDIRECT;
        end
      end
      if (entry.barrier[l] == SBT_BAR_TRAP || entry.tgt[l] != SBT_TGT_NONE) begin
        entry.tsel[l] = 1'(slots) ^ reverse;
        slots++;
      end else begin
        entry.tsel[l] = 1'($urandom);
      end
      if (entry.barrier[l] != SBT_BAR_NONE) begin
        logic [3:0] reason = entry.barrier[l] == SBT_BAR_SYNC ? 4'($urandom_range(1, 6)) : 4'd0;
        payloads.push_back(new_payload(near_address(), reason));
      end
    end
    send(entry, payloads, name);
  endtask

  // Keep the queues a few entries ahead of the back end
  task automatic random_run(input string tag, input int count);
    for (int n = 0; n < count; n++) begin
      while (evq_model.size() > 6) @(negedge clk_core);
      random_entry($sformatf("%s entry %0d", tag, n));
    end
  endtask

  // One skid case: the directed set and a random run under one ready
  // pattern, with the events it must have produced
  task automatic skid_case(input string name, input ready_mode_t mode, input int low_cycles);
    int unsigned fills = skid_fills;
    int unsigned holds = skid_holds;
    int unsigned fell = ready_fell_on_arrival;
    int unsigned rose = ready_rose_on_arrival;
    int unsigned behind = ready_rose_behind_skid;
    ready_mode = mode;
    ready_low_cycles = low_cycles;
    directed_set(name);
    random_run(name, 400);
    drain(name);
    ready_mode = READY_RANDOM;
    if (skid_fills == fills) fail($sformatf("%s: no pass went into the skid slot", name));
    if (mode == READY_RUNS && low_cycles > 1 && skid_holds - holds < 20 * 2)
      fail($sformatf(
           "%s: the stages held behind a full slot for %0d cycles only", name, skid_holds - holds));
    if (mode == READY_FALL_ON_ARRIVAL && ready_fell_on_arrival == fell)
      fail($sformatf("%s: ready never fell as a pass arrived", name));
    if (mode == READY_RISE_ON_ARRIVAL && (ready_rose_on_arrival == rose ||
                                          ready_rose_behind_skid == behind))
      fail($sformatf("%s: ready never rose as a pass arrived behind a full slot", name));
  endtask

  // New walk start and target pool at the current VA width
  function automatic void scatter_addresses();
    walk = canonical({$urandom, $urandom}, va);
    foreach (pool[i]) pool[i] = canonical({$urandom, $urandom}, va);
  endfunction

  // SESSION CONFIGURATION
  // The register file resets at once under a busy session, some cycles
  // before the enable falls, and the drain after the fall still belongs to
  // the session.
  task automatic held_config_case();
    configure(57, 7, 8, 12, 3, 16);
    scatter_addresses();
    ready_percent = 50;
    random_run("held", 60);
    if (be_idle) fail("held: the back end was idle when the registers reset");
    reset_registers();
    random_run("held, registers reset", 300);
    hart_enable = 1'b0;
    random_run("held, drain", 100);
    drain("held");
  endtask

  // The first entry of a session is presented in the cycle the enable rises.
  task automatic first_entry_case();
    entry_t   entry;
    payload_t payloads[$];
    hart_enable = 1'b0;
    repeat (2) @(negedge clk_core);
    set_config(39, 3, 4, 5, 1, 8);
    scatter_addresses();
    entry = empty_entry();
    entry.barrier[0] = SBT_BAR_SYNC;
    add_target(entry, 1, 1'b0, SBT_TGT_INDIRECT, near_address());
    payloads = '{new_payload(near_address(), SBT_REASON_ENABLE)};
    @(posedge clk_core);
    send(entry, payloads, "first entry");
    @(negedge clk_core);
    hart_enable = 1'b1;
    random_run("first entry", 100);
    drain("first entry");
  endtask

  // A core reset in mid-traffic with the enable held high, and the restart
  // entry presented in the first cycle after it. The registers take other
  // values during the reset, which shows that the copy is taken again at
  // the restart rather than kept.
  task automatic restart_case();
    entry_t   entry;
    payload_t payloads[$];
    configure(48, 12, 16, 30, 2, 4);
    scatter_addresses();
    ready_percent = 60;
    random_run("before core reset", 40);
    @(negedge clk_core);
    rst_core_n = 1'b0;
    evq_model.delete();
    bq_model.delete();
    expect_q.delete();
    model_ref = '0;
    cache_clear();
    @(negedge clk_core);
    check_reset_config("core reset");
    set_config(64, 17, 8, 0, 3, 16);
    scatter_addresses();
    entry = empty_entry();
    entry.barrier[0] = SBT_BAR_SYNC;
    add_target(entry, 2, 1'b0, SBT_TGT_INDIRECT, near_address());
    payloads = '{new_payload(near_address(), SBT_REASON_RESTART)};
    send(entry, payloads, "restart");
    @(negedge clk_core);
    rst_core_n = 1'b1;
    random_run("after core reset", 200);
    drain("after core reset");
  endtask

  // SEQUENCE
  int unsigned seed;
  bit skid_only;
  int only_case;
  int widths[4] = '{39, 48, 57, 64};
  int sizes[4] = '{0, 4, 8, 16};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_ref = '0;
    cache_clear();
    walk = 64'h0000_0000_8000_1000;
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;
    @(negedge clk_core);
    check_reset_config("power-on");

    // +skid_only runs the skid cases alone, and +skid_case=n only the n-th,
    // to show what each one catches.
    skid_only = $test$plusargs("skid_only");
    if (!$value$plusargs("skid_case=%d", only_case)) only_case = 0;

    // Directed, back to back, then with stalls and late payloads
    if (!skid_only) begin
      configure(48, 32, 16, 8);
      ready_percent = 100;
      directed_set("plain");
      drain("plain");
      ready_percent  = 40;
      bq_gap_percent = 60;
      directed_set("stalled");
      drain("stalled");
      configure(64, 1, 4, 0);
      eviction_set();
      drain("eviction");
      bq_gap_percent = 0;
      ready_percent  = 100;
      eviction_set();
      drain("eviction plain");

      // Random, every VA width and cache size, with and without stalls
      for (int phase = 0; phase < 8; phase++) begin
        configure(widths[phase%4], $urandom_range(1, 32), sizes[(phase+phase/4)%4], $urandom_range(
                  32));
        scatter_addresses();
        barrier_percent = phase % 2 == 1 ? 7 : 2;
        ready_percent   = phase >= 4 ? 50 : 100;
        evq_gap_percent = phase >= 2 ? 20 : 0;
        bq_gap_percent  = phase >= 2 ? 30 : 0;
        random_run($sformatf("phase %0d", phase), 1200);
        drain($sformatf("phase %0d", phase));
      end
    end

    // Skid slot under set ready patterns, with late payloads and gaps
    configure(48, 8, 8, 16);
    scatter_addresses();
    barrier_percent = 7;
    evq_gap_percent = 0;
    bq_gap_percent  = 20;
    if (only_case == 0 || only_case == 1) skid_case("ready low one cycle", READY_RUNS, 1);
    if (only_case == 0 || only_case == 2) skid_case("ready low many cycles", READY_RUNS, 40);
    if (only_case == 0 || only_case == 3)
      skid_case("ready falls as a pass arrives", READY_FALL_ON_ARRIVAL, 0);
    if (only_case == 0 || only_case == 4)
      skid_case("ready rises as a pass arrives", READY_RISE_ON_ARRIVAL, 0);
    bq_gap_percent = 0;

    // Clear in mid-traffic, then carry on from a cleared reference
    if (!skid_only) begin
      ready_percent = 60;
      random_run("before clear", 40);
      clear_back_end();
      random_run("after clear", 300);
      drain("after clear");

      // Configuration held for the session
      evq_gap_percent = 0;
      held_config_case();
      first_entry_case();
      restart_case();

      if (pass_count_seen[3] == 0 || pass_count_seen[4] == 0)
        fail("no entry of three or four passes");
      if (hits_checked == 0 || xor_checked == 0) fail("no cache hit or no XOR form checked");
      if (bq_waits == 0) fail("the back end never waited on a late payload");
      for (int n = 1; n <= 8; n++) begin
        if (length_seen[n] == 0) fail($sformatf("no result of %0d bytes", n));
      end
    end
    if (errors == 0 && passes_checked > 0)
      $display(
          "PASS sbt_backend seed %0d: %0d passes, %0d ops, %0d hits, %0d XOR, %0d payload waits, entries of 1 to 4 passes %0d %0d %0d %0d",
          seed,
          passes_checked,
          ops_checked,
          hits_checked,
          xor_checked,
          bq_waits,
          pass_count_seen[1],
          pass_count_seen[2],
          pass_count_seen[3],
          pass_count_seen[4]
      );
    else $fatal(1, "FAIL sbt_backend seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL sbt_backend: time-out");
  end

endmodule
