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
localparam [3:0] SBT_PKT_DMAP = 4'hA;
localparam [3:0] SBT_PKT_DPMAP = 4'hB;
localparam [3:0] SBT_PKT_DADDR = 4'hC;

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

// MEMORY RECORDS
localparam SBT_MEM_LANES = 4;
localparam SBT_MEM_BLOCK_W = 2;  // block record of the group that holds the instruction
localparam SBT_MEM_OFFSET_W = 5;  // byte offset of the instruction in its block

// DATA TRACE CONFIGURATION
// cfg_data holds HART_DCFG bits 6:0, the mode in 1:0 and the table size
// (0, 4, 8 or 16 entries) in 6:2.
localparam SBT_CFG_DATA_W = 7;
localparam SBT_CFG_DMODE_LSB = 0;
localparam SBT_CFG_DMODE_W = 2;
localparam SBT_CFG_DTABLE_LSB = 2;
localparam SBT_CFG_DTABLE_W = 5;
localparam [1:0] SBT_DMODE_OFF = 2'd0;
localparam [1:0] SBT_DMODE_LOADS = 2'd1;
localparam [1:0] SBT_DMODE_STORES = 2'd2;
localparam [1:0] SBT_DMODE_BOTH = 2'd3;
localparam SBT_SYNC_CFG_EXT = 15;  // config bit that announces the data config byte

// DATA COMPRESSION
localparam SBT_DT_ENTRIES = 16;
localparam SBT_DT_IDX_W = 4;
localparam SBT_DT_INDEX_SHIFT = 1;  // table index is (pc >> 1) mod table size
localparam SBT_DT_STRIDE_W = 16;
localparam SBT_DMAP_BITS = 28;
localparam SBT_DPMAP_CNT_W = 5;
localparam SBT_DMAP_BYTES = 4;
localparam SBT_DPMAP_BYTES = 5;  // at 27 bits
localparam SBT_DADDR_BYTES = 9;

// DATA QUEUE ENTRY
// One entry an item, in program order. BEFORE counts the group's barriers
// between the previous entry of the group and this item, and AFTER, on the
// group's last entry only, those behind its item. A group with barriers and
// no item writes one entry with ITEM clear and the count in AFTER.
localparam SBT_DE_ADDR = 0;  // effective address, as presented
localparam SBT_DE_INDEX = SBT_DE_ADDR + SBT_ADDR_W;  // table index, 4 bits
localparam SBT_DE_ITEM = SBT_DE_INDEX + SBT_DT_IDX_W;
localparam SBT_DE_BEFORE = SBT_DE_ITEM + 1;  // 3 bits
localparam SBT_DE_AFTER = SBT_DE_BEFORE + 3;  // 3 bits
localparam SBT_DE_W = SBT_DE_AFTER + 3;
localparam SBT_DE_BAR_W = 3;
localparam SBT_DE_WORDS = 2;  // 64-bit register-file words
localparam SBT_DQ_BANKS = 4;  // one bank an entry of a group
localparam SBT_DQ_BANK_ROWS = 16;
localparam SBT_DQ_DEPTH = SBT_DQ_BANKS * SBT_DQ_BANK_ROWS;
localparam SBT_DQ_PTR_W = 6;
localparam SBT_DQ_PUSH_W = 3;  // entries written or taken in one cycle, 0 to 4

// DATA PACKET ENTRY
// The compressor's output, one data packet or one token an entry. A token
// has LEN 0 and marks the end of an interval of the data sub-stream.
localparam SBT_DP_DATA = 0;  // packet bytes, byte 0 in bits 7:0
localparam SBT_DP_LEN = SBT_DP_DATA + 8 * SBT_DADDR_BYTES;  // 0 to 9, 4 bits
localparam SBT_DP_TOKEN = SBT_DP_LEN + 4;
localparam SBT_DP_W = SBT_DP_TOKEN + 1;
localparam SBT_DP_LANES = 4;  // entries pushed in one cycle
localparam SBT_DP_PUSH_W = 3;  // 0 to 4
localparam SBT_DP_DEPTH = 16;  // output queue in the back-end unit
localparam SBT_DP_CREDIT_W = 5;
