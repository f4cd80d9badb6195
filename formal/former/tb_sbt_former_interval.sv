module tb_sbt_former_interval;

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CYCLES = 20000;
  localparam int CLEAR_AT = 12000;
  localparam int OPS = SBT_BE_LANES;
  localparam int HEADS = SBT_BE_DP_HEADS;

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic be_clear = 1'b0;
  logic [1:0] cfg_va_code;
  logic [5:0] cfg_bmap;
  logic [15:0] cfg_sync_config;
  logic [7:0] cfg_data_config;
  logic pass_offer = 1'b0;
  logic pass_first;
  logic pass_last;
  logic pass_flush;
  logic [SBT_LANES-1:0] pass_lanes;
  logic [SBT_LANES*SBT_ML_W-1:0] pass_ctrl;
  logic [SBT_MAP_W-1:0] pass_map;
  logic [4:0] pass_map_count;
  logic [OPS-1:0] pass_op_valid;
  logic [OPS*2-1:0] pass_op_lane;
  logic [OPS*64-1:0] pass_op_value;
  logic [OPS*4-1:0] pass_op_length;
  logic [OPS-1:0] pass_op_form;
  logic [OPS-1:0] pass_op_hit;
  logic [OPS*4-1:0] pass_op_index;
  logic [SBT_BP_W-1:0] pass_payload;
  logic beat_ready = 1'b0;
  logic [HEADS-1:0] dp_valid;
  logic [HEADS*SBT_DP_W-1:0] dp_head;
  wire former_ready;
  wire beat_valid;
  wire [SBT_BE_BEAT_W-1:0] beat_data;
  wire [SBT_BE_BEAT_CNT_W-1:0] beat_count;
  wire beat_align;
  wire beat_flush;
  wire [SBT_BE_DP_TAKE_W-1:0] dp_take;
  wire former_idle;
  wire pass_load = pass_offer && former_ready && !be_clear;

  always #1 clk_core = ~clk_core;

  sbt_former dut (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .be_clear       (be_clear),
      .cfg_va_code    (cfg_va_code),
      .cfg_bmap       (cfg_bmap),
      .cfg_sync_config(cfg_sync_config),
      .cfg_data_config(cfg_data_config),
      .pass_load      (pass_load),
      .pass_first     (pass_first),
      .pass_last      (pass_last),
      .pass_flush     (pass_flush),
      .pass_lanes     (pass_lanes),
      .pass_ctrl      (pass_ctrl),
      .pass_map       (pass_map),
      .pass_map_count (pass_map_count),
      .pass_op_valid  (pass_op_valid),
      .pass_op_lane   (pass_op_lane),
      .pass_op_value  (pass_op_value),
      .pass_op_length (pass_op_length),
      .pass_op_form   (pass_op_form),
      .pass_op_hit    (pass_op_hit),
      .pass_op_index  (pass_op_index),
      .pass_payload   (pass_payload),
      .former_ready   (former_ready),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .beat_count     (beat_count),
      .beat_align     (beat_align),
      .beat_flush     (beat_flush),
      .beat_ready     (beat_ready),
      .dp_valid       (dp_valid),
      .dp_head        (dp_head),
      .dp_take        (dp_take),
      .former_idle    (former_idle)
  );

  // OUTPUT QUEUE
  // The data side never writes more tokens than the main side has loaded
  // barriers, as the compressor writes one token for each counted barrier.
  logic [SBT_DP_W-1:0] queue[$];
  int unsigned barriers_loaded;
  int unsigned tokens_pushed;
  int unsigned tokens_taken;
  int unsigned data_taken;
  int unsigned passes_loaded;
  int unsigned seed;

  always_comb begin
    dp_head = '0;
    for (int head = 0; head < HEADS; head++) begin
      dp_valid[head] = head < queue.size();
      if (dp_valid[head]) dp_head[head*SBT_DP_W+:SBT_DP_W] = queue[head];
    end
  end

  function automatic logic [SBT_DP_W-1:0] data_entry();
    logic [SBT_DP_W-1:0] entry = '0;
    int length = $urandom_range(SBT_DADDR_BYTES, 1);
    for (int index = 0; index < length; index++) begin
      entry[SBT_DP_DATA+8*index+:8] = 8'($urandom);
    end
    entry[SBT_DP_LEN+:4] = 4'(length);
    return entry;
  endfunction

  // PASS STIMULUS
  // A pass has at most one barrier lane and at most one op a lane.
  task automatic new_pass();
    int barrier_lane = ($urandom_range(99) < 35) ? $urandom_range(SBT_LANES - 1) : -1;
    logic [SBT_ML_W-1:0] ctrl;
    pass_first = 1'($urandom);
    pass_last  = 1'($urandom);
    pass_flush = ($urandom_range(99) < 5);
    pass_lanes = 4'($urandom);
    for (int lane = 0; lane < SBT_LANES; lane++) begin
      ctrl = SBT_ML_W'($urandom);
      ctrl[SBT_ML_BARRIER+:3] = (lane == barrier_lane) ?
          3'($urandom_range(SBT_BAR_OVF, SBT_BAR_SYNC)) : SBT_BAR_NONE;
      pass_ctrl[lane*SBT_ML_W+:SBT_ML_W] = ctrl;
    end
    pass_map = $urandom;
    pass_map_count = 5'($urandom);
    pass_op_valid = 2'($urandom);
    pass_op_lane[1:0] = 2'($urandom);
    pass_op_lane[3:2] = pass_op_lane[1:0] + 2'($urandom_range(3, 1));
    pass_op_value = {$urandom, $urandom, $urandom, $urandom};
    for (int op = 0; op < OPS; op++) pass_op_length[4*op+:4] = 4'($urandom_range(8, 1));
    pass_op_form = 2'($urandom);
    pass_op_hit = 2'($urandom);
    pass_op_index = 8'($urandom);
    pass_payload = SBT_BP_W'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    pass_payload[SBT_BP_REASON+:4] = 4'($urandom_range(SBT_REASON_CONTEXT, SBT_REASON_ENABLE));
  endtask

  function automatic bit pass_has_barrier();
    for (int lane = 0; lane < SBT_LANES; lane++) begin
      if (pass_lanes[lane] && pass_ctrl[lane*SBT_ML_W+SBT_ML_BARRIER+:3] != SBT_BAR_NONE)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // DRIVER
  // The bench samples the former at the rising edge and drives it at the
  // falling edge, so no input changes at the edge that reads it.
  logic [SBT_BE_DP_TAKE_W-1:0] took;
  logic loaded;
  logic loaded_barrier;

  always @(posedge clk_core) begin
    took <= (rst_core_n && !be_clear) ? dp_take : '0;
    loaded <= pass_load;
    loaded_barrier <= pass_load && pass_has_barrier();
  end

  always @(negedge clk_core) begin
    for (int head = 0; head < int'(took); head++) begin
      if (queue[0][SBT_DP_TOKEN]) tokens_taken++;
      else data_taken++;
      void'(queue.pop_front());
    end
    if (loaded) passes_loaded++;
    if (loaded_barrier) barriers_loaded++;

    if (be_clear) begin
      queue.delete();
      barriers_loaded = 0;
      tokens_pushed   = 0;
    end else if (rst_core_n && queue.size() < SBT_DP_DEPTH && $urandom_range(99) < 60) begin
      if (tokens_pushed < barriers_loaded && $urandom_range(99) < 40) begin
        queue.push_back(SBT_DP_W'(1) << SBT_DP_TOKEN);
        tokens_pushed++;
      end else begin
        queue.push_back(data_entry());
      end
    end

    if (!pass_offer || loaded) begin
      pass_offer = ($urandom_range(99) < 50);
      new_pass();
    end
    beat_ready = !be_clear && ($urandom_range(99) < 70);
  end

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_va_code = 2'($urandom);
    cfg_bmap = 6'($urandom_range(32, 1));
    cfg_sync_config = 16'h8000 | 16'($urandom);
    cfg_data_config = {4'd0, 2'($urandom), 2'($urandom_range(3, 1))};
    new_pass();
    repeat (4) @(negedge clk_core);
    rst_core_n = 1'b1;
    repeat (CLEAR_AT) @(negedge clk_core);
    be_clear = 1'b1;
    repeat (3) @(negedge clk_core);
    be_clear = 1'b0;
    repeat (CYCLES - CLEAR_AT) @(posedge clk_core);
    if (tokens_taken < 100 || data_taken < 1000 || passes_loaded < 1000) begin
      $display("FAIL: %0d tokens, %0d data packets and %0d passes taken", tokens_taken, data_taken,
               passes_loaded);
    end else begin
      $display("PASS: %0d tokens, %0d data packets and %0d passes taken", tokens_taken, data_taken,
               passes_loaded);
    end
    $finish;
  end

endmodule
