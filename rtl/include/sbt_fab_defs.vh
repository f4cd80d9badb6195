// Fabric-side sizes, codes and limits.

// CROSSINGS
localparam SBT_FAB_HOLD_W = 4;
localparam [SBT_FAB_HOLD_W-1:0] SBT_FAB_HOLD_CYCLES = 4'd8;  // peer-cleared samples to come up
localparam SBT_FAB_DRAIN_W = 3;
localparam [SBT_FAB_DRAIN_W-1:0] SBT_FAB_DRAIN_SETTLE = 3'd4;  // core cycles before enc_idle counts
localparam SBT_FAB_FREE_W = 8;
localparam SBT_FAB_STAGE_FRAMES = 2;
localparam SBT_FAB_OVF_COUNT_W = 32;
localparam SBT_FAB_RING_W = 3;  // twisted ring of a pulse crossing, six codes
localparam SBT_FAB_RING_HOLD_W = 4;
localparam [SBT_FAB_RING_HOLD_W-1:0] SBT_FAB_RING_HOLD = 4'd15;  // source cycles held down after reset
localparam SBT_FAB_RING_ARM = 4;  // far-side cycles before the first compare

// FRAMES AND SEGMENTS
localparam SBT_FAB_HART_ID_W = 3;
localparam SBT_FAB_CODE_W = 4;
localparam SBT_FAB_CODE_ENTRY = 3;
localparam SBT_FAB_WEIGHT_W = 4;
localparam SBT_FAB_SLOT_W = 5;
localparam SBT_FAB_SEQ_W = 4;
localparam SBT_FAB_INDEX_CODES_W = 124;
localparam [3:0] SBT_FAB_FILLER_CODE = 4'b1000;
localparam SBT_FAB_SEG_BYTES = 512;
localparam SBT_FAB_SEG_SHIFT = 9;

// ON-CHIP BUFFER
localparam SBT_FAB_RAM_ROW_W = 8;
localparam SBT_FAB_RAM_BYTES = 4096;
localparam SBT_FAB_FRAME_SHIFT = 4;
localparam SBT_FAB_OFFSET_W = 64;

// APB AND REGISTERS
localparam SBT_FAB_APB_ADDR_W = 17;
localparam SBT_FAB_APB_DATA_W = 32;
localparam SBT_FAB_APB_STRB_W = 4;
localparam SBT_FAB_APB_PROT_W = 3;
localparam SBT_FAB_REG_ADDR_W = 12;
localparam SBT_FAB_WINDOW_ADDR_W = 16;
localparam SBT_FAB_CFG_HART_W = 29;
localparam SBT_FAB_SYNC_PER_W = 17;
localparam SBT_FAB_STALL_LIMIT_W = 16;
localparam SBT_FAB_OVF_SPACE_W = 8;
localparam SBT_FAB_MAX_HARTS = 8;
localparam SBT_FAB_SYNC_PER_MIN = 16;
localparam SBT_FAB_SYNC_PER_MAX = 65536;
localparam SBT_FAB_OVF_SPACE_MAX = 128;
localparam SBT_FAB_BMAP_MAX = 32;
localparam SBT_FAB_RAS_MAX = 32;
localparam SBT_FAB_ADDR_ALIGN_W = 12;

// COMPARATORS
localparam SBT_FAB_CMP_ADDR_N = 4;
localparam SBT_FAB_CMP_CTX_N = 2;
localparam SBT_FAB_CMP_ADDR_W = 64;
localparam SBT_FAB_CMP_CTX_W = 32;
localparam SBT_FAB_CMP_CTRL_W = 16;
localparam [1:0] SBT_FAB_CMP_ACTION_OFF = 2'd0;
localparam [1:0] SBT_FAB_CMP_MODE_SINGLE = 2'd0;

// AXI WRITE CHANNEL CONSTANTS
localparam SBT_FAB_AXI_ADDR_W = 64;
localparam SBT_FAB_AXI_DATA_W = 128;
localparam SBT_FAB_AXI_STRB_W = 16;
localparam SBT_FAB_AXI_ID_W = 4;
localparam SBT_FAB_AXI_LEN_W = 8;
localparam SBT_FAB_AXI_SIZE_W = 3;
localparam SBT_FAB_AXI_BURST_W = 2;
localparam SBT_FAB_AXI_CACHE_W = 4;
localparam SBT_FAB_AXI_PROT_W = 3;
localparam SBT_FAB_AXI_RESP_W = 2;
localparam [7:0] SBT_FAB_AXI_LEN = 8'd15;
localparam [2:0] SBT_FAB_AXI_SIZE = 3'd4;
localparam [1:0] SBT_FAB_AXI_BURST_INCR = 2'b01;
localparam [3:0] SBT_FAB_AXI_CACHE = 4'b0011;
localparam [2:0] SBT_FAB_AXI_PROT = 3'b000;
