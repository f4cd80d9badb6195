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

// EVENT QUEUE FIELD ARRAYS
localparam SBT_EVQ_CTRL_LSB = 0;
localparam SBT_EVQ_CTRL_W = SBT_LN_TARGET;
localparam SBT_EVQ_ADDR_LSB = SBT_LN_TARGET;
localparam SBT_EVQ_ADDR_W = SBT_LN_PRIV - SBT_LN_TARGET;
localparam SBT_EVQ_CTX_LSB = SBT_LN_PRIV;
localparam SBT_EVQ_CTX_W = SBT_LN_W - SBT_LN_PRIV;
localparam SBT_EVQ_TAIL_LSB = SBT_EV_TIME;
localparam SBT_EVQ_TAIL_W = SBT_EV_W - SBT_EV_TIME;
