// Branch trace subsystem top level.

module sbt_top #(
    parameter NUM_HARTS = 8,
    parameter BUF_BYTES = 65536
) (
    clk_core,
    rst_core_n,
    clk_fabric,
    rst_fabric_n,
    rt_valid,
    rt_start,
    rt_count,
    rt_size,
    rt_kind,
    rt_taken,
    rt_target,
    rt_priv,
    rt_context,
    rt_cause,
    mr_valid,
    mr_block,
    mr_offset,
    mr_store,
    mr_addr,
    stall,
    trigger,
    time_gray,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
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

  localparam LANES = SBT_LANES * NUM_HARTS;
  localparam MEM_LANES = SBT_MEM_LANES * NUM_HARTS;
  localparam CFG_HART_W = SBT_FAB_CFG_HART_W;
  localparam CMP_ADDR_ALL_W = SBT_FAB_CMP_ADDR_N * SBT_FAB_CMP_ADDR_W;
  localparam CMP_CTX_ALL_W = SBT_FAB_CMP_CTX_N * SBT_FAB_CMP_CTX_W;
  localparam CMP_CTRL_W = SBT_FAB_CMP_CTRL_W;

  // CLOCKS AND RESETS
  input wire clk_core;
  input wire rst_core_n;
  input wire clk_fabric;
  input wire rst_fabric_n;

  // RETIRE
  input wire [LANES-1:0] rt_valid;
  input wire [SBT_ADDR_W*LANES-1:0] rt_start;
  input wire [SBT_COUNT_W*LANES-1:0] rt_count;
  input wire [SBT_SIZE_W*LANES-1:0] rt_size;
  input wire [SBT_KIND_W*LANES-1:0] rt_kind;
  input wire [LANES-1:0] rt_taken;
  input wire [SBT_ADDR_W*LANES-1:0] rt_target;
  input wire [SBT_PRIV_W*LANES-1:0] rt_priv;
  input wire [SBT_CTX_W*LANES-1:0] rt_context;
  input wire [SBT_CAUSE_W*LANES-1:0] rt_cause;

  // MEMORY RECORDS
  input wire [MEM_LANES-1:0] mr_valid;
  input wire [SBT_MEM_BLOCK_W*MEM_LANES-1:0] mr_block;
  input wire [SBT_MEM_OFFSET_W*MEM_LANES-1:0] mr_offset;
  input wire [MEM_LANES-1:0] mr_store;
  input wire [SBT_ADDR_W*MEM_LANES-1:0] mr_addr;
  output wire [NUM_HARTS-1:0] stall;
  output wire [NUM_HARTS-1:0] trigger;
  input wire [SBT_TIME_W-1:0] time_gray;

  // APB
  input wire [SBT_FAB_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [SBT_FAB_APB_DATA_W-1:0] pwdata;
  input wire [SBT_FAB_APB_STRB_W-1:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_FAB_APB_PROT_W-1:0] pprot;  // ignored
  /* verilator lint_on UNUSEDSIGNAL */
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

  wire enc_reset_n;
  wire [SBT_TIME_W-1:0] time_count;
  wire [CFG_HART_W*NUM_HARTS-1:0] cfg_hart;
  wire [SBT_CFG_DATA_W*NUM_HARTS-1:0] cfg_data;
  wire [SBT_FAB_SYNC_PER_W-1:0] cfg_sync_per;
  wire [SBT_FAB_STALL_LIMIT_W-1:0] cfg_stall_limit;
  wire [SBT_FAB_OVF_SPACE_W-1:0] cfg_ovf_space;
  wire [CMP_ADDR_ALL_W*NUM_HARTS-1:0] cfg_cmp_addr;
  wire [CMP_CTX_ALL_W*NUM_HARTS-1:0] cfg_ctx_value;
  wire [CMP_CTX_ALL_W*NUM_HARTS-1:0] cfg_ctx_mask;
  wire [CMP_CTRL_W*NUM_HARTS-1:0] cfg_cmp_ctrl;
  wire [NUM_HARTS-1:0] hart_enable;
  wire [NUM_HARTS-1:0] fabric_in_reset;
  wire [SBT_FAB_FREE_W*NUM_HARTS-1:0] fifo_free;
  wire [NUM_HARTS-1:0] fifo_wr_valid;
  wire [SBT_WORD_W*NUM_HARTS-1:0] fifo_wr_data;
  wire [NUM_HARTS-1:0] fifo_wr_entry;
  wire [NUM_HARTS-1:0] enc_idle;
  wire [NUM_HARTS-1:0] enc_idle_front;
  wire [NUM_HARTS-1:0] back_idle;
  wire [SBT_FAB_OVF_COUNT_W*NUM_HARTS-1:0] ovf_count_gray;

  // ENCODERS
  genvar hart;
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_hart
      sbt_encoder u_encoder (
          .clk_core(clk_core),
          .rst_core_n(enc_reset_n),
          .rt_valid(rt_valid[hart*SBT_LANES+:SBT_LANES]),
          .rt_start(rt_start[hart*SBT_LANES*SBT_ADDR_W+:SBT_LANES*SBT_ADDR_W]),
          .rt_count(rt_count[hart*SBT_LANES*SBT_COUNT_W+:SBT_LANES*SBT_COUNT_W]),
          .rt_size(rt_size[hart*SBT_LANES*SBT_SIZE_W+:SBT_LANES*SBT_SIZE_W]),
          .rt_kind(rt_kind[hart*SBT_LANES*SBT_KIND_W+:SBT_LANES*SBT_KIND_W]),
          .rt_taken(rt_taken[hart*SBT_LANES+:SBT_LANES]),
          .rt_target(rt_target[hart*SBT_LANES*SBT_ADDR_W+:SBT_LANES*SBT_ADDR_W]),
          .rt_priv(rt_priv[hart*SBT_LANES*SBT_PRIV_W+:SBT_LANES*SBT_PRIV_W]),
          .rt_context(rt_context[hart*SBT_LANES*SBT_CTX_W+:SBT_LANES*SBT_CTX_W]),
          .rt_cause(rt_cause[hart*SBT_LANES*SBT_CAUSE_W+:SBT_LANES*SBT_CAUSE_W]),
          .mr_valid(mr_valid[hart*SBT_MEM_LANES+:SBT_MEM_LANES]),
          .mr_block(mr_block[hart*SBT_MEM_LANES*SBT_MEM_BLOCK_W+:SBT_MEM_LANES*SBT_MEM_BLOCK_W]),
          .mr_offset      (mr_offset[hart*SBT_MEM_LANES*SBT_MEM_OFFSET_W+:SBT_MEM_LANES*SBT_MEM_OFFSET_W]),
          .mr_store(mr_store[hart*SBT_MEM_LANES+:SBT_MEM_LANES]),
          .mr_addr(mr_addr[hart*SBT_MEM_LANES*SBT_ADDR_W+:SBT_MEM_LANES*SBT_ADDR_W]),
          .stall(stall[hart]),
          .trigger(trigger[hart]),
          .time_count(time_count),
          .cfg_hart(cfg_hart[hart*CFG_HART_W+:CFG_HART_W]),
          .cfg_data(cfg_data[hart*SBT_CFG_DATA_W+:SBT_CFG_DATA_W]),
          .cfg_sync_per(cfg_sync_per),
          .cfg_stall_limit(cfg_stall_limit),
          .cfg_ovf_space(cfg_ovf_space),
          .cfg_cmp_addr(cfg_cmp_addr[hart*CMP_ADDR_ALL_W+:CMP_ADDR_ALL_W]),
          .cfg_ctx_value(cfg_ctx_value[hart*CMP_CTX_ALL_W+:CMP_CTX_ALL_W]),
          .cfg_ctx_mask(cfg_ctx_mask[hart*CMP_CTX_ALL_W+:CMP_CTX_ALL_W]),
          .cfg_cmp_ctrl(cfg_cmp_ctrl[hart*CMP_CTRL_W+:CMP_CTRL_W]),
          .hart_enable(hart_enable[hart]),
          .fabric_reset(fabric_in_reset[hart]),
          .fifo_free(fifo_free[hart*SBT_FAB_FREE_W+:SBT_FAB_FREE_W]),
          .fifo_wr_valid(fifo_wr_valid[hart]),
          .fifo_wr_data(fifo_wr_data[hart*SBT_WORD_W+:SBT_WORD_W]),
          .fifo_wr_entry(fifo_wr_entry[hart]),
          .enc_idle(enc_idle[hart]),
          .enc_idle_front(enc_idle_front[hart]),
          .back_idle(back_idle[hart]),
          .ovf_count_gray(ovf_count_gray[hart*SBT_FAB_OVF_COUNT_W+:SBT_FAB_OVF_COUNT_W])
      );
    end
  endgenerate

  // FABRIC SIDE
  sbt_fabric #(
      .NUM_HARTS(NUM_HARTS),
      .BUF_BYTES(BUF_BYTES)
  ) u_fabric (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .clk_fabric     (clk_fabric),
      .rst_fabric_n   (rst_fabric_n),
      .enc_reset_n    (enc_reset_n),
      .time_gray      (time_gray),
      .time_count     (time_count),
      .hart_enable    (hart_enable),
      .fabric_reset   (fabric_in_reset),
      .fifo_free      (fifo_free),
      .fifo_wr_valid  (fifo_wr_valid),
      .fifo_wr_data   (fifo_wr_data),
      .fifo_wr_entry  (fifo_wr_entry),
      .enc_idle       (enc_idle),
      .enc_idle_front (enc_idle_front),
      .back_idle      (back_idle),
      .ovf_count_gray (ovf_count_gray),
      .trigger        (trigger),
      .cfg_hart       (cfg_hart),
      .cfg_data       (cfg_data),
      .cfg_sync_per   (cfg_sync_per),
      .cfg_stall_limit(cfg_stall_limit),
      .cfg_ovf_space  (cfg_ovf_space),
      .cfg_cmp_addr   (cfg_cmp_addr),
      .cfg_ctx_value  (cfg_ctx_value),
      .cfg_ctx_mask   (cfg_ctx_mask),
      .cfg_cmp_ctrl   (cfg_cmp_ctrl),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .awvalid        (awvalid),
      .awready        (awready),
      .awaddr         (awaddr),
      .awlen          (awlen),
      .awsize         (awsize),
      .awburst        (awburst),
      .awid           (awid),
      .awcache        (awcache),
      .awprot         (awprot),
      .wvalid         (wvalid),
      .wready         (wready),
      .wdata          (wdata),
      .wstrb          (wstrb),
      .wlast          (wlast),
      .bvalid         (bvalid),
      .bready         (bready),
      .bresp          (bresp),
      .bid            (bid)
  );

endmodule
