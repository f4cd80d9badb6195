// Circular return stack with run-time depth and in-group forwarding.

module sbt_ras (
    clk_core,
    rst_core_n,
    fabric_reset,
    sbt_ing_ras,
    sbt_syn_clear_s3,
    sbt_syn_push_s3,
    sbt_syn_pop_s3,
    sbt_syn_fall_s3,
    sbt_syn_target_s4,
    sbt_ras_full_s4,
    sbt_ras_full_s5,
    sbt_ras_hit_s5
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared includes, most constants are used by other units.
  `include "sbt_defs.vh"
  `include "sbt_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_ADDR_W = SBT_LANES * SBT_ADDR_W;
  localparam BANKS = 4;
  localparam BANK_SEL_W = 2;
  localparam BANK_ROW_W = SBT_RAS_PTR_W - BANK_SEL_W;
  localparam HALF_ROWS = SBT_RAS_ENTRIES / 2;
  localparam HALF_ROW_W = SBT_RAS_PTR_W - 1;

  input wire clk_core;
  input wire rst_core_n;
  input wire fabric_reset;
  input wire [SBT_CFG_RAS_W-1:0] sbt_ing_ras;
  input wire [SBT_LANES-1:0] sbt_syn_clear_s3;
  input wire [SBT_LANES-1:0] sbt_syn_push_s3;
  input wire [SBT_LANES-1:0] sbt_syn_pop_s3;
  input wire [LANE_ADDR_W-1:0] sbt_syn_fall_s3;
  input wire [LANE_ADDR_W-1:0] sbt_syn_target_s4;
  output reg [SBT_LANES-1:0] sbt_ras_full_s4;
  output reg [SBT_LANES-1:0] sbt_ras_full_s5;
  output reg [SBT_LANES-1:0] sbt_ras_hit_s5;

  reg [SBT_RAS_PTR_W-1:0] sbt_ras_ptr_q;
  reg [SBT_RAS_CNT_W-1:0] sbt_ras_count_q;

  reg [SBT_RAS_PTR_W-1:0] sbt_ras_ptr_s3;
  reg [SBT_RAS_CNT_W-1:0] sbt_ras_count_s3;
  reg [SBT_LANES-1:0] sbt_ras_full_s3;
  reg [SBT_LANES-1:0] sbt_ras_write_s3;
  reg [SBT_LANES*SBT_RAS_PTR_W-1:0] sbt_ras_rpos_s3;
  reg [SBT_LANES*SBT_RAS_PTR_W-1:0] sbt_ras_wpos_s3;
  reg [BANKS-1:0] sbt_ras_bank_write_s3;
  reg [BANKS*BANK_ROW_W-1:0] sbt_ras_bank_row_s3;
  reg [BANKS*SBT_ADDR_W-1:0] sbt_ras_bank_data_s3;
  reg [BANKS-1:0] sbt_ras_bank_write_s4;
  reg [BANKS*BANK_ROW_W-1:0] sbt_ras_bank_row_s4;
  reg [BANKS*SBT_ADDR_W-1:0] sbt_ras_bank_data_s4;
  wire [BANK_SEL_W-1:0] sbt_ras_even_bank_s3;
  wire [BANK_SEL_W-1:0] sbt_ras_odd_bank_s3;
  wire sbt_ras_even_late_s3;
  wire sbt_ras_odd_late_s3;
  wire [HALF_ROW_W-1:0] sbt_ras_even_row_s3;
  wire [HALF_ROW_W-1:0] sbt_ras_odd_row_s3;
  wire [SBT_ADDR_W-1:0] sbt_ras_even_s3;
  wire [SBT_ADDR_W-1:0] sbt_ras_odd_s3;
  wire [SBT_ADDR_W-1:0] sbt_ras_even_mem[0:HALF_ROWS-1];
  wire [SBT_ADDR_W-1:0] sbt_ras_odd_mem[0:HALF_ROWS-1];
  reg [LANE_ADDR_W-1:0] sbt_ras_pop_s3;
  reg [LANE_ADDR_W-1:0] sbt_ras_pop_s4;
  reg [SBT_LANES-1:0] sbt_ras_hit_s4;

  // WALK STATE
  wire [SBT_RAS_CNT_W:0] sbt_ras_room_q;
  wire [2:0] sbt_ras_low_init;
  wire [2:0] sbt_ras_room_init;
  wire [2:0] sbt_ras_depth_cap;
  reg [2:0] sbt_ras_low_s3;  // entries below the pointer, up to 4
  reg [2:0] sbt_ras_room_s3;  // pushes left before the depth, up to 4
  reg [3:0] sbt_ras_net_s3;  // signed count change since the start or a clear
  reg [3:0] sbt_ras_move_s3;  // signed pointer change
  reg sbt_ras_cleared_s3;

  // POINTER WALK
  // Entries sit at a five-bit pointer that wraps at 32 whatever the depth.
  // The count saturates at the depth, so a push on a full stack hides the
  // oldest entry exactly as overwriting it would. At depth 0 the count stays
  // at zero and no pop finds an entry, so the depth needs no other gate.
  //
  // A group makes at most four moves, so the walk only tracks the entries
  // below the pointer and the room up to the depth, each capped at four,
  // and the signed changes of the pointer and the count. The full-width
  // pointer and count are added once at the end, which keeps the six-bit
  // compares out of the lane chain.
  assign sbt_ras_room_q = {1'b0, sbt_ing_ras} - {1'b0, sbt_ras_count_q};
  assign sbt_ras_low_init = (sbt_ras_count_q > 6'd4) ? 3'd4 : sbt_ras_count_q[2:0];
  assign sbt_ras_room_init = sbt_ras_room_q[SBT_RAS_CNT_W] ? 3'd0 :
      (sbt_ras_room_q[SBT_RAS_CNT_W-1:0] > 6'd4) ? 3'd4 : sbt_ras_room_q[2:0];
  assign sbt_ras_depth_cap = (sbt_ing_ras > 6'd4) ? 3'd4 : sbt_ing_ras[2:0];

  always @(*) begin : p_pointer_walk
    integer lane;
    sbt_ras_low_s3 = sbt_ras_low_init;
    sbt_ras_room_s3 = sbt_ras_room_init;
    sbt_ras_net_s3 = 4'd0;
    sbt_ras_move_s3 = 4'd0;
    sbt_ras_cleared_s3 = 1'b0;
    sbt_ras_full_s3 = {SBT_LANES{1'b0}};
    sbt_ras_write_s3 = {SBT_LANES{1'b0}};
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      if (sbt_syn_clear_s3[lane]) begin
        sbt_ras_low_s3 = 3'd0;
        sbt_ras_room_s3 = sbt_ras_depth_cap;
        sbt_ras_net_s3 = 4'd0;
        sbt_ras_cleared_s3 = 1'b1;
      end
      sbt_ras_rpos_s3[lane*SBT_RAS_PTR_W+:SBT_RAS_PTR_W] =
          sbt_ras_ptr_q + {sbt_ras_move_s3[3], sbt_ras_move_s3};
      if (sbt_syn_pop_s3[lane] && sbt_ras_low_s3 != 3'd0) begin
        sbt_ras_full_s3[lane] = 1'b1;
        sbt_ras_move_s3 = sbt_ras_move_s3 - 4'd1;
        sbt_ras_net_s3 = sbt_ras_net_s3 - 4'd1;
        sbt_ras_low_s3 = sbt_ras_low_s3 - 3'd1;
        if (sbt_ras_room_s3 != 3'd4) begin
          sbt_ras_room_s3 = sbt_ras_room_s3 + 3'd1;
        end
      end
      sbt_ras_wpos_s3[lane*SBT_RAS_PTR_W+:SBT_RAS_PTR_W] =
          sbt_ras_ptr_q + {sbt_ras_move_s3[3], sbt_ras_move_s3} + 5'd1;
      if (sbt_syn_push_s3[lane]) begin
        sbt_ras_move_s3 = sbt_ras_move_s3 + 4'd1;
        sbt_ras_write_s3[lane] = 1'b1;
        if (sbt_ras_room_s3 != 3'd0) begin
          sbt_ras_net_s3  = sbt_ras_net_s3 + 4'd1;
          sbt_ras_room_s3 = sbt_ras_room_s3 - 3'd1;
          if (sbt_ras_low_s3 != 3'd4) begin
            sbt_ras_low_s3 = sbt_ras_low_s3 + 3'd1;
          end
        end
      end
    end
    sbt_ras_ptr_s3 = sbt_ras_ptr_q + {sbt_ras_move_s3[3], sbt_ras_move_s3};
    sbt_ras_count_s3 = (sbt_ras_cleared_s3 ? {SBT_RAS_CNT_W{1'b0}} : sbt_ras_count_q) +
        {{(SBT_RAS_CNT_W - 4) {sbt_ras_net_s3[3]}}, sbt_ras_net_s3};
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ras_ptr_q   <= {SBT_RAS_PTR_W{1'b0}};
      sbt_ras_count_q <= {SBT_RAS_CNT_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_ras_ptr_q   <= {SBT_RAS_PTR_W{1'b0}};
      sbt_ras_count_q <= {SBT_RAS_CNT_W{1'b0}};
    end else begin
      sbt_ras_ptr_q   <= sbt_ras_ptr_s3;
      sbt_ras_count_q <= sbt_ras_count_s3;
    end
  end

  // BANK WRITES
  // The pushes of one group land in at most four consecutive positions, so
  // each bank of position mod 4 takes one write. A later lane that pushes
  // to the same position wins.
  always @(*) begin : p_bank_write
    integer bank;
    integer lane;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      sbt_ras_bank_write_s3[bank] = 1'b0;
      sbt_ras_bank_row_s3[bank*BANK_ROW_W+:BANK_ROW_W] = sbt_ras_wpos_s3[BANK_SEL_W+:BANK_ROW_W];
      sbt_ras_bank_data_s3[bank*SBT_ADDR_W+:SBT_ADDR_W] = sbt_syn_fall_s3[SBT_ADDR_W-1:0];
      for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
        if (sbt_ras_write_s3[lane] &&
            sbt_ras_wpos_s3[lane*SBT_RAS_PTR_W+:BANK_SEL_W] == bank[BANK_SEL_W-1:0]) begin
          sbt_ras_bank_write_s3[bank] = 1'b1;
          sbt_ras_bank_row_s3[bank*BANK_ROW_W+:BANK_ROW_W] =
              sbt_ras_wpos_s3[lane*SBT_RAS_PTR_W+BANK_SEL_W+:BANK_ROW_W];
          sbt_ras_bank_data_s3[bank*SBT_ADDR_W+:SBT_ADDR_W] =
              sbt_syn_fall_s3[lane*SBT_ADDR_W+:SBT_ADDR_W];
        end
      end
    end
  end

  // The bank writes are registered and land in the array a cycle late,
  // which takes the bank select and data mux out of the pointer loop. The
  // top two reads forward a write still in flight.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ras_bank_write_s4 <= {BANKS{1'b0}};
    end else if (fabric_reset) begin
      sbt_ras_bank_write_s4 <= {BANKS{1'b0}};
    end else begin
      sbt_ras_bank_write_s4 <= sbt_ras_bank_write_s3;
    end
  end

  always @(posedge clk_core) begin
    sbt_ras_bank_row_s4  <= sbt_ras_bank_row_s3;
    sbt_ras_bank_data_s4 <= sbt_ras_bank_data_s3;
  end

  // STACK ENTRIES
  genvar entry;
  generate
    for (entry = 0; entry < SBT_RAS_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [SBT_RAS_PTR_W-1:0] POSITION = entry;
      localparam [BANK_SEL_W-1:0] BANK = POSITION[BANK_SEL_W-1:0];
      localparam [BANK_ROW_W-1:0] ROW = POSITION[SBT_RAS_PTR_W-1:BANK_SEL_W];
      reg [SBT_ADDR_W-1:0] value_q;

      always @(posedge clk_core) begin
        if (sbt_ras_bank_write_s4[BANK] &&
            sbt_ras_bank_row_s4[BANK*BANK_ROW_W+:BANK_ROW_W] == ROW) begin
          value_q <= sbt_ras_bank_data_s4[BANK*SBT_ADDR_W+:SBT_ADDR_W];
        end
      end

      if (POSITION[0]) begin : g_odd
        assign sbt_ras_odd_mem[POSITION[SBT_RAS_PTR_W-1:1]] = value_q;
      end else begin : g_even
        assign sbt_ras_even_mem[POSITION[SBT_RAS_PTR_W-1:1]] = value_q;
      end
    end
  endgenerate

  // TOP TWO READS
  // A pop above the pointer always finds a push of its own group, and a
  // group pops at most twice, so only the entries at the pointer and one
  // below it are read from the array. They differ in parity.
  assign sbt_ras_even_row_s3 = sbt_ras_ptr_q[SBT_RAS_PTR_W-1:1];
  assign sbt_ras_odd_row_s3 = sbt_ras_ptr_q[SBT_RAS_PTR_W-1:1] -
      {{(HALF_ROW_W - 1) {1'b0}}, !sbt_ras_ptr_q[0]};
  assign sbt_ras_even_bank_s3 = {sbt_ras_even_row_s3[0], 1'b0};
  assign sbt_ras_odd_bank_s3 = {sbt_ras_odd_row_s3[0], 1'b1};
  assign sbt_ras_even_late_s3 = sbt_ras_bank_write_s4[sbt_ras_even_bank_s3] &&
      sbt_ras_bank_row_s4[sbt_ras_even_bank_s3*BANK_ROW_W+:BANK_ROW_W] ==
      sbt_ras_even_row_s3[HALF_ROW_W-1:1];
  assign sbt_ras_odd_late_s3 = sbt_ras_bank_write_s4[sbt_ras_odd_bank_s3] &&
      sbt_ras_bank_row_s4[sbt_ras_odd_bank_s3*BANK_ROW_W+:BANK_ROW_W] ==
      sbt_ras_odd_row_s3[HALF_ROW_W-1:1];
  assign sbt_ras_even_s3 = sbt_ras_even_late_s3 ?
      sbt_ras_bank_data_s4[sbt_ras_even_bank_s3*SBT_ADDR_W+:SBT_ADDR_W] :
      sbt_ras_even_mem[sbt_ras_even_row_s3];
  assign sbt_ras_odd_s3 = sbt_ras_odd_late_s3 ?
      sbt_ras_bank_data_s4[sbt_ras_odd_bank_s3*SBT_ADDR_W+:SBT_ADDR_W] :
      sbt_ras_odd_mem[sbt_ras_odd_row_s3];

  // POP READ WITH FORWARDING
  always @(*) begin : p_pop_read
    integer lane;
    integer older;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ras_pop_s3[lane*SBT_ADDR_W+:SBT_ADDR_W] =
          sbt_ras_rpos_s3[lane*SBT_RAS_PTR_W] ? sbt_ras_odd_s3 : sbt_ras_even_s3;
      for (older = 0; older < lane; older = older + 1) begin
        if (sbt_ras_write_s3[older] &&
            sbt_ras_wpos_s3[older*SBT_RAS_PTR_W+:SBT_RAS_PTR_W] ==
            sbt_ras_rpos_s3[lane*SBT_RAS_PTR_W+:SBT_RAS_PTR_W]) begin
          sbt_ras_pop_s3[lane*SBT_ADDR_W+:SBT_ADDR_W] =
              sbt_syn_fall_s3[older*SBT_ADDR_W+:SBT_ADDR_W];
        end
      end
    end
  end

  // HIT COMPARE
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ras_full_s4 <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_ras_full_s4 <= {SBT_LANES{1'b0}};
    end else begin
      sbt_ras_full_s4 <= sbt_ras_full_s3;
    end
  end

  always @(posedge clk_core) begin
    sbt_ras_pop_s4 <= sbt_ras_pop_s3;
  end

  always @(*) begin : p_hit
    integer lane;
    for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
      sbt_ras_hit_s4[lane] = sbt_ras_full_s4[lane] &&
          sbt_ras_pop_s4[lane*SBT_ADDR_W+:SBT_ADDR_W] ==
          sbt_syn_target_s4[lane*SBT_ADDR_W+:SBT_ADDR_W];
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_ras_full_s5 <= {SBT_LANES{1'b0}};
      sbt_ras_hit_s5  <= {SBT_LANES{1'b0}};
    end else if (fabric_reset) begin
      sbt_ras_full_s5 <= {SBT_LANES{1'b0}};
      sbt_ras_hit_s5  <= {SBT_LANES{1'b0}};
    end else begin
      sbt_ras_full_s5 <= sbt_ras_full_s4;
      sbt_ras_hit_s5  <= sbt_ras_hit_s4;
    end
  end

endmodule
