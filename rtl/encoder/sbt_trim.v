// Whole-byte length of a sign-extended value, shared by the address and data compressors.

module sbt_trim (
    value,
    length
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BYTES = SBT_ADDR_W / 8;

  input wire [SBT_ADDR_W-1:0] value;
  output reg [3:0] length;  // 1 to 8 bytes

  wire [SBT_ADDR_W-1:0] sbt_trim_run;
  reg [BYTES-1:0] sbt_trim_byte_zero;
  integer b;

  // SIGN RUN
  // After Posit Decoder analysis, sections 2(2) and 2(3). The value is
  // inverted on its sign, the sign position is shifted out, and the leading
  // zero run is counted in bytes, which is all the length needs.
  assign sbt_trim_run = {value[SBT_ADDR_W-2:0], 1'b0} ^
      {value[SBT_ADDR_W-1] ? {(SBT_ADDR_W - 1) {1'b1}} : {(SBT_ADDR_W - 1) {1'b0}}, 1'b0};

  always @(*) begin
    for (b = 0; b < BYTES; b = b + 1) begin
      sbt_trim_byte_zero[b] = ~|sbt_trim_run[b*8+:8];
    end
  end

  // BYTE COUNT
  always @(*) begin
    casez (sbt_trim_byte_zero)
      8'b0???????: length = 4'd8;
      8'b10??????: length = 4'd7;
      8'b110?????: length = 4'd6;
      8'b1110????: length = 4'd5;
      8'b11110???: length = 4'd4;
      8'b111110??: length = 4'd3;
      8'b1111110?: length = 4'd2;
      default: length = 4'd1;
    endcase
  end

endmodule
