// Timebase and its mutated copy side by side from reset.

module sbt_timebase_m085_miter (
    input wire clk_core,
    input wire rst_core_n,
    input wire [63:0] time_gray
);

  // GOLD AND GATE
  wire [63:0] gold_time_count;
  wire [63:0] gate_time_count;

  sbt_timebase u_gold (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .time_gray (time_gray),
      .time_count(gold_time_count)
  );

  sbt_timebase_gate u_gate (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .time_gray (time_gray),
      .time_count(gate_time_count)
  );

  // CORE EDGES SINCE RESET
  reg step_zero = 1'b1;
  reg [1:0] core_edges;  // counted up to 2

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_edges <= 2'd0;
    end else if (core_edges != 2'd2) begin
      core_edges <= core_edges + 2'd1;
    end
  end

  always @(*) begin
    if (step_zero) assume (!rst_core_n);
  end

  // COUNT AND STATE
  // The gate's upper half leaves reset at all ones and reaches time_count
  // only after the first core edge. The second edge loads it from the
  // synchronizer in both copies.
  always @(*) begin
    assert (u_gate.u_gray_sync.sync_meta == u_gold.u_gray_sync.sync_meta);
    assert (u_gate.u_gray_sync.sync_out == u_gold.u_gray_sync.sync_out);
    assert (u_gate.sbt_tb_gray_lo_s1 == u_gold.sbt_tb_gray_lo_s1);
    assert (core_edges != 2'd3);
    if (core_edges != 2'd1) assert (gate_time_count == gold_time_count);
    if (core_edges == 2'd0) begin
      assert (u_gold.sbt_tb_hi_s1 == 32'd0);
      assert (u_gate.sbt_tb_hi_s1 == {32{1'b1}});
      assert (u_gold.sbt_tb_hi_s2 == 32'd0 && u_gate.sbt_tb_hi_s2 == 32'd0);
      assert (u_gold.sbt_tb_lo_s2 == 32'd0 && u_gate.sbt_tb_lo_s2 == 32'd0);
      assert (u_gold.sbt_tb_gray_lo_s1 == 32'd0);
    end else begin
      assert (u_gate.sbt_tb_hi_s1 == u_gold.sbt_tb_hi_s1);
    end
    if (core_edges == 2'd2) begin
      assert (u_gate.sbt_tb_hi_s2 == u_gold.sbt_tb_hi_s2);
      assert (u_gate.sbt_tb_lo_s2 == u_gold.sbt_tb_lo_s2);
    end
  end

  // The difference is real, so the row needs its readers to ignore it.
  always @(*) begin
    cover (core_edges == 2'd1 && gate_time_count != gold_time_count);
  end

endmodule
