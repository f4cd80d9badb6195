// Byte packer from former beats into 64-bit FIFO words.

module sbt_packer (
    clk_core,
    rst_core_n,
    be_clear,
    beat_valid,
    beat_data,
    beat_count,
    beat_align,
    beat_flush,
    beat_ready,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    packer_idle
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire be_clear;
  input wire beat_valid;
  input wire [SBT_BE_BEAT_W-1:0] beat_data;
  input wire [SBT_BE_BEAT_CNT_W-1:0] beat_count;
  input wire beat_align;  // pad to a frame before, entry point
  input wire beat_flush;  // pad to a frame after
  output wire beat_ready;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  output wire fifo_wr_valid;
  output wire [SBT_WORD_W-1:0] fifo_wr_data;
  output wire fifo_wr_entry;
  output wire packer_idle;

  localparam [SBT_BE_FILL_W-1:0] CARRY_LIMIT = SBT_BE_CARRY_BYTES;

  // Fill level of a thermometer mask
  function [SBT_BE_FILL_W-1:0] fill_level;
    input [SBT_BE_CARRY_BYTES-1:0] mask;
    reg [SBT_BE_CARRY_BYTES:0] edge_hot;
    integer i;
    begin
      edge_hot   = {mask, 1'b1} & ~{1'b0, mask};
      fill_level = {SBT_BE_FILL_W{1'b0}};
      for (i = 1; i <= SBT_BE_CARRY_BYTES; i = i + 1) begin
        if (edge_hot[i]) fill_level = fill_level | i[SBT_BE_FILL_W-1:0];
      end
    end
  endfunction

  // STATE
  reg [SBT_BE_CARRY_BYTES-1:0] sbt_packer_mask_q;
  reg [SBT_BE_CARRY_W-1:0] sbt_packer_carry_q;
  reg [SBT_BE_CARRY_WORDS-1:0] sbt_packer_entry_q;
  reg sbt_packer_odd_q;  // odd number of words written
  reg sbt_packer_pad_q;  // frame pad owed after a flush

  // INSERT POSITION
  wire [SBT_BE_FILL_W-1:0] sbt_packer_fill;
  wire [3:0] sbt_packer_frame_pos;
  wire [3:0] sbt_packer_pad_bytes;
  wire [SBT_BE_FILL_W-1:0] sbt_packer_rounded;
  wire sbt_packer_align;
  wire [SBT_BE_FILL_W-1:0] sbt_packer_insert;
  wire [SBT_BE_FILL_W-1:0] sbt_packer_end;
  wire sbt_packer_accept;
  wire sbt_packer_pad_only;
  wire [SBT_BE_FILL_W-1:0] sbt_packer_fill_next;

  assign sbt_packer_fill = fill_level(sbt_packer_mask_q);
  assign sbt_packer_frame_pos = {sbt_packer_odd_q, 3'b000} + sbt_packer_fill[3:0];
  assign sbt_packer_pad_bytes = 4'd0 - sbt_packer_frame_pos;
  assign sbt_packer_rounded = sbt_packer_fill + {2'b00, sbt_packer_pad_bytes};
  assign sbt_packer_align = beat_align || sbt_packer_pad_q;
  assign sbt_packer_insert = sbt_packer_align ? sbt_packer_rounded : sbt_packer_fill;
  assign sbt_packer_end = sbt_packer_insert + {1'b0, beat_count};

  // The ready looks only at the carry and the beat register. Any beat fits
  // below half a carry, and an aligned one also needs the next frame to
  // start there, which after an odd word count means at most one word.
  assign beat_ready = !be_clear && !sbt_packer_mask_q[SBT_BE_BEAT_BYTES] &&
      !(sbt_packer_align && sbt_packer_odd_q && sbt_packer_mask_q[SBT_BE_WORD_BYTES]);
  assign sbt_packer_accept = beat_valid && beat_ready;
  assign sbt_packer_pad_only = !sbt_packer_accept && sbt_packer_pad_q && !be_clear &&
      (sbt_packer_rounded <= CARRY_LIMIT);

  assign sbt_packer_fill_next = sbt_packer_accept ? sbt_packer_end :
      sbt_packer_pad_only ? sbt_packer_rounded : sbt_packer_fill;

  // BARREL SHIFTER
  // Bytes past the count are cleared so a short beat never ORs into the
  // carry beyond its end.
  reg [SBT_BE_BEAT_W-1:0] sbt_packer_clean;
  integer b;

  always @(*) begin
    for (b = 0; b < SBT_BE_BEAT_BYTES; b = b + 1) begin
      sbt_packer_clean[b*8+:8] = (b < beat_count) ? beat_data[b*8+:8] : 8'h00;
    end
  end

  wire [SBT_BE_CARRY_W-1:0] sbt_packer_shift0;
  wire [SBT_BE_CARRY_W-1:0] sbt_packer_shift1;
  wire [SBT_BE_CARRY_W-1:0] sbt_packer_shift2;
  wire [SBT_BE_CARRY_W-1:0] sbt_packer_shift3;
  wire [SBT_BE_CARRY_W-1:0] sbt_packer_shift4;

  assign sbt_packer_shift0 = sbt_packer_insert[0] ? {{(SBT_BE_CARRY_W - SBT_BE_BEAT_W - 8) {1'b0}}, sbt_packer_clean, 8'h00} :
      {{(SBT_BE_CARRY_W - SBT_BE_BEAT_W) {1'b0}}, sbt_packer_clean};
  assign sbt_packer_shift1 = sbt_packer_insert[1] ? {sbt_packer_shift0[SBT_BE_CARRY_W-17:0], 16'h0000} : sbt_packer_shift0;
  assign sbt_packer_shift2 = sbt_packer_insert[2] ? {sbt_packer_shift1[SBT_BE_CARRY_W-33:0], 32'h0} : sbt_packer_shift1;
  assign sbt_packer_shift3 = sbt_packer_insert[3] ? {sbt_packer_shift2[SBT_BE_CARRY_W-65:0], 64'h0} : sbt_packer_shift2;
  assign sbt_packer_shift4 = sbt_packer_insert[4] ? {sbt_packer_shift3[SBT_BE_CARRY_W-129:0], 128'h0} : sbt_packer_shift3;

  // MERGE AND POP
  wire [SBT_BE_CARRY_W-1:0] sbt_packer_merged;
  reg [SBT_BE_CARRY_BYTES-1:0] sbt_packer_mask_next;
  wire [SBT_BE_CARRY_WORDS-1:0] sbt_packer_entry_next;
  wire sbt_packer_pop;
  integer m;

  assign sbt_packer_merged = sbt_packer_carry_q | (sbt_packer_accept ? sbt_packer_shift4 : {SBT_BE_CARRY_W{1'b0}});

  always @(*) begin
    for (m = 0; m < SBT_BE_CARRY_BYTES; m = m + 1) begin
      sbt_packer_mask_next[m] = m < sbt_packer_fill_next;
    end
  end

  assign sbt_packer_entry_next = sbt_packer_entry_q |
      ((sbt_packer_accept && beat_align) ? (4'b0001 << sbt_packer_insert[4:3]) : 4'b0000);

  // FIFO SPACE
  // The free count is registered on entry, so it has not yet seen the words
  // written in this cycle and the one before. A word leaves only when the
  // count covers both and itself.
  reg sbt_packer_free1_q;  // at least one word free a cycle ago
  reg sbt_packer_free2_q;
  reg sbt_packer_free3_q;
  reg sbt_packer_wr_valid_q;
  reg sbt_packer_wr_prev_q;  // word written in the cycle before
  reg [SBT_WORD_W-1:0] sbt_packer_wr_data_q;
  reg sbt_packer_wr_entry_q;
  wire sbt_packer_space;

  assign sbt_packer_space = sbt_packer_wr_prev_q ?
      (sbt_packer_wr_valid_q ? sbt_packer_free3_q : sbt_packer_free2_q) :
      (sbt_packer_wr_valid_q ? sbt_packer_free2_q : sbt_packer_free1_q);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_packer_free1_q <= 1'b0;
      sbt_packer_free2_q <= 1'b0;
      sbt_packer_free3_q <= 1'b0;
    end else begin
      sbt_packer_free1_q <= fifo_free != 0;
      sbt_packer_free2_q <= fifo_free > 1;
      sbt_packer_free3_q <= fifo_free > 2;
    end
  end

  assign sbt_packer_pop = !be_clear && sbt_packer_mask_q[SBT_BE_WORD_BYTES-1] && sbt_packer_space;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_packer_mask_q  <= {SBT_BE_CARRY_BYTES{1'b0}};
      sbt_packer_carry_q <= {SBT_BE_CARRY_W{1'b0}};
      sbt_packer_entry_q <= {SBT_BE_CARRY_WORDS{1'b0}};
      sbt_packer_odd_q   <= 1'b0;
      sbt_packer_pad_q   <= 1'b0;
    end else if (be_clear) begin
      sbt_packer_mask_q  <= {SBT_BE_CARRY_BYTES{1'b0}};
      sbt_packer_carry_q <= {SBT_BE_CARRY_W{1'b0}};
      sbt_packer_entry_q <= {SBT_BE_CARRY_WORDS{1'b0}};
      sbt_packer_odd_q   <= 1'b0;
      sbt_packer_pad_q   <= 1'b0;
    end else begin
      if (sbt_packer_pop) begin
        sbt_packer_mask_q <= {
          {SBT_BE_WORD_BYTES{1'b0}}, sbt_packer_mask_next[SBT_BE_CARRY_BYTES-1:SBT_BE_WORD_BYTES]
        };
        sbt_packer_carry_q <= {{SBT_WORD_W{1'b0}}, sbt_packer_merged[SBT_BE_CARRY_W-1:SBT_WORD_W]};
        sbt_packer_entry_q <= {1'b0, sbt_packer_entry_next[SBT_BE_CARRY_WORDS-1:1]};
        sbt_packer_odd_q <= !sbt_packer_odd_q;
      end else begin
        sbt_packer_mask_q  <= sbt_packer_mask_next;
        sbt_packer_carry_q <= sbt_packer_merged;
        sbt_packer_entry_q <= sbt_packer_entry_next;
      end
      if (sbt_packer_accept) begin
        sbt_packer_pad_q <= beat_flush;
      end else if (sbt_packer_pad_only) begin
        sbt_packer_pad_q <= 1'b0;
      end
    end
  end

  // FIFO WRITE
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_packer_wr_valid_q <= 1'b0;
      sbt_packer_wr_prev_q  <= 1'b0;
    end else if (be_clear) begin
      sbt_packer_wr_valid_q <= 1'b0;
      sbt_packer_wr_prev_q  <= 1'b0;
    end else begin
      sbt_packer_wr_valid_q <= sbt_packer_pop;
      sbt_packer_wr_prev_q  <= sbt_packer_wr_valid_q;
    end
  end

  always @(posedge clk_core) begin
    if (sbt_packer_pop) begin
      sbt_packer_wr_data_q  <= sbt_packer_carry_q[SBT_WORD_W-1:0];
      sbt_packer_wr_entry_q <= sbt_packer_entry_q[0];
    end
  end

  assign fifo_wr_valid = sbt_packer_wr_valid_q;
  assign fifo_wr_data  = sbt_packer_wr_data_q;
  assign fifo_wr_entry = sbt_packer_wr_entry_q;
  assign packer_idle   = !sbt_packer_mask_q[0] && !sbt_packer_pad_q && !sbt_packer_wr_valid_q;

endmodule
