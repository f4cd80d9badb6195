// System memory writer sizes and limits.

// BURSTS
localparam SBT_AXI_BEAT_W = 4;  // beat within a burst
localparam SBT_AXI_BURST_SHIFT = 8;  // 256-byte bursts
localparam SBT_AXI_IDX_W = 56;  // burst index, offset bits 63:8
localparam SBT_AXI_SEG_IDX_W = 55;  // segment index, offset bits 63:9
localparam SBT_AXI_HALF_W = 28;  // low half of a split increment

// STAGING
localparam SBT_AXI_STAGE_BEATS = 32;
localparam SBT_AXI_STAGE_IDX_W = 5;
localparam SBT_AXI_STAGE_PTR_W = 6;  // beat slot plus lap bit
localparam SBT_AXI_SLOT_PTR_W = 2;  // burst slot plus lap bit

// OUTSTANDING BURSTS
localparam SBT_AXI_OUT_W = 5;
localparam [SBT_AXI_OUT_W-1:0] SBT_AXI_MAX_OUT = 5'd16;

// RESPONSES
localparam SBT_AXI_RESP_ERR = 1;  // set in SLVERR and DECERR
