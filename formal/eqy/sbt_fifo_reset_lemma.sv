`define SBT_LEMMA_SYNC(path) \
    assert (u_copy_b.path.sync_meta == u_copy_a.path.sync_meta); \
    assert (u_copy_b.path.sync_out == u_copy_a.path.sync_out); \
    assert (u_copy_b.path.d_last_step == u_copy_a.path.d_last_step);

module sbt_fifo_reset_lemma (
    input wire        core_tick,
    input wire        fabric_tick,
    input wire        rst_core_in_n,
    input wire        rst_fabric_in_n,
    input wire        fifo_wr_valid_a,
    input wire [63:0] fifo_wr_data_a,
    input wire        fifo_wr_entry_a,
    input wire        back_idle_a,
    input wire        fifo_wr_valid_b,
    input wire [63:0] fifo_wr_data_b,
    input wire        fifo_wr_entry_b,
    input wire        back_idle_b,
    input wire        enc_idle,
    input wire        enc_idle_front,
    input wire [31:0] ovf_count_gray,
    input wire        fifo_enable,
    input wire        frame_ready
);

  // CLOCKS AND RESETS
  // Each clock net becomes a load enable, as in the FIFO proof. No ratio
  // monitor is bound, so every schedule of the two clocks is covered.
  wire step_clock = 1'b1;
  wire clk_core = core_tick;
  wire clk_fabric = fabric_tick;
  wire rst_core_n;
  wire rst_fabric_n;
  reg  step_zero = 1'b1;

  always @(posedge step_clock) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    assume (core_tick || fabric_tick);
    if (step_zero) assume (!rst_core_in_n && !rst_fabric_in_n);
  end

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

  // CORE EDGES SINCE RESET
  // Counted up to 3. The write valid, data, entry flag and back-end idle
  // of the two copies are free while the core reset lasts and until the
  // first core edge after it. The encoder idle is shared, because it sets
  // the busy and acknowledge flags that the read side samples.
  reg [1:0] core_edges;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_edges <= 2'd0;
    end else if (core_edges != 2'd3) begin
      core_edges <= core_edges + 2'd1;
    end
  end

  wire window = (core_edges == 2'd0);

  always @(*) begin
    if (!window) begin
      assume (fifo_wr_valid_b == fifo_wr_valid_a);
      assume (fifo_wr_data_b == fifo_wr_data_a);
      assume (fifo_wr_entry_b == fifo_wr_entry_a);
      assume (back_idle_b == back_idle_a);
    end
  end

  // TWO COPIES
  // Both are the unchanged FIFO. Each bank of copy B returns the free word
  // of its twin in copy A, which is sound only while both write the same
  // words, so the write inputs of the banks are compared below. Every
  // synchronizer of copy B resolves a late bit as its twin in copy A does.
  wire         a_hart_enable;
  wire         a_fabric_reset;
  wire [  7:0] a_fifo_free;
  wire         a_fifo_done;
  wire         a_frame_valid;
  wire [127:0] a_frame_data;
  wire         a_frame_entry;
  wire [ 31:0] a_ovf_count;
  wire         b_hart_enable;
  wire         b_fabric_reset;
  wire [  7:0] b_fifo_free;
  wire         b_fifo_done;
  wire         b_frame_valid;
  wire [127:0] b_frame_data;
  wire         b_frame_entry;
  wire [ 31:0] b_ovf_count;

  sbt_enc_fifo u_copy_a (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .hart_enable   (a_hart_enable),
      .fabric_reset  (a_fabric_reset),
      .fifo_free     (a_fifo_free),
      .fifo_wr_valid (fifo_wr_valid_a),
      .fifo_wr_data  (fifo_wr_data_a),
      .fifo_wr_entry (fifo_wr_entry_a),
      .enc_idle      (enc_idle),
      .enc_idle_front(enc_idle_front),
      .back_idle     (back_idle_a),
      .ovf_count_gray(ovf_count_gray),
      .clk_fabric    (clk_fabric),
      .rst_fabric_n  (rst_fabric_n),
      .fifo_enable   (fifo_enable),
      .fifo_done     (a_fifo_done),
      .frame_valid   (a_frame_valid),
      .frame_ready   (frame_ready),
      .frame_data    (a_frame_data),
      .frame_entry   (a_frame_entry),
      .ovf_count     (a_ovf_count)
  );

  sbt_enc_fifo u_copy_b (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .hart_enable   (b_hart_enable),
      .fabric_reset  (b_fabric_reset),
      .fifo_free     (b_fifo_free),
      .fifo_wr_valid (fifo_wr_valid_b),
      .fifo_wr_data  (fifo_wr_data_b),
      .fifo_wr_entry (fifo_wr_entry_b),
      .enc_idle      (enc_idle),
      .enc_idle_front(enc_idle_front),
      .back_idle     (back_idle_b),
      .ovf_count_gray(ovf_count_gray),
      .clk_fabric    (clk_fabric),
      .rst_fabric_n  (rst_fabric_n),
      .fifo_enable   (fifo_enable),
      .fifo_done     (b_fifo_done),
      .frame_valid   (b_frame_valid),
      .frame_ready   (frame_ready),
      .frame_data    (b_frame_data),
      .frame_entry   (b_frame_entry),
      .ovf_count     (b_ovf_count)
  );

  assign u_copy_b.u_wr_bridge.u_sync.sync_late = u_copy_a.u_wr_bridge.u_sync.sync_late;
  assign u_copy_b.u_rd_bridge.u_sync.sync_late = u_copy_a.u_rd_bridge.u_sync.sync_late;
  assign u_copy_b.u_enable_sync.sync_late = u_copy_a.u_enable_sync.sync_late;
  assign u_copy_b.u_rd_ptr_sync.sync_late = u_copy_a.u_rd_ptr_sync.sync_late;
  assign u_copy_b.u_wr_ptr_sync.sync_late = u_copy_a.u_wr_ptr_sync.sync_late;
  assign u_copy_b.u_ack_sync.sync_late = u_copy_a.u_ack_sync.sync_late;
  assign u_copy_b.u_busy_sync.sync_late = u_copy_a.u_busy_sync.sync_late;
  assign u_copy_b.u_ovf_sync.sync_late = u_copy_a.u_ovf_sync.sync_late;
  assign u_copy_b.u_ram_even.u_macro.read_word = u_copy_a.u_ram_even.u_macro.read_word;
  assign u_copy_b.u_ram_odd.u_macro.read_word = u_copy_a.u_ram_odd.u_macro.read_word;

  // POWER-ON STATE
  always @(*) begin
    if (step_zero) begin
      assume (u_copy_b.sbt_fifo_entry_flags == u_copy_a.sbt_fifo_entry_flags);
      assume (u_copy_b.sbt_fifo_rd_entry_s1 == u_copy_a.sbt_fifo_rd_entry_s1);
      assume (u_copy_b.sbt_fifo_stage_head == u_copy_a.sbt_fifo_stage_head);
      assume (u_copy_b.sbt_fifo_stage_head_entry == u_copy_a.sbt_fifo_stage_head_entry);
      assume (u_copy_b.sbt_fifo_stage_next == u_copy_a.sbt_fifo_stage_next);
      assume (u_copy_b.sbt_fifo_stage_next_entry == u_copy_a.sbt_fifo_stage_next_entry);
      assume (u_copy_b.u_wr_bridge.u_sync.d_last_step == u_copy_a.u_wr_bridge.u_sync.d_last_step);
      assume (u_copy_b.u_rd_bridge.u_sync.d_last_step == u_copy_a.u_rd_bridge.u_sync.d_last_step);
      assume (u_copy_b.u_enable_sync.d_last_step == u_copy_a.u_enable_sync.d_last_step);
      assume (u_copy_b.u_rd_ptr_sync.d_last_step == u_copy_a.u_rd_ptr_sync.d_last_step);
      assume (u_copy_b.u_wr_ptr_sync.d_last_step == u_copy_a.u_wr_ptr_sync.d_last_step);
      assume (u_copy_b.u_ack_sync.d_last_step == u_copy_a.u_ack_sync.d_last_step);
      assume (u_copy_b.u_busy_sync.d_last_step == u_copy_a.u_busy_sync.d_last_step);
      assume (u_copy_b.u_ovf_sync.d_last_step == u_copy_a.u_ovf_sync.d_last_step);
    end
  end

  // OUTPUTS
  always @(*) begin
    assert (b_hart_enable == a_hart_enable);
    assert (b_fabric_reset == a_fabric_reset);
    assert (b_fifo_free == a_fifo_free);
    assert (b_fifo_done == a_fifo_done);
    assert (b_frame_valid == a_frame_valid);
    assert (b_frame_data == a_frame_data);
    assert (b_frame_entry == a_frame_entry);
    assert (b_ovf_count == a_ovf_count);
  end

  // MACRO WRITE INPUTS
  always @(*) begin
    assert (u_copy_b.sbt_fifo_wr_store_even == u_copy_a.sbt_fifo_wr_store_even);
    assert (u_copy_b.sbt_fifo_wr_store_odd == u_copy_a.sbt_fifo_wr_store_odd);
    assert (u_copy_b.sbt_fifo_wr_addr == u_copy_a.sbt_fifo_wr_addr);
    if (u_copy_a.sbt_fifo_wr_store) assert (fifo_wr_data_b == fifo_wr_data_a);
  end

  // THE WRITE SIDE STAYS DOWN
  // The write bridge needs more than 3 core edges out of reset to come up,
  // so the encoder sees its enable low and no free space until then. The
  // fabric reset to the encoder stays high until the second core edge.
  always @(*) begin
    if (core_edges != 2'd3) begin
      assert (!u_copy_a.u_wr_bridge.bridge_up);
      assert (u_copy_a.u_wr_bridge.hold_count <= {2'd0, core_edges});
      assert (!a_hart_enable);
      assert (a_fifo_free == 8'd0);
    end
    if (core_edges == 2'd0) begin
      assert (!u_copy_a.u_wr_bridge.u_sync.sync_meta[0]);
    end
    if (core_edges == 2'd0 || core_edges == 2'd1) begin
      assert (!u_copy_a.u_wr_bridge.u_sync.sync_out[0]);
      assert (a_fabric_reset);
    end
  end

  // STATE CORRESPONDENCE
  // Every flop of the two copies matches except the registered back-end
  // idle, which differs only after the first core edge, before the write
  // side can store.
  always @(*) begin
    assert (u_copy_b.ovf_count == u_copy_a.ovf_count);
    assert (u_copy_b.sbt_fifo_wr_rd_ptr == u_copy_a.sbt_fifo_wr_rd_ptr);
    assert (u_copy_b.sbt_fifo_wr_ptr == u_copy_a.sbt_fifo_wr_ptr);
    assert (u_copy_b.sbt_fifo_wr_gray == u_copy_a.sbt_fifo_wr_gray);
    assert (u_copy_b.sbt_fifo_wr_free == u_copy_a.sbt_fifo_wr_free);
    assert (u_copy_b.sbt_fifo_entry_flags == u_copy_a.sbt_fifo_entry_flags);
    assert (u_copy_b.sbt_fifo_wr_drain_count == u_copy_a.sbt_fifo_wr_drain_count);
    assert (u_copy_b.sbt_fifo_wr_busy == u_copy_a.sbt_fifo_wr_busy);
    assert (u_copy_b.sbt_fifo_wr_ack == u_copy_a.sbt_fifo_wr_ack);
    assert (u_copy_b.sbt_fifo_wr_ptr_plus1 == u_copy_a.sbt_fifo_wr_ptr_plus1);
    assert (u_copy_b.sbt_fifo_wr_gray_plus1 == u_copy_a.sbt_fifo_wr_gray_plus1);
    assert (u_copy_b.sbt_fifo_wr_room_less0 == u_copy_a.sbt_fifo_wr_room_less0);
    assert (u_copy_b.sbt_fifo_wr_room_less1 == u_copy_a.sbt_fifo_wr_room_less1);
    assert (u_copy_b.sbt_fifo_wr_room_less2 == u_copy_a.sbt_fifo_wr_room_less2);
    assert (u_copy_b.sbt_fifo_wr_room_clear == u_copy_a.sbt_fifo_wr_room_clear);
    assert (u_copy_b.sbt_fifo_wr_room_clear_less1 == u_copy_a.sbt_fifo_wr_room_clear_less1);
    assert (u_copy_b.sbt_fifo_wr_wrote == u_copy_a.sbt_fifo_wr_wrote);
    assert (u_copy_b.sbt_fifo_wr_cleared == u_copy_a.sbt_fifo_wr_cleared);
    assert (u_copy_b.sbt_fifo_rd_ovf_gray_s3 == u_copy_a.sbt_fifo_rd_ovf_gray_s3);
    assert (u_copy_b.sbt_fifo_rd_wr_ptr == u_copy_a.sbt_fifo_rd_wr_ptr);
    assert (u_copy_b.sbt_fifo_rd_ptr == u_copy_a.sbt_fifo_rd_ptr);
    assert (u_copy_b.sbt_fifo_rd_gray == u_copy_a.sbt_fifo_rd_gray);
    assert (u_copy_b.sbt_fifo_rd_en_req == u_copy_a.sbt_fifo_rd_en_req);
    assert (u_copy_b.sbt_fifo_rd_valid_s1 == u_copy_a.sbt_fifo_rd_valid_s1);
    assert (u_copy_b.sbt_fifo_rd_entry_s1 == u_copy_a.sbt_fifo_rd_entry_s1);
    assert (u_copy_b.sbt_fifo_stage_count == u_copy_a.sbt_fifo_stage_count);
    assert (u_copy_b.sbt_fifo_stage_head == u_copy_a.sbt_fifo_stage_head);
    assert (u_copy_b.sbt_fifo_stage_head_entry == u_copy_a.sbt_fifo_stage_head_entry);
    assert (u_copy_b.sbt_fifo_stage_next == u_copy_a.sbt_fifo_stage_next);
    assert (u_copy_b.sbt_fifo_stage_next_entry == u_copy_a.sbt_fifo_stage_next_entry);
    assert (u_copy_b.u_wr_bridge.bridge_up == u_copy_a.u_wr_bridge.bridge_up);
    assert (u_copy_b.u_wr_bridge.bridge_seen == u_copy_a.u_wr_bridge.bridge_seen);
    assert (u_copy_b.u_wr_bridge.hold_count == u_copy_a.u_wr_bridge.hold_count);
    assert (u_copy_b.u_rd_bridge.bridge_up == u_copy_a.u_rd_bridge.bridge_up);
    assert (u_copy_b.u_rd_bridge.bridge_seen == u_copy_a.u_rd_bridge.bridge_seen);
    assert (u_copy_b.u_rd_bridge.hold_count == u_copy_a.u_rd_bridge.hold_count);
    `SBT_LEMMA_SYNC(u_wr_bridge.u_sync)
    `SBT_LEMMA_SYNC(u_rd_bridge.u_sync)
    `SBT_LEMMA_SYNC(u_enable_sync)
    `SBT_LEMMA_SYNC(u_rd_ptr_sync)
    `SBT_LEMMA_SYNC(u_wr_ptr_sync)
    `SBT_LEMMA_SYNC(u_ack_sync)
    `SBT_LEMMA_SYNC(u_busy_sync)
    `SBT_LEMMA_SYNC(u_ovf_sync)

    if (u_copy_b.sbt_fifo_wr_back_idle != u_copy_a.sbt_fifo_wr_back_idle) begin
      assert (core_edges == 2'd1);
    end
  end

endmodule
