// AXI4 writer of trace segments into a buffer in system memory.

module sbt_axi_writer (
    clk_fabric,
    rst_fabric_n,
    sink_start,
    sink_select,
    sink_wrap,
    sink_base,
    sink_size,
    seg_valid,
    seg_ready,
    seg_data,
    seg_last,
    awvalid,
    awready,
    awaddr,
    awlen,
    awsize,
    awburst,
    awid,
    awcache,
    awprot,
    wvalid,
    wready,
    wdata,
    wstrb,
    wlast,
    bvalid,
    bready,
    bresp,
    bid,
    sink_full,
    sink_wrapped,
    sink_err,
    sink_wptr,
    sink_iptr,
    err_addr,
    sink_idle
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fab_defs.vh"
  `include "sbt_axi_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LO_LSB = SBT_AXI_BURST_SHIFT;
  localparam HI_LSB = SBT_AXI_BURST_SHIFT + SBT_AXI_HALF_W;
  localparam HI_W = SBT_AXI_IDX_W - SBT_AXI_HALF_W;
  localparam SEG_HALF_W = SBT_AXI_HALF_W - 1;

  input wire clk_fabric;
  input wire rst_fabric_n;
  input wire sink_start;  // session start, one cycle
  input wire sink_select;  // this sink takes the session
  input wire sink_wrap;
  // Bits 7:0 of the base and size are zero by rule and are not read, and
  // bid is ignored because every burst uses ID 0.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_FAB_AXI_ADDR_W-1:0] sink_base;  // 4 KB aligned
  input wire [SBT_FAB_AXI_ADDR_W-1:0] sink_size;  // multiple of 4 KB
  input wire [SBT_FAB_AXI_ID_W-1:0] bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seg_valid;
  output reg seg_ready;
  input wire [SBT_FRAME_W-1:0] seg_data;
  input wire seg_last;  // index frame
  output reg awvalid;
  input wire awready;
  output wire [SBT_FAB_AXI_ADDR_W-1:0] awaddr;
  output wire [SBT_FAB_AXI_LEN_W-1:0] awlen;
  output wire [SBT_FAB_AXI_SIZE_W-1:0] awsize;
  output wire [SBT_FAB_AXI_BURST_W-1:0] awburst;
  output wire [SBT_FAB_AXI_ID_W-1:0] awid;
  output wire [SBT_FAB_AXI_CACHE_W-1:0] awcache;
  output wire [SBT_FAB_AXI_PROT_W-1:0] awprot;
  output reg wvalid;
  input wire wready;
  output reg [SBT_FAB_AXI_DATA_W-1:0] wdata;
  output wire [SBT_FAB_AXI_STRB_W-1:0] wstrb;
  output reg wlast;
  input wire bvalid;
  output reg bready;
  input wire [SBT_FAB_AXI_RESP_W-1:0] bresp;
  output reg sink_full;
  output reg sink_wrapped;
  output reg sink_err;
  output wire [SBT_FAB_OFFSET_W-1:0] sink_wptr;
  output wire [SBT_FAB_OFFSET_W-1:0] sink_iptr;
  output reg [SBT_FAB_AXI_ADDR_W-1:0] err_addr;
  output wire sink_idle;

  reg [SBT_FRAME_W-1:0] sbt_axi_stage[0:SBT_AXI_STAGE_BEATS-1];
  reg [SBT_AXI_STAGE_PTR_W-1:0] sbt_axi_wr_ptr;  // next beat to fill
  reg [SBT_AXI_STAGE_PTR_W-1:0] sbt_axi_rd_ptr;  // next beat to send
  reg [SBT_AXI_SLOT_PTR_W-1:0] sbt_axi_rel_ptr;  // next burst to issue
  reg [SBT_AXI_OUT_W-1:0] sbt_axi_out_count;  // issued, response not taken
  reg [SBT_AXI_HALF_W-1:0] sbt_axi_size_lo_dec;
  reg sbt_axi_size_borrow;
  reg [HI_W-1:0] sbt_axi_size_hi;
  reg [HI_W-1:0] sbt_axi_size_hi_dec;
  reg [SBT_AXI_IDX_W-1:0] sbt_axi_last;  // index of the last burst
  reg sbt_axi_aw_end;
  reg sbt_axi_b_end;
  reg sbt_axi_in_end;
  wire [SBT_AXI_IDX_W-1:0] sbt_axi_aw_off;
  wire [SBT_AXI_IDX_W-1:0] sbt_axi_aw_addr;
  wire [SBT_AXI_IDX_W-1:0] sbt_axi_b_off;
  wire [SBT_AXI_IDX_W-1:0] sbt_axi_b_addr;
  wire [SBT_AXI_SEG_IDX_W-1:0] sbt_axi_in_seg;
  wire [SBT_AXI_IDX_W-1:0] sbt_axi_base_idx;
  wire sbt_axi_fill;
  wire sbt_axi_seg_end;
  wire sbt_axi_full_now;
  wire sbt_axi_in_wrap;
  wire sbt_axi_issue;
  wire sbt_axi_aw_take;
  wire sbt_axi_aw_wrap;
  wire sbt_axi_w_avail;
  wire sbt_axi_w_load;
  wire sbt_axi_b_take;
  wire sbt_axi_b_error;
  wire sbt_axi_b_okay;
  wire sbt_axi_b_fail;
  wire sbt_axi_b_wrap;
  wire sbt_axi_discard_next;
  wire [SBT_AXI_STAGE_PTR_W-1:0] sbt_axi_wr_ptr_next;
  wire [SBT_AXI_STAGE_PTR_W-1:0] sbt_axi_rd_ptr_next;
  wire [SBT_AXI_STAGE_PTR_W-1:0] sbt_axi_held_next;

  assign sbt_axi_base_idx = sink_base[SBT_FAB_AXI_ADDR_W-1:SBT_AXI_BURST_SHIFT];

  // SIZE LIMIT
  // The index of the last burst is decremented in two halves over two
  // cycles. SINK_SIZE is held for the whole session, and the first burst
  // comes at least 16 cycles after the start.
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_axi_size_lo_dec <= {SBT_AXI_HALF_W{1'b0}};
      sbt_axi_size_borrow <= 1'b0;
      sbt_axi_size_hi     <= {HI_W{1'b0}};
      sbt_axi_size_hi_dec <= {HI_W{1'b0}};
      sbt_axi_last        <= {SBT_AXI_IDX_W{1'b0}};
    end else begin
      sbt_axi_size_lo_dec <= sink_size[LO_LSB+:SBT_AXI_HALF_W] - 1'b1;
      sbt_axi_size_borrow <= ~|sink_size[LO_LSB+:SBT_AXI_HALF_W];
      sbt_axi_size_hi <= sink_size[HI_LSB+:HI_W];
      sbt_axi_size_hi_dec <= sink_size[HI_LSB+:HI_W] - 1'b1;
      sbt_axi_last <= {
        sbt_axi_size_borrow ? sbt_axi_size_hi_dec : sbt_axi_size_hi, sbt_axi_size_lo_dec
      };
    end
  end

  // END FLAGS
  // A counter never steps in the cycle after it changed, so flags compared
  // from its registered value are current at every step.
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_axi_aw_end <= 1'b0;
      sbt_axi_b_end  <= 1'b0;
      sbt_axi_in_end <= 1'b0;
    end else begin
      sbt_axi_aw_end <= (sbt_axi_aw_off == sbt_axi_last);
      sbt_axi_b_end  <= (sbt_axi_b_off == sbt_axi_last);
      sbt_axi_in_end <= (sbt_axi_in_seg == sbt_axi_last[SBT_AXI_IDX_W-1:1]);
    end
  end

  // SEGMENT INPUT
  // After an error or a stop on full, frames are taken and dropped, so the
  // funnel never stalls on a dead sink.
  assign sbt_axi_fill = seg_valid & seg_ready & sink_select & ~sink_err & ~sink_full &
      ~sbt_axi_b_error;
  assign sbt_axi_seg_end = sbt_axi_fill & seg_last;
  assign sbt_axi_full_now = sbt_axi_seg_end & sbt_axi_in_end & ~sink_wrap;
  assign sbt_axi_in_wrap = sbt_axi_seg_end & sbt_axi_in_end & sink_wrap;

  always @(posedge clk_fabric) begin
    if (sbt_axi_fill) begin
      sbt_axi_stage[sbt_axi_wr_ptr[SBT_AXI_STAGE_IDX_W-1:0]] <= seg_data;
    end
  end

  sbt_axi_count #(
      .WIDTH(SBT_AXI_SEG_IDX_W),
      .LO_W (SEG_HALF_W)
  ) u_in_seg (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .count_load  (sink_start | sbt_axi_in_wrap),
      .count_base  ({SBT_AXI_SEG_IDX_W{1'b0}}),
      .count_step  (sbt_axi_seg_end),
      .count_value (sbt_axi_in_seg)
  );

  // STAGING POINTERS
  // The first error drops every whole or partial burst not yet issued.
  assign sbt_axi_wr_ptr_next = sbt_axi_b_fail ? {sbt_axi_rel_ptr, {SBT_AXI_BEAT_W{1'b0}}} :
      sbt_axi_wr_ptr + {{(SBT_AXI_STAGE_PTR_W - 1) {1'b0}}, sbt_axi_fill};
  assign sbt_axi_rd_ptr_next = sbt_axi_rd_ptr +
      {{(SBT_AXI_STAGE_PTR_W - 1) {1'b0}}, sbt_axi_w_load};
  assign sbt_axi_held_next = sbt_axi_wr_ptr_next - sbt_axi_rd_ptr_next;
  assign sbt_axi_discard_next = ~sink_start &
      (sink_err | sbt_axi_b_error | sink_full | sbt_axi_full_now);

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_axi_wr_ptr <= {SBT_AXI_STAGE_PTR_W{1'b0}};
      sbt_axi_rd_ptr <= {SBT_AXI_STAGE_PTR_W{1'b0}};
      seg_ready      <= 1'b0;
    end else begin
      sbt_axi_wr_ptr <= sbt_axi_wr_ptr_next;
      sbt_axi_rd_ptr <= sbt_axi_rd_ptr_next;
      seg_ready <= sbt_axi_discard_next |
          (sbt_axi_held_next != SBT_AXI_STAGE_BEATS[SBT_AXI_STAGE_PTR_W-1:0]);
    end
  end

  // SESSION FLAGS
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sink_full    <= 1'b0;
      sink_wrapped <= 1'b0;
      sink_err     <= 1'b0;
      err_addr     <= {SBT_FAB_AXI_ADDR_W{1'b0}};
    end else if (sink_start) begin
      sink_full    <= 1'b0;
      sink_wrapped <= 1'b0;
      sink_err     <= 1'b0;
      err_addr     <= {SBT_FAB_AXI_ADDR_W{1'b0}};
    end else begin
      if (sbt_axi_full_now) begin
        sink_full <= 1'b1;
      end
      if (sbt_axi_aw_wrap) begin
        sink_wrapped <= 1'b1;
      end
      if (sbt_axi_b_fail) begin
        sink_err <= 1'b1;
        err_addr <= {sbt_axi_b_addr, {SBT_AXI_BURST_SHIFT{1'b0}}};
      end
    end
  end

  // ADDRESS CHANNEL
  // A burst is issued once its 16 beats are staged. The error taken in this
  // cycle blocks it too, so no address is presented after an error
  // response. Its W beats may start before AWREADY, as the AXI dependency
  // rules require.
  assign sbt_axi_issue = ~awvalid & (sbt_axi_wr_ptr[SBT_AXI_STAGE_PTR_W-1:SBT_AXI_BEAT_W] !=
      sbt_axi_rel_ptr) & (sbt_axi_out_count < SBT_AXI_MAX_OUT) & ~sink_err & ~sbt_axi_b_error;
  assign sbt_axi_aw_take = awvalid & awready;
  assign sbt_axi_aw_wrap = sbt_axi_aw_take & sbt_axi_aw_end & sink_wrap;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      awvalid           <= 1'b0;
      sbt_axi_rel_ptr   <= {SBT_AXI_SLOT_PTR_W{1'b0}};
      sbt_axi_out_count <= {SBT_AXI_OUT_W{1'b0}};
    end else begin
      awvalid <= awvalid ? ~awready : sbt_axi_issue;
      sbt_axi_rel_ptr <= sbt_axi_rel_ptr + {{(SBT_AXI_SLOT_PTR_W - 1) {1'b0}}, sbt_axi_issue};
      sbt_axi_out_count <= sbt_axi_out_count + {{(SBT_AXI_OUT_W - 1) {1'b0}}, sbt_axi_issue} -
          {{(SBT_AXI_OUT_W - 1) {1'b0}}, sbt_axi_b_take};
    end
  end

  sbt_axi_count u_aw_off (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .count_load  (sink_start | sbt_axi_aw_wrap),
      .count_base  ({SBT_AXI_IDX_W{1'b0}}),
      .count_step  (sbt_axi_aw_take),
      .count_value (sbt_axi_aw_off)
  );

  sbt_axi_count u_aw_addr (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .count_load  (sink_start | sbt_axi_aw_wrap),
      .count_base  (sbt_axi_base_idx),
      .count_step  (sbt_axi_aw_take),
      .count_value (sbt_axi_aw_addr)
  );

  assign awaddr = {sbt_axi_aw_addr, {SBT_AXI_BURST_SHIFT{1'b0}}};
  assign awlen = SBT_FAB_AXI_LEN;
  assign awsize = SBT_FAB_AXI_SIZE;
  assign awburst = SBT_FAB_AXI_BURST_INCR;
  assign awid = {SBT_FAB_AXI_ID_W{1'b0}};
  assign awcache = SBT_FAB_AXI_CACHE;
  assign awprot = SBT_FAB_AXI_PROT;

  // DATA CHANNEL
  assign sbt_axi_w_avail = (sbt_axi_rd_ptr[SBT_AXI_STAGE_PTR_W-1:SBT_AXI_BEAT_W] !=
      sbt_axi_rel_ptr);
  assign sbt_axi_w_load = sbt_axi_w_avail & (~wvalid | wready);

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      wvalid <= 1'b0;
      wlast  <= 1'b0;
    end else if (~wvalid | wready) begin
      wvalid <= sbt_axi_w_avail;
      wlast  <= &sbt_axi_rd_ptr[SBT_AXI_BEAT_W-1:0];
    end
  end

  always @(posedge clk_fabric) begin
    if (sbt_axi_w_load) begin
      wdata <= sbt_axi_stage[sbt_axi_rd_ptr[SBT_AXI_STAGE_IDX_W-1:0]];
    end
  end

  assign wstrb = {SBT_FAB_AXI_STRB_W{1'b1}};

  // RESPONSE CHANNEL
  // BREADY drops for a cycle after every response, so the response-side
  // counters never step twice in a row.
  assign sbt_axi_b_take = bvalid & bready;
  assign sbt_axi_b_error = sbt_axi_b_take & bresp[SBT_AXI_RESP_ERR];
  assign sbt_axi_b_fail = sbt_axi_b_error & ~sink_err;
  assign sbt_axi_b_okay = sbt_axi_b_take & ~bresp[SBT_AXI_RESP_ERR] & ~sink_err;
  assign sbt_axi_b_wrap = sbt_axi_b_okay & sbt_axi_b_end & sink_wrap;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      bready <= 1'b0;
    end else begin
      bready <= ~sbt_axi_b_take;
    end
  end

  sbt_axi_count u_b_off (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .count_load  (sink_start | sbt_axi_b_wrap),
      .count_base  ({SBT_AXI_IDX_W{1'b0}}),
      .count_step  (sbt_axi_b_okay),
      .count_value (sbt_axi_b_off)
  );

  sbt_axi_count u_b_addr (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_n),
      .count_load  (sink_start | sbt_axi_b_wrap),
      .count_base  (sbt_axi_base_idx),
      .count_step  (sbt_axi_b_okay),
      .count_value (sbt_axi_b_addr)
  );

  // STATUS
  assign sink_wptr = {sbt_axi_b_off, {SBT_AXI_BURST_SHIFT{1'b0}}};
  assign sink_iptr = {sbt_axi_aw_off, {SBT_AXI_BURST_SHIFT{1'b0}}};
  assign sink_idle = (sbt_axi_wr_ptr == sbt_axi_rd_ptr) & ~wvalid &
      (sbt_axi_out_count == {SBT_AXI_OUT_W{1'b0}});

endmodule
