interface sbt_tb_retire_if (
    input logic clk
);

  logic [3:0]       valid;
  logic [3:0][63:0] start;
  logic [3:0][ 3:0] count;
  logic [3:0][ 5:0] size;
  logic [3:0][ 3:0] kind;
  logic [3:0]       taken;
  logic [3:0][63:0] target;
  logic [3:0][ 1:0] priv;
  logic [3:0][31:0] context_id;
  logic [3:0][ 6:0] cause;

  // MEMORY RECORDS
  logic [3:0]       mr_valid;
  logic [3:0][ 1:0] mr_block;
  logic [3:0][ 4:0] mr_offset;
  logic [3:0]       mr_store;
  logic [3:0][63:0] mr_addr;

  logic             stall;

endinterface
