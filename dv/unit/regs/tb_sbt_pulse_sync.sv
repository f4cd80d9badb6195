`timescale 1ns / 1ps

module tb_sbt_pulse_sync;

  localparam int WIDTH = 8;
  localparam realtime CORE_PERIOD = 1.667;
  localparam int BOUND_CYCLES = 8;  // fabric cycles from a high trigger to the status bit
  localparam int CARRY_AFTER = 20;  // core cycles after a fabric reset before triggers count
  localparam int DROP_LAST = 11;  // last core edge after a fabric reset that never carries
  localparam int CARRY_FIRST = 19;  // first core edge after a fabric reset that always carries

  // DUT SIGNALS
  logic             clk_src = 1'b0;
  logic             rst_src_n = 1'b0;
  logic [WIDTH-1:0] pulse_src;
  logic             clk_dst = 1'b0;
  logic             rst_dst_n = 1'b0;
  logic [WIDTH-1:0] pulse_dst;

  sbt_pulse_sync #(
      .WIDTH(WIDTH)
  ) dut (
      .clk_src  (clk_src),
      .rst_src_n(rst_src_n),
      .pulse_src(pulse_src),
      .clk_dst  (clk_dst),
      .rst_dst_n(rst_dst_n),
      .pulse_dst(pulse_dst)
  );

  // CLOCKS
  // The fabric period follows the ratio under test, from 0.4 to 2.5 times
  // the core frequency.
  realtime dst_period = 2.5;
  real ratios[6] = '{0.4, 0.5, 0.667, 1.0, 1.6, 2.5};

  always #(CORE_PERIOD / 2) clk_src = ~clk_src;

  initial begin
    #($urandom_range(1, 2000) * 1ps);
    forever #(dst_period / 2) clk_dst = ~clk_dst;
  end

  // STIMULUS
  int unsigned density = 0;  // percent chance of a high cycle
  int unsigned burst_left[WIDTH];
  bit quiet = 1'b1;
  logic [WIDTH-1:0] forced = '0;  // directed high cycles
  logic [WIDTH-1:0] random_src = '0;
  logic [WIDTH-1:0] window_src = '0;  // pulses placed on one core edge

  assign pulse_src = random_src | window_src;
  int unsigned steps = 0;

  always @(posedge clk_src) begin
    #0.05;
    for (int b = 0; b < WIDTH; b++) begin
      bit high;
      high = 1'b0;
      if (!quiet && rst_src_n) begin
        if (burst_left[b] != 0) begin
          high = 1'b1;
          burst_left[b]--;
        end else if ($urandom_range(0, 99) < density) begin
          high = 1'b1;
          if ($urandom_range(0, 15) == 0) burst_left[b] = $urandom_range(1, 13);
        end
      end
      random_src[b] <= high | (forced[b] & rst_src_n);
    end
  end

  // SCOREBOARD
  // Each high cycle must be followed by an output pulse within the bound. A
  // pulse covers every earlier high cycle, because several steps can merge
  // into one output pulse. An output pulse needs a high cycle within the
  // bound before it.
  realtime deadline[WIDTH][$];
  realtime step_time[WIDTH][$];
  realtime last_step[WIDTH];
  bit checking = 1'b1;
  int unsigned errors = 0;
  int unsigned out_pulses = 0;
  real worst_latency = 0.0;  // fabric cycles, single high cycles only
  realtime first_out = 0.0;  // first output pulse since the last clear

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  always @(posedge clk_src) begin
    for (int b = 0; b < WIDTH; b++) begin
      if (pulse_src[b] && rst_src_n) begin
        steps++;
        step_time[b].push_back($realtime);
        deadline[b].push_back($realtime - CORE_PERIOD + BOUND_CYCLES * dst_period);
        last_step[b] = $realtime;
      end
    end
  end

  always @(posedge clk_dst) begin
    for (int b = 0; b < WIDTH; b++) begin
      if (pulse_dst[b] && rst_dst_n) begin
        if (first_out == 0.0) first_out = $realtime;
        out_pulses++;
        if (checking && last_step[b] < $realtime - BOUND_CYCLES * dst_period - CORE_PERIOD)
          fail($sformatf("bit %0d pulses with no trigger before it", b));
        while (step_time[b].size() != 0 && step_time[b][0] < $realtime) begin
          real latency;
          latency = ($realtime - (step_time[b][0] - CORE_PERIOD)) / dst_period;
          if (step_time[b].size() == 1 && latency > worst_latency) worst_latency = latency;
          void'(step_time[b].pop_front());
          void'(deadline[b].pop_front());
        end
      end
      if (checking && deadline[b].size() != 0 && deadline[b][0] < $realtime) begin
        fail($sformatf(
             "bit %0d trigger at %0t not seen within %0d fabric cycles",
             b,
             step_time[b][0],
             BOUND_CYCLES
             ));
        void'(step_time[b].pop_front());
        void'(deadline[b].pop_front());
      end
    end
  end

  function automatic void forget();
    for (int b = 0; b < WIDTH; b++) begin
      step_time[b].delete();
      deadline[b].delete();
    end
  endfunction

  // PHASES
  task automatic run(int unsigned cycles, int unsigned percent);
    density = percent;
    quiet   = 1'b0;
    repeat (cycles) @(posedge clk_src);
    quiet = 1'b1;
  endtask

  task automatic settle();
    quiet = 1'b1;
    #((BOUND_CYCLES + 2) * dst_period + 2 * CORE_PERIOD);
  endtask

  task automatic set_ratio(real ratio);
    dst_period = CORE_PERIOD / ratio;
    #(4 * dst_period);
  endtask

  // A core-domain reset with no trigger around it must not set anything.
  // The release is synchronous, as from the reset synchronizer.
  task automatic source_reset();
    int pulses_before;
    settle();
    pulses_before = out_pulses;
    #($urandom_range(1, 1667) * 1ps);
    rst_src_n = 1'b0;
    repeat ($urandom_range(1, 24)) @(posedge clk_src);
    #0.05;
    rst_src_n = 1'b1;
    repeat (24) @(posedge clk_src);
    settle();
    if (out_pulses != pulses_before) fail("a core-side reset raised a pulse");
  endtask

  // A trigger in the last cycles before a core-domain reset is still
  // recorded, once and in time. The reset follows the high cycle by 0 to 3
  // fabric cycles at a random phase.
  task automatic trigger_then_source_reset();
    int pulses_before;
    int unsigned bit_index;
    settle();
    for (int offset = 0; offset <= 3; offset++) begin
      bit_index = $urandom_range(0, WIDTH - 1);
      pulses_before = out_pulses;
      @(posedge clk_src);
      #0.1;
      forced[bit_index] = 1'b1;
      @(posedge clk_src);
      #0.1;
      forced[bit_index] = 1'b0;
      @(posedge clk_src);
      #0.1;
      repeat (offset) @(posedge clk_dst);
      #($urandom_range(1, 1000) * 1ps);
      rst_src_n = 1'b0;
      repeat ($urandom_range(1, 24)) @(posedge clk_src);
      #0.05;
      rst_src_n = 1'b1;
      settle();
      if (out_pulses != pulses_before + 1) begin
        fail($sformatf(
             "trigger %0d fabric cycles before a core reset gave %0d pulses",
             offset,
             out_pulses - pulses_before
             ));
      end
    end
  endtask

  task automatic destination_reset(bit busy);
    int pulses_before;
    if (busy) begin
      density = 40;
      quiet   = 1'b0;
    end else begin
      settle();
    end
    #($urandom_range(1, 4000) * 1ps);
    rst_dst_n = 1'b0;
    checking  = 1'b0;
    repeat ($urandom_range(1, 12)) @(posedge clk_dst);
    quiet = 1'b1;
    repeat (2) @(posedge clk_src);
    @(posedge clk_dst);
    #0.05;
    forget();
    rst_dst_n = 1'b1;
    pulses_before = out_pulses;
    repeat (CARRY_AFTER) @(posedge clk_src);
    settle();
    if (out_pulses != pulses_before) fail("a fabric-side reset raised a pulse");
    checking = 1'b1;
  endtask

  // One trigger on a chosen core edge after a fabric reset. Edge 1 is the
  // first rising edge of clk_core after the fabric domain leaves reset, and
  // edge 0 stands for a pulse while it is still in reset. Up to DROP_LAST
  // the pulse must be lost and from CARRY_FIRST on it must be carried in
  // time. Edges between are logged only. About half of the trials also
  // reset the core domain with the fabric and release it on a random edge
  // before the pulse, at the latest on the edge before it.
  string window_carried[$];  // edge and ratio of each carried pulse in the open window

  task automatic fabric_reset_window(int unsigned pulse_edge, bit core_reset);
    int pulses_before;
    int unsigned bit_index;
    realtime pulse_time;
    settle();
    bit_index = $urandom_range(0, WIDTH - 1);
    #($urandom_range(1, 4000) * 1ps);
    rst_dst_n = 1'b0;
    checking  = 1'b0;
    if (core_reset) begin
      #($urandom_range(1, 1000) * 1ps);
      rst_src_n = 1'b0;
    end
    repeat ($urandom_range(1, 12)) @(posedge clk_dst);
    if (pulse_edge == 0) begin
      if (core_reset) begin
        @(posedge clk_src);
        #0.05;
        rst_src_n = 1'b1;
      end
      @(posedge clk_src);
      #0.05;
      window_src[bit_index] = 1'b1;
      @(posedge clk_src);
      #0.05;
      window_src[bit_index] = 1'b0;
    end
    repeat (2) @(posedge clk_src);
    @(posedge clk_dst);
    #0.05;
    forget();
    pulses_before = out_pulses;
    first_out = 0.0;
    rst_dst_n = 1'b1;

    if (pulse_edge != 0) begin
      for (int edge_index = 1; edge_index < pulse_edge; edge_index++) begin
        @(posedge clk_src);
        #0.05;
        if (core_reset && !rst_src_n && $urandom_range(0, pulse_edge - edge_index - 1) == 0)
          rst_src_n = 1'b1;
      end
      window_src[bit_index] = 1'b1;
      @(posedge clk_src);
      pulse_time = $realtime;
      #0.05;
      window_src[bit_index] = 1'b0;
    end

    repeat (CARRY_FIRST + 8) @(posedge clk_src);
    settle();
    if (pulse_edge <= DROP_LAST && out_pulses != pulses_before) begin
      fail($sformatf(
           "trigger on core edge %0d after a fabric reset gave %0d pulses",
           pulse_edge,
           out_pulses - pulses_before
           ));
    end else if (pulse_edge >= CARRY_FIRST && out_pulses != pulses_before + 1) begin
      fail($sformatf(
           "trigger on core edge %0d after a fabric reset gave %0d pulses",
           pulse_edge,
           out_pulses - pulses_before
           ));
    end else if (pulse_edge >= CARRY_FIRST &&
                 first_out - (pulse_time - CORE_PERIOD) > BOUND_CYCLES * dst_period) begin
      fail($sformatf(
           "trigger on core edge %0d after a fabric reset took %0.2f fabric cycles",
           pulse_edge,
           (first_out - (pulse_time - CORE_PERIOD)) / dst_period
           ));
    end else if (pulse_edge > DROP_LAST && pulse_edge < CARRY_FIRST &&
                 out_pulses != pulses_before) begin
      window_carried.push_back($sformatf("%0d at %0.3f", pulse_edge, CORE_PERIOD / dst_period));
    end
    forget();
    checking = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("trigger crossing unit test, seed %0d", seed);
    for (int b = 0; b < WIDTH; b++) begin
      burst_left[b] = 0;
      last_step[b]  = -1.0e9;
    end
    #10;
    rst_src_n = 1'b1;
    #3;
    rst_dst_n = 1'b1;
    repeat (40) @(posedge clk_src);

    foreach (ratios[r]) begin
      set_ratio(ratios[r]);
      run(400, 3);
      settle();
      run(400, 30);
      settle();
      run(200, 95);
      settle();
      source_reset();
      trigger_then_source_reset();
      run(300, 20);
      settle();
      destination_reset(1'b0);
      run(300, 20);
      settle();
      destination_reset(1'b1);
      run(300, 20);
      settle();
      for (int pulse_edge = 0; pulse_edge <= CARRY_AFTER + 4; pulse_edge++) begin
        fabric_reset_window(pulse_edge, pulse_edge != 1 && $urandom_range(0, 1) == 1);
        if (pulse_edge % 8 == 7) source_reset();
      end
      run(300, 20);
      settle();
    end
    repeat (6) begin
      set_ratio(0.4 + 2.1 * $urandom_range(0, 1000) / 1000.0);
      run(1000, $urandom_range(1, 60));
      source_reset();
      run(500, $urandom_range(1, 60));
      settle();
    end

    $display("high cycles %0d, output pulses %0d, worst latency %0.2f fabric cycles", steps,
             out_pulses, worst_latency);
    $display("carried between core edges %0d and %0d after a fabric reset: %p", DROP_LAST + 1,
             CARRY_FIRST - 1, window_carried);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #2ms;
    $display("FAIL: time-out");
    $fatal(1);
  end

endmodule
