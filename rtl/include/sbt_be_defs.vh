// Back-end widths, packet sizes and buffer limits of the encoder.

// COMPRESSOR
// A pass holds up to two compressions and at most one barrier payload. A
// lane has at most one compression, of its barrier address (TRAP, STOP,
// OVF) or of its target (ADDR, INDIRECT), so an op is named by its lane.
localparam SBT_BE_LANES = 2;
localparam SBT_BE_LANE_IDX_W = 2;
localparam SBT_BE_HALF_W = 32;
localparam SBT_BE_ADDR_BYTES = 8;
localparam SBT_BE_ALEN_W = 4;  // 1 to 8 bytes
localparam SBT_BE_VA39 = 39;
localparam SBT_BE_VA48 = 48;
localparam SBT_BE_VA57 = 57;
localparam [1:0] SBT_BE_REF_HOLD = 2'd0;  // reference register
localparam [1:0] SBT_BE_REF_BARRIER = 2'd1;  // address of the pass's payload
localparam [1:0] SBT_BE_REF_TARGET0 = 2'd2;  // target slots, 2 plus TSEL
localparam [1:0] SBT_BE_REF_TARGET1 = 2'd3;

// JUMP-TARGET CACHE
localparam SBT_BE_JTC_ENTRIES = 16;
localparam SBT_BE_JTC_IDX_W = 4;
localparam [1:0] SBT_BE_JTC_SIZE_0 = 2'd0;
localparam [1:0] SBT_BE_JTC_SIZE_4 = 2'd1;
localparam [1:0] SBT_BE_JTC_SIZE_8 = 2'd2;
localparam [1:0] SBT_BE_JTC_SIZE_16 = 2'd3;

// SYNC CONFIG FIELD
localparam SBT_BE_CFG_W = 16;
localparam SBT_BE_DCFG_W = 8;

// PACKET CANDIDATES OF A PASS
// A pass has at most one barrier lane, so it builds one PMAP, one JCOUNT
// and one barrier, a MAP for each lane and a target for each op.
localparam SBT_BE_CAND_PMAP = 0;
localparam SBT_BE_CAND_JCNT = 1;
localparam SBT_BE_CAND_BAR = 2;
localparam SBT_BE_CAND_MAP = 3;  // one a lane
localparam SBT_BE_CAND_TGT = SBT_BE_CAND_MAP + SBT_LANES;  // one an op
localparam SBT_BE_CANDS = SBT_BE_CAND_TGT + SBT_BE_LANES;
localparam SBT_BE_PKT_IDX_W = 4;
localparam SBT_BE_LEN_W = 6;
localparam SBT_BE_PCNT_W = 5;  // bit count of a PMAP
localparam SBT_BE_PMAP_BYTES = 5;
localparam SBT_BE_JCNT_BYTES = 3;
localparam SBT_BE_BAR_BYTES = 34;  // TRAP at VA 64 with an 8-byte epc and data trace
localparam SBT_BE_MAP_BYTES = 5;
localparam SBT_BE_TGT_BYTES = 9;
localparam SBT_BE_TAIL_BYTES = 24;  // sync contents at VA 64 with data trace
localparam SBT_BE_SYNC_FIXED = 16;  // SYNC bytes besides the address
localparam SBT_BE_DCFG_BYTES = 1;  // data config byte, only while data trace is on
localparam SBT_BE_TRAP_FIXED = 17;  // TRAP bytes besides both addresses
localparam SBT_BE_JCNT_SHORT = 15;

// FORMER TO PACKER BEAT
// Only the head packet of a beat is sliced. Any packet behind it is at
// most a target, STOP or OVF, because a SYNC or TRAP needs more than the
// fifteen bytes left.
localparam SBT_BE_BEAT_BYTES = 16;
localparam SBT_BE_BEAT_W = SBT_BE_BEAT_BYTES * 8;
localparam SBT_BE_BEAT_CNT_W = 5;
localparam SBT_BE_PIECES = 3;
localparam SBT_BE_PIECE_BYTES = 9;

// PACKER CARRY
localparam SBT_BE_CARRY_BYTES = 32;
localparam SBT_BE_CARRY_W = SBT_BE_CARRY_BYTES * 8;
localparam SBT_BE_CARRY_WORDS = 4;
localparam SBT_BE_FILL_W = 6;
localparam SBT_BE_WORD_BYTES = 8;

// DATA PACKETS
// A data beat takes up to three whole data packets from the output queue.
localparam SBT_BE_DP_HEADS = 3;
localparam SBT_BE_DP_TAKE_W = 2;
localparam SBT_BE_DP_PTR_W = 4;
localparam SBT_BE_DP_BANKS = 4;  // entry n in bank n mod 4
localparam SBT_BE_DP_BANK_W = 2;
localparam SBT_BE_DP_ROWS = 4;
localparam SBT_BE_DP_ROW_W = 2;
