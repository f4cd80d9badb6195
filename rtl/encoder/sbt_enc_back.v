// Encoder back-end layout unit: both queues and the back end to the packer.

module sbt_enc_back (
    clk_core,
    rst_core_n,
    cfg_hart,
    cfg_data,
    hart_enable,
    fabric_reset,
    me_push,
    me_entry,
    bp_push,
    bp_data,
    evq_take,
    bq_take,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    dp_push,
    dp_data,
    dp_take,
    data_idle,
    back_idle
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  input wire hart_enable;
  input wire fabric_reset;
  input wire me_push;
  input wire [SBT_ME_W-1:0] me_entry;
  input wire [SBT_BQ_PUSH_W-1:0] bp_push;
  input wire [SBT_LANES*SBT_BP_W-1:0] bp_data;
  output wire evq_take;
  output wire bq_take;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  output wire fifo_wr_valid;
  output wire [SBT_WORD_W-1:0] fifo_wr_data;
  output wire fifo_wr_entry;
  input wire [SBT_DP_PUSH_W-1:0] dp_push;
  input wire [SBT_DP_LANES*SBT_DP_W-1:0] dp_data;
  output reg [SBT_DP_PUSH_W-1:0] dp_take;
  input wire data_idle;
  output wire back_idle;

  // QUEUES TO BACK END
  wire sbt_eb_evq_valid;
  wire [SBT_ME_W-1:0] sbt_eb_evq_entry;
  wire sbt_eb_evq_pop;
  wire sbt_eb_evq_empty;
  wire sbt_eb_bq_valid;
  wire [SBT_BP_W-1:0] sbt_eb_bq_payload;
  wire sbt_eb_bq_pop;
  wire sbt_eb_bq_empty;
  wire sbt_eb_core_idle;
  wire sbt_eb_be_idle;
  reg sbt_eb_clear_q;  // fabric reset, a cycle late
  reg sbt_eb_idle_q;

  // The queues take the fabric reset as it arrives, so they never accept a
  // push once the front end has refilled its credits, and their takes in
  // flight are dropped in the same cycle. The back end behind them clears a
  // cycle later from a flop, because the reset fans out to every stage.
  sbt_evq u_evq (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clear     (fabric_reset),
      .push      (me_push),
      .push_entry(me_entry),
      .pop       (sbt_eb_evq_pop),
      .head_valid(sbt_eb_evq_valid),
      .head_entry(sbt_eb_evq_entry),
      .take      (evq_take),
      .empty     (sbt_eb_evq_empty)
  );

  sbt_bq u_bq (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .clear       (fabric_reset),
      .push        (bp_push),
      .push_data   (bp_data),
      .pop         (sbt_eb_bq_pop),
      .head_valid  (sbt_eb_bq_valid),
      .head_payload(sbt_eb_bq_payload),
      .take        (bq_take),
      .empty       (sbt_eb_bq_empty)
  );

  // DATA PACKET QUEUE
  // Flops in four banks, entry n of the stream in bank n mod 4, so a push
  // writes each bank at most once and the three oldest entries sit in three
  // different banks. The data unit holds a credit for every entry, so a push
  // never finds the queue full.
  localparam LANES_W = SBT_DP_LANES * SBT_DP_W;
  localparam TURN_ONE_W = (SBT_BE_DP_BANKS - 1) * SBT_DP_W;
  localparam TURN_TWO_W = (SBT_BE_DP_BANKS - 2) * SBT_DP_W;

  reg [SBT_BE_DP_PTR_W-1:0] sbt_eb_dp_wr_ptr;
  reg [SBT_BE_DP_PTR_W-1:0] sbt_eb_dp_rd_ptr;
  reg [SBT_DP_CREDIT_W-1:0] sbt_eb_dp_count;
  wire [SBT_BE_DP_HEADS-1:0] sbt_eb_dp_valid;
  wire [SBT_BE_DP_HEADS*SBT_DP_W-1:0] sbt_eb_dp_head;
  wire [SBT_BE_DP_TAKE_W-1:0] sbt_eb_dp_pop;
  wire sbt_eb_dp_empty = sbt_eb_dp_count == {SBT_DP_CREDIT_W{1'b0}};
  wire [SBT_BE_DP_BANK_W-1:0] sbt_eb_dp_wr_bank = sbt_eb_dp_wr_ptr[SBT_BE_DP_BANK_W-1:0];
  wire [SBT_BE_DP_ROW_W-1:0] sbt_eb_dp_wr_row = sbt_eb_dp_wr_ptr[SBT_BE_DP_PTR_W-1:SBT_BE_DP_BANK_W];
  wire [SBT_BE_DP_BANK_W-1:0] sbt_eb_dp_rd_bank = sbt_eb_dp_rd_ptr[SBT_BE_DP_BANK_W-1:0];
  wire [SBT_BE_DP_ROW_W-1:0] sbt_eb_dp_rd_row = sbt_eb_dp_rd_ptr[SBT_BE_DP_PTR_W-1:SBT_BE_DP_BANK_W];
  wire [LANES_W-1:0] sbt_eb_dp_wr_one;
  wire [LANES_W-1:0] sbt_eb_dp_wr_two;
  wire [LANES_W-1:0] sbt_eb_dp_bank_entry;
  wire [LANES_W-1:0] sbt_eb_dp_rd_one;
  // The last lane after the turns is the entry behind the third head.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES_W-1:0] sbt_eb_dp_rd_two;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_eb_dp_wr_ptr <= {SBT_BE_DP_PTR_W{1'b0}};
      sbt_eb_dp_rd_ptr <= {SBT_BE_DP_PTR_W{1'b0}};
      sbt_eb_dp_count <= {SBT_DP_CREDIT_W{1'b0}};
      dp_take <= {SBT_DP_PUSH_W{1'b0}};
    end else if (fabric_reset) begin
      sbt_eb_dp_wr_ptr <= {SBT_BE_DP_PTR_W{1'b0}};
      sbt_eb_dp_rd_ptr <= {SBT_BE_DP_PTR_W{1'b0}};
      sbt_eb_dp_count <= {SBT_DP_CREDIT_W{1'b0}};
      dp_take <= {SBT_DP_PUSH_W{1'b0}};
    end else begin
      sbt_eb_dp_wr_ptr <= sbt_eb_dp_wr_ptr + {1'b0, dp_push};
      sbt_eb_dp_rd_ptr <= sbt_eb_dp_rd_ptr + {2'b00, sbt_eb_dp_pop};
      sbt_eb_dp_count <= sbt_eb_dp_count + {2'b00, dp_push} - {3'b000, sbt_eb_dp_pop};
      dp_take <= {1'b0, sbt_eb_dp_pop};
    end
  end

  // Write rotation
  // Lane k of a push is entry wr_ptr + k, so bank b takes lane
  // (b - wr_ptr) mod 4. The turns are selected by flops, so only the bank
  // enables see dp_push.
  assign sbt_eb_dp_wr_one = sbt_eb_dp_wr_bank[0] ?
      {dp_data[TURN_ONE_W-1:0], dp_data[LANES_W-1:TURN_ONE_W]} : dp_data;
  assign sbt_eb_dp_wr_two = sbt_eb_dp_wr_bank[1] ?
      {sbt_eb_dp_wr_one[TURN_TWO_W-1:0], sbt_eb_dp_wr_one[LANES_W-1:TURN_TWO_W]} : sbt_eb_dp_wr_one;

  // Banks
  // A bank below the first one written or read is a row further on.
  genvar bank;
  generate
    for (bank = 0; bank < SBT_BE_DP_BANKS; bank = bank + 1) begin : g_dp_bank
      localparam [SBT_BE_DP_BANK_W-1:0] BANK = bank;
      wire [SBT_BE_DP_BANK_W-1:0] offset;  // lane of the push that lands here
      wire write;
      wire [SBT_BE_DP_ROW_W-1:0] wr_row;
      wire [SBT_BE_DP_ROW_W-1:0] rd_row;
      reg [SBT_DP_W-1:0] entry[0:SBT_BE_DP_ROWS-1];

      assign offset = BANK - sbt_eb_dp_wr_bank;
      assign write = {1'b0, offset} < dp_push;
      // The last bank is never below another, so its compares are constant.
      /* verilator lint_off CMPCONST */
      assign wr_row = sbt_eb_dp_wr_row + {{(SBT_BE_DP_ROW_W - 1) {1'b0}}, BANK < sbt_eb_dp_wr_bank};
      assign rd_row = sbt_eb_dp_rd_row + {{(SBT_BE_DP_ROW_W - 1) {1'b0}}, BANK < sbt_eb_dp_rd_bank};
      /* verilator lint_on CMPCONST */

      always @(posedge clk_core) begin
        if (write) begin
          entry[wr_row] <= sbt_eb_dp_wr_two[bank*SBT_DP_W+:SBT_DP_W];
        end
      end

      assign sbt_eb_dp_bank_entry[bank*SBT_DP_W+:SBT_DP_W] = entry[rd_row];
    end
  endgenerate

  // Heads
  // Head e sits in bank (rd_ptr + e) mod 4, so the bank outputs turn back by
  // the read bank.
  assign sbt_eb_dp_rd_one = sbt_eb_dp_rd_bank[0] ?
      {sbt_eb_dp_bank_entry[SBT_DP_W-1:0], sbt_eb_dp_bank_entry[LANES_W-1:SBT_DP_W]} :
      sbt_eb_dp_bank_entry;
  assign sbt_eb_dp_rd_two = sbt_eb_dp_rd_bank[1] ?
      {sbt_eb_dp_rd_one[2*SBT_DP_W-1:0], sbt_eb_dp_rd_one[LANES_W-1:2*SBT_DP_W]} : sbt_eb_dp_rd_one;
  assign sbt_eb_dp_head = sbt_eb_dp_rd_two[SBT_BE_DP_HEADS*SBT_DP_W-1:0];

  genvar head;
  generate
    for (head = 0; head < SBT_BE_DP_HEADS; head = head + 1) begin : g_dp_head
      localparam [SBT_DP_CREDIT_W-1:0] HEAD = head;
      assign sbt_eb_dp_valid[head] = sbt_eb_dp_count > HEAD;
    end
  endgenerate

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_eb_clear_q <= 1'b0;
    end else begin
      sbt_eb_clear_q <= fabric_reset;
    end
  end

  sbt_backend u_backend (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart(cfg_hart),
      .cfg_data(cfg_data),
      .hart_enable(hart_enable),
      .fabric_reset(sbt_eb_clear_q),
      .evq_valid(sbt_eb_evq_valid),
      .evq_entry(sbt_eb_evq_entry),
      .evq_pop(sbt_eb_evq_pop),
      .bq_valid(sbt_eb_bq_valid),
      .bq_payload(sbt_eb_bq_payload),
      .bq_pop(sbt_eb_bq_pop),
      .fifo_free(fifo_free),
      .fifo_wr_valid(fifo_wr_valid),
      .fifo_wr_data(fifo_wr_data),
      .fifo_wr_entry(fifo_wr_entry),
      .dp_valid(sbt_eb_dp_valid),
      .dp_head(sbt_eb_dp_head),
      .dp_take(sbt_eb_dp_pop),
      .be_idle(sbt_eb_core_idle)
  );

  assign sbt_eb_be_idle = sbt_eb_core_idle && data_idle && sbt_eb_dp_empty;

  // IDLE
  // Registered, so it rises a cycle after the last word is written. It also
  // falls a cycle late, which is safe because the front end holds its own
  // idle low from admission until the take of every entry has returned. The
  // data unit drops data_idle the cycle after a data-queue write, so this
  // falls two cycles after that write, well ahead of the first data word.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_eb_idle_q <= 1'b1;
    end else begin
      sbt_eb_idle_q <= sbt_eb_evq_empty && sbt_eb_bq_empty && sbt_eb_be_idle;
    end
  end

  assign back_idle = sbt_eb_idle_q;

endmodule
