// Main event queue in register-file macros, with a registered show-ahead head.

module sbt_evq (
    clk_core,
    rst_core_n,
    clear,
    push,
    push_entry,
    pop,
    head_valid,
    head_entry,
    take,
    empty
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared include, most constants are used by other units.
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = 6;
  localparam STORE_W = SBT_ME_WORDS * SBT_WORD_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire clear;
  input wire push;
  input wire [SBT_ME_W-1:0] push_entry;
  input wire pop;
  output wire head_valid;
  output wire [SBT_ME_W-1:0] head_entry;
  output reg take;  // credit return, a cycle after the head is taken
  output wire empty;

  reg [SBT_EVQ_PTR_W:0] sbt_evq_wr_ptr;
  reg [SBT_EVQ_PTR_W:0] sbt_evq_wr_plus;  // wr_ptr + 1
  reg [SBT_EVQ_PTR_W:0] sbt_evq_seen_ptr;  // write pointer of the previous cycle
  reg [SBT_EVQ_PTR_W:0] sbt_evq_rd_ptr;
  reg [SBT_EVQ_PTR_W:0] sbt_evq_rd_plus;  // rd_ptr + 1
  reg sbt_evq_fresh;  // the macro output holds the head
  wire sbt_evq_take;
  reg [SBT_ME_W-1:0] sbt_evq_head_copy;
  wire [SBT_EVQ_PTR_W:0] sbt_evq_rd_at;
  // Occupancy, read by the queue checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBT_EVQ_PTR_W:0] sbt_evq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sbt_evq_rd_enable;
  wire [ROW_W-1:0] sbt_evq_wr_row;
  wire [ROW_W-1:0] sbt_evq_rd_row;
  wire [STORE_W-1:0] sbt_evq_wr_word;
  // The pad bits of the last word are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STORE_W-1:0] sbt_evq_rd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // POINTERS
  // The macros are read only at rows written at an earlier edge, because a
  // read of the row being written returns the old word. The head therefore
  // trails the write pointer by one cycle, and no entry bypasses the macros.
  assign head_valid = sbt_evq_rd_ptr != sbt_evq_seen_ptr;
  assign sbt_evq_take = pop && head_valid;
  assign sbt_evq_count = sbt_evq_wr_ptr - sbt_evq_rd_ptr;
  assign empty = sbt_evq_wr_ptr == sbt_evq_rd_ptr;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_evq_wr_ptr   <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_wr_plus  <= {{SBT_EVQ_PTR_W{1'b0}}, 1'b1};
      sbt_evq_seen_ptr <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_rd_ptr   <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_rd_plus  <= {{SBT_EVQ_PTR_W{1'b0}}, 1'b1};
      sbt_evq_fresh    <= 1'b1;
      take             <= 1'b0;
    end else if (clear) begin
      sbt_evq_wr_ptr   <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_wr_plus  <= {{SBT_EVQ_PTR_W{1'b0}}, 1'b1};
      sbt_evq_seen_ptr <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_rd_ptr   <= {(SBT_EVQ_PTR_W + 1) {1'b0}};
      sbt_evq_rd_plus  <= {{SBT_EVQ_PTR_W{1'b0}}, 1'b1};
      sbt_evq_fresh    <= 1'b1;
      take             <= 1'b0;
    end else begin
      // The push input only selects between two registered pointers.
      if (push) begin
        sbt_evq_wr_ptr  <= sbt_evq_wr_plus;
        sbt_evq_wr_plus <= sbt_evq_wr_plus + 1'b1;
      end
      sbt_evq_seen_ptr <= sbt_evq_wr_ptr;
      take <= sbt_evq_take;
      if (sbt_evq_take) begin
        sbt_evq_rd_ptr  <= sbt_evq_rd_plus;
        sbt_evq_rd_plus <= sbt_evq_rd_plus + 1'b1;
      end
      sbt_evq_fresh <= pop || !head_valid;
    end
  end

  // MACROS
  // The row after a valid head is read every cycle whether or not the head
  // is taken, so pop reaches only flops and never a macro pin.
  assign sbt_evq_rd_at = head_valid ? sbt_evq_rd_plus : sbt_evq_rd_ptr;
  assign sbt_evq_rd_enable = sbt_evq_rd_at != sbt_evq_wr_ptr;
  assign sbt_evq_wr_row = {{(ROW_W - SBT_EVQ_PTR_W) {1'b0}}, sbt_evq_wr_ptr[SBT_EVQ_PTR_W-1:0]};
  assign sbt_evq_rd_row = {{(ROW_W - SBT_EVQ_PTR_W) {1'b0}}, sbt_evq_rd_at[SBT_EVQ_PTR_W-1:0]};
  assign sbt_evq_wr_word = {{(STORE_W - SBT_ME_W) {1'b0}}, push_entry};

  genvar word;
  generate
    for (word = 0; word < SBT_ME_WORDS; word = word + 1) begin : g_word
      sbt_ram_rf u_ram (
          .clk      (clk_core),
          .wr_enable(push),
          .wr_addr  (sbt_evq_wr_row),
          .wr_data  (sbt_evq_wr_word[word*SBT_WORD_W+:SBT_WORD_W]),
          .rd_enable(sbt_evq_rd_enable),
          .rd_addr  (sbt_evq_rd_row),
          .rd_data  (sbt_evq_rd_word[word*SBT_WORD_W+:SBT_WORD_W])
      );
    end
  endgenerate

  // HEAD
  // After a take or while the head is invalid the macro output is the head,
  // otherwise the macro already holds the row after it and the copy is used.
  always @(posedge clk_core) begin
    if (sbt_evq_fresh) begin
      sbt_evq_head_copy <= sbt_evq_rd_word[SBT_ME_W-1:0];
    end
  end

  assign head_entry = sbt_evq_fresh ? sbt_evq_rd_word[SBT_ME_W-1:0] : sbt_evq_head_copy;

endmodule
