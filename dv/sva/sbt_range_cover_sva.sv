// =============================================================================
// CONFIGURATION RANGE ENDS
// =============================================================================

module sbt_range_cover_sva (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        hart_enable,
    input logic [28:0] cfg_hart,
    input logic [16:0] cfg_sync_per,
    input logic [ 6:0] cfg_data
);

  `include "sbt_regs.vh"

  logic                                  enable_q;
  logic                                  enable_rise;
  logic [     SBT_HART_CFG_VA_WIDTH-1:0] va;
  logic [   SBT_HART_CFG_BMAP_WIDTH-1:0] bmap;
  logic [    SBT_HART_CFG_JTC_WIDTH-1:0] jtc;
  logic [    SBT_HART_CFG_RAS_WIDTH-1:0] ras;
  logic [SBT_SYNC_PER_PACKETS_WIDTH-1:0] sync_per;
  logic [  SBT_HART_DCFG_MODE_WIDTH-1:0] data_mode;
  logic [ SBT_HART_DCFG_TABLE_WIDTH-1:0] data_table;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) enable_q <= 1'b0;
    else enable_q <= hart_enable;
  end

  // The encoder samples its configuration in the cycle its enable rises, so
  // the ends are counted there and only there.
  assign enable_rise = hart_enable && !enable_q;
  assign va = cfg_hart[SBT_HART_CFG_VA_LSB+:SBT_HART_CFG_VA_WIDTH];
  assign bmap = cfg_hart[SBT_HART_CFG_BMAP_LSB+:SBT_HART_CFG_BMAP_WIDTH];
  assign jtc = cfg_hart[SBT_HART_CFG_JTC_LSB+:SBT_HART_CFG_JTC_WIDTH];
  assign ras = cfg_hart[SBT_HART_CFG_RAS_LSB+:SBT_HART_CFG_RAS_WIDTH];
  assign sync_per = cfg_sync_per;
  assign data_mode = cfg_data[SBT_HART_DCFG_MODE_LSB+:SBT_HART_DCFG_MODE_WIDTH];
  assign data_table = cfg_data[SBT_HART_DCFG_TABLE_LSB+:SBT_HART_DCFG_TABLE_WIDTH];

  default clocking cb @(posedge clk_core);
  endclocking
  default disable iff (!rst_core_n);

  // VA WIDTH
  c_va_39 :
  cover property (enable_rise && va == 7'd39);
  c_va_48 :
  cover property (enable_rise && va == 7'd48);
  c_va_57 :
  cover property (enable_rise && va == 7'd57);
  c_va_64 :
  cover property (enable_rise && va == 7'd64);

  // MAP LENGTH
  c_bmap_1 :
  cover property (enable_rise && bmap == 6'd1);
  c_bmap_32 :
  cover property (enable_rise && bmap == 6'd32);

  // SYNC PERIOD
  c_sync_per_16 :
  cover property (enable_rise && sync_per == 17'd16);
  c_sync_per_65536 :
  cover property (enable_rise && sync_per == 17'd65536);

  // JUMP-TARGET CACHE
  c_jtc_0 :
  cover property (enable_rise && jtc == 5'd0);
  c_jtc_4 :
  cover property (enable_rise && jtc == 5'd4);
  c_jtc_8 :
  cover property (enable_rise && jtc == 5'd8);
  c_jtc_16 :
  cover property (enable_rise && jtc == 5'd16);

  // RETURN STACK
  c_ras_0 :
  cover property (enable_rise && ras == 6'd0);
  c_ras_32 :
  cover property (enable_rise && ras == 6'd32);

  // DATA MODE
  c_data_mode_off :
  cover property (enable_rise && data_mode == 2'd0);
  c_data_mode_loads :
  cover property (enable_rise && data_mode == 2'd1);
  c_data_mode_stores :
  cover property (enable_rise && data_mode == 2'd2);
  c_data_mode_both :
  cover property (enable_rise && data_mode == 2'd3);

  // DATA TABLE
  c_data_table_0 :
  cover property (enable_rise && data_mode != 2'd0 && data_table == 5'd0);
  c_data_table_4 :
  cover property (enable_rise && data_mode != 2'd0 && data_table == 5'd4);
  c_data_table_8 :
  cover property (enable_rise && data_mode != 2'd0 && data_table == 5'd8);
  c_data_table_16 :
  cover property (enable_rise && data_mode != 2'd0 && data_table == 5'd16);

endmodule

bind sbt_encoder sbt_range_cover_sva u_range_cover_sva (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .hart_enable (hart_enable),
    .cfg_hart    (cfg_hart),
    .cfg_sync_per(cfg_sync_per),
    .cfg_data    (cfg_data)
);
