module sbt_fifo_formal (
    input wire core_tick,
    input wire fabric_tick,
    input wire rst_core_in_n,
    input wire rst_fabric_in_n,
    input wire env_produce,
    input wire env_write,
    input wire env_back_idle,
    input wire env_front_idle,
    input wire env_take,
    input wire env_enable,
    input wire env_mark
);

  localparam ADDR_W = 2;
  localparam PTR_W = ADDR_W + 1;
  localparam FRAME_PTR_W = ADDR_W;
  localparam TAG_W = 2;
  localparam SEQ_W = 4;
  localparam PAD_W = 64 - TAG_W - SEQ_W;
  localparam [7:0] DEPTH = 8'd4;
  localparam [TAG_W-1:0] TAG_OLD = 2'd0;
  localparam [TAG_W-1:0] TAG_WATCHED = 2'd1;
  localparam [TAG_W-1:0] TAG_LATER = 2'd2;

  wire         clk_core;
  wire         clk_fabric;
  wire         rst_core_n;
  wire         rst_fabric_n;
  wire         hart_enable;
  wire         fabric_reset;
  wire [  7:0] fifo_free;
  wire         fifo_wr_valid;
  wire [ 63:0] fifo_wr_data;
  wire         fifo_wr_entry;
  wire         enc_idle;
  wire         enc_idle_front;
  wire         back_idle;
  wire         fifo_done;
  wire         frame_valid;
  wire [127:0] frame_data;
  wire         frame_entry;
  wire [ 31:0] ovf_count;

  // CLOCK ENABLES
  // The proof script turns each clock net into a load enable, so the flops
  // of a domain load on the steps where its clock is high and step_clock
  // loads on every step. A step is an edge of either clock or both, at any
  // phase. Two tick-ratio monitors bound the fabric to core ratio: at most
  // two ticks of one clock in a period of the other gives 1/2 to 2, and at
  // most five in two periods gives 2/5 to 5/2, the specified range.
`ifdef RATIO_WIDE
  localparam RATIO_WINDOW = 2;
  localparam RATIO_LIMIT = 5;
`else
  localparam RATIO_WINDOW = 1;
  localparam RATIO_LIMIT = 2;
