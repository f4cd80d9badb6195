// Shared widths, codes and record layouts of the trace encoder.

// SIZES
localparam SBT_LANES = 4;
localparam SBT_ADDR_W = 64;
localparam SBT_COUNT_W = 4;
localparam SBT_SIZE_W = 6;
localparam SBT_KIND_W = 4;
localparam SBT_PRIV_W = 2;
localparam SBT_CTX_W = 32;
localparam SBT_CAUSE_W = 7;
localparam SBT_TIME_W = 64;
localparam SBT_MAP_W = 32;
localparam SBT_MAP_CNT_W = 6;
localparam SBT_JCNT_W = 16;
localparam SBT_WORD_W = 64;
localparam SBT_FRAME_W = 128;
localparam SBT_FRAME_BYTES = 16;
localparam SBT_SEG_FRAMES = 32;
localparam SBT_SEG_DATA_FRAMES = 31;

// RETIRE RECORD KINDS
localparam [3:0] SBT_KIND_NONE = 4'd0;
localparam [3:0] SBT_KIND_BRANCH = 4'd1;
localparam [3:0] SBT_KIND_JUMP = 4'd2;
localparam [3:0] SBT_KIND_CALL = 4'd3;
localparam [3:0] SBT_KIND_IJUMP = 4'd4;
localparam [3:0] SBT_KIND_ICALL = 4'd5;
localparam [3:0] SBT_KIND_RETURN = 4'd6;
localparam [3:0] SBT_KIND_SWAP = 4'd7;
localparam [3:0] SBT_KIND_XRET = 4'd8;
localparam [3:0] SBT_KIND_TRAP = 4'd9;

// PACKET TYPES
localparam [3:0] SBT_PKT_PAD = 4'h0;
localparam [3:0] SBT_PKT_MAP = 4'h1;
localparam [3:0] SBT_PKT_PMAP = 4'h2;
localparam [3:0] SBT_PKT_ADDR = 4'h3;
localparam [3:0] SBT_PKT_JTC = 4'h4;
localparam [3:0] SBT_PKT_SYNC = 4'h5;
localparam [3:0] SBT_PKT_TRAP = 4'h6;
localparam [3:0] SBT_PKT_OVF = 4'h7;
localparam [3:0] SBT_PKT_STOP = 4'h8;
localparam [3:0] SBT_PKT_JCOUNT = 4'h9;

// SYNC REASONS
localparam [3:0] SBT_REASON_ENABLE = 4'd1;
localparam [3:0] SBT_REASON_START = 4'd2;
localparam [3:0] SBT_REASON_PERIODIC = 4'd3;
localparam [3:0] SBT_REASON_OVERFLOW = 4'd4;
localparam [3:0] SBT_REASON_RESTART = 4'd5;
localparam [3:0] SBT_REASON_CONTEXT = 4'd6;

// CONFIG CODES
localparam [1:0] SBT_VA_39 = 2'd0;
localparam [1:0] SBT_VA_48 = 2'd1;
localparam [1:0] SBT_VA_57 = 2'd2;
localparam [1:0] SBT_VA_64 = 2'd3;
localparam SBT_JCNT_SYNC_LIMIT = 16'hff00;
localparam SBT_PERIODIC_LAG = 3;

// ENCODER PIPELINE BUDGET
localparam SBT_EVQ_DEPTH = 32;
localparam SBT_EVQ_PTR_W = 5;
localparam SBT_BQ_BANKS = 4;  // one bank a barrier of a group
localparam SBT_BQ_BANK_ROWS = 16;
localparam SBT_BQ_DEPTH = SBT_BQ_BANKS * SBT_BQ_BANK_ROWS;
localparam SBT_BQ_PTR_W = 6;
localparam SBT_BQ_PUSH_W = 3;  // payloads written in one cycle, 0 to 4
localparam SBT_STALL_LATENCY = 3;
localparam SBT_FIFO_WORDS = 128;
localparam SBT_FIFO_PTR_W = 7;

// LANE BARRIERS
localparam [2:0] SBT_BAR_NONE = 3'd0;
localparam [2:0] SBT_BAR_SYNC = 3'd1;
localparam [2:0] SBT_BAR_TRAP = 3'd2;
localparam [2:0] SBT_BAR_STOP = 3'd3;
localparam [2:0] SBT_BAR_OVF = 3'd4;

// LANE TARGETS
localparam [1:0] SBT_TGT_NONE = 2'd0;
localparam [1:0] SBT_TGT_ADDR = 2'd1;
localparam [1:0] SBT_TGT_INDIRECT = 2'd2;
localparam [1:0] SBT_TGT_REF = 2'd3;

// MAIN ENTRY LANE CONTROL
localparam SBT_ML_BIT = 0;  // the lane adds one map bit
localparam SBT_ML_VALUE = 1;  // value of that bit
localparam SBT_ML_PMAP = 2;  // partial map before the barrier
localparam SBT_ML_MAP = 3;  // full map after the bit
localparam SBT_ML_BARRIER = 4;  // 3 bits
localparam SBT_ML_TGT = 7;  // 2 bits
localparam SBT_ML_TSEL = 9;  // target slot of the lane, or of a TRAP's handler
localparam SBT_ML_W = 10;

// MAIN ENTRY LAYOUT
localparam SBT_ME_LANES = 0;  // four lanes of SBT_ML_W bits
localparam SBT_ME_MAP = SBT_LANES * SBT_ML_W;  // first map of the entry, 32 bits
localparam SBT_ME_MAP_COUNT = SBT_ME_MAP + SBT_MAP_W;  // its bit count if a PMAP, 5 bits
localparam SBT_ME_TARGET0 = SBT_ME_MAP_COUNT + 5;  // 64 bits
localparam SBT_ME_TARGET1 = SBT_ME_TARGET0 + SBT_ADDR_W;  // 64 bits
localparam SBT_ME_FLUSH = SBT_ME_TARGET1 + SBT_ADDR_W;
localparam SBT_ME_W = SBT_ME_FLUSH + 1;
localparam SBT_ME_WORDS = 4;  // 64-bit register-file words

// BARRIER PAYLOAD LAYOUT
localparam SBT_BP_ADDR = 0;  // SYNC address, TRAP epc, STOP or OVF address
localparam SBT_BP_TIME = SBT_BP_ADDR + SBT_ADDR_W;
localparam SBT_BP_CONTEXT = SBT_BP_TIME + SBT_TIME_W;
localparam SBT_BP_JCNT = SBT_BP_CONTEXT + SBT_CTX_W;  // zero when no JCOUNT goes first
localparam SBT_BP_CAUSE = SBT_BP_JCNT + SBT_JCNT_W;
localparam SBT_BP_REASON = SBT_BP_CAUSE + SBT_CAUSE_W;  // 4 bits
localparam SBT_BP_PRIV = SBT_BP_REASON + 4;
localparam SBT_BP_W = SBT_BP_PRIV + SBT_PRIV_W;
localparam SBT_BP_WORDS = 3;  // 64-bit register-file words
