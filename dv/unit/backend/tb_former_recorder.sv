module sbt_former (
    input logic clk_core,
    input logic rst_core_n,
    input logic be_clear,
    input logic [1:0] cfg_va_code,
    input logic [5:0] cfg_bmap,
    input logic [15:0] cfg_sync_config,
    input logic [7:0] cfg_data_config,
    input logic pass_load,
    input logic pass_first,
    input logic pass_last,
    input logic pass_flush,
    input logic [3:0] pass_lanes,
    input logic [39:0] pass_ctrl,
    input logic [31:0] pass_map,
    input logic [4:0] pass_map_count,
    input logic [1:0] pass_op_valid,
    input logic [3:0] pass_op_lane,
    input logic [127:0] pass_op_value,
    input logic [7:0] pass_op_length,
    input logic [1:0] pass_op_form,
    input logic [1:0] pass_op_hit,
    input logic [7:0] pass_op_index,
    input logic [188:0] pass_payload,
    output logic former_ready,
    output logic beat_valid,
    output logic [127:0] beat_data,
    output logic [4:0] beat_count,
    output logic beat_align,
    output logic beat_flush,
    input logic beat_ready,
    input logic [2:0] dp_valid,
    input logic [230:0] dp_head,
    output logic [1:0] dp_take,
    output logic former_idle
);

  import tb_backend_pkg::*;

  // Data packets never reach the back end's own bench
  assign dp_take = 2'd0;

  int run_left;  // cycles left in the current low or high run
  int waited;  // cycles since ready was last high
  bit arrival_odd;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      former_ready <= 1'b0;
      run_left <= 0;
      waited <= 0;
      arrival_odd <= 1'b0;
    end else begin
      case (ready_mode)
        READY_RUNS: begin
          if (run_left == 0) begin
            former_ready <= !former_ready;
            run_left <= former_ready ? ready_low_cycles - 1 : $urandom_range(5);
          end else begin
            run_left <= run_left - 1;
          end
        end
        READY_FALL_ON_ARRIVAL: former_ready <= !pass_arriving;
        // Every other arrival raises ready and the others leave it low, so
        // ready also rises while the slot holds the pass before. Nothing
        // arrives while the slot and s4 are both full, so ready also rises
        // after a few cycles without an arrival.
        READY_RISE_ON_ARRIVAL: begin
          if (pass_arriving) arrival_odd <= !arrival_odd;
          former_ready <= (pass_arriving && !arrival_odd) || waited >= 3;
          waited <= (pass_arriving || waited >= 3) ? 0 : waited + 1;
        end
        default: former_ready <= $urandom_range(99) < ready_percent;
      endcase
    end
  end

  assign beat_valid  = 1'b0;
  assign beat_data   = '0;
  assign beat_count  = '0;
  assign beat_align  = 1'b0;
  assign beat_flush  = 1'b0;
  assign former_idle = 1'b1;

  always @(posedge clk_core) begin
    if (rst_core_n && pass_load) begin
      pass_t got;
      if (!former_ready) fail("pass_load while former_ready is low");
      if (be_clear) fail("pass_load during be_clear");
      got.name = "";
      got.first = pass_first;
      got.last = pass_last;
      got.flush = pass_flush;
      got.lanes = pass_lanes;
      got.ctrl = pass_ctrl;
      got.map = pass_map;
      got.map_count = pass_map_count;
      got.op_valid = pass_op_valid;
      got.op_form = pass_op_form;
      got.op_hit = pass_op_hit;
      got.has_payload = 1'b1;
      got.payload = pass_payload;
      for (int k = 0; k < 2; k++) begin
        got.op_lane[k]   = pass_op_lane[k*2+:2];
        got.op_value[k]  = pass_op_value[k*64+:64];
        got.op_length[k] = pass_op_length[k*4+:4];
        got.op_index[k]  = pass_op_index[k*4+:4];
      end
      check_pass(got, cfg_va_code, cfg_bmap, cfg_sync_config, cfg_data_config);
    end
  end

  // The packer sees no beats here.
  wire unused_ready = beat_ready;

endmodule
