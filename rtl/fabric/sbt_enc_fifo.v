// Encoder FIFO of one hart, written on clk_core and read on clk_fabric.

module sbt_enc_fifo (
    clk_core,
    rst_core_n,
    hart_enable,
    fabric_reset,
    fifo_free,
    fifo_wr_valid,
    fifo_wr_data,
    fifo_wr_entry,
    enc_idle,
    enc_idle_front,
    back_idle,
    ovf_count_gray,
    clk_fabric,
    rst_fabric_n,
    fifo_enable,
    fifo_done,
    frame_valid,
    frame_ready,
    frame_data,
    frame_entry,
    ovf_count
);

  // Shared include files declare more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_fab_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter ADDR_W = SBT_FIFO_PTR_W;
  parameter OVF_W = SBT_FAB_OVF_COUNT_W;  // narrower only for the proof

  localparam PTR_W = ADDR_W + 1;  // words and the wrap bit
  localparam FRAME_PTR_W = ADDR_W;  // frames and the wrap bit
  localparam FLAGS = 1 << (ADDR_W - 1);
  localparam [PTR_W-1:0] DEPTH = 1 << ADDR_W;
  localparam BANK_ADDR_W = ADDR_W - 1;
  localparam RAM_ADDR_W = SBT_FIFO_PTR_W - 1;

  // CORE SIDE
  input wire clk_core;
  input wire rst_core_n;
  output wire hart_enable;
  output wire fabric_reset;
  output wire [SBT_FAB_FREE_W-1:0] fifo_free;
  input wire fifo_wr_valid;
  input wire [SBT_WORD_W-1:0] fifo_wr_data;
  input wire fifo_wr_entry;
  input wire enc_idle;
  input wire enc_idle_front;  // queued entries not counted
  input wire back_idle;
  input wire [OVF_W-1:0] ovf_count_gray;

  // FABRIC SIDE
  input wire clk_fabric;
  input wire rst_fabric_n;
  input wire fifo_enable;  // CTRL.EN and the HART_EN bit
  output wire fifo_done;  // stopped, with nothing left in this hart's path
  output wire frame_valid;
  input wire frame_ready;
  output wire [SBT_FRAME_W-1:0] frame_data;
  output wire frame_entry;
  output reg [OVF_W-1:0] ovf_count;

  wire                       sbt_fifo_wr_up;
  wire                       sbt_fifo_wr_seen;
  wire                       sbt_fifo_wr_peer_up;
  wire                       sbt_fifo_wr_active;
  wire                       sbt_fifo_wr_enable_sync;
  wire                       sbt_fifo_wr_enable;
  wire [    FRAME_PTR_W-1:0] sbt_fifo_wr_rd_gray;
  wire [    FRAME_PTR_W-1:0] sbt_fifo_wr_rd_frame;
  reg  [          PTR_W-1:0] sbt_fifo_wr_rd_ptr;
  reg  [          PTR_W-1:0] sbt_fifo_wr_ptr;
  reg  [          PTR_W-1:0] sbt_fifo_wr_gray;
  reg  [ SBT_FAB_FREE_W-1:0] sbt_fifo_wr_free;
  reg  [          FLAGS-1:0] sbt_fifo_entry_flags;
  reg  [SBT_FAB_DRAIN_W-1:0] sbt_fifo_wr_drain_count;
  reg                        sbt_fifo_wr_busy;
  reg                        sbt_fifo_wr_ack;
  reg                        sbt_fifo_wr_back_idle;  // back_idle a cycle late
  wire                       sbt_fifo_wr_open;
  wire                       sbt_fifo_wr_store;
  wire                       sbt_fifo_wr_store_even;
  wire                       sbt_fifo_wr_store_odd;
  wire                       sbt_fifo_wr_accept;
  wire                       sbt_fifo_wr_stopped;
  wire                       sbt_fifo_wr_idle;
  wire                       sbt_fifo_wr_drained;
  wire [          PTR_W-1:0] sbt_fifo_wr_rd_bin;
  wire [          PTR_W-1:0] sbt_fifo_rd_wr_bin;
  wire [    FRAME_PTR_W-1:0] sbt_fifo_rd_next;
  wire [          OVF_W-1:0] sbt_fifo_rd_ovf_bin;
  wire [          PTR_W-1:0] sbt_fifo_wr_free_words;
  reg  [          PTR_W-1:0] sbt_fifo_wr_ptr_plus1;
  reg  [          PTR_W-1:0] sbt_fifo_wr_gray_plus1;
  wire [          PTR_W-1:0] sbt_fifo_wr_ptr_plus2;
  wire [          PTR_W-1:0] sbt_fifo_wr_gray_plus2;
  wire [          PTR_W-1:0] sbt_fifo_wr_room;
  wire [          PTR_W-1:0] sbt_fifo_wr_room_zero;
  reg  [          PTR_W-1:0] sbt_fifo_wr_room_less0;  // from the pointer of the cycle before
  reg  [          PTR_W-1:0] sbt_fifo_wr_room_less1;
  reg  [          PTR_W-1:0] sbt_fifo_wr_room_less2;
  reg  [          PTR_W-1:0] sbt_fifo_wr_room_clear;  // from a pointer of zero
  reg  [          PTR_W-1:0] sbt_fifo_wr_room_clear_less1;
  reg                        sbt_fifo_wr_wrote;  // that pointer took a write
  reg                        sbt_fifo_wr_cleared;  // or was cleared
  // Both free count candidates are kept as nets, because otherwise
  // synthesis folds the peer-up clear and the registered selects into the
  // write valid's select, and that path misses the 250 ps margin.
  (* keep *)
  reg  [          PTR_W-1:0] sbt_fifo_wr_free_hold;
  (* keep *)
  reg  [          PTR_W-1:0] sbt_fifo_wr_free_step;
  wire [ SBT_FAB_FREE_W-1:0] sbt_fifo_wr_free_next;
  wire [     RAM_ADDR_W-1:0] sbt_fifo_wr_addr;
  wire [     RAM_ADDR_W-1:0] sbt_fifo_rd_addr;

  wire                       sbt_fifo_rd_up;
  wire                       sbt_fifo_rd_seen;
  wire                       sbt_fifo_rd_peer_up;
  wire                       sbt_fifo_rd_active;
  wire                       sbt_fifo_rd_busy;
  wire                       sbt_fifo_rd_ack;
  wire [          PTR_W-1:0] sbt_fifo_rd_wr_gray;
  wire [          OVF_W-1:0] sbt_fifo_rd_ovf_gray;
  reg  [          OVF_W-1:0] sbt_fifo_rd_ovf_gray_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [          PTR_W-1:0] sbt_fifo_rd_wr_ptr;  // words, of which only whole frames are read
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [    FRAME_PTR_W-1:0] sbt_fifo_rd_ptr;
  reg  [    FRAME_PTR_W-1:0] sbt_fifo_rd_gray;
  reg                        sbt_fifo_rd_en_req;
  reg                        sbt_fifo_rd_valid_s1;  // frame held at the macro outputs
  reg                        sbt_fifo_rd_entry_s1;
  reg  [                1:0] sbt_fifo_stage_count;
  reg  [    SBT_FRAME_W-1:0] sbt_fifo_stage_head;
  reg                        sbt_fifo_stage_head_entry;
  reg  [    SBT_FRAME_W-1:0] sbt_fifo_stage_next;
  reg                        sbt_fifo_stage_next_entry;
  wire [     SBT_WORD_W-1:0] sbt_fifo_rd_low_s1;
  wire [     SBT_WORD_W-1:0] sbt_fifo_rd_high_s1;
  wire                       sbt_fifo_rd_frame_written;
  wire                       sbt_fifo_rd_issue;
  wire                       sbt_fifo_stage_push;
  wire                       sbt_fifo_stage_pop;
  wire                       sbt_fifo_stage_to_head;
  wire                       sbt_fifo_stage_to_next;
  wire [    SBT_FRAME_W-1:0] sbt_fifo_stage_frame;

  // RESET HANDSHAKE
  sbt_reset_bridge u_wr_bridge (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .peer_up       (sbt_fifo_rd_up),
      .peer_seen     (sbt_fifo_rd_seen),
      .bridge_up     (sbt_fifo_wr_up),
      .bridge_seen   (sbt_fifo_wr_seen),
      .bridge_peer_up(sbt_fifo_wr_peer_up),
      .bridge_active (sbt_fifo_wr_active)
  );

  sbt_reset_bridge u_rd_bridge (
      .clk           (clk_fabric),
      .rst_n         (rst_fabric_n),
      .peer_up       (sbt_fifo_wr_up),
      .peer_seen     (sbt_fifo_wr_seen),
      .bridge_up     (sbt_fifo_rd_up),
      .bridge_seen   (sbt_fifo_rd_seen),
      .bridge_peer_up(sbt_fifo_rd_peer_up),
      .bridge_active (sbt_fifo_rd_active)
  );

  assign fabric_reset = ~sbt_fifo_wr_peer_up;

  // STORAGE
  // Two banks by word parity, so the read side takes both words of a frame
  // in one fabric cycle while the write side fills one word a core cycle. A
  // shallower FIFO (ADDR_W below the macros') is only built for the proof.
  generate
    if (ADDR_W < SBT_FIFO_PTR_W) begin : g_short
      assign sbt_fifo_wr_addr = {{(RAM_ADDR_W - BANK_ADDR_W) {1'b0}}, sbt_fifo_wr_ptr[ADDR_W-1:1]};
      assign sbt_fifo_rd_addr = {
        {(RAM_ADDR_W - BANK_ADDR_W) {1'b0}}, sbt_fifo_rd_ptr[BANK_ADDR_W-1:0]
      };
    end else begin : g_full
      assign sbt_fifo_wr_addr = sbt_fifo_wr_ptr[ADDR_W-1:1];
      assign sbt_fifo_rd_addr = sbt_fifo_rd_ptr[BANK_ADDR_W-1:0];
    end
    if (PTR_W < SBT_FAB_FREE_W) begin : g_free_pad
      assign sbt_fifo_wr_free_next = {{(SBT_FAB_FREE_W - PTR_W) {1'b0}}, sbt_fifo_wr_free_words};
    end else begin : g_free_fit
      assign sbt_fifo_wr_free_next = sbt_fifo_wr_free_words;
    end
  endgenerate

  assign sbt_fifo_wr_store_even = sbt_fifo_wr_store & ~sbt_fifo_wr_ptr[0];
  assign sbt_fifo_wr_store_odd  = sbt_fifo_wr_store & sbt_fifo_wr_ptr[0];

  sbt_ram_2c u_ram_even (
      .wr_clk   (clk_core),
      .wr_enable(sbt_fifo_wr_store_even),
      .wr_addr  (sbt_fifo_wr_addr),
      .wr_data  (fifo_wr_data),
      .rd_clk   (clk_fabric),
      .rd_enable(sbt_fifo_rd_issue),
      .rd_addr  (sbt_fifo_rd_addr),
      .rd_data  (sbt_fifo_rd_low_s1)
  );

  sbt_ram_2c u_ram_odd (
      .wr_clk   (clk_core),
      .wr_enable(sbt_fifo_wr_store_odd),
      .wr_addr  (sbt_fifo_wr_addr),
      .wr_data  (fifo_wr_data),
      .rd_clk   (clk_fabric),
      .rd_enable(sbt_fifo_rd_issue),
      .rd_addr  (sbt_fifo_rd_addr),
      .rd_data  (sbt_fifo_rd_high_s1)
  );

  // ENABLE TO THE ENCODER
  sbt_sync_cell u_enable_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (sbt_fifo_rd_en_req),
      .q    (sbt_fifo_wr_enable_sync)
  );

  // The encoder only sees the enable once both sides are up, because a
  // request synchronized before the fabric noticed a core reset is stale.
  assign sbt_fifo_wr_enable = sbt_fifo_wr_enable_sync & sbt_fifo_wr_active;
  assign hart_enable = sbt_fifo_wr_enable;

  // CORE DRAIN STATE
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fifo_wr_drain_count <= SBT_FAB_DRAIN_SETTLE;
    end else if (sbt_fifo_wr_enable) begin
      sbt_fifo_wr_drain_count <= {SBT_FAB_DRAIN_W{1'b0}};
    end else if (sbt_fifo_wr_drain_count != SBT_FAB_DRAIN_SETTLE) begin
      sbt_fifo_wr_drain_count <= sbt_fifo_wr_drain_count + 1'b1;
    end
  end

  // The encoder has stopped once its enable is low, the settle count has
  // run and its front end is idle, which it is only after its stop marker.
  // It has drained once its queues and back end are idle too and the
  // fabric has read every word of the FIFO.
  assign sbt_fifo_wr_stopped = (sbt_fifo_wr_drain_count == SBT_FAB_DRAIN_SETTLE) & enc_idle_front;
  assign sbt_fifo_wr_idle = (sbt_fifo_wr_drain_count == SBT_FAB_DRAIN_SETTLE) & enc_idle;
  assign sbt_fifo_wr_drained = sbt_fifo_wr_idle & (sbt_fifo_wr_ptr == sbt_fifo_wr_rd_ptr);

  // Two flags cross to the fabric side. The acknowledge paces the enable
  // handshake, and a new enable only waits for the encoder to stop, so
  // entries of the session before can still be in its queues and words in
  // the FIFO when it starts again. The busy flag tells the fabric side that
  // the hart has drained.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fifo_wr_busy <= 1'b0;
      sbt_fifo_wr_ack  <= 1'b0;
    end else begin
      sbt_fifo_wr_busy <= sbt_fifo_wr_enable | ~sbt_fifo_wr_drained;
      sbt_fifo_wr_ack  <= sbt_fifo_wr_enable | ~sbt_fifo_wr_stopped;
    end
  end

  // GRAY DECODE
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < PTR_W; bit_index = bit_index + 1) begin : g_ptr_bin
      assign sbt_fifo_rd_wr_bin[bit_index] = ^sbt_fifo_rd_wr_gray[PTR_W-1:bit_index];
    end
    for (bit_index = 0; bit_index < FRAME_PTR_W; bit_index = bit_index + 1) begin : g_frame_bin
      assign sbt_fifo_wr_rd_frame[bit_index] = ^sbt_fifo_wr_rd_gray[FRAME_PTR_W-1:bit_index];
    end
    for (bit_index = 0; bit_index < OVF_W; bit_index = bit_index + 1) begin : g_ovf_bin
      assign sbt_fifo_rd_ovf_bin[bit_index] = ^sbt_fifo_rd_ovf_gray_s3[OVF_W-1:bit_index];
    end
  endgenerate

  // WRITE POINTER
  // The read pointer only moves by whole frames, so it crosses as a gray
  // count of frames. A gray count of words would change two bits a step.
  sbt_sync_cell #(
      .WIDTH(FRAME_PTR_W)
  ) u_rd_ptr_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (sbt_fifo_rd_gray),
      .q    (sbt_fifo_wr_rd_gray)
  );

  assign sbt_fifo_wr_rd_bin = {sbt_fifo_wr_rd_frame, 1'b0};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fifo_wr_rd_ptr <= {PTR_W{1'b0}};
    end else begin
      sbt_fifo_wr_rd_ptr <= sbt_fifo_wr_rd_bin;
    end
  end

  // The write valid arrives late from the other layout unit, so both
  // outcomes of a write are held in flops a cycle ahead and the valid only
  // selects between them. Two free counts subtracted in the same cycle are
  // not enough, because synthesis merges the subtractions behind the select
  // and the valid lands in their carry chain.
  assign sbt_fifo_wr_open = sbt_fifo_wr_active & (sbt_fifo_wr_free != {SBT_FAB_FREE_W{1'b0}});
  assign sbt_fifo_wr_accept = sbt_fifo_wr_open & fifo_wr_valid;
  assign sbt_fifo_wr_ptr_plus2 = sbt_fifo_wr_ptr_plus1 + {{(PTR_W - 1) {1'b0}}, 1'b1};
  assign sbt_fifo_wr_gray_plus2 = sbt_fifo_wr_ptr_plus2 ^ (sbt_fifo_wr_ptr_plus2 >> 1);

  // FREE COUNT CANDIDATES
  // The room is counted from this cycle's pointer, before its write is
  // known, for zero, one and two more words. In the next cycle the
  // registered accept picks the pair that starts at the pointer it left,
  // or, after a clear, the pair counted from a pointer of zero.
  assign sbt_fifo_wr_room = DEPTH - (sbt_fifo_wr_ptr - sbt_fifo_wr_rd_bin);
  assign sbt_fifo_wr_room_zero = DEPTH + sbt_fifo_wr_rd_bin;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fifo_wr_room_less0       <= DEPTH;
      sbt_fifo_wr_room_less1       <= DEPTH - 1'b1;
      sbt_fifo_wr_room_less2       <= DEPTH - {{(PTR_W - 2) {1'b0}}, 2'd2};
      sbt_fifo_wr_room_clear       <= DEPTH;
      sbt_fifo_wr_room_clear_less1 <= DEPTH - 1'b1;
      sbt_fifo_wr_wrote            <= 1'b0;
      sbt_fifo_wr_cleared          <= 1'b1;
    end else begin
      sbt_fifo_wr_room_less0       <= sbt_fifo_wr_room;
      sbt_fifo_wr_room_less1       <= sbt_fifo_wr_room - 1'b1;
      sbt_fifo_wr_room_less2       <= sbt_fifo_wr_room - {{(PTR_W - 2) {1'b0}}, 2'd2};
      sbt_fifo_wr_room_clear       <= sbt_fifo_wr_room_zero;
      sbt_fifo_wr_room_clear_less1 <= sbt_fifo_wr_room_zero - 1'b1;
      sbt_fifo_wr_wrote            <= sbt_fifo_wr_accept;
      sbt_fifo_wr_cleared          <= ~sbt_fifo_wr_peer_up;
    end
  end

  always @(*) begin
    if (sbt_fifo_wr_cleared) begin
      sbt_fifo_wr_free_hold = sbt_fifo_wr_room_clear;
      sbt_fifo_wr_free_step = sbt_fifo_wr_room_clear_less1;
    end else if (sbt_fifo_wr_wrote) begin
      sbt_fifo_wr_free_hold = sbt_fifo_wr_room_less1;
      sbt_fifo_wr_free_step = sbt_fifo_wr_room_less2;
    end else begin
      sbt_fifo_wr_free_hold = sbt_fifo_wr_room_less0;
      sbt_fifo_wr_free_step = sbt_fifo_wr_room_less1;
    end
  end

  assign sbt_fifo_wr_free_words = sbt_fifo_wr_accept ? sbt_fifo_wr_free_step : sbt_fifo_wr_free_hold;

  // The free count takes this cycle's write into account, so the encoder can
  // write on every cycle it reads non-zero.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fifo_wr_ptr  <= {PTR_W{1'b0}};
      sbt_fifo_wr_gray <= {PTR_W{1'b0}};
      sbt_fifo_wr_free <= {SBT_FAB_FREE_W{1'b0}};
    end else if (!sbt_fifo_wr_peer_up) begin
      sbt_fifo_wr_ptr  <= {PTR_W{1'b0}};
      sbt_fifo_wr_gray <= {PTR_W{1'b0}};
      sbt_fifo_wr_free <= {SBT_FAB_FREE_W{1'b0}};
    end else begin
      if (sbt_fifo_wr_accept) begin
        sbt_fifo_wr_ptr  <= sbt_fifo_wr_ptr_plus1;
        sbt_fifo_wr_gray <= sbt_fifo_wr_gray_plus1;
      end
      sbt_fifo_wr_free <= sbt_fifo_wr_free_next;
    end
  end

  // The next pointer and its gray code are cleared a cycle after the
  // pointer, on sbt_fifo_wr_seen, to keep load off the peer-up net, which
  // also gates the boundary outputs. Nothing is accepted while it is low.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fifo_wr_ptr_plus1  <= {{(PTR_W - 1) {1'b0}}, 1'b1};
      sbt_fifo_wr_gray_plus1 <= {{(PTR_W - 1) {1'b0}}, 1'b1};
    end else if (!sbt_fifo_wr_seen) begin
      sbt_fifo_wr_ptr_plus1  <= {{(PTR_W - 1) {1'b0}}, 1'b1};
      sbt_fifo_wr_gray_plus1 <= {{(PTR_W - 1) {1'b0}}, 1'b1};
    end else if (sbt_fifo_wr_accept) begin
      sbt_fifo_wr_ptr_plus1  <= sbt_fifo_wr_ptr_plus2;
      sbt_fifo_wr_gray_plus1 <= sbt_fifo_wr_gray_plus2;
    end
  end

  assign fifo_free = sbt_fifo_wr_active ? sbt_fifo_wr_free : {SBT_FAB_FREE_W{1'b0}};

  // SPECULATIVE STORE
  // The slot at the write pointer takes the offered word and entry flag on
  // every cycle that the free count shows room while the back end is busy,
  // valid or not, and only the pointer waits for the valid. That keeps the
  // valid off the macros' write gating. A word stored without the valid lies
  // beyond the write pointer, where the read side never looks, and the next
  // store replaces it. The store waits for this side to be up, because until
  // then the read side can still hold words of the session before the
  // restart.
  //
  // The back end's idle is registered in the encoder and again here. It
  // still falls several cycles ahead of the packer's first word and rises
  // only after its last, so a hart with nothing to trace leaves the macros
  // unwritten.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sbt_fifo_wr_back_idle <= 1'b1;
    end else begin
      sbt_fifo_wr_back_idle <= back_idle;
    end
  end

  assign sbt_fifo_wr_store = sbt_fifo_wr_up & ~sbt_fifo_wr_back_idle &
      (sbt_fifo_wr_free != {SBT_FAB_FREE_W{1'b0}});

  // ENTRY FLAGS
  // One flag per frame in flops beside the macros. The read side only looks
  // at a flag after the write pointer that covers it has crossed.
  always @(posedge clk_core) begin
    if (sbt_fifo_wr_store_even) begin
      sbt_fifo_entry_flags[sbt_fifo_wr_ptr[ADDR_W-1:1]] <= fifo_wr_entry;
    end
  end

  // READ POINTER
  sbt_sync_cell #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk  (clk_fabric),
      .rst_n(rst_fabric_n),
      .d    (sbt_fifo_wr_gray),
      .q    (sbt_fifo_rd_wr_gray)
  );

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_fifo_rd_wr_ptr <= {PTR_W{1'b0}};
    end else begin
      sbt_fifo_rd_wr_ptr <= sbt_fifo_rd_wr_bin;
    end
  end

  // A frame is read once both of its words have crossed. The macros hold
  // their outputs until the next read, so the frame read last is a third
  // stager slot, and a read needs only that slot free or room in the flops.
  // That keeps the funnel's ready off the read enable and still lets the
  // stager refill a frame every cycle.
  assign sbt_fifo_rd_next = sbt_fifo_rd_ptr + 1'b1;
  assign sbt_fifo_rd_frame_written = (sbt_fifo_rd_wr_ptr[PTR_W-1:1] != sbt_fifo_rd_ptr);
  assign sbt_fifo_rd_issue = sbt_fifo_rd_active & sbt_fifo_rd_frame_written &
      (~sbt_fifo_rd_valid_s1 | (sbt_fifo_stage_count != 2'd2));

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_fifo_rd_ptr  <= {FRAME_PTR_W{1'b0}};
      sbt_fifo_rd_gray <= {FRAME_PTR_W{1'b0}};
    end else if (!sbt_fifo_rd_peer_up) begin
      sbt_fifo_rd_ptr  <= {FRAME_PTR_W{1'b0}};
      sbt_fifo_rd_gray <= {FRAME_PTR_W{1'b0}};
    end else if (sbt_fifo_rd_issue) begin
      sbt_fifo_rd_ptr  <= sbt_fifo_rd_next;
      sbt_fifo_rd_gray <= sbt_fifo_rd_next ^ (sbt_fifo_rd_next >> 1);
    end
  end

  always @(posedge clk_fabric) begin
    if (sbt_fifo_rd_issue) begin
      sbt_fifo_rd_entry_s1 <= sbt_fifo_entry_flags[sbt_fifo_rd_ptr[BANK_ADDR_W-1:0]];
    end
  end

  // FRAME STAGER
  // Two whole frames, with the head in flops so the funnel mux sees no
  // extra select. The frame at the macro outputs moves in whenever the
  // flops have room after this cycle's pop.
  assign sbt_fifo_stage_pop = frame_valid & frame_ready;
  assign sbt_fifo_stage_push = sbt_fifo_rd_valid_s1 &
      ((sbt_fifo_stage_count != 2'd2) | sbt_fifo_stage_pop);
  assign sbt_fifo_stage_frame = {sbt_fifo_rd_high_s1, sbt_fifo_rd_low_s1};
  assign sbt_fifo_stage_to_head = sbt_fifo_stage_push &
      ((sbt_fifo_stage_count == 2'd0) | ((sbt_fifo_stage_count == 2'd1) & sbt_fifo_stage_pop));
  assign sbt_fifo_stage_to_next = sbt_fifo_stage_push &
      ((sbt_fifo_stage_count == 2'd2) | ((sbt_fifo_stage_count == 2'd1) & ~sbt_fifo_stage_pop));

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_fifo_rd_valid_s1 <= 1'b0;
      sbt_fifo_stage_count <= 2'd0;
    end else if (!sbt_fifo_rd_peer_up) begin
      sbt_fifo_rd_valid_s1 <= 1'b0;
      sbt_fifo_stage_count <= 2'd0;
    end else begin
      sbt_fifo_rd_valid_s1 <= sbt_fifo_rd_issue | (sbt_fifo_rd_valid_s1 & ~sbt_fifo_stage_push);
      sbt_fifo_stage_count <= sbt_fifo_stage_count + {1'b0, sbt_fifo_stage_push} -
          {1'b0, sbt_fifo_stage_pop};
    end
  end

  always @(posedge clk_fabric) begin
    if (sbt_fifo_stage_pop && sbt_fifo_stage_count == 2'd2) begin
      sbt_fifo_stage_head <= sbt_fifo_stage_next;
      sbt_fifo_stage_head_entry <= sbt_fifo_stage_next_entry;
    end else if (sbt_fifo_stage_to_head) begin
      sbt_fifo_stage_head <= sbt_fifo_stage_frame;
      sbt_fifo_stage_head_entry <= sbt_fifo_rd_entry_s1;
    end
    if (sbt_fifo_stage_to_next) begin
      sbt_fifo_stage_next <= sbt_fifo_stage_frame;
      sbt_fifo_stage_next_entry <= sbt_fifo_rd_entry_s1;
    end
  end

  assign frame_valid = sbt_fifo_rd_active & (sbt_fifo_stage_count != 2'd0);
  assign frame_data  = sbt_fifo_stage_head;
  assign frame_entry = sbt_fifo_stage_head_entry;

  // ENABLE HANDSHAKE
  // The request changes only after the core has answered the last change,
  // so a short enable pulse is never lost and a restart waits for the
  // encoder to stop after the session before it, but not for that session's
  // entries to be encoded or read. It stays low while the core side is
  // down, so a core that comes up unseen never catches a stale pulse.
  sbt_sync_cell u_ack_sync (
      .clk  (clk_fabric),
      .rst_n(rst_fabric_n),
      .d    (sbt_fifo_wr_ack),
      .q    (sbt_fifo_rd_ack)
  );

  sbt_sync_cell u_busy_sync (
      .clk  (clk_fabric),
      .rst_n(rst_fabric_n),
      .d    (sbt_fifo_wr_busy),
      .q    (sbt_fifo_rd_busy)
  );

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_fifo_rd_en_req <= 1'b0;
    end else if (!sbt_fifo_rd_peer_up) begin
      sbt_fifo_rd_en_req <= 1'b0;
    end else if (fifo_enable && !sbt_fifo_rd_ack && sbt_fifo_rd_active) begin
      sbt_fifo_rd_en_req <= 1'b1;
    end else if (!fifo_enable && sbt_fifo_rd_ack) begin
      sbt_fifo_rd_en_req <= 1'b0;
    end
  end

  // The hart is done once it is stopped and every word it wrote has left
  // the FIFO and the stager.
  assign fifo_done = ~sbt_fifo_rd_en_req & (~sbt_fifo_rd_peer_up | (~sbt_fifo_rd_busy &
      ~sbt_fifo_rd_valid_s1 & (sbt_fifo_stage_count == 2'd0)));

  // OVERFLOW COUNT
  sbt_sync_cell #(
      .WIDTH(OVF_W)
  ) u_ovf_sync (
      .clk  (clk_fabric),
      .rst_n(rst_fabric_n),
      .d    (ovf_count_gray),
      .q    (sbt_fifo_rd_ovf_gray)
  );

  // A reset of the encoder clears its count, which can change several bits
  // at once. So the count is taken only while both halves are up, from a
  // copy one stage behind the handshake, and it holds its last value while
  // the core side is down.
  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      sbt_fifo_rd_ovf_gray_s3 <= {OVF_W{1'b0}};
      ovf_count <= {OVF_W{1'b0}};
    end else begin
      sbt_fifo_rd_ovf_gray_s3 <= sbt_fifo_rd_ovf_gray;
      if (sbt_fifo_rd_active) ovf_count <= sbt_fifo_rd_ovf_bin;
    end
  end

endmodule
