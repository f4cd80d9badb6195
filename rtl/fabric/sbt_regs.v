// APB4 register file and trace session control.

module sbt_regs (
    clk_fabric,
    rst_fabric_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    cfg_hart,
    cfg_data,
    cfg_sync_per,
    cfg_stall_limit,
    cfg_ovf_space,
    cfg_cmp_addr,
    cfg_ctx_value,
    cfg_ctx_mask,
    cfg_cmp_ctrl,
    trig_pulse,
    hart_enable,
    hart_done,
    ovf_count,
    session_start,
    session_axi,
    session_wrap,
    fun_flush,
    fun_weights,
    fun_idle,
    sink_full,
    sink_wrapped,
    sink_wptr,
    sink_err,
    sink_iptr,
    err_addr,
    sink_idle,
    sink_base,
    sink_size,
    win_req,
    win_ack,
    win_data
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fab_defs.vh"
  `include "sbt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter NUM_HARTS = 8;
  parameter BUF_BYTES = 65536;

  localparam HART_W = SBT_FAB_CFG_HART_W;
  localparam DATA_W = SBT_CFG_DATA_W;
  localparam REG_W = SBT_FAB_APB_DATA_W;
  localparam WORD_W = SBT_FAB_REG_ADDR_W - 2;
  localparam REG_HIGH_W = SBT_FAB_APB_ADDR_W - SBT_FAB_REG_ADDR_W - 1;
  localparam [SBT_FAB_WINDOW_ADDR_W:0] WINDOW_LIMIT = BUF_BYTES[SBT_FAB_WINDOW_ADDR_W:0];
  localparam [WORD_W-1:0] HART_CFG_WORD = SBT_REG_HART_CFG[SBT_FAB_REG_ADDR_W-1:2];
  localparam [WORD_W-1:0] HART_DCFG_WORD = SBT_REG_HART_DCFG[SBT_FAB_REG_ADDR_W-1:2];
  localparam [WORD_W-1:0] OVF_COUNT_WORD = SBT_REG_OVF_COUNT[SBT_FAB_REG_ADDR_W-1:2];
  localparam [SBT_FAB_HART_ID_W:0] HART_COUNT = NUM_HARTS[SBT_FAB_HART_ID_W:0];
  localparam [SBT_FAB_APB_STRB_W-1:0] FULL_STROBE = {SBT_FAB_APB_STRB_W{1'b1}};
  localparam [SBT_FAB_SYNC_PER_W-1:0] SYNC_PER_MIN = SBT_FAB_SYNC_PER_MIN;
  localparam [SBT_FAB_SYNC_PER_W-1:0] SYNC_PER_MAX = SBT_FAB_SYNC_PER_MAX;
  localparam [SBT_FAB_OVF_SPACE_W-1:0] OVF_SPACE_MAX = SBT_FAB_OVF_SPACE_MAX;
  localparam [SBT_HART_CFG_BMAP_WIDTH-1:0] BMAP_MAX = SBT_FAB_BMAP_MAX;
  localparam [SBT_HART_CFG_RAS_WIDTH-1:0] RAS_MAX = SBT_FAB_RAS_MAX;
  localparam CMP_ADDR_ALL_W = SBT_FAB_CMP_ADDR_N * SBT_FAB_CMP_ADDR_W;
  localparam CMP_CTX_ALL_W = SBT_FAB_CMP_CTX_N * SBT_FAB_CMP_CTX_W;
  localparam CMP_CTRL_W = SBT_FAB_CMP_CTRL_W;
  localparam CMP_HART_LSB = $clog2(SBT_REG_CMP_ADDR0_LO_STRIDE);
  localparam CMP_AREA_LSB = CMP_HART_LSB + SBT_FAB_HART_ID_W;
  localparam CMP_AREA_W = SBT_FAB_REG_ADDR_W - CMP_AREA_LSB;
  localparam [CMP_AREA_W-1:0] CMP_AREA = SBT_REG_CMP_ADDR0_LO[SBT_FAB_REG_ADDR_W-1:CMP_AREA_LSB];
  localparam CMP_INDEX_W = CMP_HART_LSB - 2;
  localparam CMP_BLOCK_WORDS = 1 << CMP_INDEX_W;
  localparam ADDR0_LO_WORD = SBT_REG_CMP_ADDR0_LO[CMP_HART_LSB-1:2];
  localparam ADDR0_HI_WORD = SBT_REG_CMP_ADDR0_HI[CMP_HART_LSB-1:2];
  localparam ADDR1_LO_WORD = SBT_REG_CMP_ADDR1_LO[CMP_HART_LSB-1:2];
  localparam ADDR1_HI_WORD = SBT_REG_CMP_ADDR1_HI[CMP_HART_LSB-1:2];
  localparam ADDR2_LO_WORD = SBT_REG_CMP_ADDR2_LO[CMP_HART_LSB-1:2];
  localparam ADDR2_HI_WORD = SBT_REG_CMP_ADDR2_HI[CMP_HART_LSB-1:2];
  localparam ADDR3_LO_WORD = SBT_REG_CMP_ADDR3_LO[CMP_HART_LSB-1:2];
  localparam ADDR3_HI_WORD = SBT_REG_CMP_ADDR3_HI[CMP_HART_LSB-1:2];
  localparam CTX0_VALUE_WORD = SBT_REG_CMP_CTX0_VALUE[CMP_HART_LSB-1:2];
  localparam CTX0_MASK_WORD = SBT_REG_CMP_CTX0_MASK[CMP_HART_LSB-1:2];
  localparam CTX1_VALUE_WORD = SBT_REG_CMP_CTX1_VALUE[CMP_HART_LSB-1:2];
  localparam CTX1_MASK_WORD = SBT_REG_CMP_CTX1_MASK[CMP_HART_LSB-1:2];
  localparam CTRL_WORD = SBT_REG_CMP_CTRL[CMP_HART_LSB-1:2];

  input wire clk_fabric;
  input wire rst_fabric_n;

  // APB
  input wire [SBT_FAB_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [REG_W-1:0] pwdata;
  input wire [SBT_FAB_APB_STRB_W-1:0] pstrb;
  output wire [REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // ENCODERS AND FIFOS
  output wire [HART_W*NUM_HARTS-1:0] cfg_hart;
  output wire [DATA_W*NUM_HARTS-1:0] cfg_data;
  output wire [SBT_FAB_SYNC_PER_W-1:0] cfg_sync_per;
  output wire [SBT_FAB_STALL_LIMIT_W-1:0] cfg_stall_limit;
  output wire [SBT_FAB_OVF_SPACE_W-1:0] cfg_ovf_space;
  output wire [CMP_ADDR_ALL_W*NUM_HARTS-1:0] cfg_cmp_addr;
  output wire [CMP_CTX_ALL_W*NUM_HARTS-1:0] cfg_ctx_value;
  output wire [CMP_CTX_ALL_W*NUM_HARTS-1:0] cfg_ctx_mask;
  output wire [CMP_CTRL_W*NUM_HARTS-1:0] cfg_cmp_ctrl;
  input wire [NUM_HARTS-1:0] trig_pulse;  // one cycle per trigger, synchronized
  output wire [NUM_HARTS-1:0] hart_enable;
  input wire [NUM_HARTS-1:0] hart_done;
  input wire [SBT_FAB_OVF_COUNT_W*NUM_HARTS-1:0] ovf_count;

  // FUNNEL AND SINK
  output reg session_start;
  output reg session_axi;
  output reg session_wrap;
  output wire fun_flush;
  output wire [SBT_FAB_WEIGHT_W*NUM_HARTS-1:0] fun_weights;
  input wire fun_idle;
  input wire sink_full;
  input wire sink_wrapped;
  input wire [SBT_FAB_OFFSET_W-1:0] sink_wptr;
  input wire sink_err;
  input wire [SBT_FAB_OFFSET_W-1:0] sink_iptr;
  input wire [SBT_FAB_OFFSET_W-1:0] err_addr;
  input wire sink_idle;  // no burst buffered or outstanding
  output wire [2*REG_W-1:0] sink_base;
  output wire [2*REG_W-1:0] sink_size;
  output wire win_req;  // held until win_ack
  input wire win_ack;
  input wire [REG_W-1:0] win_data;

  // REGISTERS
  reg sbt_reg_en;
  reg sbt_reg_sink_axi;
  reg sbt_reg_wrap;
  reg sbt_reg_flush;
  reg [NUM_HARTS-1:0] sbt_reg_hart_en;
  reg [SBT_FAB_SYNC_PER_W-1:0] sbt_reg_sync_per;
  reg [SBT_FAB_STALL_LIMIT_W-1:0] sbt_reg_stall_limit;
  reg [SBT_FAB_OVF_SPACE_W-1:0] sbt_reg_ovf_space;
  reg [REG_W-1:0] sbt_reg_weights;
  reg [REG_W-1:0] sbt_reg_base_lo;
  reg [REG_W-1:0] sbt_reg_base_hi;
  reg [REG_W-1:0] sbt_reg_size_lo;
  reg [REG_W-1:0] sbt_reg_size_hi;
  reg [HART_W-1:0] sbt_reg_hart_cfg[0:SBT_FAB_MAX_HARTS-1];  // absent harts keep the reset value
  reg [DATA_W-1:0] sbt_reg_hart_dcfg[0:SBT_FAB_MAX_HARTS-1];
  reg [NUM_HARTS-1:0] sbt_reg_trig_status;

  // TRANSFER STATE
  reg sbt_reg_taken;
  reg sbt_reg_window;
  reg sbt_reg_error;
  reg [REG_W-1:0] sbt_reg_rdata;

  // DECODE
  wire [SBT_FAB_MAX_HARTS-1:0] sbt_reg_hart_en_all;
  wire [SBT_FAB_MAX_HARTS-1:0] sbt_reg_hart_done_all;
  wire [SBT_FAB_MAX_HARTS-1:0] sbt_reg_hart_lock;
  wire sbt_reg_in_regs;
  wire sbt_reg_in_window;
  wire [WORD_W-1:0] sbt_reg_word;
  wire [SBT_FAB_HART_ID_W-1:0] sbt_reg_hart;
  wire sbt_reg_hart_present;
  wire sbt_reg_is_hart_cfg;
  wire sbt_reg_is_hart_dcfg;
  wire sbt_reg_is_ovf_count;
  wire [SBT_FAB_HART_ID_W-1:0] sbt_reg_cmp_hart;
  wire sbt_reg_is_cmp;
  wire [SBT_FAB_REG_ADDR_W-1:0] sbt_reg_cmp_offset;  // address of the word in hart 0's block
  wire [CMP_INDEX_W-1:0] sbt_reg_cmp_index;
  reg sbt_reg_cmp_mapped;
  wire [REG_W*NUM_HARTS-1:0] sbt_reg_cmp_rdata;
  wire sbt_reg_cmp_ctrl_ok;
  wire [NUM_HARTS-1:0] sbt_reg_trig_clear;
  reg sbt_reg_mapped;
  reg sbt_reg_writable;
  reg [REG_W-1:0] sbt_reg_read_value;
  reg sbt_reg_locked;
  reg sbt_reg_bad_value;
  wire sbt_reg_refuse;
  wire sbt_reg_commit;
  wire sbt_reg_write;
  wire [HART_W-1:0] sbt_reg_cfg_value;
  wire sbt_reg_cfg_ok;
  wire [DATA_W-1:0] sbt_reg_dcfg_value;
  wire sbt_reg_dcfg_ok;
  wire sbt_reg_idle;
  wire sbt_reg_all_done;
  wire sbt_reg_ctrl_end;
  wire sbt_reg_ctrl_start;
  wire [SBT_FAB_OVF_COUNT_W-1:0] sbt_reg_ovf_value;

  // HART VECTORS
  generate
    if (NUM_HARTS < SBT_FAB_MAX_HARTS) begin : g_pad
      assign sbt_reg_hart_en_all   = {{(SBT_FAB_MAX_HARTS - NUM_HARTS) {1'b0}}, sbt_reg_hart_en};
      assign sbt_reg_hart_done_all = {{(SBT_FAB_MAX_HARTS - NUM_HARTS) {1'b1}}, hart_done};
    end else begin : g_full
      assign sbt_reg_hart_en_all   = sbt_reg_hart_en;
      assign sbt_reg_hart_done_all = hart_done;
    end
  endgenerate

  // HART_CFG, HART_DCFG and the comparators of a hart stay fixed from its enable until
  // it has drained, so the encoder sees the values it sampled.
  assign sbt_reg_hart_lock = ({SBT_FAB_MAX_HARTS{sbt_reg_en}} & sbt_reg_hart_en_all) |
      {SBT_FAB_MAX_HARTS{sbt_reg_flush}} | ~sbt_reg_hart_done_all;

  // STATUS
  assign sbt_reg_all_done = &hart_done;
  assign sbt_reg_idle = sbt_reg_all_done & fun_idle & sink_idle & ~sbt_reg_flush;

  // ADDRESS DECODE
  assign sbt_reg_in_window = paddr[SBT_FAB_APB_ADDR_W-1];
  assign sbt_reg_in_regs = ~paddr[SBT_FAB_APB_ADDR_W-1] &
      (paddr[SBT_FAB_APB_ADDR_W-2:SBT_FAB_REG_ADDR_W] == {REG_HIGH_W{1'b0}});
  assign sbt_reg_word = paddr[SBT_FAB_REG_ADDR_W-1:2];
  assign sbt_reg_hart = paddr[SBT_FAB_HART_ID_W+1:2];
  assign sbt_reg_hart_present = ({1'b0, sbt_reg_hart} < HART_COUNT);
  assign sbt_reg_is_hart_cfg = (sbt_reg_word[WORD_W-1:SBT_FAB_HART_ID_W] ==
      HART_CFG_WORD[WORD_W-1:SBT_FAB_HART_ID_W]) & sbt_reg_hart_present;
  assign sbt_reg_is_hart_dcfg = (sbt_reg_word[WORD_W-1:SBT_FAB_HART_ID_W] ==
      HART_DCFG_WORD[WORD_W-1:SBT_FAB_HART_ID_W]) & sbt_reg_hart_present;
  assign sbt_reg_is_ovf_count = (sbt_reg_word[WORD_W-1:SBT_FAB_HART_ID_W] ==
      OVF_COUNT_WORD[WORD_W-1:SBT_FAB_HART_ID_W]) & sbt_reg_hart_present;
  assign sbt_reg_ovf_value = ovf_count[sbt_reg_hart*SBT_FAB_OVF_COUNT_W+:SBT_FAB_OVF_COUNT_W];
  assign sbt_reg_cmp_hart = paddr[CMP_HART_LSB+:SBT_FAB_HART_ID_W];
  assign sbt_reg_is_cmp = (paddr[SBT_FAB_REG_ADDR_W-1:CMP_AREA_LSB] == CMP_AREA) &
      ({1'b0, sbt_reg_cmp_hart} < HART_COUNT) & sbt_reg_cmp_mapped;
  assign sbt_reg_cmp_index = paddr[CMP_HART_LSB-1:2];
  assign sbt_reg_cmp_offset = {CMP_AREA, {SBT_FAB_HART_ID_W{1'b0}}, sbt_reg_cmp_index, 2'b00};

  always @(*) begin
    case (sbt_reg_cmp_offset)
      SBT_REG_CMP_ADDR0_LO, SBT_REG_CMP_ADDR0_HI, SBT_REG_CMP_ADDR1_LO, SBT_REG_CMP_ADDR1_HI,
      SBT_REG_CMP_ADDR2_LO, SBT_REG_CMP_ADDR2_HI, SBT_REG_CMP_ADDR3_LO, SBT_REG_CMP_ADDR3_HI,
      SBT_REG_CMP_CTX0_VALUE, SBT_REG_CMP_CTX0_MASK, SBT_REG_CMP_CTX1_VALUE,
      SBT_REG_CMP_CTX1_MASK, SBT_REG_CMP_CTRL:
      sbt_reg_cmp_mapped = 1'b1;
      default: sbt_reg_cmp_mapped = 1'b0;
    endcase
  end

  // CMP_CTRL VALUE CHECK
  // A pair in a range mode owns its high comparator, whose action must be off.
  assign sbt_reg_cmp_ctrl_ok =
      ~((pwdata[SBT_CMP_CTRL_RANGE01_LSB+:SBT_CMP_CTRL_RANGE01_WIDTH] != SBT_FAB_CMP_MODE_SINGLE) &
        (pwdata[SBT_CMP_CTRL_ADDR1_LSB+:SBT_CMP_CTRL_ADDR1_WIDTH] != SBT_FAB_CMP_ACTION_OFF)) &
      ~((pwdata[SBT_CMP_CTRL_RANGE23_LSB+:SBT_CMP_CTRL_RANGE23_WIDTH] != SBT_FAB_CMP_MODE_SINGLE) &
        (pwdata[SBT_CMP_CTRL_ADDR3_LSB+:SBT_CMP_CTRL_ADDR3_WIDTH] != SBT_FAB_CMP_ACTION_OFF));

  // HART_CFG VALUE CHECK
  assign sbt_reg_cfg_value = pwdata[HART_W-1:0];
  assign sbt_reg_cfg_ok =
      ((sbt_reg_cfg_value[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH] == 7'd39) |
       (sbt_reg_cfg_value[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH] == 7'd48) |
       (sbt_reg_cfg_value[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH] == 7'd57) |
       (sbt_reg_cfg_value[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH] == 7'd64)) &
      (sbt_reg_cfg_value[SBT_HART_CFG_BMAP_LSB+:SBT_HART_CFG_BMAP_WIDTH] != 6'd0) &
      (sbt_reg_cfg_value[SBT_HART_CFG_BMAP_LSB+:SBT_HART_CFG_BMAP_WIDTH] <= BMAP_MAX) &
      ((sbt_reg_cfg_value[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH] == 5'd0) |
       (sbt_reg_cfg_value[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH] == 5'd4) |
       (sbt_reg_cfg_value[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH] == 5'd8) |
       (sbt_reg_cfg_value[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH] == 5'd16)) &
      (sbt_reg_cfg_value[SBT_HART_CFG_RAS_LSB+:SBT_HART_CFG_RAS_WIDTH] <= RAS_MAX);

  // HART_DCFG VALUE CHECK
  assign sbt_reg_dcfg_value = pwdata[DATA_W-1:0];
  assign sbt_reg_dcfg_ok =
      (sbt_reg_dcfg_value[SBT_HART_DCFG_TABLE_LSB+:SBT_HART_DCFG_TABLE_WIDTH] == 5'd0) |
      (sbt_reg_dcfg_value[SBT_HART_DCFG_TABLE_LSB+:SBT_HART_DCFG_TABLE_WIDTH] == 5'd4) |
      (sbt_reg_dcfg_value[SBT_HART_DCFG_TABLE_LSB+:SBT_HART_DCFG_TABLE_WIDTH] == 5'd8) |
      (sbt_reg_dcfg_value[SBT_HART_DCFG_TABLE_LSB+:SBT_HART_DCFG_TABLE_WIDTH] == 5'd16);

  // READ VALUE, MAP AND REFUSAL
  always @(*) begin
    sbt_reg_mapped     = 1'b0;
    sbt_reg_writable   = 1'b0;
    sbt_reg_locked     = 1'b0;
    sbt_reg_bad_value  = 1'b0;
    sbt_reg_read_value = {REG_W{1'b0}};
    if (sbt_reg_in_regs && (paddr[1:0] == 2'b00)) begin
      if (sbt_reg_is_hart_cfg) begin
        sbt_reg_mapped     = 1'b1;
        sbt_reg_writable   = 1'b1;
        sbt_reg_locked     = sbt_reg_hart_lock[sbt_reg_hart];
        sbt_reg_bad_value  = ~sbt_reg_cfg_ok;
        sbt_reg_read_value = {{(REG_W - HART_W) {1'b0}}, sbt_reg_hart_cfg[sbt_reg_hart]};
      end else if (sbt_reg_is_hart_dcfg) begin
        sbt_reg_mapped     = 1'b1;
        sbt_reg_writable   = 1'b1;
        sbt_reg_locked     = sbt_reg_hart_lock[sbt_reg_hart];
        sbt_reg_bad_value  = ~sbt_reg_dcfg_ok;
        sbt_reg_read_value = {{(REG_W - DATA_W) {1'b0}}, sbt_reg_hart_dcfg[sbt_reg_hart]};
      end else if (sbt_reg_is_ovf_count) begin
        sbt_reg_mapped     = 1'b1;
        sbt_reg_read_value = sbt_reg_ovf_value;
      end else if (sbt_reg_is_cmp) begin
        sbt_reg_mapped     = 1'b1;
        sbt_reg_writable   = 1'b1;
        sbt_reg_locked     = sbt_reg_hart_lock[sbt_reg_cmp_hart];
        sbt_reg_bad_value  = (sbt_reg_cmp_offset == SBT_REG_CMP_CTRL) & ~sbt_reg_cmp_ctrl_ok;
        sbt_reg_read_value = sbt_reg_cmp_rdata[sbt_reg_cmp_hart*REG_W+:REG_W];
      end else begin
        case ({
          sbt_reg_word, 2'b00
        })
          SBT_REG_ID: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_read_value = SBT_RST_ID;
          end
          SBT_REG_CTRL: begin
            sbt_reg_mapped   = 1'b1;
            sbt_reg_writable = 1'b1;
            if (pwdata[SBT_CTRL_FLUSH_LSB]) begin
              sbt_reg_locked = 1'b0;
            end else if (pwdata[SBT_CTRL_EN_LSB] && !sbt_reg_en) begin
              sbt_reg_locked = ~sbt_reg_idle | sbt_reg_flush;
              sbt_reg_bad_value = pwdata[SBT_CTRL_SINK_AXI_LSB] &
                  ({sbt_reg_size_hi, sbt_reg_size_lo} == {(2 * REG_W) {1'b0}});
            end else if (pwdata[SBT_CTRL_EN_LSB] && sbt_reg_en) begin
              sbt_reg_locked = (pwdata[SBT_CTRL_SINK_AXI_LSB] != sbt_reg_sink_axi) |
                  (pwdata[SBT_CTRL_WRAP_LSB] != sbt_reg_wrap);
            end
            sbt_reg_read_value[SBT_CTRL_EN_LSB]       = sbt_reg_en;
            sbt_reg_read_value[SBT_CTRL_SINK_AXI_LSB] = sbt_reg_sink_axi;
            sbt_reg_read_value[SBT_CTRL_WRAP_LSB]     = sbt_reg_wrap;
            sbt_reg_read_value[SBT_CTRL_FLUSH_LSB]    = sbt_reg_flush;
          end
          SBT_REG_STATUS: begin
            sbt_reg_mapped = 1'b1;
            sbt_reg_read_value[SBT_STATUS_IDLE_LSB] = sbt_reg_idle;
            sbt_reg_read_value[SBT_STATUS_FULL_LSB] = sink_full;
            sbt_reg_read_value[SBT_STATUS_WRAPPED_LSB] = sink_wrapped;
            sbt_reg_read_value[SBT_STATUS_ERR_LSB] = sink_err;
          end
          SBT_REG_HART_EN: begin
            sbt_reg_mapped = 1'b1;
            sbt_reg_writable = 1'b1;
            sbt_reg_read_value[NUM_HARTS-1:0] = sbt_reg_hart_en;
          end
          SBT_REG_SYNC_PER: begin
            sbt_reg_mapped = 1'b1;
            sbt_reg_writable = 1'b1;
            sbt_reg_locked = sbt_reg_en | sbt_reg_flush;
            sbt_reg_bad_value = (pwdata[SBT_FAB_SYNC_PER_W-1:0] < SYNC_PER_MIN) |
                (pwdata[SBT_FAB_SYNC_PER_W-1:0] > SYNC_PER_MAX);
            sbt_reg_read_value[SBT_FAB_SYNC_PER_W-1:0] = sbt_reg_sync_per;
          end
          SBT_REG_STALL_LIMIT: begin
            sbt_reg_mapped = 1'b1;
            sbt_reg_writable = 1'b1;
            sbt_reg_locked = sbt_reg_en | sbt_reg_flush;
            sbt_reg_bad_value = (pwdata[SBT_FAB_STALL_LIMIT_W-1:0] ==
                {SBT_FAB_STALL_LIMIT_W{1'b0}});
            sbt_reg_read_value[SBT_FAB_STALL_LIMIT_W-1:0] = sbt_reg_stall_limit;
          end
          SBT_REG_OVF_SPACE: begin
            sbt_reg_mapped = 1'b1;
            sbt_reg_writable = 1'b1;
            sbt_reg_locked = sbt_reg_en | sbt_reg_flush;
            sbt_reg_bad_value = (pwdata[SBT_FAB_OVF_SPACE_W-1:0] == {SBT_FAB_OVF_SPACE_W{1'b0}}) |
                (pwdata[SBT_FAB_OVF_SPACE_W-1:0] > OVF_SPACE_MAX);
            sbt_reg_read_value[SBT_FAB_OVF_SPACE_W-1:0] = sbt_reg_ovf_space;
          end
          SBT_REG_FUNNEL_WEIGHT: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_writable   = 1'b1;
            sbt_reg_locked     = sbt_reg_en | sbt_reg_flush;
            sbt_reg_read_value = sbt_reg_weights;
          end
          SBT_REG_SINK_BASE_LO: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_writable   = 1'b1;
            sbt_reg_locked     = sbt_reg_en | sbt_reg_flush;
            sbt_reg_bad_value  = (pwdata[SBT_FAB_ADDR_ALIGN_W-1:0] != {SBT_FAB_ADDR_ALIGN_W{1'b0}});
            sbt_reg_read_value = sbt_reg_base_lo;
          end
          SBT_REG_SINK_BASE_HI: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_writable   = 1'b1;
            sbt_reg_locked     = sbt_reg_en | sbt_reg_flush;
            sbt_reg_read_value = sbt_reg_base_hi;
          end
          SBT_REG_SINK_SIZE_LO: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_writable   = 1'b1;
            sbt_reg_locked     = sbt_reg_en | sbt_reg_flush;
            sbt_reg_bad_value  = (pwdata[SBT_FAB_ADDR_ALIGN_W-1:0] != {SBT_FAB_ADDR_ALIGN_W{1'b0}});
            sbt_reg_read_value = sbt_reg_size_lo;
          end
          SBT_REG_SINK_SIZE_HI: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_writable   = 1'b1;
            sbt_reg_locked     = sbt_reg_en | sbt_reg_flush;
            sbt_reg_read_value = sbt_reg_size_hi;
          end
          SBT_REG_SINK_WPTR_LO: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_read_value = sink_wptr[REG_W-1:0];
          end
          SBT_REG_SINK_WPTR_HI: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_read_value = sink_wptr[2*REG_W-1:REG_W];
          end
          SBT_REG_SINK_IPTR_LO: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_read_value = sink_iptr[REG_W-1:0];
          end
          SBT_REG_SINK_IPTR_HI: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_read_value = sink_iptr[2*REG_W-1:REG_W];
          end
          SBT_REG_ERR_ADDR_LO: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_read_value = err_addr[REG_W-1:0];
          end
          SBT_REG_ERR_ADDR_HI: begin
            sbt_reg_mapped     = 1'b1;
            sbt_reg_read_value = err_addr[2*REG_W-1:REG_W];
          end
          SBT_REG_TRIG_STATUS: begin
            sbt_reg_mapped = 1'b1;
            sbt_reg_writable = 1'b1;
            sbt_reg_read_value[NUM_HARTS-1:0] = sbt_reg_trig_status;
          end
          default: begin
            sbt_reg_mapped = 1'b0;
          end
        endcase
      end
    end else if (sbt_reg_in_window && (paddr[1:0] == 2'b00)) begin
      sbt_reg_mapped = ({1'b0, paddr[SBT_FAB_WINDOW_ADDR_W-1:0]} < WINDOW_LIMIT);
    end
  end

  assign sbt_reg_refuse = ~sbt_reg_mapped |
      (pwrite & (~sbt_reg_writable | (pstrb != FULL_STROBE) | sbt_reg_locked | sbt_reg_bad_value));

  // TRANSFER
  // Decode and refusal are registered in the first cycle the transfer is
  // seen, normally its setup phase. A transfer that started during reset is
  // taken in its first access cycle and completes one cycle later.
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_reg_taken  <= 1'b0;
      sbt_reg_window <= 1'b0;
      sbt_reg_error  <= 1'b0;
      sbt_reg_rdata  <= {REG_W{1'b0}};
    end else if (psel && !sbt_reg_taken) begin
      sbt_reg_taken  <= 1'b1;
      sbt_reg_window <= sbt_reg_in_window & ~sbt_reg_refuse;
      sbt_reg_error  <= sbt_reg_refuse;
      sbt_reg_rdata  <= (sbt_reg_refuse | pwrite) ? {REG_W{1'b0}} : sbt_reg_read_value;
    end else if (sbt_reg_commit) begin
      sbt_reg_taken  <= 1'b0;
      sbt_reg_window <= 1'b0;
      sbt_reg_error  <= 1'b0;
    end
  end

  assign pready = sbt_reg_taken & (~sbt_reg_window | win_ack);
  assign prdata = sbt_reg_window ? win_data : sbt_reg_rdata;
  assign pslverr = sbt_reg_error;
  assign win_req = sbt_reg_taken & sbt_reg_window;

  assign sbt_reg_commit = psel & penable & pready;
  assign sbt_reg_write = sbt_reg_commit & pwrite & ~sbt_reg_error;

  // CONTROL
  assign sbt_reg_ctrl_end = pwdata[SBT_CTRL_FLUSH_LSB] | (~pwdata[SBT_CTRL_EN_LSB] & sbt_reg_en);
  assign sbt_reg_ctrl_start = ~pwdata[SBT_CTRL_FLUSH_LSB] & pwdata[SBT_CTRL_EN_LSB] & ~sbt_reg_en;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_reg_en       <= SBT_RST_CTRL[SBT_CTRL_EN_LSB];
      sbt_reg_sink_axi <= SBT_RST_CTRL[SBT_CTRL_SINK_AXI_LSB];
      sbt_reg_wrap     <= SBT_RST_CTRL[SBT_CTRL_WRAP_LSB];
      sbt_reg_flush    <= SBT_RST_CTRL[SBT_CTRL_FLUSH_LSB];
      session_start    <= 1'b0;
      session_axi      <= 1'b0;
      session_wrap     <= 1'b0;
    end else begin
      session_start <= 1'b0;
      if (sbt_reg_write && ({sbt_reg_word, 2'b00} == SBT_REG_CTRL)) begin
        if (sbt_reg_ctrl_end) begin
          sbt_reg_en    <= 1'b0;
          sbt_reg_flush <= 1'b1;
        end else if (sbt_reg_ctrl_start) begin
          sbt_reg_en       <= 1'b1;
          sbt_reg_sink_axi <= pwdata[SBT_CTRL_SINK_AXI_LSB];
          sbt_reg_wrap     <= pwdata[SBT_CTRL_WRAP_LSB];
          session_start    <= 1'b1;
          session_axi      <= pwdata[SBT_CTRL_SINK_AXI_LSB];
          session_wrap     <= pwdata[SBT_CTRL_WRAP_LSB];
        end else if (!sbt_reg_en) begin
          sbt_reg_sink_axi <= pwdata[SBT_CTRL_SINK_AXI_LSB];
          sbt_reg_wrap     <= pwdata[SBT_CTRL_WRAP_LSB];
        end
      end else if (sbt_reg_flush && sbt_reg_all_done && fun_idle && sink_idle) begin
        sbt_reg_flush <= 1'b0;
      end
    end
  end

  assign fun_flush = sbt_reg_flush & sbt_reg_all_done;

  // Writes of base and size are refused during a session, so the registers
  // serve as the session's latched values.
  assign sink_base = {sbt_reg_base_hi, sbt_reg_base_lo};
  assign sink_size = {sbt_reg_size_hi, sbt_reg_size_lo};

  // CONFIGURATION
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_reg_hart_en     <= SBT_RST_HART_EN[NUM_HARTS-1:0];
      sbt_reg_sync_per    <= SBT_RST_SYNC_PER[SBT_FAB_SYNC_PER_W-1:0];
      sbt_reg_stall_limit <= SBT_RST_STALL_LIMIT[SBT_FAB_STALL_LIMIT_W-1:0];
      sbt_reg_ovf_space   <= SBT_RST_OVF_SPACE[SBT_FAB_OVF_SPACE_W-1:0];
      sbt_reg_weights     <= SBT_RST_FUNNEL_WEIGHT;
      sbt_reg_base_lo     <= SBT_RST_SINK_BASE_LO;
      sbt_reg_base_hi     <= SBT_RST_SINK_BASE_HI;
      sbt_reg_size_lo     <= SBT_RST_SINK_SIZE_LO;
      sbt_reg_size_hi     <= SBT_RST_SINK_SIZE_HI;
    end else if (sbt_reg_write) begin
      case ({
        sbt_reg_word, 2'b00
      })
        SBT_REG_HART_EN:       sbt_reg_hart_en <= pwdata[NUM_HARTS-1:0];
        SBT_REG_SYNC_PER:      sbt_reg_sync_per <= pwdata[SBT_FAB_SYNC_PER_W-1:0];
        SBT_REG_STALL_LIMIT:   sbt_reg_stall_limit <= pwdata[SBT_FAB_STALL_LIMIT_W-1:0];
        SBT_REG_OVF_SPACE:     sbt_reg_ovf_space <= pwdata[SBT_FAB_OVF_SPACE_W-1:0];
        SBT_REG_FUNNEL_WEIGHT: sbt_reg_weights <= pwdata;
        SBT_REG_SINK_BASE_LO:  sbt_reg_base_lo <= pwdata;
        SBT_REG_SINK_BASE_HI:  sbt_reg_base_hi <= pwdata;
        SBT_REG_SINK_SIZE_LO:  sbt_reg_size_lo <= pwdata;
        SBT_REG_SINK_SIZE_HI:  sbt_reg_size_hi <= pwdata;
        default:               ;
      endcase
    end
  end

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin : p_cfg_reset
      integer hart;
      for (hart = 0; hart < SBT_FAB_MAX_HARTS; hart = hart + 1) begin
        sbt_reg_hart_cfg[hart] <= SBT_RST_HART_CFG[HART_W-1:0];
      end
    end else if (sbt_reg_write && sbt_reg_is_hart_cfg) begin
      sbt_reg_hart_cfg[sbt_reg_hart] <= sbt_reg_cfg_value;
    end
  end

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin : p_dcfg_reset
      integer hart;
      for (hart = 0; hart < SBT_FAB_MAX_HARTS; hart = hart + 1) begin
        sbt_reg_hart_dcfg[hart] <= SBT_RST_HART_DCFG[DATA_W-1:0];
      end
    end else if (sbt_reg_write && sbt_reg_is_hart_dcfg) begin
      sbt_reg_hart_dcfg[sbt_reg_hart] <= sbt_reg_dcfg_value;
    end
  end

  // TRIGGER STATUS
  // A pulse in the cycle of a clearing write wins, so no trigger is lost.
  assign sbt_reg_trig_clear = {NUM_HARTS{sbt_reg_write & ({sbt_reg_word, 2'b00} ==
      SBT_REG_TRIG_STATUS)}} & pwdata[NUM_HARTS-1:0];

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_reg_trig_status <= SBT_RST_TRIG_STATUS[NUM_HARTS-1:0];
    end else begin
      sbt_reg_trig_status <= (sbt_reg_trig_status & ~sbt_reg_trig_clear) | trig_pulse;
    end
  end

  // COMPARATORS
  genvar hart_index;
  generate
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin : g_cmp
      reg  [       CMP_ADDR_ALL_W-1:0] sbt_reg_cmp_addr;
      reg  [        CMP_CTX_ALL_W-1:0] sbt_reg_ctx_value;
      reg  [        CMP_CTX_ALL_W-1:0] sbt_reg_ctx_mask;
      reg  [           CMP_CTRL_W-1:0] sbt_reg_cmp_ctrl;
      reg  [REG_W*CMP_BLOCK_WORDS-1:0] sbt_reg_cmp_words;
      wire                             sbt_reg_cmp_write;

      assign sbt_reg_cmp_write = sbt_reg_write & sbt_reg_is_cmp & (sbt_reg_cmp_hart == hart_index);

      always @(posedge clk_fabric or negedge rst_fabric_n) begin
        if (!rst_fabric_n) begin
          sbt_reg_cmp_addr <= {
            SBT_RST_CMP_ADDR3_HI,
            SBT_RST_CMP_ADDR3_LO,
            SBT_RST_CMP_ADDR2_HI,
            SBT_RST_CMP_ADDR2_LO,
            SBT_RST_CMP_ADDR1_HI,
            SBT_RST_CMP_ADDR1_LO,
            SBT_RST_CMP_ADDR0_HI,
            SBT_RST_CMP_ADDR0_LO
          };
          sbt_reg_ctx_value <= {SBT_RST_CMP_CTX1_VALUE, SBT_RST_CMP_CTX0_VALUE};
          sbt_reg_ctx_mask <= {SBT_RST_CMP_CTX1_MASK, SBT_RST_CMP_CTX0_MASK};
          sbt_reg_cmp_ctrl <= SBT_RST_CMP_CTRL[CMP_CTRL_W-1:0];
        end else if (sbt_reg_cmp_write) begin
          case (sbt_reg_cmp_offset)
            SBT_REG_CMP_ADDR0_LO: sbt_reg_cmp_addr[0*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_ADDR0_HI: sbt_reg_cmp_addr[1*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_ADDR1_LO: sbt_reg_cmp_addr[2*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_ADDR1_HI: sbt_reg_cmp_addr[3*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_ADDR2_LO: sbt_reg_cmp_addr[4*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_ADDR2_HI: sbt_reg_cmp_addr[5*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_ADDR3_LO: sbt_reg_cmp_addr[6*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_ADDR3_HI: sbt_reg_cmp_addr[7*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_CTX0_VALUE: sbt_reg_ctx_value[0*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_CTX0_MASK: sbt_reg_ctx_mask[0*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_CTX1_VALUE: sbt_reg_ctx_value[1*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_CTX1_MASK: sbt_reg_ctx_mask[1*REG_W+:REG_W] <= pwdata;
            SBT_REG_CMP_CTRL: sbt_reg_cmp_ctrl <= pwdata[CMP_CTRL_W-1:0];
            default: ;
          endcase
        end
      end

      // The words sit in a vector by offset, so the read is a plain mux tree.
      always @(*) begin
        sbt_reg_cmp_words = {REG_W * CMP_BLOCK_WORDS{1'b0}};
        sbt_reg_cmp_words[ADDR0_LO_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[0*REG_W+:REG_W];
        sbt_reg_cmp_words[ADDR0_HI_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[1*REG_W+:REG_W];
        sbt_reg_cmp_words[ADDR1_LO_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[2*REG_W+:REG_W];
        sbt_reg_cmp_words[ADDR1_HI_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[3*REG_W+:REG_W];
        sbt_reg_cmp_words[ADDR2_LO_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[4*REG_W+:REG_W];
        sbt_reg_cmp_words[ADDR2_HI_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[5*REG_W+:REG_W];
        sbt_reg_cmp_words[ADDR3_LO_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[6*REG_W+:REG_W];
        sbt_reg_cmp_words[ADDR3_HI_WORD*REG_W+:REG_W] = sbt_reg_cmp_addr[7*REG_W+:REG_W];
        sbt_reg_cmp_words[CTX0_VALUE_WORD*REG_W+:REG_W] = sbt_reg_ctx_value[0*REG_W+:REG_W];
        sbt_reg_cmp_words[CTX0_MASK_WORD*REG_W+:REG_W] = sbt_reg_ctx_mask[0*REG_W+:REG_W];
        sbt_reg_cmp_words[CTX1_VALUE_WORD*REG_W+:REG_W] = sbt_reg_ctx_value[1*REG_W+:REG_W];
        sbt_reg_cmp_words[CTX1_MASK_WORD*REG_W+:REG_W] = sbt_reg_ctx_mask[1*REG_W+:REG_W];
        sbt_reg_cmp_words[CTRL_WORD*REG_W+:CMP_CTRL_W] = sbt_reg_cmp_ctrl;
      end

      assign sbt_reg_cmp_rdata[hart_index*REG_W+:REG_W] =
          sbt_reg_cmp_words[sbt_reg_cmp_index*REG_W+:REG_W];
      assign cfg_cmp_addr[hart_index*CMP_ADDR_ALL_W+:CMP_ADDR_ALL_W] = sbt_reg_cmp_addr;
      assign cfg_ctx_value[hart_index*CMP_CTX_ALL_W+:CMP_CTX_ALL_W] = sbt_reg_ctx_value;
      assign cfg_ctx_mask[hart_index*CMP_CTX_ALL_W+:CMP_CTX_ALL_W] = sbt_reg_ctx_mask;
      assign cfg_cmp_ctrl[hart_index*CMP_CTRL_W+:CMP_CTRL_W] = sbt_reg_cmp_ctrl;
    end
  endgenerate

  // OUTPUTS
  generate
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin : g_hart
      assign cfg_hart[hart_index*HART_W+:HART_W] = sbt_reg_hart_cfg[hart_index];
      assign cfg_data[hart_index*DATA_W+:DATA_W] = sbt_reg_hart_dcfg[hart_index];
      assign hart_enable[hart_index] = sbt_reg_en & sbt_reg_hart_en[hart_index];
      assign fun_weights[hart_index*SBT_FAB_WEIGHT_W+:SBT_FAB_WEIGHT_W] =
          sbt_reg_weights[hart_index*SBT_FAB_WEIGHT_W+:SBT_FAB_WEIGHT_W];
    end
  endgenerate

  assign cfg_sync_per = sbt_reg_sync_per;
  assign cfg_stall_limit = sbt_reg_stall_limit;
  assign cfg_ovf_space = sbt_reg_ovf_space;

endmodule
