// Fabric side: resets, timebase, encoder FIFOs, funnel, sinks and registers.

module sbt_fabric #(
    parameter NUM_HARTS = 8,
    parameter BUF_BYTES = 65536
) (
    clk_core,
    rst_core_n,
    clk_fabric,
    rst_fabric_n,
    enc_reset_n,
    time_gray,
    time_count,
    hart_enable,
    fabric_reset,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    enc_idle,
    enc_idle_front,
    back_idle,
    ovf_count_gray,
    trigger,
    cfg_hart,
    cfg_data,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    cfg_cmp_addr,
    cfg_ctx_value,
    cfg_ctx_mask,
    cfg_cmp_ctrl,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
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
    bid
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CFG_HART_W = SBT_FAB_CFG_HART_W;
  localparam CMP_ADDR_ALL_W = SBT_FAB_CMP_ADDR_N * SBT_FAB_CMP_ADDR_W;
  localparam CMP_CTX_ALL_W = SBT_FAB_CMP_CTX_N * SBT_FAB_CMP_CTX_W;
  localparam WIN_ADDR_W = $clog2(BUF_BYTES);

  // CLOCKS AND RESETS
  input wire clk_core;
  input wire rst_core_n;
  input wire clk_fabric;
  input wire rst_fabric_n;
  output wire enc_reset_n;  // synchronized core reset

  // TIMEBASE
  input wire [SBT_TIME_W-1:0] time_gray;
  output wire [SBT_TIME_W-1:0] time_count;

  // ENCODER SIDE OF THE FIFOS
  output wire [NUM_HARTS-1:0] hart_enable;
  output wire [NUM_HARTS-1:0] fabric_reset;
  output wire [SBT_FAB_FREE_W*NUM_HARTS-1:0] fifo_free;
  input wire [NUM_HARTS-1:0] fifo_wr_valid;
  input wire [SBT_WORD_W*NUM_HARTS-1:0] fifo_wr_data;
  input wire [NUM_HARTS-1:0] fifo_wr_entry;
  input wire [NUM_HARTS-1:0] enc_idle;
  input wire [NUM_HARTS-1:0] enc_idle_front;
  input wire [NUM_HARTS-1:0] back_idle;
  input wire [SBT_FAB_OVF_COUNT_W*NUM_HARTS-1:0] ovf_count_gray;
  input wire [NUM_HARTS-1:0] trigger;

  // QUASI-STATIC CONFIGURATION
  output wire [CFG_HART_W*NUM_HARTS-1:0] cfg_hart;
  output wire [SBT_CFG_DATA_W*NUM_HARTS-1:0] cfg_data;
  output wire [SBT_FAB_SYNC_PER_W-1:0] cfg_sync_per;
  output wire [SBT_FAB_STALL_LIMIT_W-1:0] cfg_stall_limit;
  output wire [SBT_FAB_OVF_SPACE_W-1:0] cfg_ovf_space;
  output wire [CMP_ADDR_ALL_W*NUM_HARTS-1:0] cfg_cmp_addr;
  output wire [CMP_CTX_ALL_W*NUM_HARTS-1:0] cfg_ctx_value;
  output wire [CMP_CTX_ALL_W*NUM_HARTS-1:0] cfg_ctx_mask;
  output wire [SBT_FAB_CMP_CTRL_W*NUM_HARTS-1:0] cfg_cmp_ctrl;

  // APB
  input wire [SBT_FAB_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [SBT_FAB_APB_DATA_W-1:0] pwdata;
  input wire [SBT_FAB_APB_STRB_W-1:0] pstrb;
  output wire [SBT_FAB_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // AXI WRITE
  output wire awvalid;
  input wire awready;
  output wire [SBT_FAB_AXI_ADDR_W-1:0] awaddr;
  output wire [SBT_FAB_AXI_LEN_W-1:0] awlen;
  output wire [SBT_FAB_AXI_SIZE_W-1:0] awsize;
  output wire [SBT_FAB_AXI_BURST_W-1:0] awburst;
  output wire [SBT_FAB_AXI_ID_W-1:0] awid;
  output wire [SBT_FAB_AXI_CACHE_W-1:0] awcache;
  output wire [SBT_FAB_AXI_PROT_W-1:0] awprot;
  output wire wvalid;
  input wire wready;
  output wire [SBT_FAB_AXI_DATA_W-1:0] wdata;
  output wire [SBT_FAB_AXI_STRB_W-1:0] wstrb;
  output wire wlast;
  input wire bvalid;
  output wire bready;
  input wire [SBT_FAB_AXI_RESP_W-1:0] bresp;
  input wire [SBT_FAB_AXI_ID_W-1:0] bid;

  wire                                     rst_core_sync_n;
  wire                                     rst_fabric_sync_n;
  wire [                    NUM_HARTS-1:0] hart_enable_cmd;
  wire [                    NUM_HARTS-1:0] hart_done;
  wire [SBT_FAB_OVF_COUNT_W*NUM_HARTS-1:0] ovf_count;
  wire [                    NUM_HARTS-1:0] frame_valid;
  wire [                    NUM_HARTS-1:0] frame_ready;
  wire [        SBT_FRAME_W*NUM_HARTS-1:0] frame_data;
  wire [                    NUM_HARTS-1:0] frame_entry;
  wire                                     session_start;
  wire                                     session_axi;
  wire                                     session_wrap;
  wire                                     fun_flush;
  wire                                     fun_discard;
  wire [   SBT_FAB_WEIGHT_W*NUM_HARTS-1:0] fun_weights;
  wire                                     fun_idle;
  wire                                     seg_valid;
  wire                                     seg_ready;
  wire [                  SBT_FRAME_W-1:0] seg_data;
  wire                                     seg_last;
  wire                                     sink_full;
  wire                                     sink_wrapped;
  wire [             SBT_FAB_OFFSET_W-1:0] sink_wptr;
  wire                                     sram_seg_ready;
  wire                                     sram_full;
  wire                                     sram_wrapped;
  wire [             SBT_FAB_OFFSET_W-1:0] sram_wptr;
  wire                                     axi_seg_ready;
  wire                                     axi_full;
  wire                                     axi_wrapped;
  wire                                     axi_err;
  wire                                     axi_idle;
  wire [             SBT_FAB_OFFSET_W-1:0] axi_wptr;
  wire [             SBT_FAB_OFFSET_W-1:0] axi_iptr;
  wire [             SBT_FAB_OFFSET_W-1:0] axi_err_addr;
  wire [             SBT_FAB_OFFSET_W-1:0] sink_base;
  wire [             SBT_FAB_OFFSET_W-1:0] sink_size;
  wire                                     win_req;
  wire                                     win_ack;
  wire [           SBT_FAB_APB_DATA_W-1:0] win_data;
  wire [                    NUM_HARTS-1:0] trig_pulse;

  // RESETS
  sbt_reset_sync u_core_reset (
      .clk      (clk_core),
      .rst_in_n (rst_core_n),
      .rst_out_n(rst_core_sync_n)
  );

  sbt_reset_sync u_fabric_reset (
      .clk      (clk_fabric),
      .rst_in_n (rst_fabric_n),
      .rst_out_n(rst_fabric_sync_n)
  );

  assign enc_reset_n = rst_core_sync_n;

  // TIMEBASE
  sbt_timebase u_timebase (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_sync_n),
      .time_gray (time_gray),
      .time_count(time_count)
  );

  // ENCODER FIFOS
  genvar hart;
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_hart
      sbt_enc_fifo u_fifo (
          .clk_core      (clk_core),
          .rst_core_n    (rst_core_sync_n),
          .hart_enable   (hart_enable[hart]),
          .fabric_reset  (fabric_reset[hart]),
          .fifo_free     (fifo_free[hart*SBT_FAB_FREE_W+:SBT_FAB_FREE_W]),
          .fifo_wr_valid (fifo_wr_valid[hart]),
          .fifo_wr_data  (fifo_wr_data[hart*SBT_WORD_W+:SBT_WORD_W]),
          .fifo_wr_entry (fifo_wr_entry[hart]),
          .enc_idle      (enc_idle[hart]),
          .enc_idle_front(enc_idle_front[hart]),
          .back_idle     (back_idle[hart]),
          .ovf_count_gray(ovf_count_gray[hart*SBT_FAB_OVF_COUNT_W+:SBT_FAB_OVF_COUNT_W]),
          .clk_fabric    (clk_fabric),
          .rst_fabric_n  (rst_fabric_sync_n),
          .fifo_enable   (hart_enable_cmd[hart]),
          .fifo_done     (hart_done[hart]),
          .frame_valid   (frame_valid[hart]),
          .frame_ready   (frame_ready[hart]),
          .frame_data    (frame_data[hart*SBT_FRAME_W+:SBT_FRAME_W]),
          .frame_entry   (frame_entry[hart]),
          .ovf_count     (ovf_count[hart*SBT_FAB_OVF_COUNT_W+:SBT_FAB_OVF_COUNT_W])
      );
    end
  endgenerate

  // FUNNEL
  // The system memory writer takes and drops segments itself after an error
  // or when full, so only the on-chip buffer's full stops the funnel.
  assign fun_discard = ~session_axi & sram_full;

  sbt_funnel #(
      .NUM_HARTS(NUM_HARTS)
  ) u_funnel (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_sync_n),
      .fun_start   (session_start),
      .fun_flush   (fun_flush),
      .fun_discard (fun_discard),
      .fun_weights (fun_weights),
      .fun_idle    (fun_idle),
      .frame_valid (frame_valid),
      .frame_ready (frame_ready),
      .frame_data  (frame_data),
      .frame_entry (frame_entry),
      .seg_valid   (seg_valid),
      .seg_ready   (seg_ready),
      .seg_data    (seg_data),
      .seg_last    (seg_last)
  );

  // ON-CHIP BUFFER
  sbt_sram_sink #(
      .BUF_BYTES(BUF_BYTES)
  ) u_sram_sink (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_sync_n),
      .sink_start  (session_start),
      .sink_select (~session_axi),
      .sink_wrap   (session_wrap),
      .seg_valid   (seg_valid),
      .seg_ready   (sram_seg_ready),
      .seg_data    (seg_data),
      .seg_last    (seg_last),
      .sink_full   (sram_full),
      .sink_wrapped(sram_wrapped),
      .sink_wptr   (sram_wptr),
      .win_req     (win_req),
      .win_addr    (paddr[WIN_ADDR_W-1:2]),
      .win_ack     (win_ack),
      .win_data    (win_data)
  );

  // TRIGGER CROSSING
  sbt_pulse_sync #(
      .WIDTH(NUM_HARTS)
  ) u_trigger_sync (
      .clk_src  (clk_core),
      .rst_src_n(rst_core_sync_n),
      .pulse_src(trigger),
      .clk_dst  (clk_fabric),
      .rst_dst_n(rst_fabric_sync_n),
      .pulse_dst(trig_pulse)
  );

  // REGISTERS
  sbt_regs #(
      .NUM_HARTS(NUM_HARTS),
      .BUF_BYTES(BUF_BYTES)
  ) u_regs (
      .clk_fabric     (clk_fabric),
      .rst_fabric_n   (rst_fabric_sync_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .cfg_hart       (cfg_hart),
      .cfg_data       (cfg_data),
      .cfg_sync_per   (cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space  (cfg_ovf_space),
      .cfg_cmp_addr   (cfg_cmp_addr),
      .cfg_ctx_value  (cfg_ctx_value),
      .cfg_ctx_mask   (cfg_ctx_mask),
      .cfg_cmp_ctrl   (cfg_cmp_ctrl),
      .trig_pulse     (trig_pulse),
      .hart_enable    (hart_enable_cmd),
      .hart_done      (hart_done),
      .ovf_count      (ovf_count),
      .session_start  (session_start),
      .session_axi    (session_axi),
      .session_wrap   (session_wrap),
      .fun_flush      (fun_flush),
      .fun_weights    (fun_weights),
      .fun_idle       (fun_idle),
      .sink_full      (sink_full),
      .sink_wrapped   (sink_wrapped),
      .sink_wptr      (sink_wptr),
      .sink_err       (axi_err),
      .sink_iptr      (axi_iptr),
      .err_addr       (axi_err_addr),
      .sink_idle      (axi_idle),
      .sink_base      (sink_base),
      .sink_size      (sink_size),
      .win_req        (win_req),
      .win_ack        (win_ack),
      .win_data       (win_data)
  );

  // SYSTEM MEMORY WRITER
  sbt_axi_writer u_axi_writer (
      .clk_fabric  (clk_fabric),
      .rst_fabric_n(rst_fabric_sync_n),
      .sink_start  (session_start),
      .sink_select (session_axi),
      .sink_wrap   (session_wrap),
      .sink_base   (sink_base),
      .sink_size   (sink_size),
      .seg_valid   (seg_valid & session_axi),
      .seg_ready   (axi_seg_ready),
      .seg_data    (seg_data),
      .seg_last    (seg_last),
      .awvalid     (awvalid),
      .awready     (awready),
      .awaddr      (awaddr),
      .awlen       (awlen),
      .awsize      (awsize),
      .awburst     (awburst),
      .awid        (awid),
      .awcache     (awcache),
      .awprot      (awprot),
      .wvalid      (wvalid),
      .wready      (wready),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .wlast       (wlast),
      .bvalid      (bvalid),
      .bready      (bready),
      .bresp       (bresp),
      .bid         (bid),
      .sink_full   (axi_full),
      .sink_wrapped(axi_wrapped),
      .sink_err    (axi_err),
      .sink_wptr   (axi_wptr),
      .sink_iptr   (axi_iptr),
      .err_addr    (axi_err_addr),
      .sink_idle   (axi_idle)
  );

  // SINK SELECTION
  assign seg_ready    = session_axi ? axi_seg_ready : sram_seg_ready;
  assign sink_full    = session_axi ? axi_full : sram_full;
  assign sink_wrapped = session_axi ? axi_wrapped : sram_wrapped;
  assign sink_wptr    = session_axi ? axi_wptr : sram_wptr;

endmodule
