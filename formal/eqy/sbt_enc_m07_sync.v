module sbt_sync_cell #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // The proof turns clocks into enables, so a flop on a constant clock loads
  // on every solver step. sync_late is left undriven, which the proof flow
  // turns into a free input.
  wire             step_clock = 1'b1;
  wire [WIDTH-1:0] sync_late;
  reg  [WIDTH-1:0] sync_meta;
  reg  [WIDTH-1:0] sync_out;
  reg  [WIDTH-1:0] d_last_step;

  // A bit that changed in the solver step before the sampling edge may
  // resolve to the value it had before that step. The choice depends only on
  // the input, so twins in a miter that see the same input and take the same
  // late bits resolve alike, whatever they sampled earlier.
  wire [WIDTH-1:0] sync_old = sync_late & (d ^ d_last_step);

  always @(posedge step_clock) begin
    d_last_step <= d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta <= RESET_VALUE;
      sync_out  <= RESET_VALUE;
    end else begin
      sync_meta <= d ^ sync_old;
      sync_out  <= sync_meta;
    end
  end

  assign q = sync_out;

endmodule
