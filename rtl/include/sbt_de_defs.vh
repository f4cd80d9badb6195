// Constants of the data unit.

// DATA QUEUE
localparam SBT_DQ_ROW_CNT_W = 5;  // bank row count with its wrap bit

// COMPRESSOR PIPELINE
localparam [2:0] SBT_DC_GROUPS = 3'd6;  // read sets between the queue read and the packet stage
localparam SBT_DC_GROUP_PTR_W = 3;
localparam SBT_DC_GROUP_CNT_W = 3;
localparam SBT_DC_PAY_PTR_W = 3;  // payload rows, more than the six sets
localparam SBT_DC_HALF_W = 32;
localparam SBT_DC_LEN_W = 4;
localparam SBT_DC_STRIDE_HIGH = 15;  // a stride fits when bits 63:15 are one sign run
localparam [4:0] SBT_DC_MAP_FULL = 5'd28;

// OUTPUT PHASES
localparam [1:0] SBT_DC_PHASE_BEFORE = 2'd0;
localparam [1:0] SBT_DC_PHASE_ITEMS = 2'd1;
localparam [1:0] SBT_DC_PHASE_AFTER = 2'd2;

// TABLE SIZE CODES
localparam [1:0] SBT_DC_TABLE_0 = 2'd0;
localparam [1:0] SBT_DC_TABLE_4 = 2'd1;
localparam [1:0] SBT_DC_TABLE_8 = 2'd2;
localparam [1:0] SBT_DC_TABLE_16 = 2'd3;
localparam SBT_DC_VA39 = 39;
localparam SBT_DC_VA48 = 48;
localparam SBT_DC_VA57 = 57;
