module sbt_fifo_formal (
    input wire clk_core,
    input wire clk_fabric,
    input wire rst_core_in_n,
    input wire rst_fabric_in_n,
    input wire env_produce,
    input wire env_write,
    input wire env_take,
    input wire env_enable
);

  localparam ADDR_W = 2;
  localparam EPOCH_W = 8;
  localparam SEQ_W = 8;
  localparam PAD_W = 64 - EPOCH_W - SEQ_W;
  localparam [7:0] DEPTH = 8'd4;

  wire         rst_core_n;
  wire         rst_fabric_n;
  wire         hart_enable;
  wire         fabric_reset;
  wire [  7:0] fifo_free;
  wire         fifo_wr_valid;
  wire [ 63:0] fifo_wr_data;
  wire         fifo_wr_entry;
  wire         enc_idle;
  wire         fifo_done;
  wire         frame_valid;
  wire [127:0] frame_data;
  wire         frame_entry;
  wire [ 31:0] ovf_count;

  // CLOCKS
  // Each half period lasts one or two solver steps, so either clock can run
  // up to twice as fast as the other.
  reg          clk_core_q = 1'b0;
  reg          clk_fabric_q = 1'b0;
  reg  [  1:0] core_steps = 2'd0;
  reg  [  1:0] fabric_steps = 2'd0;

  always @($global_clock) begin
    clk_core_q   <= clk_core;
    clk_fabric_q <= clk_fabric;
    core_steps   <= (clk_core == clk_core_q) ? core_steps + 2'd1 : 2'd0;
    fabric_steps <= (clk_fabric == clk_fabric_q) ? fabric_steps + 2'd1 : 2'd0;
  end

  always @(*) begin
    if (core_steps == 2'd1) assume (clk_core != clk_core_q);
    if (fabric_steps == 2'd1) assume (clk_fabric != clk_fabric_q);
  end

  initial assume (!rst_core_in_n && !rst_fabric_in_n);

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

  // WRITER EPOCHS
  // An epoch starts whenever the writer restarts its stream, which is at a
  // core reset or when it sees the fabric side go down.
  wire writer_restart = !rst_core_n || fabric_reset;
  reg writer_restart_q = 1'b1;
  reg [EPOCH_W-1:0] env_epoch = {EPOCH_W{1'b0}};
  reg rst_fabric_q = 1'b0;
  reg [EPOCH_W-1:0] fabric_floor = {EPOCH_W{1'b0}};
  reg writer_owes_restart = 1'b0;

  always @($global_clock) begin
    writer_restart_q <= writer_restart;
    if (writer_restart && !writer_restart_q) env_epoch <= env_epoch + 1'b1;
    rst_fabric_q <= rst_fabric_n;
    if (!rst_fabric_n && rst_fabric_q) begin
      fabric_floor <= writer_restart ? env_epoch : env_epoch + 1'b1;
    end
    if (writer_restart) begin
      writer_owes_restart <= 1'b0;
    end else if (!rst_fabric_n) begin
      writer_owes_restart <= 1'b1;
    end
  end

  // WRITER
  // Frames are produced whole, as the encoder pads every stream to a frame.
  reg [SEQ_W-1:0] env_seq;
  reg [      2:0] env_pending;

  assign fifo_wr_valid = env_write && (env_pending != 3'd0) && (fifo_free != 8'd0);
  assign fifo_wr_data  = {{PAD_W{1'b0}}, env_epoch, env_seq};
  assign fifo_wr_entry = env_seq[1] ^ env_seq[2];
  assign enc_idle      = (env_pending == 3'd0);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      env_seq     <= {SEQ_W{1'b0}};
      env_pending <= 3'd0;
    end else if (fabric_reset) begin
      env_seq     <= {SEQ_W{1'b0}};
      env_pending <= 3'd0;
    end else begin
      if (fifo_wr_valid) env_seq <= env_seq + 1'b1;
      env_pending <= env_pending - {2'd0, fifo_wr_valid} +
          ((env_produce && hart_enable && env_pending <= 3'd4) ? 3'd2 : 3'd0);
    end
  end

  // READER
  wire [EPOCH_W-1:0] low_epoch = frame_data[SEQ_W+:EPOCH_W];
  wire [  SEQ_W-1:0] low_seq = frame_data[SEQ_W-1:0];
  wire [EPOCH_W-1:0] high_epoch = frame_data[64+SEQ_W+:EPOCH_W];
  wire [  SEQ_W-1:0] high_seq = frame_data[64+:SEQ_W];
  reg                have_last;
  reg  [EPOCH_W-1:0] last_epoch;
  reg  [  SEQ_W-1:0] last_seq;
  reg                done_seen;

  always @(posedge clk_fabric or negedge rst_fabric_n) begin
    if (!rst_fabric_n) begin
      have_last  <= 1'b0;
      last_epoch <= {EPOCH_W{1'b0}};
      last_seq   <= {SEQ_W{1'b0}};
      done_seen  <= 1'b0;
    end else begin
      if (frame_valid && env_take) begin
        have_last  <= 1'b1;
        last_epoch <= low_epoch;
        last_seq   <= low_seq;
      end
      if (env_enable) begin
        done_seen <= 1'b0;
      end else if (fifo_done) begin
        done_seen <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_fabric_n && frame_valid) begin
      // Whole frames of two consecutive words with the entry flag of the first.
      assert (high_epoch == low_epoch);
      assert (high_seq == low_seq + 1'b1);
      assert (!low_seq[0]);
      assert (frame_entry == (low_seq[1] ^ low_seq[2]));

      // In order, nothing lost or repeated within an epoch. A new epoch is
      // newer than the last one seen and starts at its first word.
      if (have_last && low_epoch == last_epoch) begin
        assert (low_seq == last_seq + 2'd2);
      end else begin
        assert (low_seq == {SEQ_W{1'b0}});
        assert (!have_last || low_epoch > last_epoch);
      end

      // After a fabric reset nothing from before it comes out.
      assert (low_epoch >= fabric_floor);
    end

    // Writes only go where the write side reported space, and not while
    // either side is in reset.
    assert (fifo_free <= DEPTH);
    if (!rst_core_n || fabric_reset) assert (fifo_free == 8'd0);
    if (!rst_fabric_n) assert (!frame_valid);

    // Done never comes ahead of data, so nothing follows a done until the
    // next enable. A writer that has not yet seen a fabric reset may still
    // hold data, which it discards when it does.
    if (rst_fabric_n && done_seen) assert (!frame_valid);
    if (rst_fabric_n && done_seen && !writer_restart && !writer_owes_restart) begin
      assert (env_pending == 3'd0);
    end
  end

  // REACHABILITY
  // Within the bounded depth a frame is delivered and a done follows data.
  // A reset after delivered data and a second delivery needs about 90
  // steps and is not reached.
  always @(*) begin
    cover (rst_fabric_n && frame_valid && env_take);
    cover (rst_fabric_n && done_seen && have_last);
  end

endmodule
