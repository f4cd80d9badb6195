// ENCODER FIFO
module sbt_enc_fifo_sva #(
    parameter PTR_W = 8,
    parameter DEPTH = 128
) (
    input logic             clk_core,
    input logic             rst_core_n,
    input logic             clk_fabric,
    input logic             rst_fabric_n,
    input logic             fifo_wr_valid,
    input logic [      7:0] fifo_free,
    input logic             wr_active,
    input logic             wr_peer_up,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] wr_gray,
    input logic [PTR_W-1:0] wr_rd_ptr,
    input logic             rd_active,
    input logic             rd_peer_up,
    input logic [PTR_W-1:0] rd_ptr,
    input logic [PTR_W-1:0] rd_gray,
    input logic [PTR_W-1:0] rd_wr_ptr,
    input logic [      2:0] stage_words,
    input logic [      1:0] stage_count,
    input logic             frame_valid,
    input logic             frame_ready,
    input logic [    127:0] frame_data,
    input logic             frame_entry,
    input logic             fifo_done
);

  // WRITE SIDE
  // The encoder writes only into space that fifo_free reported.
  a_no_overflow :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) fifo_wr_valid |-> fifo_free != 0);

  a_wr_within_depth :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      wr_active |-> PTR_W'(wr_ptr - wr_rd_ptr) <= PTR_W'(DEPTH));

  a_free_bound :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) fifo_free <= 8'(DEPTH));

  a_wr_gray_step :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) wr_peer_up && $past(
      wr_peer_up
  ) |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);

  // READ SIDE
  a_no_underflow :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      rd_active |-> PTR_W'(rd_wr_ptr - rd_ptr) <= PTR_W'(DEPTH));

  a_rd_gray_step :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) rd_peer_up && $past(
      rd_peer_up
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);

  a_stage_bound :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      stage_words <= 3'd4 && stage_count <= 2'd2 && stage_words >= {stage_count, 1'b0});

  // A frame stays offered, unchanged, until it is taken or the core side
  // goes down.
  a_frame_hold :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      frame_valid && !frame_ready && rd_active |=> !rd_active ||
      (frame_valid && $stable(
      frame_data
  ) && $stable(
      frame_entry
  )));

  a_done_empty :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      fifo_done && rd_active |-> !frame_valid);

endmodule

// FUNNEL
module sbt_funnel_sva #(
    parameter NUM_HARTS = 8
) (
    input logic                 clk_fabric,
    input logic                 rst_fabric_n,
    input logic                 fun_start,
    input logic                 fun_discard,
    input logic                 fun_idle,
    input logic [NUM_HARTS-1:0] frame_valid,
    input logic [NUM_HARTS-1:0] frame_ready,
    input logic                 seg_valid,
    input logic                 seg_ready,
    input logic [        127:0] seg_data,
    input logic                 seg_last
);

  logic [5:0] frames_written;

  // One frame a cycle, and only from a hart that offers one.
  a_one_grant :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) !fun_discard |-> $onehot0(
      frame_ready
  ));

  a_grant_valid :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      (frame_ready & ~frame_valid) == '0);

  a_discard_drains :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      fun_discard |-> frame_ready == frame_valid);

  a_seg_hold :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_data
  ) && $stable(
      seg_last
  ));

  // SEGMENT LAYOUT
  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      frames_written <= '0;
    end else if (fun_start) begin
      frames_written <= '0;
    end else if (seg_valid && seg_ready) begin
      frames_written <= seg_last ? 6'd0 : frames_written + 6'd1;
    end
  end

  a_index_slot :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n || fun_discard)
      seg_valid && seg_ready |-> seg_last == (frames_written == 6'd31));

  a_idle_empty :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) fun_idle |-> !seg_valid);

  // SESSION START
  // The funnel proof assumes that a session starts only after an idle cycle
  // with no frame offered, which the register file must keep to.
  logic prev_idle;
  logic prev_offer;

  always_ff @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      prev_idle  <= 1'b1;
      prev_offer <= 1'b0;
    end else begin
      prev_idle  <= fun_idle;
      prev_offer <= frame_valid != '0;
    end
  end

  a_start_after_idle :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      fun_start |-> prev_idle && !prev_offer);

  a_start_empty :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) fun_start |=> !seg_valid);

