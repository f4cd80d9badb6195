// Memory records of a group carried to stage 7 and formed into data-queue entries.

module sbt_items (
    clk_core,
    rst_core_n,
    fabric_reset,
    mr_valid,
    mr_block,
    mr_offset,
    mr_store,
    mr_addr,
    sbt_ing_start_s1,
    sbt_ing_dmode,
    sbt_ing_rec_s4,
    sbt_syn_hold_s6,
    sbt_syn_barrier_s6,
    sbt_itm_sel_s4,
    sbt_itm_block_s4,
    sbt_itm_bare_s5,
    sbt_itm_lane_items_s7,
    sbt_itm_dq_push_s7,
    sbt_itm_dq_data_s7
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ITEMS = SBT_MEM_LANES;
  localparam ITEM_ADDR_W = ITEMS * SBT_ADDR_W;
  localparam ITEM_BLOCK_W = ITEMS * SBT_MEM_BLOCK_W;
  localparam ITEM_OFFSET_W = ITEMS * SBT_MEM_OFFSET_W;
  localparam ITEM_INDEX_W = ITEMS * SBT_DT_IDX_W;
  localparam LANE_BAR_W = SBT_LANES * 3;
  localparam LANE_ITEMS_W = SBT_LANES * SBT_DQ_PUSH_W;
  localparam LOW_W = SBT_DT_IDX_W + SBT_DT_INDEX_SHIFT;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire [ITEMS-1:0] mr_valid;
  input wire [ITEM_BLOCK_W-1:0] mr_block;
  input wire [ITEM_OFFSET_W-1:0] mr_offset;
  input wire [ITEMS-1:0] mr_store;
  input wire [ITEM_ADDR_W-1:0] mr_addr;
  // Only the low bits of each start reach the table index.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SBT_LANES*SBT_ADDR_W-1:0] sbt_ing_start_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SBT_CFG_DMODE_W-1:0] sbt_ing_dmode;
  input wire [SBT_LANES-1:0] sbt_ing_rec_s4;
  input wire sbt_syn_hold_s6;
  input wire [LANE_BAR_W-1:0] sbt_syn_barrier_s6;
  output reg [ITEMS-1:0] sbt_itm_sel_s4;
  output reg [ITEM_BLOCK_W-1:0] sbt_itm_block_s4;
  output wire sbt_itm_bare_s5;
  output reg [LANE_ITEMS_W-1:0] sbt_itm_lane_items_s7;
  output reg [SBT_DQ_PUSH_W-1:0] sbt_itm_dq_push_s7;
  output reg [ITEMS*SBT_DE_W-1:0] sbt_itm_dq_data_s7;

  // STAGES 1 TO 4
  reg [ITEMS-1:0] sbt_itm_valid_s1;
  reg [ITEMS-1:0] sbt_itm_valid_s2;
  reg [ITEMS-1:0] sbt_itm_valid_s3;
  reg [ITEMS-1:0] sbt_itm_valid_s4;
  reg [ITEM_BLOCK_W-1:0] sbt_itm_block_s1;
  reg [ITEM_BLOCK_W-1:0] sbt_itm_block_s2;
  reg [ITEM_BLOCK_W-1:0] sbt_itm_block_s3;
  reg [ITEM_OFFSET_W-1:0] sbt_itm_offset_s1;
  reg [ITEMS-1:0] sbt_itm_store_s1;
  reg [ITEMS-1:0] sbt_itm_store_s2;
  reg [ITEMS-1:0] sbt_itm_store_s3;
  reg [ITEMS-1:0] sbt_itm_store_s4;
  reg [ITEM_ADDR_W-1:0] sbt_itm_addr_s1;
  reg [ITEM_ADDR_W-1:0] sbt_itm_addr_s2;
  reg [ITEM_ADDR_W-1:0] sbt_itm_addr_s3;
  reg [ITEM_ADDR_W-1:0] sbt_itm_addr_s4;
  reg [ITEM_INDEX_W-1:0] sbt_itm_index_s1;
  reg [ITEM_INDEX_W-1:0] sbt_itm_index_s2;
  reg [ITEM_INDEX_W-1:0] sbt_itm_index_s3;
  reg [ITEM_INDEX_W-1:0] sbt_itm_index_s4;
  reg [ITEMS-1:0] sbt_itm_traced_s4;

  // STAGES 5 AND 6
  reg sbt_itm_on_s5;
  reg sbt_itm_on_s6;
  reg [ITEMS-1:0] sbt_itm_traced_s5;
  reg [ITEMS-1:0] sbt_itm_traced_s6;
  reg [ITEM_BLOCK_W-1:0] sbt_itm_block_s5;
  reg [ITEM_BLOCK_W-1:0] sbt_itm_block_s6;
  reg [ITEM_ADDR_W-1:0] sbt_itm_addr_s5;
  reg [ITEM_ADDR_W-1:0] sbt_itm_addr_s6;
  reg [ITEM_INDEX_W-1:0] sbt_itm_index_s5;
  reg [ITEM_INDEX_W-1:0] sbt_itm_index_s6;

  // ENTRY FORMING
  reg [ITEMS*2-1:0] sbt_itm_rank_s6;
  reg [ITEMS*SBT_DE_BAR_W-1:0] sbt_itm_before_s6;
  reg [SBT_DE_BAR_W-1:0] sbt_itm_after_s6;
  reg [SBT_DQ_PUSH_W-1:0] sbt_itm_count_s6;
  reg [SBT_DQ_PUSH_W-1:0] sbt_itm_push_s6;
  reg [ITEMS*SBT_DE_W-1:0] sbt_itm_entries_s6;
  reg [LANE_ITEMS_W-1:0] sbt_itm_lane_items_s6;

  // ===========================================================================
  // STAGES 1 TO 4
  // ===========================================================================

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_itm_valid_s1 <= {ITEMS{1'b0}};
      sbt_itm_valid_s2 <= {ITEMS{1'b0}};
      sbt_itm_valid_s3 <= {ITEMS{1'b0}};
      sbt_itm_valid_s4 <= {ITEMS{1'b0}};
    end else begin
      sbt_itm_valid_s1 <= mr_valid;
      sbt_itm_valid_s2 <= sbt_itm_valid_s1;
      sbt_itm_valid_s3 <= sbt_itm_valid_s2;
      sbt_itm_valid_s4 <= sbt_itm_valid_s3;
    end
  end

  always @(posedge clk_core) begin
    sbt_itm_block_s1  <= mr_block;
    sbt_itm_offset_s1 <= mr_offset;
    sbt_itm_store_s1  <= mr_store;
    sbt_itm_addr_s1   <= mr_addr;

    sbt_itm_block_s2  <= sbt_itm_block_s1;
    sbt_itm_store_s2  <= sbt_itm_store_s1;
    sbt_itm_addr_s2   <= sbt_itm_addr_s1;
    sbt_itm_index_s2  <= sbt_itm_index_s1;

    sbt_itm_block_s3  <= sbt_itm_block_s2;
    sbt_itm_store_s3  <= sbt_itm_store_s2;
    sbt_itm_addr_s3   <= sbt_itm_addr_s2;
    sbt_itm_index_s3  <= sbt_itm_index_s2;

    sbt_itm_block_s4  <= sbt_itm_block_s3;
    sbt_itm_store_s4  <= sbt_itm_store_s3;
    sbt_itm_addr_s4   <= sbt_itm_addr_s3;
    sbt_itm_index_s4  <= sbt_itm_index_s3;
  end

  // Table index. Carries only move upward, so the low bits of the block
  // start and the offset give the low bits of the instruction address.
  always @(*) begin : p_index
    integer item;
    reg [SBT_MEM_BLOCK_W-1:0] block;
    reg [LOW_W-1:0] start;
    // The bits below the index shift only carry into it.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LOW_W-1:0] pc;
    /* verilator lint_on UNUSEDSIGNAL */
    for (item = 0; item < ITEMS; item = item + 1) begin
      block = sbt_itm_block_s1[item*SBT_MEM_BLOCK_W+:SBT_MEM_BLOCK_W];
      start = sbt_ing_start_s1[block*SBT_ADDR_W+:LOW_W];
      pc = start + sbt_itm_offset_s1[item*SBT_MEM_OFFSET_W+:LOW_W];
      sbt_itm_index_s1[item*SBT_DT_IDX_W+:SBT_DT_IDX_W] = pc[LOW_W-1:SBT_DT_INDEX_SHIFT];
    end
  end

  // Kinds the mode selects, and the items of blocks the walk traces
  always @(*) begin : p_select
    integer item;
    for (item = 0; item < ITEMS; item = item + 1) begin
      sbt_itm_sel_s4[item] = sbt_itm_valid_s4[item] &
          (sbt_itm_store_s4[item] ? sbt_ing_dmode[1] : sbt_ing_dmode[0]);
    end
  end

  // Kept apart from the selection, which admission reads before it
  // produces the traced lanes.
  always @(*) begin : p_traced
    integer item;
    for (item = 0; item < ITEMS; item = item + 1) begin
      sbt_itm_traced_s4[item] = sbt_itm_sel_s4[item] &
          sbt_ing_rec_s4[sbt_itm_block_s4[item*SBT_MEM_BLOCK_W+:SBT_MEM_BLOCK_W]];
    end
  end

  // ===========================================================================
  // STAGES 5 AND 6
  // ===========================================================================

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_itm_on_s5 <= 1'b0;
      sbt_itm_on_s6 <= 1'b0;
      sbt_itm_traced_s5 <= {ITEMS{1'b0}};
      sbt_itm_traced_s6 <= {ITEMS{1'b0}};
    end else if (fabric_reset) begin
      sbt_itm_on_s5 <= 1'b0;
      sbt_itm_on_s6 <= 1'b0;
      sbt_itm_traced_s5 <= {ITEMS{1'b0}};
      sbt_itm_traced_s6 <= {ITEMS{1'b0}};
    end else begin
      sbt_itm_on_s5 <= sbt_ing_dmode != SBT_DMODE_OFF;
      sbt_itm_on_s6 <= sbt_itm_on_s5;
      sbt_itm_traced_s5 <= sbt_itm_traced_s4;
      sbt_itm_traced_s6 <= sbt_itm_traced_s5;
    end
  end

  always @(posedge clk_core) begin
    sbt_itm_block_s5 <= sbt_itm_block_s4;
    sbt_itm_addr_s5  <= sbt_itm_addr_s4;
    sbt_itm_index_s5 <= sbt_itm_index_s4;
    sbt_itm_block_s6 <= sbt_itm_block_s5;
    sbt_itm_addr_s6  <= sbt_itm_addr_s5;
    sbt_itm_index_s6 <= sbt_itm_index_s5;
  end

  // A periodic sync placed in a group with no item needs a count entry.
  assign sbt_itm_bare_s5 = sbt_itm_on_s5 & ~|sbt_itm_traced_s5;

  // ===========================================================================
  // STAGE 6 ENTRY FORMING
  // ===========================================================================

  // Barrier counts between items. A lane's barrier goes ahead of the lane's
  // items, so each item counts the barrier lanes from the one after the
  // previous item's block up to its own block.
  always @(*) begin : p_counts
    integer item;
    integer lane;
    reg [SBT_MEM_BLOCK_W:0] first;
    reg [SBT_MEM_BLOCK_W-1:0] block;
    reg [SBT_DE_BAR_W-1:0] ahead;
    first = {(SBT_MEM_BLOCK_W + 1) {1'b0}};
    sbt_itm_count_s6 = {SBT_DQ_PUSH_W{1'b0}};
    sbt_itm_lane_items_s6 = {LANE_ITEMS_W{1'b0}};
    for (item = 0; item < ITEMS; item = item + 1) begin
      block = sbt_itm_block_s6[item*SBT_MEM_BLOCK_W+:SBT_MEM_BLOCK_W];
      ahead = {SBT_DE_BAR_W{1'b0}};
      for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
        if (lane >= first && lane <= block && sbt_syn_barrier_s6[lane*3+:3] != SBT_BAR_NONE) begin
          ahead = ahead + 1'b1;
        end
      end
      sbt_itm_rank_s6[item*2+:2] = sbt_itm_count_s6[1:0];
      sbt_itm_before_s6[item*SBT_DE_BAR_W+:SBT_DE_BAR_W] = ahead;
      if (sbt_itm_traced_s6[item]) begin
        sbt_itm_count_s6 = sbt_itm_count_s6 + 1'b1;
        sbt_itm_lane_items_s6[block*SBT_DQ_PUSH_W+:SBT_DQ_PUSH_W] =
            sbt_itm_lane_items_s6[block*SBT_DQ_PUSH_W+:SBT_DQ_PUSH_W] + 1'b1;
        first = {1'b0, block} + 1'b1;
      end
    end

    sbt_itm_after_s6 = {SBT_DE_BAR_W{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (lane >= first && sbt_syn_barrier_s6[lane*3+:3] != SBT_BAR_NONE) begin
        sbt_itm_after_s6 = sbt_itm_after_s6 + 1'b1;
      end
    end
  end

  // Traced items packed in program order, the count behind the last item
  // on the last entry, or one count entry when the group has no item
  always @(*) begin : p_entries
    integer slot;
    integer item;
    sbt_itm_entries_s6 = {ITEMS * SBT_DE_W{1'b0}};
    for (slot = 0; slot < ITEMS; slot = slot + 1) begin
      for (item = slot; item < ITEMS; item = item + 1) begin
        if (sbt_itm_traced_s6[item] && sbt_itm_rank_s6[item*2+:2] == slot[1:0]) begin
          sbt_itm_entries_s6[slot*SBT_DE_W+SBT_DE_ADDR+:SBT_ADDR_W] =
              sbt_itm_addr_s6[item*SBT_ADDR_W+:SBT_ADDR_W];
          sbt_itm_entries_s6[slot*SBT_DE_W+SBT_DE_INDEX+:SBT_DT_IDX_W] =
              sbt_itm_index_s6[item*SBT_DT_IDX_W+:SBT_DT_IDX_W];
          sbt_itm_entries_s6[slot*SBT_DE_W+SBT_DE_ITEM] = 1'b1;
          sbt_itm_entries_s6[slot*SBT_DE_W+SBT_DE_BEFORE+:SBT_DE_BAR_W] =
              sbt_itm_before_s6[item*SBT_DE_BAR_W+:SBT_DE_BAR_W];
        end
      end
      if (sbt_itm_count_s6 == slot[SBT_DQ_PUSH_W-1:0] + 1'b1 ||
          (sbt_itm_count_s6 == {SBT_DQ_PUSH_W{1'b0}} && slot == 0)) begin
        sbt_itm_entries_s6[slot*SBT_DE_W+SBT_DE_AFTER+:SBT_DE_BAR_W] = sbt_itm_after_s6;
      end
    end

    if (!sbt_syn_hold_s6 || !sbt_itm_on_s6) begin
      sbt_itm_push_s6 = {SBT_DQ_PUSH_W{1'b0}};
    end else if (sbt_itm_count_s6 != 0) begin
      sbt_itm_push_s6 = sbt_itm_count_s6;
    end else begin
      sbt_itm_push_s6 = {{(SBT_DQ_PUSH_W - 1) {1'b0}}, sbt_itm_after_s6 != 0};
    end
  end

  // ===========================================================================
  // STAGE 7 REGISTERS
  // ===========================================================================

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_itm_dq_push_s7 <= {SBT_DQ_PUSH_W{1'b0}};
      sbt_itm_lane_items_s7 <= {LANE_ITEMS_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_itm_dq_push_s7 <= {SBT_DQ_PUSH_W{1'b0}};
      sbt_itm_lane_items_s7 <= {LANE_ITEMS_W{1'b0}};
    end else begin
      sbt_itm_dq_push_s7 <= sbt_itm_push_s6;
      sbt_itm_lane_items_s7 <= sbt_itm_lane_items_s6;
    end
  end

  always @(posedge clk_core) begin
    sbt_itm_dq_data_s7 <= sbt_itm_entries_s6;
  end

endmodule
