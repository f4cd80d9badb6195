// On-chip trace buffer in one-port RAM macros, with an APB read window.

module sbt_sram_sink (
    clk_fabric,
    rst_fabric_n,
    sink_start,
    sink_select,
    sink_wrap,
    seg_valid,
    seg_ready,
    seg_data,
    seg_last,
    sink_full,
    sink_wrapped,
    sink_wptr,
    win_req,
    win_addr,
    win_ack,
    win_data
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter BUF_BYTES = 65536;

  localparam BANKS = BUF_BYTES / SBT_FAB_RAM_BYTES;
  localparam FRAME_ADDR_W = $clog2(BUF_BYTES) - SBT_FAB_FRAME_SHIFT;
  localparam BANK_W = FRAME_ADDR_W - SBT_FAB_RAM_ROW_W;
  localparam SEG_W = $clog2(BUF_BYTES) - SBT_FAB_SEG_SHIFT;
  localparam SLOT_W = FRAME_ADDR_W - SEG_W;
  localparam [SEG_W:0] SEGMENTS = 1 << SEG_W;
  localparam WORD_SEL_W = 2;
  localparam WIN_ADDR_W = FRAME_ADDR_W + SBT_FAB_FRAME_SHIFT;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] WIN_IDLE = 2'd0;
  localparam [STATE_W-1:0] WIN_READ = 2'd1;
  localparam [STATE_W-1:0] WIN_CAPTURE = 2'd2;
  localparam [STATE_W-1:0] WIN_ACK = 2'd3;

  input wire clk_fabric;
  input wire rst_fabric_n;
  input wire sink_start;  // session start, one cycle
  input wire sink_select;  // this sink takes the session
  input wire sink_wrap;
  input wire seg_valid;
  output reg seg_ready;
  input wire [SBT_FRAME_W-1:0] seg_data;
  input wire seg_last;
  output reg sink_full;
  output reg sink_wrapped;
  output wire [SBT_FAB_OFFSET_W-1:0] sink_wptr;
  input wire win_req;  // held until win_ack
  input wire [WIN_ADDR_W-1:WORD_SEL_W] win_addr;  // byte offset
  output reg win_ack;
  output reg [SBT_FAB_APB_DATA_W-1:0] win_data;

  reg  [     FRAME_ADDR_W-1:0] sbt_sink_frame_ptr;
  reg  [              SEG_W:0] sbt_sink_wptr_seg;
  reg  [          STATE_W-1:0] sbt_sink_win_state;
  reg  [           BANK_W-1:0] sbt_sink_win_bank_s2;
  reg  [       WORD_SEL_W-1:0] sbt_sink_win_word_s2;
  wire                         sbt_sink_write;
  wire                         sbt_sink_read;
  wire [              SEG_W:0] sbt_sink_next_seg;
  wire [     FRAME_ADDR_W-1:0] sbt_sink_win_frame;
  wire [           BANK_W-1:0] sbt_sink_bank;
  wire [SBT_FAB_RAM_ROW_W-1:0] sbt_sink_row;
  wire [SBT_FRAME_W*BANKS-1:0] sbt_sink_rdata;
  wire [      SBT_FRAME_W-1:0] sbt_sink_rdata_bank;

  // WRITE PATH
  assign sbt_sink_write = seg_valid & seg_ready & sink_select & ~sink_full;
  assign sbt_sink_next_seg = {1'b0, sbt_sink_frame_ptr[FRAME_ADDR_W-1:SLOT_W]} + 1'b1;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_sink_frame_ptr <= {FRAME_ADDR_W{1'b0}};
      sbt_sink_wptr_seg  <= {(SEG_W + 1) {1'b0}};
      sink_full          <= 1'b0;
      sink_wrapped       <= 1'b0;
    end else if (sink_start) begin
      sbt_sink_frame_ptr <= {FRAME_ADDR_W{1'b0}};
      sbt_sink_wptr_seg  <= {(SEG_W + 1) {1'b0}};
      sink_full          <= 1'b0;
      sink_wrapped       <= 1'b0;
    end else if (sbt_sink_write) begin
      sbt_sink_frame_ptr <= sbt_sink_frame_ptr + 1'b1;
      if (seg_last) begin
        if (sbt_sink_next_seg != SEGMENTS) begin
          sbt_sink_wptr_seg <= sbt_sink_next_seg;
        end else if (sink_wrap) begin
          sbt_sink_wptr_seg <= {(SEG_W + 1) {1'b0}};
          sink_wrapped      <= 1'b1;
        end else begin
          sbt_sink_wptr_seg <= sbt_sink_next_seg;
          sink_full         <= 1'b1;
        end
      end
    end
  end

  assign sink_wptr = {
    {(SBT_FAB_OFFSET_W - SEG_W - 1 - SBT_FAB_SEG_SHIFT) {1'b0}},
    sbt_sink_wptr_seg,
    {SBT_FAB_SEG_SHIFT{1'b0}}
  };

  // WINDOW READ
  // A read holds off the funnel for the one cycle in which it takes the
  // port, so the APB wait is three cycles at most.
  assign sbt_sink_win_frame = win_addr[SBT_FAB_FRAME_SHIFT+:FRAME_ADDR_W];
  assign sbt_sink_read = (sbt_sink_win_state == WIN_READ);

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_sink_win_state <= WIN_IDLE;
      seg_ready          <= 1'b0;
      win_ack            <= 1'b0;
    end else begin
      seg_ready <= ~((sbt_sink_win_state == WIN_IDLE) & win_req);
      win_ack   <= (sbt_sink_win_state == WIN_CAPTURE);
      case (sbt_sink_win_state)
        WIN_IDLE: begin
          if (win_req) begin
            sbt_sink_win_state <= WIN_READ;
          end
        end
        WIN_READ: sbt_sink_win_state <= WIN_CAPTURE;
        WIN_CAPTURE: sbt_sink_win_state <= WIN_ACK;
        default: sbt_sink_win_state <= WIN_IDLE;
      endcase
    end
  end

  always @(posedge clk_fabric) begin
    if (sbt_sink_read) begin
      sbt_sink_win_bank_s2 <= sbt_sink_win_frame[FRAME_ADDR_W-1:SBT_FAB_RAM_ROW_W];
      sbt_sink_win_word_s2 <= win_addr[SBT_FAB_FRAME_SHIFT-1:WORD_SEL_W];
    end
    if (sbt_sink_win_state == WIN_CAPTURE) begin
      win_data <= sbt_sink_rdata_bank[sbt_sink_win_word_s2*SBT_FAB_APB_DATA_W+:SBT_FAB_APB_DATA_W];
    end
  end

  // MACROS
  assign sbt_sink_bank = sbt_sink_read ? sbt_sink_win_frame[FRAME_ADDR_W-1:SBT_FAB_RAM_ROW_W] :
      sbt_sink_frame_ptr[FRAME_ADDR_W-1:SBT_FAB_RAM_ROW_W];
  assign sbt_sink_row = sbt_sink_read ? sbt_sink_win_frame[SBT_FAB_RAM_ROW_W-1:0] :
      sbt_sink_frame_ptr[SBT_FAB_RAM_ROW_W-1:0];
  assign sbt_sink_rdata_bank = sbt_sink_rdata[sbt_sink_win_bank_s2*SBT_FRAME_W+:SBT_FRAME_W];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = bank;
      sbt_ram_1p u_ram (
          .clk       (clk_fabric),
          .ram_enable((sbt_sink_write | sbt_sink_read) & (sbt_sink_bank == BANK_ID)),
          .ram_write (sbt_sink_write),
          .ram_addr  (sbt_sink_row),
          .ram_wdata (seg_data),
          .ram_rdata (sbt_sink_rdata[bank*SBT_FRAME_W+:SBT_FRAME_W])
      );
    end
  endgenerate

endmodule
