// AXI writer and its mutated copy side by side from reset.

module sbt_axi_m017_miter (
    input wire clk_fabric,
    input wire rst_fabric_n,
    input wire sink_start,
    input wire sink_select,
    input wire sink_wrap,
    input wire [63:0] sink_base,
    input wire [63:0] sink_size,
    input wire seg_valid,
    input wire [127:0] seg_data,
    input wire seg_last,
    input wire awready,
    input wire wready,
    input wire bvalid,
    input wire [1:0] bresp,
    input wire [3:0] bid
);

  // Shared include files declare more constants than the miter uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fab_defs.vh"
  `include "sbt_axi_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [4:0] LAST_FRAME = 5'd31;

  // GOLD AND GATE OUTPUTS
  wire gold_seg_ready;
  wire gold_awvalid;
  wire [SBT_FAB_AXI_ADDR_W-1:0] gold_awaddr;
  wire [SBT_FAB_AXI_LEN_W-1:0] gold_awlen;
  wire [SBT_FAB_AXI_SIZE_W-1:0] gold_awsize;
  wire [SBT_FAB_AXI_BURST_W-1:0] gold_awburst;
  wire [SBT_FAB_AXI_ID_W-1:0] gold_awid;
  wire [SBT_FAB_AXI_CACHE_W-1:0] gold_awcache;
  wire [SBT_FAB_AXI_PROT_W-1:0] gold_awprot;
  wire gold_wvalid;
  wire [SBT_FAB_AXI_DATA_W-1:0] gold_wdata;
  wire [SBT_FAB_AXI_STRB_W-1:0] gold_wstrb;
  wire gold_wlast;
  wire gold_bready;
  wire gold_sink_full;
  wire gold_sink_wrapped;
  wire gold_sink_err;
  wire [SBT_FAB_OFFSET_W-1:0] gold_sink_wptr;
  wire [SBT_FAB_OFFSET_W-1:0] gold_sink_iptr;
  wire [SBT_FAB_AXI_ADDR_W-1:0] gold_err_addr;
  wire gold_sink_idle;

  wire gate_seg_ready;
  wire gate_awvalid;
  wire [SBT_FAB_AXI_ADDR_W-1:0] gate_awaddr;
  wire [SBT_FAB_AXI_LEN_W-1:0] gate_awlen;
  wire [SBT_FAB_AXI_SIZE_W-1:0] gate_awsize;
  wire [SBT_FAB_AXI_BURST_W-1:0] gate_awburst;
  wire [SBT_FAB_AXI_ID_W-1:0] gate_awid;
  wire [SBT_FAB_AXI_CACHE_W-1:0] gate_awcache;
  wire [SBT_FAB_AXI_PROT_W-1:0] gate_awprot;
  wire gate_wvalid;
  wire [SBT_FAB_AXI_DATA_W-1:0] gate_wdata;
  wire [SBT_FAB_AXI_STRB_W-1:0] gate_wstrb;
  wire gate_wlast;
  wire gate_bready;
  wire gate_sink_full;
  wire gate_sink_wrapped;
  wire gate_sink_err;
  wire [SBT_FAB_OFFSET_W-1:0] gate_sink_wptr;
  wire [SBT_FAB_OFFSET_W-1:0] gate_sink_iptr;
  wire [SBT_FAB_AXI_ADDR_W-1:0] gate_err_addr;
  wire gate_sink_idle;

  sbt_axi_writer gold (
      .clk_fabric(clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .sink_start(sink_start),
      .sink_select(sink_select),
      .sink_wrap(sink_wrap),
      .sink_base(sink_base),
      .sink_size(sink_size),
      .seg_valid(seg_valid),
      .seg_ready(gold_seg_ready),
      .seg_data(seg_data),
      .seg_last(seg_last),
      .awvalid(gold_awvalid),
      .awready(awready),
      .awaddr(gold_awaddr),
      .awlen(gold_awlen),
      .awsize(gold_awsize),
      .awburst(gold_awburst),
      .awid(gold_awid),
      .awcache(gold_awcache),
      .awprot(gold_awprot),
      .wvalid(gold_wvalid),
      .wready(wready),
      .wdata(gold_wdata),
      .wstrb(gold_wstrb),
      .wlast(gold_wlast),
      .bvalid(bvalid),
      .bready(gold_bready),
      .bresp(bresp),
      .bid(bid),
      .sink_full(gold_sink_full),
      .sink_wrapped(gold_sink_wrapped),
      .sink_err(gold_sink_err),
      .sink_wptr(gold_sink_wptr),
      .sink_iptr(gold_sink_iptr),
      .err_addr(gold_err_addr),
      .sink_idle(gold_sink_idle)
  );

  sbt_axi_writer_gate gate (
      .clk_fabric(clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .sink_start(sink_start),
      .sink_select(sink_select),
      .sink_wrap(sink_wrap),
      .sink_base(sink_base),
      .sink_size(sink_size),
      .seg_valid(seg_valid),
      .seg_ready(gate_seg_ready),
      .seg_data(seg_data),
      .seg_last(seg_last),
      .awvalid(gate_awvalid),
      .awready(awready),
      .awaddr(gate_awaddr),
      .awlen(gate_awlen),
      .awsize(gate_awsize),
      .awburst(gate_awburst),
      .awid(gate_awid),
      .awcache(gate_awcache),
      .awprot(gate_awprot),
      .wvalid(gate_wvalid),
      .wready(wready),
      .wdata(gate_wdata),
      .wstrb(gate_wstrb),
      .wlast(gate_wlast),
      .bvalid(bvalid),
      .bready(gate_bready),
      .bresp(bresp),
      .bid(bid),
      .sink_full(gate_sink_full),
      .sink_wrapped(gate_sink_wrapped),
      .sink_err(gate_sink_err),
      .sink_wptr(gate_sink_wptr),
      .sink_iptr(gate_sink_iptr),
      .err_addr(gate_err_addr),
      .sink_idle(gate_sink_idle)
  );

  // RESET HISTORY
  reg first = 1'b1;
  reg running_d1 = 1'b0;  // out of reset one cycle ago
  reg running_d2 = 1'b0;  // out of reset two cycles ago

  always @(posedge clk_fabric) begin
    first <= 1'b0;
    running_d1 <= rst_fabric_n;
    running_d2 <= running_d1;
  end

  // In the first cycle out of reset the gate's last-burst index still holds
  // its value from before the reset, and in the second its end flags can
  // differ from gold.
  wire first_out = rst_fabric_n & ~running_d1;
  wire second_out = rst_fabric_n & running_d1 & ~running_d2;

  // TRANSFER TRACKING
  reg [5:0] out_aw;  // address taken, no response yet
  reg [5:0] out_w;  // W burst done, no response yet
  reg [4:0] frame;  // frames taken by this sink, modulo one segment

  wire aw_take = gold_awvalid & awready;
  wire w_end = gold_wvalid & wready & gold_wlast;
  wire b_take = bvalid & gold_bready;
  wire frame_take = seg_valid & gold_seg_ready & sink_select;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      out_aw <= 6'd0;
      out_w  <= 6'd0;
      frame  <= 5'd0;
    end else begin
      out_aw <= out_aw + {5'd0, aw_take} - {5'd0, b_take};
      out_w  <= out_w + {5'd0, w_end} - {5'd0, b_take};
      if (frame_take) frame <= frame + 5'd1;
    end
  end

  // ENVIRONMENT
  // The run starts in reset, the funnel sends whole segments of 31 data
  // frames and an index frame, and the slave answers a burst only once its
  // address and its last beat are taken.
  always @(*) begin
    if (first) assume (!rst_fabric_n);
    if (frame_take && seg_last) assume (frame == LAST_FRAME);
    if (bvalid) assume (out_aw != 6'd0 && out_w != 6'd0);
  end

  // OUTPUTS
  always @(*) begin
    assert (gold_seg_ready == gate_seg_ready);
    assert (gold_awvalid == gate_awvalid);
    assert (gold_awaddr == gate_awaddr);
    assert (gold_awlen == gate_awlen);
    assert (gold_awsize == gate_awsize);
    assert (gold_awburst == gate_awburst);
    assert (gold_awid == gate_awid);
    assert (gold_awcache == gate_awcache);
    assert (gold_awprot == gate_awprot);
    assert (gold_wvalid == gate_wvalid);
    if (gold_wvalid) assert (gold_wdata == gate_wdata);
    assert (gold_wstrb == gate_wstrb);
    assert (gold_wlast == gate_wlast);
    assert (gold_bready == gate_bready);
    assert (gold_sink_full == gate_sink_full);
    assert (gold_sink_wrapped == gate_sink_wrapped);
    assert (gold_sink_err == gate_sink_err);
    assert (gold_sink_wptr == gate_sink_wptr);
    assert (gold_sink_iptr == gate_sink_iptr);
    assert (gold_err_addr == gate_err_addr);
    assert (gold_sink_idle == gate_sink_idle);
  end

  // INDUCTION LEMMAS
  // Every register other than the last-burst index and the end flags holds
  // the same value in both copies. The index agrees from the second cycle
  // out of reset and the end flags from the third. In the second cycle no
  // address, response or index frame can be taken, so the flags are not
  // read while they differ.
  always @(*) begin
    if (!second_out) begin
      assert (gold.sbt_axi_aw_end == gate.sbt_axi_aw_end);
      assert (gold.sbt_axi_b_end == gate.sbt_axi_b_end);
      assert (gold.sbt_axi_in_end == gate.sbt_axi_in_end);
    end
    if (rst_fabric_n && !first_out) assert (gold.sbt_axi_last == gate.sbt_axi_last);
    if (first_out || !rst_fabric_n) begin
      assert (gold.sbt_axi_wr_ptr == {SBT_AXI_STAGE_PTR_W{1'b0}});
      assert (gold.sbt_axi_rel_ptr == {SBT_AXI_SLOT_PTR_W{1'b0}});
      assert (!gold_awvalid && !gold_bready && !gold_seg_ready);
      assert (out_aw == 6'd0 && frame == 5'd0);
    end
    if (second_out) assert (!gold_awvalid && out_aw == 6'd0 && frame == 5'd0);

    assert (gold.sbt_axi_wr_ptr == gate.sbt_axi_wr_ptr);
    assert (gold.sbt_axi_rd_ptr == gate.sbt_axi_rd_ptr);
    assert (gold.sbt_axi_rel_ptr == gate.sbt_axi_rel_ptr);
    assert (gold.sbt_axi_out_count == gate.sbt_axi_out_count);
    assert (gold.sbt_axi_size_lo_dec == gate.sbt_axi_size_lo_dec);
    assert (gold.sbt_axi_size_borrow == gate.sbt_axi_size_borrow);
    assert (gold.sbt_axi_size_hi == gate.sbt_axi_size_hi);
    assert (gold.sbt_axi_size_hi_dec == gate.sbt_axi_size_hi_dec);

    assert (gold.u_in_seg.sbt_cnt_lo_next == gate.u_in_seg.sbt_cnt_lo_next);
    assert (gold.u_in_seg.sbt_cnt_carry == gate.u_in_seg.sbt_cnt_carry);
    assert (gold.u_in_seg.sbt_cnt_hi_next == gate.u_in_seg.sbt_cnt_hi_next);
    assert (gold.u_in_seg.count_value == gate.u_in_seg.count_value);
    assert (gold.u_aw_off.sbt_cnt_lo_next == gate.u_aw_off.sbt_cnt_lo_next);
    assert (gold.u_aw_off.sbt_cnt_carry == gate.u_aw_off.sbt_cnt_carry);
    assert (gold.u_aw_off.sbt_cnt_hi_next == gate.u_aw_off.sbt_cnt_hi_next);
    assert (gold.u_aw_off.count_value == gate.u_aw_off.count_value);
    assert (gold.u_aw_addr.sbt_cnt_lo_next == gate.u_aw_addr.sbt_cnt_lo_next);
    assert (gold.u_aw_addr.sbt_cnt_carry == gate.u_aw_addr.sbt_cnt_carry);
    assert (gold.u_aw_addr.sbt_cnt_hi_next == gate.u_aw_addr.sbt_cnt_hi_next);
    assert (gold.u_aw_addr.count_value == gate.u_aw_addr.count_value);
    assert (gold.u_b_off.sbt_cnt_lo_next == gate.u_b_off.sbt_cnt_lo_next);
    assert (gold.u_b_off.sbt_cnt_carry == gate.u_b_off.sbt_cnt_carry);
    assert (gold.u_b_off.sbt_cnt_hi_next == gate.u_b_off.sbt_cnt_hi_next);
    assert (gold.u_b_off.count_value == gate.u_b_off.count_value);
    assert (gold.u_b_addr.sbt_cnt_lo_next == gate.u_b_addr.sbt_cnt_lo_next);
    assert (gold.u_b_addr.sbt_cnt_carry == gate.u_b_addr.sbt_cnt_carry);
    assert (gold.u_b_addr.sbt_cnt_hi_next == gate.u_b_addr.sbt_cnt_hi_next);
    assert (gold.u_b_addr.count_value == gate.u_b_addr.count_value);
  end

  // STAGED BEATS
  // The staging RAM and WDATA have no reset, so the two copies can differ in
  // any entry that holds no beat. Entries from the read pointer up to the
  // write pointer are compared, with the pointer order that formal-axi also
  // proves.
  wire [SBT_AXI_STAGE_PTR_W-1:0] rel_beat = {gold.sbt_axi_rel_ptr, {SBT_AXI_BEAT_W{1'b0}}};
  wire [SBT_AXI_STAGE_PTR_W-1:0] to_release = rel_beat - gold.sbt_axi_rd_ptr;
  wire [SBT_AXI_STAGE_PTR_W-1:0] to_issue = gold.sbt_axi_wr_ptr - rel_beat;
  wire [SBT_AXI_STAGE_PTR_W:0] held = {1'b0, to_release} + {1'b0, to_issue};

  always @(*) begin
    assert (to_release <= SBT_AXI_STAGE_BEATS && to_issue <= SBT_AXI_STAGE_BEATS);
    assert (held <= SBT_AXI_STAGE_BEATS);
    if (gold_seg_ready && !gold_sink_err && !gold_sink_full) assert (held < SBT_AXI_STAGE_BEATS);
    if (gold.sbt_axi_rd_ptr[SBT_AXI_BEAT_W-1:0] != {SBT_AXI_BEAT_W{1'b0}})
      assert (gold.sbt_axi_rel_ptr != gold.sbt_axi_rd_ptr[SBT_AXI_STAGE_PTR_W-1:SBT_AXI_BEAT_W]);
  end

  genvar entry;
  generate
    for (entry = 0; entry < SBT_AXI_STAGE_BEATS; entry = entry + 1) begin : g_stage
      wire [SBT_AXI_STAGE_IDX_W-1:0] offset = entry[SBT_AXI_STAGE_IDX_W-1:0] -
          gold.sbt_axi_rd_ptr[SBT_AXI_STAGE_IDX_W-1:0];

      always @(*) begin
        if ({2'b00, offset} < held) assert (gold.sbt_axi_stage[entry] == gate.sbt_axi_stage[entry]);
      end
    end
  endgenerate

endmodule
