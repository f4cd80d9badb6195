module sbt_axi_formal (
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
    input wire [1:0] bresp
);

  wire seg_ready;
  wire awvalid;
  wire [63:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awid;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire wvalid;
  wire [127:0] wdata;
  wire [15:0] wstrb;
  wire wlast;
  wire bready;
  wire sink_full;
  wire sink_wrapped;
  wire sink_err;
  wire [63:0] sink_wptr;
  wire [63:0] sink_iptr;
  wire [63:0] err_addr;
  wire sink_idle;

  sbt_axi_writer dut (
      .clk_fabric(clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .sink_start(sink_start),
      .sink_select(sink_select),
      .sink_wrap(sink_wrap),
      .sink_base(sink_base),
      .sink_size(sink_size),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg_data(seg_data),
      .seg_last(seg_last),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awid(awid),
      .awcache(awcache),
      .awprot(awprot),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bresp(bresp),
      .bid(4'h0),
      .sink_full(sink_full),
      .sink_wrapped(sink_wrapped),
      .sink_err(sink_err),
      .sink_wptr(sink_wptr),
      .sink_iptr(sink_iptr),
      .err_addr(err_addr),
      .sink_idle(sink_idle)
  );

endmodule

// Proof checker, bound into the writer so that the induction lemmas can
// name its pointers. The properties themselves use ports only.
module sbt_axi_formal_check (
    input wire clk_fabric,
    input wire rst_fabric_n,
    input wire sink_start,
    input wire sink_select,
    input wire sink_wrap,
    input wire [63:0] sink_base,
    input wire [63:0] sink_size,
    input wire seg_valid,
    input wire seg_ready,
    input wire seg_last,
    input wire awvalid,
    input wire awready,
    input wire [63:0] awaddr,
    input wire [7:0] awlen,
    input wire [2:0] awsize,
    input wire [1:0] awburst,
    input wire wvalid,
    input wire wready,
    input wire wlast,
    input wire bvalid,
    input wire bready,
    input wire [1:0] bresp,
    input wire sink_full,
    input wire sink_err,
    input wire sink_idle,
    input wire [5:0] wr_ptr,
    input wire [5:0] rd_ptr,
    input wire [1:0] rel_ptr,
    input wire [4:0] out_count
);

  localparam [5:0] MAX_OUTSTANDING = 6'd16;
  localparam [3:0] LAST_BEAT = 4'd15;
  localparam [4:0] LAST_FRAME = 5'd31;
  localparam [5:0] STAGE_BEATS = 6'd32;

  // TRANSFER TRACKING
  reg first = 1'b1;
  reg aw_waiting;
  reg err_seen;
  reg [5:0] out_aw;  // address taken, no response yet
  reg [5:0] out_w;  // W burst done, no response yet
  reg [5:0] w_open;  // address presented, W burst not done
  reg [3:0] beat;
  reg [4:0] frame;
  reg [1:0] last_resp;
  reg b_waiting;
  reg aw_held;
  reg w_held;
  reg w_due;
  reg [63:0] last_awaddr;
  reg last_wlast;
  reg [63:0] last_base;
  reg [63:0] last_size;
  reg last_wrap;

  wire aw_take = awvalid && awready;
  wire w_take = wvalid && wready;
  wire b_take = bvalid && bready;
  wire w_end = w_take && wlast;
  wire aw_first = awvalid && !aw_waiting;
  wire [5:0] w_open_after = w_open + {5'd0, aw_first} - {5'd0, w_end};
  wire [5:0] rel_beat = {rel_ptr, 4'd0};
  wire [5:0] to_release = rel_beat - rd_ptr;
  wire [5:0] to_issue = wr_ptr - rel_beat;
  wire [1:0] bursts_loading = rel_ptr - rd_ptr[5:4];
  wire [6:0] held = {1'b0, to_release} + {1'b0, to_issue};

  always @(posedge clk_fabric) begin
    first <= 1'b0;
    last_base <= sink_base;
    last_size <= sink_size;
    last_wrap <= sink_wrap;
  end

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      aw_waiting <= 1'b0;
      err_seen <= 1'b0;
      out_aw <= 6'd0;
      out_w <= 6'd0;
      w_open <= 6'd0;
      beat <= 4'd0;
      frame <= 5'd0;
      last_resp <= 2'd0;
      b_waiting <= 1'b0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      w_due <= 1'b0;
      last_awaddr <= 64'd0;
      last_wlast <= 1'b0;
    end else begin
      aw_waiting <= awvalid && !awready;
      if (sink_start) err_seen <= 1'b0;
      else if (b_take && bresp[1]) err_seen <= 1'b1;
      out_aw <= out_aw + {5'd0, aw_take} - {5'd0, b_take};
      out_w  <= out_w + {5'd0, w_end} - {5'd0, b_take};
      w_open <= w_open_after;
      if (w_take) beat <= beat + 4'd1;
      if (seg_valid && seg_ready && sink_select) frame <= frame + 5'd1;
      last_resp <= bresp;
      b_waiting <= bvalid && !bready;
      aw_held <= awvalid && !awready;
      w_held <= wvalid && !wready;
      w_due <= (w_open_after != 6'd0);
      last_awaddr <= awaddr;
      last_wlast <= wlast;
    end
  end

  // ENVIRONMENT
  // One session configuration, a start only when idle, whole segments, and
  // a slave that answers in order once both address and data are done.
  always @(*) begin
    if (first) assume (!rst_fabric_n);
    assume (sink_base[11:0] == 12'h000);
    assume (sink_size[11:0] == 12'h000);
    assume (sink_size != 64'd0);
    if (!first) assume (sink_base == last_base && sink_size == last_size && sink_wrap == last_wrap);
    if (sink_start) assume (sink_idle);
    if (seg_valid && seg_ready && sink_select) assume (seg_last == (frame == LAST_FRAME));
    if (bvalid) assume (out_aw != 6'd0 && out_w != 6'd0);
    if (b_waiting && rst_fabric_n) assume (bvalid && bresp == last_resp);
  end

  // PROPERTIES
  always @(*) begin
    if (rst_fabric_n) begin
      assert (out_aw + {5'd0, awvalid} <= MAX_OUTSTANDING);
      if (awvalid) assert (awaddr[7:0] == 8'h00 && awlen == 8'd15 && awsize == 3'd4);
      if (awvalid) assert (awburst == 2'b01);
      if (wvalid) assert (wlast == (beat == LAST_BEAT));
      if (wvalid) assert (w_open != 6'd0);
      if (w_due) assert (wvalid);
      if (aw_first) assert (!err_seen);
      if (aw_held) assert (awvalid && awaddr == last_awaddr);
      if (w_held) assert (wvalid && wlast == last_wlast);
      if (sink_idle) assert (out_aw == 6'd0 && w_open == 6'd0 && !awvalid && !wvalid);
      if (sink_err || sink_full) assert (seg_ready);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_fabric_n) begin
      cover (w_end && w_open == 6'd1 && aw_take);
      cover (w_end && awvalid && !aw_first && w_open_after == 6'd1);
      cover (b_take && bresp[1] && out_aw == 6'd2);
      cover (err_seen && seg_valid && seg_ready && sink_select);
    end
  end

  // INDUCTION LEMMAS
  always @(*) begin
    if (rst_fabric_n) begin
      assert (out_aw <= MAX_OUTSTANDING && out_w <= MAX_OUTSTANDING && w_open <= 6'd3);
      assert ({1'b0, out_count} == out_aw + {5'd0, awvalid});
      assert (to_release <= STAGE_BEATS && to_issue <= STAGE_BEATS);
      assert (held <= {1'b0, STAGE_BEATS});
      if (seg_ready && !sink_err && !sink_full) assert (held < {1'b0, STAGE_BEATS});
      assert (w_open + {5'd0, aw_first} == {4'd0, bursts_loading} + {5'd0, wvalid && wlast});
      assert (out_w + w_open + {5'd0, aw_first} == out_aw + {5'd0, awvalid});
      if (rd_ptr[3:0] != 4'd0) assert (bursts_loading != 2'd0);
      if (wvalid)
        assert (rd_ptr[3:0] == beat + 4'd1);
        else assert (beat == 4'd0 && rd_ptr[3:0] == 4'd0);
      if (aw_waiting) assert (awvalid);
      assert (err_seen == sink_err);
    end
  end

endmodule

bind sbt_axi_writer sbt_axi_formal_check u_formal_check (
    .clk_fabric(clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .sink_start(sink_start),
    .sink_select(sink_select),
    .sink_wrap(sink_wrap),
    .sink_base(sink_base),
    .sink_size(sink_size),
    .seg_valid(seg_valid),
    .seg_ready(seg_ready),
    .seg_last(seg_last),
    .awvalid(awvalid),
    .awready(awready),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(awsize),
    .awburst(awburst),
    .wvalid(wvalid),
    .wready(wready),
    .wlast(wlast),
    .bvalid(bvalid),
    .bready(bready),
    .bresp(bresp),
    .sink_full(sink_full),
    .sink_err(sink_err),
    .sink_idle(sink_idle),
    .wr_ptr(sbt_axi_wr_ptr),
    .rd_ptr(sbt_axi_rd_ptr),
    .rel_ptr(sbt_axi_rel_ptr),
    .out_count(sbt_axi_out_count)
);