endmodule

// APB SLAVE
module sbt_apb_sva (
    input logic        clk_fabric,
    input logic        rst_fabric_n,
    input logic [16:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  // Master rules, checked so that a broken testbench is caught as well.
  a_setup_then_access :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      psel && !penable |=> psel && penable);

  a_access_hold :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Slave rules
  // PREADY is registered and holds its random start value until the first
  // edge inside the reset, so the check starts one edge later.
  bit apb_reset_seen = 1'b0;
  always @(posedge clk_fabric) apb_reset_seen <= !rst_fabric_n;
  a_no_ready_in_reset :
  assert property (@(posedge clk_fabric) !rst_fabric_n && apb_reset_seen |-> !pready);

  a_ready_in_transfer :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) pready |-> psel);

  // Every access phase ends within four cycles, which covers the buffer
  // window wait.
  a_bounded_wait :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n) psel && penable && !$past(
      psel && penable && !pready
  ) |-> ##[0:4] pready);

  a_refused_read_zero :
  assert property (@(posedge clk_fabric) disable iff (!rst_fabric_n)
      psel && penable && pready && pslverr && !pwrite |-> prdata == '0);

endmodule

// BINDINGS
// A unit build that holds only the funnel defines SBT_SVA_FUNNEL_ONLY.
`ifndef SBT_SVA_FUNNEL_ONLY
bind sbt_enc_fifo sbt_enc_fifo_sva #(
    .PTR_W(PTR_W),
    .DEPTH(DEPTH)
) u_enc_fifo_sva (
    .clk_core     (clk_core),
    .rst_core_n   (rst_core_n),
    .clk_fabric   (clk_fabric),
    .rst_fabric_n (rst_fabric_n),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_free    (fifo_free),
    .wr_active    (sbt_fifo_wr_active),
    .wr_peer_up   (sbt_fifo_wr_peer_up),
    .wr_ptr       (sbt_fifo_wr_ptr),
    .wr_gray      (sbt_fifo_wr_gray),
    .wr_rd_ptr    (sbt_fifo_wr_rd_ptr),
    .rd_active    (sbt_fifo_rd_active),
    .rd_peer_up   (sbt_fifo_rd_peer_up),
    .rd_ptr       (sbt_fifo_rd_ptr),
    .rd_gray      (sbt_fifo_rd_gray),
    .rd_wr_ptr    (sbt_fifo_rd_wr_ptr),
    .stage_words  (sbt_fifo_stage_words),
    .stage_count  (sbt_fifo_stage_count),
    .frame_valid  (frame_valid),
    .frame_ready  (frame_ready),
    .frame_data   (frame_data),
    .frame_entry  (frame_entry),
    .fifo_done    (fifo_done)
);

`endif

bind sbt_funnel sbt_funnel_sva #(
    .NUM_HARTS(NUM_HARTS)
) u_funnel_sva (
    .clk_fabric  (clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .fun_start   (fun_start),
    .fun_discard (fun_discard),
    .fun_idle    (fun_idle),
    .frame_valid (frame_valid),
    .frame_ready (frame_ready),
    .seg_valid   (seg_valid),
    .seg_ready   (seg_ready),
    .seg_data    (seg_data),
    .seg_last    (seg_last)
);

`ifndef SBT_SVA_FUNNEL_ONLY
bind sbt_regs sbt_apb_sva u_apb_sva (
    .clk_fabric  (clk_fabric),
    .rst_fabric_n(rst_fabric_n),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr)
);
`endif
