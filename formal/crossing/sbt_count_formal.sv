module sbt_count_formal (
    input wire core_tick,
    input wire fabric_tick,
    input wire rst_core_in_n,
    input wire rst_fabric_in_n,
    input wire env_count
);

  localparam ADDR_W = 2;
  localparam COUNT_W = 6;
  localparam LAG = 3'd5;  // fabric cycles from a source value to OVF_COUNT
  localparam SETTLE = 3'd5;  // fabric cycles of both halves up before the lag holds
  localparam HISTORY_W = COUNT_W * LAG;

  wire step_clock = 1'b1;
  wire rst_core_n;
  wire rst_fabric_n;
  wire fabric_reset;
  wire [COUNT_W-1:0] ovf_count;

  // CLOCK ENABLES
  // A step is an edge of either clock, as in the FIFO proof, and the same
  // two monitors hold the fabric to core ratio between 2/5 and 5/2.
  always @(*) begin
    assume (core_tick || fabric_tick);
  end

  sbt_tick_ratio #(
      .WINDOW(2),
      .LIMIT (5)
  ) u_fabric_in_core (
      .step_clock    (step_clock),
      .reference_tick(core_tick),
      .other_tick    (fabric_tick)
  );

  sbt_tick_ratio #(
      .WINDOW(2),
      .LIMIT (5)
  ) u_core_in_fabric (
      .step_clock    (step_clock),
      .reference_tick(fabric_tick),
      .other_tick    (core_tick)
  );

  // Both domains start in reset, and either can be reset at any time.
  reg step_zero = 1'b1;

  always @(posedge step_clock) begin
    step_zero <= 1'b0;
  end

  always @(*) begin
    if (step_zero) assume (!rst_core_in_n && !rst_fabric_in_n);
  end


  sbt_reset_sync u_core_reset (
      .clk      (core_tick),
      .rst_in_n (rst_core_in_n),
      .rst_out_n(rst_core_n)
  );

  sbt_reset_sync u_fabric_reset (
      .clk      (fabric_tick),
      .rst_in_n (rst_fabric_in_n),
      .rst_out_n(rst_fabric_n)
  );

  // SOURCE
  // The encoder's count, cleared by a core reset and when it sees the
  // fabric side go down, and stepped at most once a core cycle.
  reg [COUNT_W-1:0] source_count;
  reg [COUNT_W-1:0] source_gray;

  always @(posedge core_tick or negedge rst_core_n) begin
    if (!rst_core_n) begin
      source_count <= {COUNT_W{1'b0}};
      source_gray  <= {COUNT_W{1'b0}};
    end else if (fabric_reset) begin
      source_count <= {COUNT_W{1'b0}};
      source_gray  <= {COUNT_W{1'b0}};
    end else if (env_count) begin
      source_count <= source_count + 1'b1;
      source_gray  <= (source_count + 1'b1) ^ ((source_count + 1'b1) >> 1);
    end
  end

  // DESIGN
  // Only the handshake and the count path of the FIFO are in the cone of
  // the properties.
  sbt_enc_fifo #(
      .ADDR_W(ADDR_W),
      .OVF_W (COUNT_W)
  ) u_fifo (
      .clk_core      (core_tick),
      .rst_core_n    (rst_core_n),
      .hart_enable   (),
      .fabric_reset  (fabric_reset),
      .fifo_free     (),
      .fifo_wr_valid (1'b0),
      .fifo_wr_data  (64'd0),
      .fifo_wr_entry (1'b0),
      .enc_idle      (1'b1),
      .enc_idle_front(1'b1),
      .ovf_count_gray(source_gray),
      .clk_fabric    (fabric_tick),
      .rst_fabric_n  (rst_fabric_n),
      .fifo_enable   (1'b0),
      .fifo_done     (),
      .frame_valid   (),
      .frame_ready   (1'b0),
      .frame_data    (),
      .frame_entry   (),
      .ovf_count     (ovf_count)
  );

  // HISTORY
  // The source count at each of the last LAG fabric edges, newest first.
  reg [HISTORY_W-1:0] source_history;
  reg [COUNT_W-1:0] count_last;
  reg active_last = 1'b0;
  reg active_before = 1'b0;
  reg [2:0] quiet_cycles = 3'd0;
  wire fabric_active = u_fifo.sbt_fifo_rd_active;
  wire source_clear = !rst_core_n || fabric_reset;

  // A clear is any change of the source other than a step up. The value
  // before the latest clear is kept, with the fabric edges since it. Resets
  // come at least LAG fabric cycles apart, so a window holds at most one
  // clear.
  reg [COUNT_W-1:0] source_last_step;
  reg [COUNT_W-1:0] cleared_from;
  reg [2:0] clear_age = 3'd0;
  wire source_jump = source_count != source_last_step && source_count != source_last_step + 1'b1;

  always @(posedge step_clock) begin
    source_last_step <= source_count;
    if (source_jump) begin
      cleared_from <= source_last_step;
      clear_age    <= 3'd0;
    end else if (fabric_tick && clear_age != LAG) begin
      clear_age <= clear_age + 1'b1;
    end
  end

  always @(*) begin
    if (source_jump) assume (clear_age == LAG);
  end

  // Each load is checked in the step after its fabric edge.
  reg after_tick = 1'b0;

  always @(posedge step_clock) begin
    after_tick <= fabric_tick;
  end

  always @(posedge fabric_tick) begin
    source_history <= {source_history[HISTORY_W-COUNT_W-1:0], source_count};
    count_last     <= ovf_count;
    active_last    <= fabric_active;
    active_before  <= active_last;
  end

  // Fabric cycles with both halves up and no clear of the source.
  always @(posedge step_clock) begin
    if (!rst_fabric_n || !fabric_active || source_clear) begin
      quiet_cycles <= 3'd0;
    end else if (fabric_tick && quiet_cycles != SETTLE) begin
      quiet_cycles <= quiet_cycles + 1'b1;
    end
  end

  wire [COUNT_W-1:0] oldest = source_history[HISTORY_W-COUNT_W+:COUNT_W];
  wire               recent_clear = source_jump || clear_age != LAG;
  wire [COUNT_W-1:0] cleared_value = source_jump ? source_last_step : cleared_from;
  wire [COUNT_W-1:0] oldest_to_cleared = cleared_value - oldest;
  wire [COUNT_W-1:0] oldest_to_count = ovf_count - oldest;
  wire [COUNT_W-1:0] count_behind = source_count - ovf_count;
  wire [COUNT_W-1:0] oldest_behind = source_count - oldest;
  wire [COUNT_W-1:0] count_step = ovf_count - count_last;
  wire               changed = ovf_count != count_last;

  // PROPERTIES
  // Differences are taken modulo the count width.
  always @(*) begin
    if (rst_fabric_n && after_tick && changed) begin
      // A new value is one that the source held within the last LAG fabric
      // edges, so it is never ahead of the source and never a torn code.
      // Across a clear that is a value of the new run up from zero, or one
      // of the old run up to the value before the clear.
      if (!recent_clear) begin
        assert (count_behind <= oldest_behind);
      end else begin
        assert (ovf_count <= source_count || oldest_to_count <= oldest_to_cleared);
      end

      // Between two loads with both halves up it only goes up.
      if (active_last && active_before) assert (count_step < 6'd32);
    end

    // With both halves up for a while it lags the source by at most LAG
    // fabric cycles.
    if (quiet_cycles == SETTLE && rst_fabric_n && fabric_active && !source_clear) begin
      assert (count_behind <= oldest_behind);
    end
  end

  // REACHABILITY
  always @(*) begin
    cover (quiet_cycles == SETTLE && count_behind == 2);
    cover (rst_fabric_n && changed && count_last == 6'd3 && ovf_count == 6'd1);
  end

endmodule