`endif

  wire step_clock = 1'b1;

  always @(*) begin
    assume (core_tick || fabric_tick);
  end

  sbt_tick_ratio #(
      .WINDOW(RATIO_WINDOW),
      .LIMIT (RATIO_LIMIT)
  ) u_fabric_in_core (
      .step_clock    (step_clock),
      .reference_tick(core_tick),
      .other_tick    (fabric_tick)
  );

  sbt_tick_ratio #(
      .WINDOW(RATIO_WINDOW),
      .LIMIT (RATIO_LIMIT)
  ) u_core_in_fabric (
      .step_clock    (step_clock),
      .reference_tick(fabric_tick),
      .other_tick    (core_tick)
  );

  assign clk_core   = core_tick;
  assign clk_fabric = fabric_tick;

  // Both domains start in reset.
  reg step_zero = 1'b1;

  always @(posedge step_clock) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    if (step_zero) assume (!rst_core_in_n && !rst_fabric_in_n);
  end

  // DESIGN
  sbt_reset_sync u_core_reset (
      .clk      (clk_core),
      .rst_in_n (rst_core_in_n),
      .rst_out_n(rst_core_n)
  );

  sbt_reset_sync u_fabric_reset (
      .clk      (clk_fabric),
      .rst_in_n (rst_fabric_in_n),
      .rst_out_n(rst_fabric_n)
  );

  sbt_enc_fifo #(
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .hart_enable   (hart_enable),
      .fabric_reset  (fabric_reset),
      .fifo_free     (fifo_free),
      .fifo_wr_valid (fifo_wr_valid),
      .fifo_wr_data  (fifo_wr_data),
      .fifo_wr_entry (fifo_wr_entry),
      .enc_idle      (enc_idle),
      .enc_idle_front(enc_idle_front),
      .back_idle     (back_idle),
      .ovf_count_gray(32'd0),
      .clk_fabric    (clk_fabric),
      .rst_fabric_n  (rst_fabric_n),
      .fifo_enable   (env_enable),
      .fifo_done     (fifo_done),
      .frame_valid   (frame_valid),
      .frame_ready   (env_take),
      .frame_data    (frame_data),
      .frame_entry   (frame_entry),
      .ovf_count     (ovf_count)
  );

  // WATCHED EPOCH
  // An epoch starts whenever the writer restarts its stream, at a core reset
  // or when it sees the fabric side go down. The solver picks the mark, and
  // the first epoch to start at or after it is watched. Words carry the tag
  // of their epoch (before, watched, later), so one proof covers every epoch.
  wire writer_restart = !rst_core_n || fabric_reset;
  reg writer_restart_q = 1'b1;
  reg marked = 1'b0;
  reg mark_in_fabric_reset = 1'b0;
  reg [TAG_W-1:0] writer_tag = TAG_OLD;
  reg writer_owes_restart = 1'b0;
  reg later_by_fabric = 1'b0;

  always @(posedge step_clock) begin
    writer_restart_q <= writer_restart;
    if (!marked && env_mark) begin
      marked <= 1'b1;
      mark_in_fabric_reset <= !rst_fabric_n;
      if (writer_restart) writer_tag <= TAG_WATCHED;
    end else if (marked && writer_restart && !writer_restart_q) begin
      writer_tag <= (writer_tag == TAG_OLD) ? TAG_WATCHED : TAG_LATER;
      if (writer_tag == TAG_WATCHED) later_by_fabric <= rst_core_n;
    end

    if (writer_restart) begin
      writer_owes_restart <= 1'b0;
    end else if (!rst_fabric_n) begin
      writer_owes_restart <= 1'b1;
    end
  end

  // WRITER
  // Frames are produced whole, as the encoder pads every stream to a frame.
  // The back end's idle is free, and a word is offered only while the FIFO's
  // copy of it reads busy, which the encoder keeps to by lowering it several
  // cycles ahead of its first word. The front end is busy while enabled and
  // stops at a free step once the enable is low, as it does once its stop
  // marker is written. Once stopped it stays so until the next enable. The
  // words it leaves queued are counted in the writer's idle.
  reg  [SEQ_W-1:0] env_seq;
  reg  [      2:0] env_pending;
  reg              env_front_busy;
  wire             env_open = (fifo_free != 8'd0) && !u_fifo.sbt_fifo_wr_back_idle;

  assign back_idle     = env_back_idle;
  assign fifo_wr_valid = env_write && (env_pending != 3'd0) && env_open;
  assign fifo_wr_data  = {{PAD_W{1'b0}}, writer_tag, env_seq};
  assign fifo_wr_entry = env_seq[1] ^ env_seq[2];
  assign enc_idle      = (env_pending == 3'd0);
  assign enc_idle_front = !env_front_busy;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      env_seq        <= {SEQ_W{1'b0}};
      env_pending    <= 3'd0;
      env_front_busy <= 1'b0;
    end else if (fabric_reset) begin
      env_seq        <= {SEQ_W{1'b0}};
      env_pending    <= 3'd0;
      env_front_busy <= 1'b0;
    end else begin
      env_front_busy <= hart_enable || (env_front_busy && !env_front_idle);
      if (fifo_wr_valid) env_seq <= env_seq + 1'b1;
      env_pending <= env_pending - {2'd0, fifo_wr_valid} +
          ((env_produce && hart_enable && env_pending <= 3'd4) ? 3'd2 : 3'd0);
    end
  end

  // READER
  // The reader's record of tags seen survives a fabric reset, so order is
  // checked across it.
  wire [TAG_W-1:0] low_tag = frame_data[SEQ_W+:TAG_W];
  wire [SEQ_W-1:0] low_seq = frame_data[SEQ_W-1:0];
  wire [TAG_W-1:0] high_tag = frame_data[64+SEQ_W+:TAG_W];
  wire [SEQ_W-1:0] high_seq = frame_data[64+:SEQ_W];
  wire             frame_take = rst_fabric_n && frame_valid && env_take;
  reg  [TAG_W-1:0] reader_tag = TAG_OLD;
  reg              watched_seen = 1'b0;
  reg  [SEQ_W-1:0] watched_seq = {SEQ_W{1'b0}};
  reg              done_seen;

  always @(posedge clk_fabric) begin
    if (frame_take) begin
      reader_tag <= low_tag;
      if (low_tag == TAG_WATCHED) begin
        watched_seen <= 1'b1;
        watched_seq  <= low_seq;
      end
    end
  end

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      done_seen <= 1'b0;
    end else if (env_enable) begin
      done_seen <= 1'b0;
    end else if (fifo_done) begin
      done_seen <= 1'b1;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_fabric_n && frame_valid) begin
      // Whole frames of two consecutive words with the entry flag of the first.
      assert (high_tag == low_tag);
      assert (high_seq == low_seq + 1'b1);
      assert (!low_seq[0]);
      assert (frame_entry == (low_seq[1] ^ low_seq[2]));

      // Epochs come out in order, and the watched one from its first word
      // with nothing lost or repeated.
      assert (low_tag >= reader_tag);
      if (low_tag == TAG_WATCHED) begin
        assert (low_seq == (watched_seen ? watched_seq + 2'd2 : {SEQ_W{1'b0}}));
      end

      // After a fabric reset nothing written before it comes out.
      if (marked && mark_in_fabric_reset) assert (low_tag != TAG_OLD);
    end

    // Writes only go where the write side reported space, and not while
    // either side is in reset.
    assert (fifo_free <= DEPTH);
    if (writer_restart) assert (fifo_free == 8'd0);
    if (!rst_fabric_n) assert (!frame_valid);

    // Done never comes ahead of data, so nothing follows a done until the
    // next enable. A writer that has not yet seen a fabric reset may still
    // hold data, which it discards when it does.
    if (rst_fabric_n && done_seen) assert (!frame_valid);
    if (rst_fabric_n && done_seen && !writer_restart && !writer_owes_restart) begin
      assert (env_pending == 3'd0);
    end
  end

  // CROSSING INVARIANTS
  // Each is proved with the properties above and carried into simulation.
  // While both halves are up, every synchronized pointer is a past value of
  // its source, so the pointers stay ordered around the ring, and the words
  // between the read and write pointers are the next ones the reader owes.
  wire [PTR_W-1:0] wr_ptr = u_fifo.sbt_fifo_wr_ptr;
  wire [PTR_W-1:0] wr_gray = u_fifo.sbt_fifo_wr_gray;
  wire [PTR_W-1:0] wr_rd_ptr = u_fifo.sbt_fifo_wr_rd_ptr;
  wire [PTR_W-1:0] wr_rd_out = frame_gray_to_words(u_fifo.u_rd_ptr_sync.sync_out);
  wire [PTR_W-1:0] wr_rd_meta = frame_gray_to_words(u_fifo.u_rd_ptr_sync.sync_meta);
  wire [      7:0] wr_free = u_fifo.sbt_fifo_wr_free;
  wire             wr_active = u_fifo.sbt_fifo_wr_active;
  wire [FRAME_PTR_W-1:0] rd_frame = u_fifo.sbt_fifo_rd_ptr;
  wire [FRAME_PTR_W-1:0] rd_gray = u_fifo.sbt_fifo_rd_gray;
  wire [PTR_W-1:0] rd_ptr = {rd_frame, 1'b0};
  wire [PTR_W-1:0] rd_wr_ptr = u_fifo.sbt_fifo_rd_wr_ptr;
  wire [PTR_W-1:0] rd_wr_out = gray_to_bin(u_fifo.u_wr_ptr_sync.sync_out);
  wire [PTR_W-1:0] rd_wr_meta = gray_to_bin(u_fifo.u_wr_ptr_sync.sync_meta);
  wire             rd_active = u_fifo.sbt_fifo_rd_active;
  wire [      1:0] stage_count = u_fifo.sbt_fifo_stage_count;
  wire             out_valid = u_fifo.sbt_fifo_rd_valid_s1;
  wire [PTR_W-1:0] occupancy = wr_ptr - rd_ptr;
  wire [PTR_W-1:0] wr_lag = wr_ptr - wr_rd_ptr;

  function automatic [PTR_W-1:0] gray_to_bin(input [PTR_W-1:0] gray);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < PTR_W; bit_index = bit_index + 1) begin
        gray_to_bin[bit_index] = ^(gray >> bit_index);
      end
    end
  endfunction

  function automatic [PTR_W-1:0] frame_gray_to_words(input [FRAME_PTR_W-1:0] gray);
    integer bit_index;
    begin
      frame_gray_to_words[0] = 1'b0;
      for (bit_index = 0; bit_index < FRAME_PTR_W; bit_index = bit_index + 1) begin
        frame_gray_to_words[bit_index+1] = ^(gray >> bit_index);
      end
    end
  endfunction

  function automatic [TAG_W+SEQ_W-1:0] owed_word(input [PTR_W-1:0] offset);
    owed_word = {writer_tag, env_seq - {{(SEQ_W - PTR_W) {1'b0}}, occupancy - offset}};
  endfunction

  always @(*) begin
    assert (wr_gray == (wr_ptr ^ (wr_ptr >> 1)));
    assert (rd_gray == (rd_frame ^ (rd_frame >> 1)));
    assert (env_seq[PTR_W-1:0] == wr_ptr);
    assert (stage_count <= 2'd2);
    if (wr_active) begin
      assert ({5'd0, wr_lag} <= DEPTH);
      assert (wr_free + {5'd0, wr_lag} <= DEPTH);
    end
    if (rd_active) assert ({5'd0, rd_wr_ptr - rd_ptr} <= DEPTH);
    if (wr_active && rd_active) begin
      assert ({5'd0, occupancy} <= DEPTH);
      assert (rd_wr_ptr - rd_ptr <= rd_wr_out - rd_ptr);
      assert (rd_wr_out - rd_ptr <= rd_wr_meta - rd_ptr);
      assert (rd_wr_meta - rd_ptr <= occupancy);
      assert (wr_rd_out - wr_rd_ptr <= wr_rd_meta - wr_rd_ptr);
      assert (wr_rd_meta - wr_rd_ptr <= rd_ptr - wr_rd_ptr);
      assert (rd_ptr - wr_rd_ptr <= wr_lag);
      // The read pointer is even, so word k past it sits in bank k modulo 2.
      for (integer offset = 0; offset < 4; offset = offset + 1) begin
        if (offset < occupancy) begin
          if (offset % 2 == 0) begin
            assert (u_fifo.u_ram_even.u_macro.mem[rd_frame[0]^offset[1]][TAG_W+SEQ_W-1:0] ==
                    owed_word(offset[PTR_W-1:0]));
          end else begin
            assert (u_fifo.u_ram_odd.u_macro.mem[rd_frame[0]^offset[1]][TAG_W+SEQ_W-1:0] ==
                    owed_word(offset[PTR_W-1:0]));
          end
        end
      end
    end
  end

  // BACK TO BACK
  // A taken frame is followed by another in the next fabric cycle whenever
  // the stager held a second one, in its flops or at the macro outputs.
  reg take_with_more = 1'b0;
  reg take_last = 1'b0;

  always @(posedge clk_fabric) begin
    take_with_more <= frame_take && rd_active && (stage_count == 2'd2 || out_valid);
    take_last <= frame_take;
  end

  always @(*) begin
    if (rst_fabric_n && rd_active && take_with_more) assert (frame_valid);
  end

  // ENABLE PROGRESS
  // A new enable waits only for the encoder's front end to stop, never for
  // the words the session before still owes or for the funnel to read what
  // it left in the FIFO. The count runs on fabric edges that find the hart
  // enabled, both halves up, the front end idle and the request still low. The bound is tight over the whole
  // ratio range, where 22 is refuted. From 1/2 to 2 the request needs at
  // most 19.
  localparam [4:0] ENABLE_BOUND = 5'd23;

  wire       en_req = u_fifo.sbt_fifo_rd_en_req;
  reg  [4:0] enable_wait = 5'd0;
  reg        en_req_last = 1'b0;

  always @(posedge clk_fabric) begin
    if (!env_enable || !wr_active || !rd_active || !enc_idle_front || en_req) begin
      enable_wait <= 5'd0;
    end else if (enable_wait != 5'd31) begin
      enable_wait <= enable_wait + 5'd1;
    end
  end

  always @(posedge step_clock) begin
    en_req_last <= en_req;
  end

  always @(*) begin
    a_enable_progress : assert (enable_wait <= ENABLE_BOUND);
  end

  // REACHABILITY
  // A frame of the watched epoch is delivered, a reset of either domain
  // ends the epoch, and a frame of the next epoch is delivered. The request
  // rises while the FIFO still holds words of the session before, and while
  // the writer still owes some.
  always @(*) begin
    cover (frame_take && low_tag == TAG_WATCHED);
    cover (frame_take && take_last && low_tag == TAG_WATCHED);
    cover (frame_take && low_tag == TAG_LATER && watched_seen && !later_by_fabric);
    cover (frame_take && low_tag == TAG_LATER && watched_seen && later_by_fabric);
    cover (rst_fabric_n && done_seen && watched_seen);
    cover (wr_active && rd_active && en_req && !en_req_last && occupancy != 3'd0);
    cover (wr_active && rd_active && en_req && !en_req_last && env_pending != 3'd0);
  end

endmodule
