// Data queue in four banks of register-file macros, four writes and four reads a cycle.

module sbt_dq (
    clk_core,
    rst_core_n,
    clear,
    clear_port,
    push,
    push_data,
    take,
    head_count,
    head_data,
    take_count,
    empty
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_de_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = 6;
  localparam BANK_SEL_W = 2;
  localparam BANK_ROW_W = SBT_DQ_PTR_W - BANK_SEL_W;
  localparam STORE_W = SBT_DE_WORDS * SBT_WORD_W;
  localparam DATA_W = SBT_DQ_BANKS * SBT_DE_W;
  localparam TURN_ONE_W = (SBT_DQ_BANKS - 1) * SBT_DE_W;
  localparam TURN_TWO_W = (SBT_DQ_BANKS - 2) * SBT_DE_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire clear;  // fabric reset, registered
  input wire clear_port;  // fabric reset as it arrives, drops the push and the credit return
  input wire [SBT_DQ_PUSH_W-1:0] push;  // entries, 0 to 4
  input wire [DATA_W-1:0] push_data;
  input wire [SBT_DQ_PUSH_W-1:0] take;  // entries of the head window consumed this cycle
  output reg [SBT_DQ_PUSH_W-1:0] head_count;  // leading entries of the window that are present
  output reg [DATA_W-1:0] head_data;  // oldest entry in the low bits
  output reg [SBT_DQ_PUSH_W-1:0] take_count;  // credit return, a cycle after the take
  output wire empty;

  reg [SBT_DQ_PUSH_W-1:0] sbt_dq_push_q;
  reg [DATA_W-1:0] sbt_dq_push_data_q;
  reg [SBT_DQ_PTR_W:0] sbt_dq_wr_ptr;
  reg [SBT_DQ_PTR_W:0] sbt_dq_rd_ptr;
  // Occupancy, read by the data unit checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBT_DQ_PTR_W:0] sbt_dq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_SEL_W-1:0] sbt_dq_wr_bank;
  wire [BANK_SEL_W-1:0] sbt_dq_rd_bank;
  wire [DATA_W-1:0] sbt_dq_turn_one;
  wire [DATA_W-1:0] sbt_dq_turn_two;
  wire [SBT_DQ_BANKS-1:0] sbt_dq_present;  // bank head register holds an entry
  wire [SBT_DQ_BANKS*SBT_DE_W-1:0] sbt_dq_bank_head;
  wire [SBT_DQ_BANKS-1:0] sbt_dq_bank_busy;

  // WRITE REGISTER
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dq_push_q <= {SBT_DQ_PUSH_W{1'b0}};
    end else if (clear_port) begin
      sbt_dq_push_q <= {SBT_DQ_PUSH_W{1'b0}};
    end else begin
      sbt_dq_push_q <= push;
    end
  end

  always @(posedge clk_core) begin
    sbt_dq_push_data_q <= push_data;
  end

  // POINTERS
  assign sbt_dq_count = sbt_dq_wr_ptr - sbt_dq_rd_ptr;
  assign empty = sbt_dq_wr_ptr == sbt_dq_rd_ptr && sbt_dq_push_q == {SBT_DQ_PUSH_W{1'b0}} &&
      sbt_dq_bank_busy == {SBT_DQ_BANKS{1'b0}};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_dq_wr_ptr <= {(SBT_DQ_PTR_W + 1) {1'b0}};
      sbt_dq_rd_ptr <= {(SBT_DQ_PTR_W + 1) {1'b0}};
    end else if (clear) begin
      sbt_dq_wr_ptr <= {(SBT_DQ_PTR_W + 1) {1'b0}};
      sbt_dq_rd_ptr <= {(SBT_DQ_PTR_W + 1) {1'b0}};
    end else begin
      sbt_dq_wr_ptr <= sbt_dq_wr_ptr + {{(SBT_DQ_PTR_W + 1 - SBT_DQ_PUSH_W) {1'b0}}, sbt_dq_push_q};
      sbt_dq_rd_ptr <= sbt_dq_rd_ptr + {{(SBT_DQ_PTR_W + 1 - SBT_DQ_PUSH_W) {1'b0}}, take};
    end
  end

  // CREDIT RETURN
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      take_count <= {SBT_DQ_PUSH_W{1'b0}};
    end else if (clear || clear_port) begin
      take_count <= {SBT_DQ_PUSH_W{1'b0}};
    end else begin
      take_count <= take;
    end
  end

  // WRITE ROTATION
  // Entry k of a push is stream entry wr_ptr + k, so bank b takes entry
  // (b - wr_ptr) mod 4, in two rotate steps.
  assign sbt_dq_wr_bank = sbt_dq_wr_ptr[BANK_SEL_W-1:0];
  assign sbt_dq_turn_one = sbt_dq_wr_bank[0] ?
      {sbt_dq_push_data_q[TURN_ONE_W-1:0], sbt_dq_push_data_q[DATA_W-1:TURN_ONE_W]} :
      sbt_dq_push_data_q;
  assign sbt_dq_turn_two = sbt_dq_wr_bank[1] ?
      {sbt_dq_turn_one[TURN_TWO_W-1:0], sbt_dq_turn_one[DATA_W-1:TURN_TWO_W]} :
      sbt_dq_turn_one;

  // BANKS
  // The read register of each bank's macros holds the bank's head, so a
  // pop issues the next read at once. A row is read no earlier than two
  // cycles after its write, which keeps the latency that the back end's
  // idle margin counts on.
  assign sbt_dq_rd_bank = sbt_dq_rd_ptr[BANK_SEL_W-1:0];

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < SBT_DQ_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK = bank;
      wire [BANK_SEL_W-1:0] wr_offset;
      wire [BANK_SEL_W-1:0] rd_offset;  // window position of the bank's head
      wire write;
      wire issue;
      wire pop;
      wire [STORE_W-1:0] wr_word;
      // The pad bits of the second word are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [STORE_W-1:0] rd_word;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [SBT_DQ_ROW_CNT_W-1:0] wr_row;
      reg [SBT_DQ_ROW_CNT_W-1:0] wr_row_seen;  // rows written at least two edges ago
      reg [SBT_DQ_ROW_CNT_W-1:0] rd_row;  // next row to read
      reg head_valid;

      assign wr_offset = BANK - sbt_dq_wr_bank;
      assign rd_offset = BANK - sbt_dq_rd_bank;
      assign write = {1'b0, wr_offset} < sbt_dq_push_q;
      assign pop = {1'b0, rd_offset} < take;
      assign issue = wr_row_seen != rd_row && (!head_valid || pop);
      assign wr_word = {{(STORE_W - SBT_DE_W) {1'b0}}, sbt_dq_turn_two[bank*SBT_DE_W+:SBT_DE_W]};
      assign sbt_dq_present[bank] = head_valid;
      assign sbt_dq_bank_head[bank*SBT_DE_W+:SBT_DE_W] = rd_word[SBT_DE_W-1:0];
      assign sbt_dq_bank_busy[bank] = head_valid;

      for (word = 0; word < SBT_DE_WORDS; word = word + 1) begin : g_word
        sbt_ram_rf u_ram (
            .clk      (clk_core),
            .wr_enable(write),
            .wr_addr  ({{(ROW_W - BANK_ROW_W) {1'b0}}, wr_row[BANK_ROW_W-1:0]}),
            .wr_data  (wr_word[word*SBT_WORD_W+:SBT_WORD_W]),
            .rd_enable(issue),
            .rd_addr  ({{(ROW_W - BANK_ROW_W) {1'b0}}, rd_row[BANK_ROW_W-1:0]}),
            .rd_data  (rd_word[word*SBT_WORD_W+:SBT_WORD_W])
        );
      end

      always @(posedge clk_core or negedge rst_core_n) begin
        if (!rst_core_n) begin
          wr_row <= {SBT_DQ_ROW_CNT_W{1'b0}};
          wr_row_seen <= {SBT_DQ_ROW_CNT_W{1'b0}};
          rd_row <= {SBT_DQ_ROW_CNT_W{1'b0}};
          head_valid <= 1'b0;
        end else if (clear) begin
          wr_row <= {SBT_DQ_ROW_CNT_W{1'b0}};
          wr_row_seen <= {SBT_DQ_ROW_CNT_W{1'b0}};
          rd_row <= {SBT_DQ_ROW_CNT_W{1'b0}};
          head_valid <= 1'b0;
        end else begin
          wr_row <= wr_row + {{(SBT_DQ_ROW_CNT_W - 1) {1'b0}}, write};
          wr_row_seen <= wr_row;
          rd_row <= rd_row + {{(SBT_DQ_ROW_CNT_W - 1) {1'b0}}, issue};
          if (issue) begin
            head_valid <= 1'b1;
          end else if (pop) begin
            head_valid <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // HEAD WINDOW
  always @(*) begin : p_window
    integer position;
    integer source;
    reg [BANK_SEL_W-1:0] start;
    reg open;
    head_count = {SBT_DQ_PUSH_W{1'b0}};
    head_data = {DATA_W{1'b0}};
    open = 1'b1;
    for (position = 0; position < SBT_DQ_BANKS; position = position + 1) begin
      start = sbt_dq_rd_bank + position[BANK_SEL_W-1:0];
      for (source = 0; source < SBT_DQ_BANKS; source = source + 1) begin
        head_data[position*SBT_DE_W+:SBT_DE_W] = head_data[position*SBT_DE_W+:SBT_DE_W] |
            ({SBT_DE_W{start == source[BANK_SEL_W-1:0]}} & sbt_dq_bank_head[source*SBT_DE_W+:SBT_DE_W]);
      end
      open = open && sbt_dq_present[start];
      if (open) begin
        head_count = head_count + 1'b1;
      end
    end
  end

endmodule
