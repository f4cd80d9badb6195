(* techmap_celltype = "$dff" *)
module sbt_clock_enable_dff (
    CLK,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input wire CLK;
  input wire [WIDTH-1:0] D;
  output wire [WIDTH-1:0] Q;

  wire tick = (CLK == CLK_POLARITY);

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(tick ? D : Q),
      .Q(Q)
  );
endmodule

(* techmap_celltype = "$adff" *)
module sbt_clock_enable_adff (
    CLK,
    ARST,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ARST_POLARITY = 1'b1;
  parameter ARST_VALUE = 0;

  input wire CLK;
  input wire ARST;
  input wire [WIDTH-1:0] D;
  output wire [WIDTH-1:0] Q;

  wire tick = (CLK == CLK_POLARITY);
  wire reset = (ARST == ARST_POLARITY);
  wire [WIDTH-1:0] held;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(reset ? ARST_VALUE : tick ? D : held),
      .Q(held)
  );

  assign Q = reset ? ARST_VALUE : held;
endmodule

(* techmap_celltype = "$aldff" *)
module sbt_clock_enable_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input wire CLK;
  input wire ALOAD;
  input wire [WIDTH-1:0] AD;
  input wire [WIDTH-1:0] D;
  output wire [WIDTH-1:0] Q;

  wire tick = (CLK == CLK_POLARITY);
  wire load = (ALOAD == ALOAD_POLARITY);
  wire [WIDTH-1:0] held;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(load ? AD : tick ? D : held),
      .Q(held)
  );

  assign Q = load ? AD : held;
endmodule
