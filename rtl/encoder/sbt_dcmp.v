// Data compressor with a stride table, four items a cycle.

module sbt_dcmp (
    clk_core,
    rst_core_n,
    clear,
    clear_port,
    cfg_va_code,
    cfg_table_code,
    head_count,
    head_data,
    take,
    dp_push,
    dp_data,
    dp_take,
    idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_de_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = SBT_DQ_BANKS;
  localparam HEAD_W = LANES * SBT_DE_W;
  localparam OUT_W = SBT_DP_LANES * SBT_DP_W;
  localparam ROW_W = 6;  // register-file address
  localparam [SBT_DP_W-1:0] TOKEN_ENTRY = {1'b1, {SBT_DP_TOKEN{1'b0}}};

  input wire clk_core;
  input wire rst_core_n;
  input wire clear;  // fabric reset, registered
  input wire clear_port;  // fabric reset as it arrives
  input wire [1:0] cfg_va_code;
  input wire [1:0] cfg_table_code;
  input wire [SBT_DQ_PUSH_W-1:0] head_count;
  input wire [HEAD_W-1:0] head_data;
  output reg [SBT_DQ_PUSH_W-1:0] take;
  output reg [SBT_DP_PUSH_W-1:0] dp_push;
  output reg [OUT_W-1:0] dp_data;
  input wire [SBT_DP_PUSH_W-1:0] dp_take;
  output wire idle;

  `include "sbt_canonical.vh"

  // Read-set buffer slot after this one
  function [SBT_DC_GROUP_PTR_W-1:0] next_slot;
    input [SBT_DC_GROUP_PTR_W-1:0] slot;
    begin
      next_slot = slot == SBT_DC_GROUPS - 1'b1 ? {SBT_DC_GROUP_PTR_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  integer k;
  integer j;
  integer i;

  // TABLE SIZE
  wire sbt_dc_table_on = cfg_table_code != SBT_DC_TABLE_0;
  reg [SBT_DT_IDX_W-1:0] sbt_dc_index_mask;

  always @(*) begin
    case (cfg_table_code)
      SBT_DC_TABLE_4: sbt_dc_index_mask = 4'd3;
      SBT_DC_TABLE_8: sbt_dc_index_mask = 4'd7;
      SBT_DC_TABLE_16: sbt_dc_index_mask = 4'd15;
      default: sbt_dc_index_mask = 4'd0;
    endcase
  end

  // READ
  // A read set holds barriers only at its ends: an entry with barriers
  // before its item starts a set, and one with barriers behind it ends one.
  reg [SBT_DC_GROUP_CNT_W-1:0] sbt_dc_groups_q;  // read sets from s1 to the packet stage
  reg sbt_dc_read_stop;
  reg [LANES-1:0] sbt_dc_item_s0;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_after_s0;
  reg [LANES*SBT_DT_IDX_W-1:0] sbt_dc_index_s0;
  wire sbt_dc_room = sbt_dc_groups_q < SBT_DC_GROUPS;

  always @(*) begin
    take = {SBT_DQ_PUSH_W{1'b0}};
    sbt_dc_item_s0 = {LANES{1'b0}};
    sbt_dc_after_s0 = {SBT_DE_BAR_W{1'b0}};
    sbt_dc_read_stop = !sbt_dc_room;
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_index_s0[k*SBT_DT_IDX_W+:SBT_DT_IDX_W] =
          head_data[k*SBT_DE_W+SBT_DE_INDEX+:SBT_DT_IDX_W] & sbt_dc_index_mask;
      if (!sbt_dc_read_stop && k < head_count) begin
        if (k > 0 && head_data[k*SBT_DE_W+SBT_DE_BEFORE+:SBT_DE_BAR_W] != 3'd0) begin
          sbt_dc_read_stop = 1'b1;
        end else begin
          take = take + 1'b1;
          sbt_dc_item_s0[k] = head_data[k*SBT_DE_W+SBT_DE_ITEM];
          sbt_dc_after_s0 = head_data[k*SBT_DE_W+SBT_DE_AFTER+:SBT_DE_BAR_W];
          sbt_dc_read_stop = head_data[k*SBT_DE_W+SBT_DE_AFTER+:SBT_DE_BAR_W] != 3'd0;
        end
      end
    end
  end

  // STAGE 1
  // Addresses stay as presented up to the subtract. Every use is modulo
  // 2^VA, so canonicalizing the delta alone is enough.
  reg sbt_dc_valid_s1;
  reg [LANES-1:0] sbt_dc_item_s1;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_before_s1;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_after_s1;
  reg [LANES*SBT_ADDR_W-1:0] sbt_dc_addr_s1;
  reg [LANES*SBT_DT_IDX_W-1:0] sbt_dc_index_s1;
  reg [LANES*SBT_ADDR_W-1:0] sbt_dc_ref_s1;
  reg [LANES-1:0] sbt_dc_hold_s1;  // the entry was valid before the item
  reg [LANES*LANES-1:0] sbt_dc_fwd_s1;  // earlier lane of the read with the same index, one-hot

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dc_valid_s1 <= 1'b0;
      sbt_dc_item_s1  <= {LANES{1'b0}};
    end else if (clear) begin
      sbt_dc_valid_s1 <= 1'b0;
      sbt_dc_item_s1  <= {LANES{1'b0}};
    end else begin
      sbt_dc_valid_s1 <= take != {SBT_DQ_PUSH_W{1'b0}};
      sbt_dc_item_s1  <= sbt_dc_item_s0;
    end
  end

  always @(posedge clk_core) begin
    sbt_dc_before_s1 <= head_data[SBT_DE_BEFORE+:SBT_DE_BAR_W];
    sbt_dc_after_s1  <= sbt_dc_after_s0;
    sbt_dc_index_s1  <= sbt_dc_index_s0;
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_addr_s1[k*SBT_ADDR_W+:SBT_ADDR_W] <= head_data[k*SBT_DE_W+SBT_DE_ADDR+:SBT_ADDR_W];
    end
  end

  // Table state and the previous item, in program order at s1
  reg [SBT_DT_ENTRIES-1:0] sbt_dc_live_q;
  reg [SBT_ADDR_W-1:0] sbt_dc_last_q[0:SBT_DT_ENTRIES-1];
  reg [SBT_ADDR_W-1:0] sbt_dc_prev_q;
  reg [SBT_DT_ENTRIES-1:0] sbt_dc_live_next;
  reg [SBT_DT_ENTRIES-1:0] sbt_dc_write;
  reg [SBT_DT_ENTRIES*LANES-1:0] sbt_dc_write_pick;  // last lane that names each entry
  reg [SBT_DT_ENTRIES*SBT_ADDR_W-1:0] sbt_dc_last_next;
  reg [SBT_ADDR_W-1:0] sbt_dc_prev_next;
  reg sbt_dc_found;
  reg [SBT_DT_IDX_W-1:0] sbt_dc_slot;
  reg [LANES-1:0] sbt_dc_prior;  // latest earlier item of the read
  reg [LANES-1:0] sbt_dc_lane_pick;
  reg [SBT_DT_ENTRIES-1:0] sbt_dc_table_pick;
  reg sbt_dc_prev_pick;
  reg [SBT_ADDR_W-1:0] sbt_dc_ref;
  reg [LANES-1:0] sbt_dc_names;
  reg sbt_dc_named;
  reg [LANES-1:0] sbt_dc_newest;  // latest item of the read

  // Reference of each item
  // An earlier item of the read with the same index wins over the table,
  // and the table is read only when no barrier opens the read. Each source
  // has its own select, at most one of them set, so every reference bit is
  // one AND-OR.
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_slot = sbt_dc_index_s1[k*SBT_DT_IDX_W+:SBT_DT_IDX_W];
      sbt_dc_found = 1'b0;
      sbt_dc_prior = {LANES{1'b0}};
      sbt_dc_hold_s1[k] = sbt_dc_table_on && sbt_dc_before_s1 == 3'd0 && sbt_dc_live_q[sbt_dc_slot];
      sbt_dc_fwd_s1[k*LANES+:LANES] = {LANES{1'b0}};
      for (j = 0; j < k; j = j + 1) begin
        if (sbt_dc_item_s1[j] && sbt_dc_index_s1[j*SBT_DT_IDX_W+:SBT_DT_IDX_W] == sbt_dc_slot) begin
          sbt_dc_found = 1'b1;
          sbt_dc_fwd_s1[k*LANES+:LANES] = {LANES{1'b0}};
          sbt_dc_fwd_s1[k*LANES+j] = 1'b1;
        end
        if (sbt_dc_item_s1[j]) begin
          sbt_dc_prior = {LANES{1'b0}};
          sbt_dc_prior[j] = 1'b1;
        end
      end
      if (sbt_dc_found && sbt_dc_table_on) begin
        sbt_dc_hold_s1[k] = 1'b1;
      end

      // Source selects
      for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
        sbt_dc_table_pick[i] = sbt_dc_hold_s1[k] && !sbt_dc_found &&
            sbt_dc_slot == i[SBT_DT_IDX_W-1:0];
      end
      sbt_dc_lane_pick = sbt_dc_hold_s1[k] ? sbt_dc_fwd_s1[k*LANES+:LANES] : sbt_dc_prior;
      sbt_dc_prev_pick = !sbt_dc_hold_s1[k] && sbt_dc_prior == {LANES{1'b0}} &&
          sbt_dc_before_s1 == 3'd0;

      sbt_dc_ref = {SBT_ADDR_W{sbt_dc_prev_pick}} & sbt_dc_prev_q;
      for (j = 0; j < LANES; j = j + 1) begin
        sbt_dc_ref = sbt_dc_ref |
            ({SBT_ADDR_W{sbt_dc_lane_pick[j]}} & sbt_dc_addr_s1[j*SBT_ADDR_W+:SBT_ADDR_W]);
      end
      for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
        sbt_dc_ref = sbt_dc_ref | ({SBT_ADDR_W{sbt_dc_table_pick[i]}} & sbt_dc_last_q[i]);
      end
      sbt_dc_ref_s1[k*SBT_ADDR_W+:SBT_ADDR_W] = sbt_dc_ref;
    end
  end

  // Table update
  // Each entry takes the address of the last lane that names it.
  always @(*) begin
    sbt_dc_live_next = sbt_dc_before_s1 != 3'd0 ? {SBT_DT_ENTRIES{1'b0}} : sbt_dc_live_q;
    for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
      for (k = 0; k < LANES; k = k + 1) begin
        sbt_dc_names[k] = sbt_dc_table_on && sbt_dc_item_s1[k] &&
            sbt_dc_index_s1[k*SBT_DT_IDX_W+:SBT_DT_IDX_W] == i[SBT_DT_IDX_W-1:0];
      end
      sbt_dc_named = 1'b0;
      for (k = LANES - 1; k >= 0; k = k - 1) begin
        sbt_dc_write_pick[i*LANES+k] = sbt_dc_names[k] && !sbt_dc_named;
        sbt_dc_named = sbt_dc_named || sbt_dc_names[k];
      end
      sbt_dc_write[i] = sbt_dc_named;
      sbt_dc_last_next[i*SBT_ADDR_W+:SBT_ADDR_W] = {SBT_ADDR_W{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        sbt_dc_last_next[i*SBT_ADDR_W+:SBT_ADDR_W] = sbt_dc_last_next[i*SBT_ADDR_W+:SBT_ADDR_W] |
            ({SBT_ADDR_W{sbt_dc_write_pick[i*LANES+k]}} & sbt_dc_addr_s1[k*SBT_ADDR_W+:SBT_ADDR_W]);
      end
      if (sbt_dc_write[i]) begin
        sbt_dc_live_next[i] = 1'b1;
      end
    end
    if (sbt_dc_after_s1 != 3'd0) begin
      sbt_dc_live_next = {SBT_DT_ENTRIES{1'b0}};
    end

    // Previous item after the read
    sbt_dc_newest = {LANES{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (sbt_dc_item_s1[k]) begin
        sbt_dc_newest = {LANES{1'b0}};
        sbt_dc_newest[k] = 1'b1;
      end
    end
    sbt_dc_prev_next = {SBT_ADDR_W{sbt_dc_newest == {LANES{1'b0}} && sbt_dc_before_s1 == 3'd0}} &
        sbt_dc_prev_q;
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_prev_next = sbt_dc_prev_next |
          ({SBT_ADDR_W{sbt_dc_newest[k]}} & sbt_dc_addr_s1[k*SBT_ADDR_W+:SBT_ADDR_W]);
    end
    if (sbt_dc_after_s1 != 3'd0) begin
      sbt_dc_prev_next = {SBT_ADDR_W{1'b0}};
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dc_live_q <= {SBT_DT_ENTRIES{1'b0}};
      sbt_dc_prev_q <= {SBT_ADDR_W{1'b0}};
    end else if (clear) begin
      sbt_dc_live_q <= {SBT_DT_ENTRIES{1'b0}};
      sbt_dc_prev_q <= {SBT_ADDR_W{1'b0}};
    end else if (sbt_dc_valid_s1) begin
      sbt_dc_live_q <= sbt_dc_live_next;
      sbt_dc_prev_q <= sbt_dc_prev_next;
    end
  end

  always @(posedge clk_core) begin
    for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
      if (sbt_dc_valid_s1 && sbt_dc_write[i]) begin
        sbt_dc_last_q[i] <= sbt_dc_last_next[i*SBT_ADDR_W+:SBT_ADDR_W];
      end
    end
  end

  // STAGE 2, LOW HALF
  reg sbt_dc_valid_s2;
  reg [LANES-1:0] sbt_dc_item_s2;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_before_s2;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_after_s2;
  reg [LANES*SBT_ADDR_W-1:0] sbt_dc_addr_s2;
  reg [LANES*SBT_ADDR_W-1:0] sbt_dc_ref_s2;
  reg [LANES-1:0] sbt_dc_hold_s2;
  reg [LANES*LANES-1:0] sbt_dc_fwd_s2;
  reg [LANES*SBT_DT_IDX_W-1:0] sbt_dc_index_s2;

  // STAGE 3, HIGH HALF
  // Both halves are summed at s2 without the low carry, which s3 adds as
  // an increment, so s3 holds one high sum instead of both operands.
  reg sbt_dc_valid_s3;
  reg [LANES-1:0] sbt_dc_item_s3;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_before_s3;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_after_s3;
  reg [LANES*SBT_DC_HALF_W-1:0] sbt_dc_low_s3;
  reg [LANES-1:0] sbt_dc_carry_s3;
  reg [LANES*SBT_DC_HALF_W-1:0] sbt_dc_high_sum_s3;
  reg [LANES-1:0] sbt_dc_hold_s3;
  reg [LANES*LANES-1:0] sbt_dc_fwd_s3;
  reg [LANES*SBT_DT_IDX_W-1:0] sbt_dc_index_s3;

  // STAGE 4, HIT AND TRIM
  reg sbt_dc_valid_s4;
  reg [LANES-1:0] sbt_dc_item_s4;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_before_s4;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_after_s4;
  reg [LANES*SBT_ADDR_W-1:0] sbt_dc_delta_s4;
  reg [LANES-1:0] sbt_dc_hold_s4;
  reg [LANES*LANES-1:0] sbt_dc_fwd_s4;
  reg [LANES*SBT_DT_IDX_W-1:0] sbt_dc_index_s4;

  wire [LANES*(SBT_DC_HALF_W+1)-1:0] sbt_dc_low_s2;
  wire [LANES*SBT_DC_HALF_W-1:0] sbt_dc_high_sum_s2;
  wire [LANES*SBT_DC_HALF_W-1:0] sbt_dc_high_s3;
  reg [LANES*SBT_ADDR_W-1:0] sbt_dc_delta_s3;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sub
      assign sbt_dc_low_s2[lane*(SBT_DC_HALF_W+1)+:SBT_DC_HALF_W+1] =
          {1'b0, sbt_dc_addr_s2[lane*SBT_ADDR_W+:SBT_DC_HALF_W]} +
          {1'b0, ~sbt_dc_ref_s2[lane*SBT_ADDR_W+:SBT_DC_HALF_W]} + {{SBT_DC_HALF_W{1'b0}}, 1'b1};
      assign sbt_dc_high_sum_s2[lane*SBT_DC_HALF_W+:SBT_DC_HALF_W] =
          sbt_dc_addr_s2[lane*SBT_ADDR_W+SBT_DC_HALF_W+:SBT_DC_HALF_W] +
          ~sbt_dc_ref_s2[lane*SBT_ADDR_W+SBT_DC_HALF_W+:SBT_DC_HALF_W];
      assign sbt_dc_high_s3[lane*SBT_DC_HALF_W+:SBT_DC_HALF_W] =
          sbt_dc_high_sum_s3[lane*SBT_DC_HALF_W+:SBT_DC_HALF_W] +
          {{(SBT_DC_HALF_W - 1) {1'b0}}, sbt_dc_carry_s3[lane]};
    end
  endgenerate

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dc_valid_s2 <= 1'b0;
      sbt_dc_valid_s3 <= 1'b0;
      sbt_dc_valid_s4 <= 1'b0;
    end else if (clear) begin
      sbt_dc_valid_s2 <= 1'b0;
      sbt_dc_valid_s3 <= 1'b0;
      sbt_dc_valid_s4 <= 1'b0;
    end else begin
      sbt_dc_valid_s2 <= sbt_dc_valid_s1;
      sbt_dc_valid_s3 <= sbt_dc_valid_s2;
      sbt_dc_valid_s4 <= sbt_dc_valid_s3;
    end
  end

  always @(posedge clk_core) begin
    sbt_dc_item_s2 <= sbt_dc_item_s1;
    sbt_dc_before_s2 <= sbt_dc_before_s1;
    sbt_dc_after_s2 <= sbt_dc_after_s1;
    sbt_dc_addr_s2 <= sbt_dc_addr_s1;
    sbt_dc_ref_s2 <= sbt_dc_ref_s1;
    sbt_dc_hold_s2 <= sbt_dc_hold_s1;
    sbt_dc_fwd_s2 <= sbt_dc_fwd_s1;
    sbt_dc_index_s2 <= sbt_dc_index_s1;

    sbt_dc_item_s3 <= sbt_dc_item_s2;
    sbt_dc_before_s3 <= sbt_dc_before_s2;
    sbt_dc_after_s3 <= sbt_dc_after_s2;
    sbt_dc_hold_s3 <= sbt_dc_hold_s2;
    sbt_dc_fwd_s3 <= sbt_dc_fwd_s2;
    sbt_dc_index_s3 <= sbt_dc_index_s2;
    sbt_dc_high_sum_s3 <= sbt_dc_high_sum_s2;
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_low_s3[k*SBT_DC_HALF_W+:SBT_DC_HALF_W] <=
          sbt_dc_low_s2[k*(SBT_DC_HALF_W+1)+:SBT_DC_HALF_W];
      sbt_dc_carry_s3[k] <= sbt_dc_low_s2[k*(SBT_DC_HALF_W+1)+SBT_DC_HALF_W];
    end

    sbt_dc_item_s4 <= sbt_dc_item_s3;
    sbt_dc_before_s4 <= sbt_dc_before_s3;
    sbt_dc_after_s4 <= sbt_dc_after_s3;
    sbt_dc_hold_s4 <= sbt_dc_hold_s3;
    sbt_dc_fwd_s4 <= sbt_dc_fwd_s3;
    sbt_dc_index_s4 <= sbt_dc_index_s3;
    sbt_dc_delta_s4 <= sbt_dc_delta_s3;
  end

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_delta_s3[k*SBT_ADDR_W+:SBT_ADDR_W] = sbt_canonical(
        {
          sbt_dc_high_s3[k*SBT_DC_HALF_W+:SBT_DC_HALF_W],
          sbt_dc_low_s3[k*SBT_DC_HALF_W+:SBT_DC_HALF_W]
        },
        cfg_va_code
      );
    end
  end

  // Stride compare
  // The stride of an earlier item of the same read comes from its own
  // delta in this stage. Every older read has written the table by now.
  reg [SBT_DT_STRIDE_W-1:0] sbt_dc_stride_q[0:SBT_DT_ENTRIES-1];
  reg [LANES-1:0] sbt_dc_fits_s4;
  reg [LANES*SBT_DT_STRIDE_W-1:0] sbt_dc_new_stride_s4;
  reg [SBT_DT_STRIDE_W-1:0] sbt_dc_ref_stride_s4;
  reg [LANES-1:0] sbt_dc_hit_s4;
  reg [SBT_ADDR_W-SBT_DC_STRIDE_HIGH-1:0] sbt_dc_upper_s4;
  reg [LANES-1:0] sbt_dc_fwd_lane;
  reg [SBT_DT_ENTRIES-1:0] sbt_dc_stride_write;
  reg [SBT_DT_ENTRIES*LANES-1:0] sbt_dc_stride_pick;
  reg [SBT_DT_ENTRIES*SBT_DT_STRIDE_W-1:0] sbt_dc_stride_next;
  reg [LANES-1:0] sbt_dc_stride_names;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_upper_s4 = sbt_dc_delta_s4[k*SBT_ADDR_W+SBT_DC_STRIDE_HIGH+:SBT_ADDR_W-SBT_DC_STRIDE_HIGH];
      sbt_dc_fits_s4[k] = &sbt_dc_upper_s4 || ~|sbt_dc_upper_s4;
      sbt_dc_new_stride_s4[k*SBT_DT_STRIDE_W+:SBT_DT_STRIDE_W] =
          sbt_dc_hold_s4[k] && sbt_dc_fits_s4[k] ?
          sbt_dc_delta_s4[k*SBT_ADDR_W+:SBT_DT_STRIDE_W] : {SBT_DT_STRIDE_W{1'b0}};
    end
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_fwd_lane = sbt_dc_fwd_s4[k*LANES+:LANES];
      sbt_dc_ref_stride_s4 = {SBT_DT_STRIDE_W{1'b0}};
      for (j = 0; j < LANES; j = j + 1) begin
        sbt_dc_ref_stride_s4 = sbt_dc_ref_stride_s4 | ({SBT_DT_STRIDE_W{sbt_dc_fwd_lane[j]}} &
            sbt_dc_new_stride_s4[j*SBT_DT_STRIDE_W+:SBT_DT_STRIDE_W]);
      end
      for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
        sbt_dc_ref_stride_s4 = sbt_dc_ref_stride_s4 | ({SBT_DT_STRIDE_W{
            sbt_dc_fwd_lane == {LANES{1'b0}} &&
            sbt_dc_index_s4[k*SBT_DT_IDX_W+:SBT_DT_IDX_W] == i[SBT_DT_IDX_W-1:0]
        }} & sbt_dc_stride_q[i]);
      end
      sbt_dc_hit_s4[k] = sbt_dc_table_on && sbt_dc_hold_s4[k] && sbt_dc_fits_s4[k] &&
          sbt_dc_delta_s4[k*SBT_ADDR_W+:SBT_DT_STRIDE_W] == sbt_dc_ref_stride_s4;
    end
  end

  // Stride write, one lane per entry as at s1
  always @(*) begin
    for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
      for (k = 0; k < LANES; k = k + 1) begin
        sbt_dc_stride_names[k] = sbt_dc_valid_s4 && sbt_dc_table_on && sbt_dc_item_s4[k] &&
            sbt_dc_index_s4[k*SBT_DT_IDX_W+:SBT_DT_IDX_W] == i[SBT_DT_IDX_W-1:0];
      end
      sbt_dc_stride_write[i] = 1'b0;
      for (k = LANES - 1; k >= 0; k = k - 1) begin
        sbt_dc_stride_pick[i*LANES+k] = sbt_dc_stride_names[k] && !sbt_dc_stride_write[i];
        sbt_dc_stride_write[i] = sbt_dc_stride_write[i] || sbt_dc_stride_names[k];
      end
      sbt_dc_stride_next[i*SBT_DT_STRIDE_W+:SBT_DT_STRIDE_W] = {SBT_DT_STRIDE_W{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        sbt_dc_stride_next[i*SBT_DT_STRIDE_W+:SBT_DT_STRIDE_W] =
            sbt_dc_stride_next[i*SBT_DT_STRIDE_W+:SBT_DT_STRIDE_W] |
            ({SBT_DT_STRIDE_W{sbt_dc_stride_pick[i*LANES+k]}} &
             sbt_dc_new_stride_s4[k*SBT_DT_STRIDE_W+:SBT_DT_STRIDE_W]);
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
        sbt_dc_stride_q[i] <= {SBT_DT_STRIDE_W{1'b0}};
      end
    end else begin
      for (i = 0; i < SBT_DT_ENTRIES; i = i + 1) begin
        if (sbt_dc_stride_write[i]) begin
          sbt_dc_stride_q[i] <= sbt_dc_stride_next[i*SBT_DT_STRIDE_W+:SBT_DT_STRIDE_W];
        end
      end
    end
  end

  // Trim to whole bytes
  wire [LANES*SBT_DC_LEN_W-1:0] sbt_dc_length_s4;
  reg  [           LANES*3-1:0] sbt_dc_less_s4;  // length less one, as the header holds it

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_trim
      sbt_trim u_trim (
          .value (sbt_dc_delta_s4[lane*SBT_ADDR_W+:SBT_ADDR_W]),
          .length(sbt_dc_length_s4[lane*SBT_DC_LEN_W+:SBT_DC_LEN_W])
      );
    end
  endgenerate

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_less_s4[k*3+:3] = sbt_dc_length_s4[k*SBT_DC_LEN_W+:3] - 1'b1;
    end
  end

  // READ SET BUFFER
  // Six sets cover the six cycles that a set holds its credit at one read
  // a cycle, so the depth is not a power of two. The payloads are kept
  // apart in register files.
  reg [SBT_DC_GROUP_PTR_W-1:0] sbt_dc_buf_wr_q;
  reg [SBT_DC_GROUP_PTR_W-1:0] sbt_dc_buf_rd_q;
  reg [SBT_DC_GROUP_CNT_W-1:0] sbt_dc_buf_fill_q;
  reg [LANES-1:0] sbt_dc_buf_item[0:SBT_DC_GROUPS-1];
  reg [LANES-1:0] sbt_dc_buf_hit[0:SBT_DC_GROUPS-1];
  reg [LANES*3-1:0] sbt_dc_buf_less[0:SBT_DC_GROUPS-1];
  reg [SBT_DE_BAR_W-1:0] sbt_dc_buf_before[0:SBT_DC_GROUPS-1];
  reg [SBT_DE_BAR_W-1:0] sbt_dc_buf_after[0:SBT_DC_GROUPS-1];
  wire sbt_dc_head_valid = sbt_dc_buf_fill_q != {SBT_DC_GROUP_CNT_W{1'b0}};
  wire [LANES-1:0] sbt_dc_head_item = sbt_dc_buf_item[sbt_dc_buf_rd_q];
  wire [LANES-1:0] sbt_dc_head_hit = sbt_dc_buf_hit[sbt_dc_buf_rd_q];
  wire [LANES*3-1:0] sbt_dc_head_less = sbt_dc_buf_less[sbt_dc_buf_rd_q];
  wire [LANES*SBT_ADDR_W-1:0] sbt_dc_head_payload;
  wire [SBT_DE_BAR_W-1:0] sbt_dc_head_before = sbt_dc_buf_before[sbt_dc_buf_rd_q];
  wire [SBT_DE_BAR_W-1:0] sbt_dc_head_after = sbt_dc_buf_after[sbt_dc_buf_rd_q];
  reg sbt_dc_pop;

  always @(posedge clk_core) begin
    if (sbt_dc_valid_s4) begin
      sbt_dc_buf_item[sbt_dc_buf_wr_q] <= sbt_dc_item_s4;
      sbt_dc_buf_hit[sbt_dc_buf_wr_q] <= sbt_dc_hit_s4;
      sbt_dc_buf_less[sbt_dc_buf_wr_q] <= sbt_dc_less_s4;
      sbt_dc_buf_before[sbt_dc_buf_wr_q] <= sbt_dc_before_s4;
      sbt_dc_buf_after[sbt_dc_buf_wr_q] <= sbt_dc_after_s4;
    end
  end

  // The credit of a read set returns with its pop. The pop reaches only
  // the count flops, like the output credit, so the read decision still
  // starts from flops.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dc_buf_wr_q   <= {SBT_DC_GROUP_PTR_W{1'b0}};
      sbt_dc_buf_rd_q   <= {SBT_DC_GROUP_PTR_W{1'b0}};
      sbt_dc_buf_fill_q <= {SBT_DC_GROUP_CNT_W{1'b0}};
      sbt_dc_groups_q   <= {SBT_DC_GROUP_CNT_W{1'b0}};
    end else if (clear) begin
      sbt_dc_buf_wr_q   <= {SBT_DC_GROUP_PTR_W{1'b0}};
      sbt_dc_buf_rd_q   <= {SBT_DC_GROUP_PTR_W{1'b0}};
      sbt_dc_buf_fill_q <= {SBT_DC_GROUP_CNT_W{1'b0}};
      sbt_dc_groups_q   <= {SBT_DC_GROUP_CNT_W{1'b0}};
    end else begin
      if (sbt_dc_valid_s4) begin
        sbt_dc_buf_wr_q <= next_slot(sbt_dc_buf_wr_q);
      end
      if (sbt_dc_pop) begin
        sbt_dc_buf_rd_q <= next_slot(sbt_dc_buf_rd_q);
      end
      sbt_dc_buf_fill_q <= sbt_dc_buf_fill_q +
          {{(SBT_DC_GROUP_CNT_W - 1) {1'b0}}, sbt_dc_valid_s4} -
          {{(SBT_DC_GROUP_CNT_W - 1) {1'b0}}, sbt_dc_pop};
      sbt_dc_groups_q <= sbt_dc_groups_q +
          {{(SBT_DC_GROUP_CNT_W - 1) {1'b0}}, take != {SBT_DQ_PUSH_W{1'b0}}} -
          {{(SBT_DC_GROUP_CNT_W - 1) {1'b0}}, sbt_dc_pop};
    end
  end

  // Payloads
  // Each lane's deltas go into a register file from s3, a cycle ahead of
  // the rest of the set, and its read register holds the head set's. The
  // next set is read in the cycle that pops the head, or as soon as it is
  // written into an empty buffer, so it reaches the read register exactly
  // when it becomes the head. A row is never read at the edge that writes
  // it.
  reg [SBT_DC_PAY_PTR_W-1:0] sbt_dc_pay_wr_q;
  reg [SBT_DC_PAY_PTR_W-1:0] sbt_dc_pay_rd_q;
  wire sbt_dc_pay_read = sbt_dc_pay_wr_q != sbt_dc_pay_rd_q && (!sbt_dc_head_valid || sbt_dc_pop);

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_payload
      sbt_ram_rf u_ram (
          .clk      (clk_core),
          .wr_enable(sbt_dc_valid_s3),
          .wr_addr  ({{(ROW_W - SBT_DC_PAY_PTR_W) {1'b0}}, sbt_dc_pay_wr_q}),
          .wr_data  (sbt_dc_delta_s3[lane*SBT_ADDR_W+:SBT_ADDR_W]),
          .rd_enable(sbt_dc_pay_read),
          .rd_addr  ({{(ROW_W - SBT_DC_PAY_PTR_W) {1'b0}}, sbt_dc_pay_rd_q}),
          .rd_data  (sbt_dc_head_payload[lane*SBT_ADDR_W+:SBT_ADDR_W])
      );
    end
  endgenerate

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dc_pay_wr_q <= {SBT_DC_PAY_PTR_W{1'b0}};
      sbt_dc_pay_rd_q <= {SBT_DC_PAY_PTR_W{1'b0}};
    end else if (clear) begin
      sbt_dc_pay_wr_q <= {SBT_DC_PAY_PTR_W{1'b0}};
      sbt_dc_pay_rd_q <= {SBT_DC_PAY_PTR_W{1'b0}};
    end else begin
      sbt_dc_pay_wr_q <= sbt_dc_pay_wr_q + {{(SBT_DC_PAY_PTR_W - 1) {1'b0}}, sbt_dc_valid_s3};
      sbt_dc_pay_rd_q <= sbt_dc_pay_rd_q + {{(SBT_DC_PAY_PTR_W - 1) {1'b0}}, sbt_dc_pay_read};
    end
  end

  // PACKET STAGE
  reg [1:0] sbt_dc_phase_q;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_tokens_q;  // barriers of the current run already sent
  reg [LANES-1:0] sbt_dc_done_q;  // items of the head already sent
  reg [SBT_DMAP_BITS-1:0] sbt_dc_map_q;
  reg [SBT_DPMAP_CNT_W-1:0] sbt_dc_map_count_q;
  reg [SBT_DP_CREDIT_W-1:0] sbt_dc_credit_q;

  reg [1:0] sbt_dc_phase_next;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_tokens_next;
  reg [LANES-1:0] sbt_dc_done_next;
  reg [SBT_DMAP_BITS-1:0] sbt_dc_map_next;
  reg [SBT_DPMAP_CNT_W-1:0] sbt_dc_map_count_next;
  reg [OUT_W-1:0] sbt_dc_out;
  reg [SBT_DP_PUSH_W-1:0] sbt_dc_out_count;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_run;
  reg [SBT_DE_BAR_W-1:0] sbt_dc_left;  // tokens of the run still owed
  reg [3:0] sbt_dc_total;  // entries the run still needs
  reg sbt_dc_partial;

  // Item placement
  reg [LANES-1:0] sbt_dc_active;
  reg [LANES-1:0] sbt_dc_send;
  reg [LANES-1:0] sbt_dc_miss;
  reg [LANES-1:0] sbt_dc_fill;
  reg [LANES*3-1:0] sbt_dc_ahead;  // output entries of the earlier items
  reg [LANES*3-1:0] sbt_dc_upto;  // output entries up to and with the item
  reg [2:0] sbt_dc_sum;
  reg [2:0] sbt_dc_sent;
  reg [SBT_DPMAP_CNT_W-1:0] sbt_dc_position;
  reg [3:0] sbt_dc_new_bits;  // bits of the sent items, oldest first
  reg [SBT_DMAP_BITS+3:0] sbt_dc_map_wide;
  reg sbt_dc_map_full;
  reg [SBT_DP_LANES-1:0] sbt_dc_lane_addr;
  reg [SBT_DP_LANES-1:0] sbt_dc_lane_map;
  reg [SBT_DP_LANES*LANES-1:0] sbt_dc_lane_item;  // item of each output lane, one-hot
  reg [LANES-1:0] sbt_dc_pick;
  reg [2:0] sbt_dc_pick_less;
  reg [SBT_ADDR_W-1:0] sbt_dc_pick_delta;

  // Entry builders
  function [SBT_DP_W-1:0] dmap_entry;
    input [SBT_DMAP_BITS-1:0] bits;
    begin
      dmap_entry = {SBT_DP_W{1'b0}};
      dmap_entry[SBT_DP_DATA+:32] = {bits, SBT_PKT_DMAP};
      dmap_entry[SBT_DP_LEN+:4] = SBT_DMAP_BYTES[3:0];
    end
  endfunction

  function [SBT_DP_W-1:0] dpmap_entry;
    input [SBT_DMAP_BITS-2:0] bits;
    input [SBT_DPMAP_CNT_W-1:0] count;
    begin
      dpmap_entry = {SBT_DP_W{1'b0}};
      dpmap_entry[SBT_DP_DATA+:36] = {
        bits[SBT_DMAP_BITS-2:7], bits[6:4], count, bits[3:0], SBT_PKT_DPMAP
      };
      if (count <= 5'd7) begin
        dpmap_entry[SBT_DP_LEN+:4] = 4'd2;
      end else if (count <= 5'd15) begin
        dpmap_entry[SBT_DP_LEN+:4] = 4'd3;
      end else if (count <= 5'd23) begin
        dpmap_entry[SBT_DP_LEN+:4] = 4'd4;
      end else begin
        dpmap_entry[SBT_DP_LEN+:4] = 4'd5;
      end
    end
  endfunction

  // The delta is kept whole, so the bytes past its length are cleared here.
  function [SBT_DP_W-1:0] daddr_entry;
    input [2:0] less;
    input [SBT_ADDR_W-1:0] delta;
    begin
      daddr_entry = {SBT_DP_W{1'b0}};
      daddr_entry[SBT_DP_DATA+:72] = {
        delta & ~({SBT_ADDR_W{1'b1}} << {{1'b0, less} + 4'd1, 3'b000}), less, 1'b0, SBT_PKT_DADDR
      };
      daddr_entry[SBT_DP_LEN+:4] = {1'b0, less} + 4'd2;
    end
  endfunction

  // Each item's output entries are counted ahead of it, and every output
  // lane then picks the one item whose DADDR or DMAP lands there.
  always @(*) begin
    sbt_dc_sum = 3'd0;
    sbt_dc_sent = 3'd0;
    sbt_dc_new_bits = 4'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      sbt_dc_active[k] = sbt_dc_head_item[k] && !sbt_dc_done_q[k];
      sbt_dc_position = sbt_dc_map_count_q + {3'd0, sbt_dc_sent[1:0]};
      sbt_dc_fill[k] = sbt_dc_table_on && sbt_dc_active[k] && sbt_dc_position == SBT_DC_MAP_FULL - 1'b1;
      sbt_dc_miss[k] = sbt_dc_active[k] && !sbt_dc_head_hit[k];
      sbt_dc_ahead[k*3+:3] = sbt_dc_sum;
      sbt_dc_sum = sbt_dc_sum + {2'b00, sbt_dc_fill[k]} + {2'b00, sbt_dc_miss[k]};
      sbt_dc_upto[k*3+:3] = sbt_dc_sum;
      sbt_dc_send[k] = sbt_dc_active[k] && sbt_dc_sum <= SBT_DP_LANES;
      if (sbt_dc_send[k]) begin
        sbt_dc_new_bits[sbt_dc_sent[1:0]] = sbt_dc_head_hit[k];
        sbt_dc_sent = sbt_dc_sent + 1'b1;
      end
    end
    sbt_dc_map_full = |(sbt_dc_send & sbt_dc_fill);
    sbt_dc_map_wide = {4'd0, sbt_dc_map_q} | ({28'd0, sbt_dc_new_bits} << sbt_dc_map_count_q);

    for (j = 0; j < SBT_DP_LANES; j = j + 1) begin
      sbt_dc_lane_addr[j] = 1'b0;
      sbt_dc_lane_map[j]  = 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        sbt_dc_lane_item[j*LANES+k] = sbt_dc_send[k] && sbt_dc_miss[k] &&
            sbt_dc_upto[k*3+:3] == j[2:0] + 3'd1;
        if (sbt_dc_lane_item[j*LANES+k]) begin
          sbt_dc_lane_addr[j] = 1'b1;
        end
        if (sbt_dc_send[k] && sbt_dc_fill[k] && sbt_dc_ahead[k*3+:3] == j[2:0]) begin
          sbt_dc_lane_map[j] = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    sbt_dc_phase_next = sbt_dc_phase_q;
    sbt_dc_tokens_next = sbt_dc_tokens_q;
    sbt_dc_done_next = sbt_dc_done_q;
    sbt_dc_map_next = sbt_dc_map_q;
    sbt_dc_map_count_next = sbt_dc_map_count_q;
    sbt_dc_out = {OUT_W{1'b0}};
    sbt_dc_out_count = {SBT_DP_PUSH_W{1'b0}};
    sbt_dc_pop = 1'b0;
    sbt_dc_run = sbt_dc_phase_q == SBT_DC_PHASE_AFTER ? sbt_dc_head_after : sbt_dc_head_before;
    sbt_dc_partial = sbt_dc_map_count_q != 5'd0;
    sbt_dc_left = sbt_dc_run - sbt_dc_tokens_q;
    sbt_dc_total = {1'b0, sbt_dc_left} + {3'd0, sbt_dc_partial};
    sbt_dc_pick = {LANES{1'b0}};
    sbt_dc_pick_less = 3'd0;
    sbt_dc_pick_delta = {SBT_ADDR_W{1'b0}};

    if (sbt_dc_head_valid && sbt_dc_credit_q >= SBT_DP_LANES) begin
      if (sbt_dc_phase_q != SBT_DC_PHASE_ITEMS && sbt_dc_run != 3'd0) begin

        // Barrier run, the partial map first
        for (j = 0; j < SBT_DP_LANES; j = j + 1) begin
          if (j == 0 && sbt_dc_partial) begin
            sbt_dc_out[0+:SBT_DP_W] =
                dpmap_entry(sbt_dc_map_q[SBT_DMAP_BITS-2:0], sbt_dc_map_count_q);
          end else if (j[3:0] < sbt_dc_total) begin
            sbt_dc_out[j*SBT_DP_W+:SBT_DP_W] = TOKEN_ENTRY;
          end
        end
        if (sbt_dc_total > SBT_DP_LANES) begin
          sbt_dc_out_count   = SBT_DP_LANES[SBT_DP_PUSH_W-1:0];
          sbt_dc_tokens_next = sbt_dc_tokens_q + 3'd4 - {2'b00, sbt_dc_partial};
        end else begin
          sbt_dc_out_count   = sbt_dc_total[SBT_DP_PUSH_W-1:0];
          sbt_dc_tokens_next = 3'd0;
          if (sbt_dc_phase_q == SBT_DC_PHASE_AFTER) begin
            sbt_dc_phase_next = SBT_DC_PHASE_BEFORE;
            sbt_dc_pop = 1'b1;
          end else begin
            sbt_dc_phase_next = SBT_DC_PHASE_ITEMS;
          end
        end
        sbt_dc_map_next = {SBT_DMAP_BITS{1'b0}};
        sbt_dc_map_count_next = 5'd0;
      end else begin

        // Items in order while their entries fit
        for (j = 0; j < SBT_DP_LANES; j = j + 1) begin
          sbt_dc_pick = sbt_dc_lane_item[j*LANES+:LANES];
          sbt_dc_pick_less = 3'd0;
          sbt_dc_pick_delta = {SBT_ADDR_W{1'b0}};
          for (k = 0; k < LANES; k = k + 1) begin
            sbt_dc_pick_less = sbt_dc_pick_less | ({3{sbt_dc_pick[k]}} & sbt_dc_head_less[k*3+:3]);
            sbt_dc_pick_delta = sbt_dc_pick_delta |
                ({SBT_ADDR_W{sbt_dc_pick[k]}} & sbt_dc_head_payload[k*SBT_ADDR_W+:SBT_ADDR_W]);
          end
          if (sbt_dc_lane_addr[j]) begin
            sbt_dc_out[j*SBT_DP_W+:SBT_DP_W] = daddr_entry(sbt_dc_pick_less, sbt_dc_pick_delta);
          end else if (sbt_dc_lane_map[j]) begin
            sbt_dc_out[j*SBT_DP_W+:SBT_DP_W] = dmap_entry(sbt_dc_map_wide[SBT_DMAP_BITS-1:0]);
          end
        end
        for (k = 0; k < LANES; k = k + 1) begin
          if (sbt_dc_send[k]) begin
            sbt_dc_out_count = sbt_dc_upto[k*3+:3];
          end
        end
        if (sbt_dc_table_on) begin
          if (sbt_dc_map_full) begin
            sbt_dc_map_next = {{(SBT_DMAP_BITS - 4) {1'b0}}, sbt_dc_map_wide[SBT_DMAP_BITS+:4]};
            sbt_dc_map_count_next = sbt_dc_map_count_q + {2'b00, sbt_dc_sent} - SBT_DC_MAP_FULL;
          end else begin
            sbt_dc_map_next = sbt_dc_map_wide[SBT_DMAP_BITS-1:0];
            sbt_dc_map_count_next = sbt_dc_map_count_q + {2'b00, sbt_dc_sent};
          end
        end
        sbt_dc_done_next = sbt_dc_done_q | sbt_dc_send;
        if ((sbt_dc_done_next | ~sbt_dc_head_item) == {LANES{1'b1}}) begin
          sbt_dc_done_next = {LANES{1'b0}};
          if (sbt_dc_head_after != 3'd0) begin
            sbt_dc_phase_next = SBT_DC_PHASE_AFTER;
          end else begin
            sbt_dc_phase_next = SBT_DC_PHASE_BEFORE;
            sbt_dc_pop = 1'b1;
          end
        end else begin
          sbt_dc_phase_next = SBT_DC_PHASE_ITEMS;
        end
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dc_phase_q <= SBT_DC_PHASE_BEFORE;
      sbt_dc_tokens_q <= 3'd0;
      sbt_dc_done_q <= {LANES{1'b0}};
      sbt_dc_map_q <= {SBT_DMAP_BITS{1'b0}};
      sbt_dc_map_count_q <= 5'd0;
      sbt_dc_credit_q <= SBT_DP_DEPTH[SBT_DP_CREDIT_W-1:0];
    end else if (clear) begin
      sbt_dc_phase_q <= SBT_DC_PHASE_BEFORE;
      sbt_dc_tokens_q <= 3'd0;
      sbt_dc_done_q <= {LANES{1'b0}};
      sbt_dc_map_q <= {SBT_DMAP_BITS{1'b0}};
      sbt_dc_map_count_q <= 5'd0;
      sbt_dc_credit_q <= SBT_DP_DEPTH[SBT_DP_CREDIT_W-1:0];
    end else begin
      sbt_dc_phase_q <= sbt_dc_phase_next;
      sbt_dc_tokens_q <= sbt_dc_tokens_next;
      sbt_dc_done_q <= sbt_dc_done_next;
      sbt_dc_map_q <= sbt_dc_map_next;
      sbt_dc_map_count_q <= sbt_dc_map_count_next;
      sbt_dc_credit_q <= sbt_dc_credit_q - {{(SBT_DP_CREDIT_W - SBT_DP_PUSH_W) {1'b0}}, sbt_dc_out_count} +
          {{(SBT_DP_CREDIT_W - SBT_DP_PUSH_W) {1'b0}}, dp_take};
    end
  end

  // The raw reset gates the push alone, because the registered clear
  // reaches the packet state only a cycle later.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      dp_push <= {SBT_DP_PUSH_W{1'b0}};
    end else if (clear || clear_port) begin
      dp_push <= {SBT_DP_PUSH_W{1'b0}};
    end else begin
      dp_push <= sbt_dc_out_count;
    end
  end

  always @(posedge clk_core) begin
    dp_data <= sbt_dc_out;
  end

  // IDLE
  assign idle = sbt_dc_groups_q == {SBT_DC_GROUP_CNT_W{1'b0}} &&
      sbt_dc_map_count_q == 5'd0 && sbt_dc_credit_q == SBT_DP_DEPTH[SBT_DP_CREDIT_W-1:0];

endmodule
