// Back-end widths, packet sizes and buffer limits of the encoder.

// COMPRESSOR
localparam SBT_BE_LANES = 2;
localparam SBT_BE_SLOT_OPS = 2;  // point, then target
localparam SBT_BE_OPS = SBT_LANES * SBT_BE_SLOT_OPS;
localparam SBT_BE_OP_W = 3;
localparam SBT_BE_OP_POINT = 0;
localparam SBT_BE_OP_TARGET = 1;
localparam SBT_BE_HALF_W = 32;
localparam SBT_BE_ADDR_BYTES = 8;
localparam SBT_BE_ALEN_W = 4;  // 1 to 8 bytes
localparam SBT_BE_VA39 = 39;
localparam SBT_BE_VA48 = 48;
localparam SBT_BE_VA57 = 57;

// JUMP-TARGET CACHE
localparam SBT_BE_JTC_ENTRIES = 16;
localparam SBT_BE_JTC_IDX_W = 4;
localparam [1:0] SBT_BE_JTC_SIZE_0 = 2'd0;
localparam [1:0] SBT_BE_JTC_SIZE_4 = 2'd1;
localparam [1:0] SBT_BE_JTC_SIZE_8 = 2'd2;
localparam [1:0] SBT_BE_JTC_SIZE_16 = 2'd3;

// SYNC CONFIG FIELD
localparam SBT_BE_CFG_W = 16;

// PACKET CANDIDATES OF A SLOT
localparam SBT_BE_KINDS = 5;
localparam SBT_BE_KIND_PMAP = 0;
localparam SBT_BE_KIND_JCNT = 1;
localparam SBT_BE_KIND_BAR = 2;
localparam SBT_BE_KIND_MAP = 3;
localparam SBT_BE_KIND_TGT = 4;
localparam SBT_BE_PKTS = SBT_LANES * SBT_BE_KINDS;
localparam SBT_BE_PKT_IDX_W = 5;
localparam SBT_BE_LEN_W = 6;
localparam SBT_BE_PMAP_BYTES = 5;
localparam SBT_BE_JCNT_BYTES = 3;
localparam SBT_BE_BAR_BYTES = 33;  // TRAP at VA 64 with an 8-byte epc
localparam SBT_BE_MAP_BYTES = 5;
localparam SBT_BE_TGT_BYTES = 9;
localparam SBT_BE_SYNC_FIXED = 16;  // SYNC bytes besides the address
localparam SBT_BE_TRAP_FIXED = 17;  // TRAP bytes besides both addresses
localparam SBT_BE_JCNT_SHORT = 15;

// FORMER TO PACKER BEAT
localparam SBT_BE_BEAT_BYTES = 16;
localparam SBT_BE_BEAT_W = SBT_BE_BEAT_BYTES * 8;
localparam SBT_BE_BEAT_CNT_W = 5;
localparam SBT_BE_PIECES = 3;

// PACKER CARRY
localparam SBT_BE_CARRY_BYTES = 32;
localparam SBT_BE_CARRY_W = SBT_BE_CARRY_BYTES * 8;
localparam SBT_BE_CARRY_WORDS = 4;
localparam SBT_BE_FILL_W = 6;
localparam SBT_BE_WORD_BYTES = 8;
