// Weighted round-robin funnel from the hart FIFOs into 512-byte segments.

module sbt_funnel (
    clk_fabric,
    rst_fabric_n,
    fun_start,
    fun_flush,
    fun_discard,
    fun_weights,
    fun_idle,
    frame_valid,
    frame_ready,
    frame_data,
    frame_entry,
    seg_valid,
    seg_ready,
    seg_data,
    seg_last
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter NUM_HARTS = 8;

  localparam TURN_W = SBT_FAB_WEIGHT_W + 1;
  localparam [SBT_FAB_SLOT_W-1:0] INDEX_SLOT = SBT_SEG_DATA_FRAMES;
  localparam [SBT_FAB_HART_ID_W:0] HART_COUNT = NUM_HARTS[SBT_FAB_HART_ID_W:0];

  input wire clk_fabric;
  input wire rst_fabric_n;
  input wire fun_start;  // session start, one cycle
  input wire fun_flush;  // every hart drained, close the open segment
  input wire fun_discard;  // the sink has stopped
  input wire [SBT_FAB_WEIGHT_W*NUM_HARTS-1:0] fun_weights;
  output wire fun_idle;
  input wire [NUM_HARTS-1:0] frame_valid;
  output wire [NUM_HARTS-1:0] frame_ready;
  input wire [SBT_FRAME_W*NUM_HARTS-1:0] frame_data;
  input wire [NUM_HARTS-1:0] frame_entry;
  output reg seg_valid;
  input wire seg_ready;
  output reg [SBT_FRAME_W-1:0] seg_data;
  output reg seg_last;  // index frame

  reg [SBT_FAB_HART_ID_W-1:0] sbt_fun_turn;
  reg [TURN_W-1:0] sbt_fun_turn_count;
  reg [SBT_FAB_SLOT_W-1:0] sbt_fun_slot;
  reg [SBT_FAB_SEQ_W-1:0] sbt_fun_seq;
  reg [SBT_FAB_INDEX_CODES_W-1:0] sbt_fun_codes;
  wire [SBT_FAB_MAX_HARTS-1:0] sbt_fun_valid_all;
  wire [SBT_FAB_WEIGHT_W*SBT_FAB_MAX_HARTS-1:0] sbt_fun_weights_all;
  wire sbt_fun_load;
  wire sbt_fun_index_due;
  wire sbt_fun_index_load;
  wire sbt_fun_take;
  wire [SBT_FAB_WEIGHT_W-1:0] sbt_fun_turn_weight;
  wire sbt_fun_stay;
  wire [2*NUM_HARTS-1:0] sbt_fun_valid_twice;
  wire [2*NUM_HARTS-1:0] sbt_fun_valid_rotated;
  reg [SBT_FAB_HART_ID_W-1:0] sbt_fun_offset;
  reg sbt_fun_found;
  wire [SBT_FAB_HART_ID_W:0] sbt_fun_next_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBT_FAB_HART_ID_W:0] sbt_fun_next_wrap;  // top bit is zero after the wrap
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SBT_FAB_HART_ID_W-1:0] sbt_fun_next_hart;
  wire [SBT_FAB_HART_ID_W-1:0] sbt_fun_grant_hart;
  wire sbt_fun_grant;
  wire [NUM_HARTS-1:0] sbt_fun_grant_onehot;
  reg [SBT_FRAME_W-1:0] sbt_fun_grant_data;
  reg sbt_fun_grant_entry;
  wire sbt_fun_filler;

  // HART VECTORS
  generate
    if (NUM_HARTS < SBT_FAB_MAX_HARTS) begin : g_pad
      assign sbt_fun_valid_all = {{(SBT_FAB_MAX_HARTS - NUM_HARTS) {1'b0}}, frame_valid};
      assign sbt_fun_weights_all = {
        {(SBT_FAB_WEIGHT_W * (SBT_FAB_MAX_HARTS - NUM_HARTS)) {1'b0}}, fun_weights
      };
    end else begin : g_full
      assign sbt_fun_valid_all   = frame_valid;
      assign sbt_fun_weights_all = fun_weights;
    end
  endgenerate

  // OUTPUT SLOT
  // A new frame is loaded whenever the output register is empty or drains
  // in this cycle. The index frame takes the 32nd slot of every segment.
  assign sbt_fun_load = ~seg_valid | seg_ready;
  assign sbt_fun_index_due = (sbt_fun_slot == INDEX_SLOT);
  assign sbt_fun_take = sbt_fun_load & ~sbt_fun_index_due & ~fun_discard & ~fun_start;

  // A discard can end in the cycle of a session start with the slot still at
  // the index of the discarded segment. The start loads nothing, so that
  // index never leads the new session.
  assign sbt_fun_index_load = sbt_fun_load & sbt_fun_index_due & ~fun_discard & ~fun_start;

  // TURN
  assign sbt_fun_turn_weight = sbt_fun_weights_all[sbt_fun_turn*SBT_FAB_WEIGHT_W+:SBT_FAB_WEIGHT_W];
  assign sbt_fun_stay = sbt_fun_valid_all[sbt_fun_turn] &
      (sbt_fun_turn_count <= {1'b0, sbt_fun_turn_weight});

  // NEXT HART
  // Search from the hart after the turn, wrapping round to the turn itself,
  // which starts a new turn when it is the only hart with a frame.
  assign sbt_fun_valid_twice = {frame_valid, frame_valid};
  assign sbt_fun_valid_rotated = sbt_fun_valid_twice >> ({1'b0, sbt_fun_turn} + 1'b1);

  always @(*) begin : p_next
    integer hart;
    sbt_fun_offset = {SBT_FAB_HART_ID_W{1'b0}};
    sbt_fun_found  = 1'b0;
    for (hart = NUM_HARTS - 1; hart >= 0; hart = hart - 1) begin
      if (sbt_fun_valid_rotated[hart]) begin
        sbt_fun_offset = hart[SBT_FAB_HART_ID_W-1:0];
        sbt_fun_found  = 1'b1;
      end
    end
  end

  assign sbt_fun_next_sum = {1'b0, sbt_fun_turn} + {1'b0, sbt_fun_offset} + 1'b1;
  assign sbt_fun_next_wrap = (sbt_fun_next_sum >= HART_COUNT) ?
      sbt_fun_next_sum - HART_COUNT : sbt_fun_next_sum;
  assign sbt_fun_next_hart = sbt_fun_next_wrap[SBT_FAB_HART_ID_W-1:0];

  // GRANT
  assign sbt_fun_grant = sbt_fun_take & (sbt_fun_stay | sbt_fun_found);
  assign sbt_fun_grant_hart = sbt_fun_stay ? sbt_fun_turn : sbt_fun_next_hart;

  genvar hart_index;
  generate
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin : g_grant
      localparam [SBT_FAB_HART_ID_W-1:0] HART_ID = hart_index;
      assign sbt_fun_grant_onehot[hart_index] = sbt_fun_grant & (sbt_fun_grant_hart == HART_ID);
    end
  endgenerate

  always @(*) begin : p_grant_mux
    integer hart;
    sbt_fun_grant_data  = {SBT_FRAME_W{1'b0}};
    sbt_fun_grant_entry = 1'b0;
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      sbt_fun_grant_data = sbt_fun_grant_data |
          (frame_data[hart*SBT_FRAME_W+:SBT_FRAME_W] & {SBT_FRAME_W{sbt_fun_grant_onehot[hart]}});
      sbt_fun_grant_entry = sbt_fun_grant_entry | (frame_entry[hart] & sbt_fun_grant_onehot[hart]);
    end
  end

  // A discarding funnel drains every hart at once.
  assign frame_ready = fun_discard ? frame_valid : sbt_fun_grant_onehot;

  // FILLER
  assign sbt_fun_filler = sbt_fun_take & ~sbt_fun_grant & fun_flush &
      (sbt_fun_slot != {SBT_FAB_SLOT_W{1'b0}});

  // TURN STATE
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_fun_turn       <= {SBT_FAB_HART_ID_W{1'b0}};
      sbt_fun_turn_count <= {TURN_W{1'b0}};
    end else if (fun_start) begin
      sbt_fun_turn       <= {SBT_FAB_HART_ID_W{1'b0}};
      sbt_fun_turn_count <= {TURN_W{1'b0}};
    end else if (sbt_fun_grant) begin
      if (sbt_fun_stay) begin
        sbt_fun_turn_count <= sbt_fun_turn_count + 1'b1;
      end else begin
        sbt_fun_turn       <= sbt_fun_next_hart;
        sbt_fun_turn_count <= {{(TURN_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // SEGMENT STATE
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_fun_slot <= {SBT_FAB_SLOT_W{1'b0}};
      sbt_fun_seq  <= {SBT_FAB_SEQ_W{1'b0}};
    end else if (fun_start) begin
      sbt_fun_slot <= {SBT_FAB_SLOT_W{1'b0}};
      sbt_fun_seq  <= {SBT_FAB_SEQ_W{1'b0}};
    end else if (sbt_fun_index_load) begin
      sbt_fun_slot <= {SBT_FAB_SLOT_W{1'b0}};
      sbt_fun_seq  <= sbt_fun_seq + 1'b1;
    end else if (sbt_fun_grant || sbt_fun_filler) begin
      sbt_fun_slot <= sbt_fun_slot + 1'b1;
    end
  end

  // The codes shift down so that data frame 0 ends in bits 3:0.
  always @(posedge clk_fabric) begin
    if (sbt_fun_grant) begin
      sbt_fun_codes <= {
        sbt_fun_grant_entry,
        sbt_fun_grant_hart,
        sbt_fun_codes[SBT_FAB_INDEX_CODES_W-1:SBT_FAB_CODE_W]
      };
    end else if (sbt_fun_filler) begin
      sbt_fun_codes <= {SBT_FAB_FILLER_CODE, sbt_fun_codes[SBT_FAB_INDEX_CODES_W-1:SBT_FAB_CODE_W]};
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      seg_valid <= 1'b0;
      seg_last  <= 1'b0;
    end else if (sbt_fun_load) begin
      seg_valid <= sbt_fun_grant | sbt_fun_filler | sbt_fun_index_load;
      seg_last  <= sbt_fun_index_load;
    end
  end

  always @(posedge clk_fabric) begin
    if (sbt_fun_load) begin
      if (sbt_fun_index_due) begin
        seg_data <= {sbt_fun_seq, sbt_fun_codes};
      end else if (sbt_fun_grant) begin
        seg_data <= sbt_fun_grant_data;
      end else begin
        seg_data <= {SBT_FRAME_W{1'b0}};
      end
    end
  end

  assign fun_idle = ~seg_valid & ((sbt_fun_slot == {SBT_FAB_SLOT_W{1'b0}}) | fun_discard);

endmodule
