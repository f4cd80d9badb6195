// Front-end widths, field splits and state codes of the trace encoder.

// CONFIGURATION
localparam [6:0] SBT_VA_BITS_39 = 7'd39;
localparam [6:0] SBT_VA_BITS_48 = 7'd48;
localparam [6:0] SBT_VA_BITS_57 = 7'd57;
localparam SBT_CFG_W = 29;
localparam SBT_CFG_BMAP_W = 6;
localparam SBT_CFG_RAS_W = 6;
localparam SBT_CFG_PRIV_W = 4;
localparam SBT_SYNC_PER_W = 17;
localparam SBT_STALL_LIMIT_W = 16;
localparam SBT_OVF_SPACE_W = 8;
localparam SBT_FIFO_FREE_W = 8;

// CREDITS
localparam SBT_CREDIT_W = 6;
localparam SBT_OVF_CREDITS = 2;
localparam SBT_BQ_CREDIT_W = 7;
localparam SBT_BQ_HOLD = 1;  // kept back at admission for a periodic sync
localparam SBT_BQ_OVF_CREDITS = 1 + SBT_BQ_HOLD + SBT_LANES;
localparam SBT_PIPE_COUNT_W = 2;
localparam SBT_PIPE_LANES_W = 4;
// Stall thresholds, to which the known demand of stages 1 to 3 is added.
// Four worst-case groups follow a stall decision: three the core presents
// after the registered stall, and one because the decision is a cycle old.
// The barrier queue also covers the hold of the last group admitted and
// the periodic sync of the group admitted with the decision.
localparam SBT_STALL_MAIN_BASE = SBT_STALL_LATENCY + 1;
localparam SBT_STALL_BQ_BASE = (SBT_STALL_LATENCY + 1) * SBT_LANES + 2 * SBT_BQ_HOLD;

// DATA QUEUE CREDITS
// A group writes one entry an item, or one count entry when it has barriers
// and no item. The stall threshold counts four entries a group.
localparam SBT_DQ_CREDIT_W = 7;
localparam SBT_DQ_HOLD = 1;  // kept back at admission for a periodic sync
localparam SBT_DQ_OVF_CREDITS = 1 + SBT_DQ_HOLD + SBT_MEM_LANES;
localparam SBT_STALL_DQ_BASE = (SBT_STALL_LATENCY + 1) * SBT_MEM_LANES + 2 * SBT_DQ_HOLD;
localparam SBT_DQ_FLOOR_SHIFT = 2;  // four entries for each group in stages 1 to 3

// RETURN STACK
localparam SBT_RAS_ENTRIES = 32;
localparam SBT_RAS_PTR_W = 5;
localparam SBT_RAS_CNT_W = 6;

// BRANCH MAP
localparam SBT_MAP_POS_W = 5;
localparam SBT_PMAP_CNT_W = 5;

// PACKET COUNTER
localparam SBT_LANE_PKT_W = 3;
localparam SBT_GRP_PKT_W = 5;
localparam SBT_PKT_DIST_W = 18;
localparam [SBT_PKT_DIST_W-1:0] SBT_PKT_DIST_FAR = 18'h20000;
localparam SBT_OVF_CNT_W = 32;

// PERIODIC SCHEDULE STATES
localparam [1:0] SBT_PER_IDLE = 2'd0;
localparam [1:0] SBT_PER_WAIT = 2'd1;
localparam [1:0] SBT_PER_ARMED = 2'd2;
localparam SBT_PER_SKIP_W = 2;

// TARGET CLASSES BEFORE THE RETURN STACK RESOLVES
localparam [1:0] SBT_TCL_NONE = 2'd0;
localparam [1:0] SBT_TCL_ADDR = 2'd1;
localparam [1:0] SBT_TCL_INDIRECT = 2'd2;
localparam [1:0] SBT_TCL_RETURN = 2'd3;

// COMPARATORS
localparam SBT_CMP_ADDRS = 4;
localparam SBT_CMP_CTXS = 2;
localparam SBT_CMP_PAIRS = 2;
localparam SBT_CMP_CODE_W = 2;
localparam [1:0] SBT_CMP_OFF = 2'd0;
localparam [1:0] SBT_CMP_START = 2'd1;
localparam [1:0] SBT_CMP_STOP = 2'd2;
localparam [1:0] SBT_CMP_TRIGGER = 2'd3;
localparam [1:0] SBT_CMP_SINGLE = 2'd0;
localparam [1:0] SBT_CMP_RANGE = 2'd1;
localparam [1:0] SBT_CMP_INCLUDE = 2'd2;
localparam [1:0] SBT_CMP_EXCLUDE = 2'd3;
