// Barrier payload queue in four banks of register-file macros, up to four writes a cycle.

module sbt_bq (
    clk_core,
    rst_core_n,
    clear,
    push,
    push_data,
    pop,
    head_valid,
    head_payload,
    take,
    empty
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared include, most constants are used by other units.
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = 6;
  localparam BANK_SEL_W = 2;
  localparam BANK_ROW_W = SBT_BQ_PTR_W - BANK_SEL_W;
  localparam STORE_W = SBT_BP_WORDS * SBT_WORD_W;
  localparam PUSH_DATA_W = SBT_BQ_BANKS * SBT_BP_W;
  localparam TURN_ONE_W = (SBT_BQ_BANKS - 1) * SBT_BP_W;
  localparam TURN_TWO_W = (SBT_BQ_BANKS - 2) * SBT_BP_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire clear;
  input wire [SBT_BQ_PUSH_W-1:0] push;  // payloads, 0 to 4
  input wire [PUSH_DATA_W-1:0] push_data;
  input wire pop;
  output wire head_valid;
  output reg [SBT_BP_W-1:0] head_payload;
  output reg take;  // credit return, a cycle after the head is taken
  output wire empty;

  reg [SBT_BQ_PUSH_W-1:0] sbt_bq_push_q;
  reg [PUSH_DATA_W-1:0] sbt_bq_push_data_q;
  reg [SBT_BQ_PTR_W:0] sbt_bq_wr_ptr;
  reg [SBT_BQ_PTR_W:0] sbt_bq_seen_ptr;  // write pointer of the previous cycle
  reg [SBT_BQ_PTR_W:0] sbt_bq_rd_ptr;
  reg [SBT_BQ_PTR_W:0] sbt_bq_rd_plus;  // rd_ptr + 1
  wire [SBT_BQ_PTR_W:0] sbt_bq_rd_at;
  wire sbt_bq_take;
  // Occupancy, read by the queue checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBT_BQ_PTR_W:0] sbt_bq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_SEL_W-1:0] sbt_bq_wr_bank;
  wire [BANK_SEL_W-1:0] sbt_bq_rd_bank;
  wire [BANK_ROW_W-1:0] sbt_bq_wr_row;
  wire [PUSH_DATA_W-1:0] sbt_bq_turn_one;
  wire [PUSH_DATA_W-1:0] sbt_bq_turn_two;
  wire [ROW_W-1:0] sbt_bq_rd_row;
  wire sbt_bq_rd_enable;
  wire [SBT_BQ_BANKS*SBT_BP_W-1:0] sbt_bq_bank_payload;

  // WRITE REGISTER
  // A push is written to the banks a cycle after it arrives. The bank
  // enables decode the push count, and from a flop that decode and the
  // write gating of every bank still fit in the cycle.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_bq_push_q <= {SBT_BQ_PUSH_W{1'b0}};
    end else if (clear) begin
      sbt_bq_push_q <= {SBT_BQ_PUSH_W{1'b0}};
    end else begin
      sbt_bq_push_q <= push;
    end
  end

  always @(posedge clk_core) begin
    sbt_bq_push_data_q <= push_data;
  end

  // POINTERS
  // The macros are read only at rows written at an earlier edge, because a
  // read of the row being written returns the old word. The head therefore
  // trails the write pointer by one cycle, and no payload bypasses the macros.
  assign head_valid = sbt_bq_rd_ptr != sbt_bq_seen_ptr;
  assign sbt_bq_take = pop && head_valid;
  assign sbt_bq_count = sbt_bq_wr_ptr - sbt_bq_rd_ptr;
  assign empty = sbt_bq_wr_ptr == sbt_bq_rd_ptr && sbt_bq_push_q == {SBT_BQ_PUSH_W{1'b0}};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_bq_wr_ptr   <= {(SBT_BQ_PTR_W + 1) {1'b0}};
      sbt_bq_seen_ptr <= {(SBT_BQ_PTR_W + 1) {1'b0}};
      sbt_bq_rd_ptr   <= {(SBT_BQ_PTR_W + 1) {1'b0}};
      sbt_bq_rd_plus  <= {{SBT_BQ_PTR_W{1'b0}}, 1'b1};
      take            <= 1'b0;
    end else if (clear) begin
      sbt_bq_wr_ptr   <= {(SBT_BQ_PTR_W + 1) {1'b0}};
      sbt_bq_seen_ptr <= {(SBT_BQ_PTR_W + 1) {1'b0}};
      sbt_bq_rd_ptr   <= {(SBT_BQ_PTR_W + 1) {1'b0}};
      sbt_bq_rd_plus  <= {{SBT_BQ_PTR_W{1'b0}}, 1'b1};
      take            <= 1'b0;
    end else begin
      sbt_bq_wr_ptr <= sbt_bq_wr_ptr + {{(SBT_BQ_PTR_W + 1 - SBT_BQ_PUSH_W) {1'b0}}, sbt_bq_push_q};
      sbt_bq_seen_ptr <= sbt_bq_wr_ptr;
      take <= sbt_bq_take;
      if (sbt_bq_take) begin
        sbt_bq_rd_ptr  <= sbt_bq_rd_plus;
        sbt_bq_rd_plus <= sbt_bq_rd_plus + 1'b1;
      end
    end
  end

  // WRITE ROTATION
  // Payload k of a push is stream payload wr_ptr + k, so bank b takes
  // payload (b - wr_ptr) mod 4, in two rotate steps.
  assign sbt_bq_wr_bank = sbt_bq_wr_ptr[BANK_SEL_W-1:0];
  assign sbt_bq_wr_row = sbt_bq_wr_ptr[SBT_BQ_PTR_W-1:BANK_SEL_W];
  assign sbt_bq_turn_one = sbt_bq_wr_bank[0] ?
      {sbt_bq_push_data_q[TURN_ONE_W-1:0], sbt_bq_push_data_q[PUSH_DATA_W-1:TURN_ONE_W]} :
      sbt_bq_push_data_q;
  assign sbt_bq_turn_two = sbt_bq_wr_bank[1] ?
      {sbt_bq_turn_one[TURN_TWO_W-1:0], sbt_bq_turn_one[PUSH_DATA_W-1:TURN_TWO_W]} :
      sbt_bq_turn_one;

  // READ SIDE
  // The payload after a valid head is read every cycle whether or not the
  // head is taken, so pop reaches only flops and never a macro pin. It sits
  // in the next bank, so the bank that holds the head keeps its output and
  // no copy of the head is needed.
  assign sbt_bq_rd_at = head_valid ? sbt_bq_rd_plus : sbt_bq_rd_ptr;
  assign sbt_bq_rd_bank = sbt_bq_rd_at[BANK_SEL_W-1:0];
  assign sbt_bq_rd_row = {{(ROW_W - BANK_ROW_W) {1'b0}}, sbt_bq_rd_at[SBT_BQ_PTR_W-1:BANK_SEL_W]};
  assign sbt_bq_rd_enable = sbt_bq_rd_at != sbt_bq_wr_ptr;

  // BANKS
  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < SBT_BQ_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK = bank;
      wire [BANK_SEL_W-1:0] offset;  // payload of the push that lands here
      wire [BANK_ROW_W-1:0] row;
      wire write;
      wire read;
      wire [STORE_W-1:0] wr_word;
      // The pad bits of the last word are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [STORE_W-1:0] rd_word;
      /* verilator lint_on UNUSEDSIGNAL */

      assign offset = BANK - sbt_bq_wr_bank;
      assign write = {1'b0, offset} < sbt_bq_push_q;
      // A bank below the first one written takes the next row. The last bank
      // never does, so its compare is constant.
      /* verilator lint_off CMPCONST */
      assign row = sbt_bq_wr_row + {{(BANK_ROW_W - 1) {1'b0}}, BANK < sbt_bq_wr_bank};
      /* verilator lint_on CMPCONST */
      assign read = sbt_bq_rd_enable && sbt_bq_rd_bank == BANK;
      assign wr_word = {{(STORE_W - SBT_BP_W) {1'b0}}, sbt_bq_turn_two[bank*SBT_BP_W+:SBT_BP_W]};
      assign sbt_bq_bank_payload[bank*SBT_BP_W+:SBT_BP_W] = rd_word[SBT_BP_W-1:0];

      for (word = 0; word < SBT_BP_WORDS; word = word + 1) begin : g_word
        sbt_ram_rf u_ram (
            .clk      (clk_core),
            .wr_enable(write),
            .wr_addr  ({{(ROW_W - BANK_ROW_W) {1'b0}}, row}),
            .wr_data  (wr_word[word*SBT_WORD_W+:SBT_WORD_W]),
            .rd_enable(read),
            .rd_addr  (sbt_bq_rd_row),
            .rd_data  (rd_word[word*SBT_WORD_W+:SBT_WORD_W])
        );
      end
    end
  endgenerate

  // HEAD
  always @(*) begin : p_head
    integer bank_index;
    head_payload = {SBT_BP_W{1'b0}};
    for (bank_index = 0; bank_index < SBT_BQ_BANKS; bank_index = bank_index + 1) begin
      if (sbt_bq_rd_ptr[BANK_SEL_W-1:0] == bank_index[BANK_SEL_W-1:0]) begin
        head_payload = sbt_bq_bank_payload[bank_index*SBT_BP_W+:SBT_BP_W];
      end
    end
  end

endmodule
