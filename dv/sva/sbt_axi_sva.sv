// WRITER CHECKER
module sbt_axi_sva (
    input logic clk_fabric,
    input logic rst_fabric_n,
    input logic sink_start,
    input logic sink_select,
    input logic [63:0] sink_base,
    input logic [63:0] sink_size,
    input logic seg_valid,
    input logic seg_ready,
    input logic seg_last,
    input logic awvalid,
    input logic awready,
    input logic [63:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awid,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [127:0] wdata,
    input logic [15:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [1:0] bresp,
    input logic sink_full,
    input logic sink_err,
    input logic sink_idle
);

  localparam int MAX_OUTSTANDING = 16;
  localparam int LAST_BEAT = 15;
  localparam int SEG_FRAMES = 32;

  default clocking cb @(posedge clk_fabric);
  endclocking
  default disable iff (!rst_fabric_n);

  // Transfer tracking
  logic aw_take;
  logic w_take;
  logic b_take;
  logic aw_first;
  logic aw_waiting;
  logic err_seen;
  int unsigned outstanding;
  int unsigned w_open;
  int unsigned w_open_after;
  int unsigned beat;
  int unsigned frame;

  assign aw_take = awvalid && awready;
  assign w_take = wvalid && wready;
  assign b_take = bvalid && bready;
  assign aw_first = awvalid && !aw_waiting;
  assign w_open_after = w_open + 32'(aw_first) - 32'(w_take && wlast);

  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      aw_waiting <= 1'b0;
      err_seen <= 1'b0;
      outstanding <= 0;
      w_open <= 0;
      beat <= 0;
      frame <= 0;
    end else begin
      aw_waiting <= awvalid && !awready;
      if (sink_start) err_seen <= 1'b0;
      else if (b_take && bresp[1]) err_seen <= 1'b1;
      outstanding <= outstanding + 32'(aw_take) - 32'(b_take);
      w_open <= w_open_after;
      if (w_take) beat <= wlast ? 0 : beat + 1;
      if (seg_valid && seg_ready && sink_select) frame <= (frame + 1) % SEG_FRAMES;
    end
  end

  // Handshake stability
  aw_held :
  assert property (awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen, awsize, awburst, awid, awcache, awprot}
  ));
  w_held :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));
  // Registered outputs hold their random start values until the first edge
  // inside the reset, so the check starts one edge later.
  bit reset_seen = 1'b0;
  always @(posedge clk_fabric) reset_seen <= !rst_fabric_n;
  reset_quiet :
  assert property (disable iff (1'b0) !rst_fabric_n && reset_seen |->
      !awvalid && !wvalid && !bready && !seg_ready);

  // Fixed burst shape
  aw_shape :
  assert property (awvalid |-> awlen == 8'd15 && awsize == 3'd4 && awburst == 2'b01 &&
      awid == 4'd0 && awcache == 4'b0011 && awprot == 3'b000);
  w_strobes :
  assert property (wvalid |-> wstrb == 16'hffff);
  w_last_beat :
  assert property (wvalid |-> wlast == (beat == LAST_BEAT));

  // Address rules
  aw_aligned :
  assert property (awvalid |-> awaddr[7:0] == 8'h00);
  aw_in_4k :
  assert property (awvalid |-> {1'b0, awaddr[11:0]} + 13'd256 <= 13'h1000);
  aw_in_buffer :
  assert property (awvalid |-> awaddr - sink_base < sink_size);

  // Outstanding bursts
  out_limit :
  assert property (outstanding + 32'(awvalid) <= MAX_OUTSTANDING);

  // Data follows its address
  w_after_aw :
  assert property (wvalid |-> w_open != 0);
  w_streams :
  assert property (w_open_after != 0 |=> wvalid);

  // Error stop
  no_aw_after_error :
  assert property (aw_first |-> !err_seen);
  err_sticky :
  assert property (sink_err && !sink_start |=> sink_err);
  stopped_takes_all :
  assert property (sink_err || sink_full |-> seg_ready);

  // Idle
  idle_quiet :
  assert property (sink_idle |-> outstanding == 0 && w_open == 0 && !awvalid && !wvalid);

  // Rules of the neighbours
  b_has_burst :
  assert property (bvalid |-> outstanding != 0);
  start_when_idle :
  assert property (sink_start |-> sink_idle);
  seg_framing :
  assert property (seg_valid && seg_ready && sink_select |-> seg_last == (frame == SEG_FRAMES - 1));

  cover_full_outstanding :
  cover property (outstanding == MAX_OUTSTANDING);
  cover_error_drain :
  cover property (err_seen && outstanding > 1);
  cover_w_back_to_back :
  cover property (w_take && wlast ##1 w_take);
  cover_full :
  cover property ($rose(sink_full));

endmodule

// COUNTER CHECKER
module sbt_axi_count_sva (
    input logic clk_fabric,
    input logic rst_fabric_n,
    input logic count_load,
    input logic count_step
);

  default clocking cb @(posedge clk_fabric);
  endclocking
  default disable iff (!rst_fabric_n); step_spaced :
  assert property (count_load || count_step |=> !count_step);

endmodule

bind sbt_axi_writer sbt_axi_sva u_axi_sva (
    .clk_fabric(clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .sink_start(sink_start),
    .sink_select(sink_select),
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
    .sink_full(sink_full),
    .sink_err(sink_err),
    .sink_idle(sink_idle)
);

bind sbt_axi_count sbt_axi_count_sva u_count_sva (
    .clk_fabric  (clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .count_load  (count_load),
    .count_step  (count_step)
);
