`timescale 1ns / 1ps

module tb_sbt_dp_queue;

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Depth = SBT_DP_DEPTH;
  localparam int Lanes = SBT_DP_LANES;
  localparam int Heads = SBT_BE_DP_HEADS;

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic fabric_reset = 1'b0;
  logic [SBT_DP_PUSH_W-1:0] dp_push = '0;
  logic [Lanes*SBT_DP_W-1:0] dp_data = '0;
  wire [SBT_DP_PUSH_W-1:0] dp_take;
  wire evq_take;
  wire bq_take;
  wire fifo_wr_valid;
  wire [SBT_WORD_W-1:0] fifo_wr_data;
  wire fifo_wr_entry;
  wire back_idle;
  int take_want;  // heads the former side takes this cycle, read by the taker

  always #1 clk_core = ~clk_core;

  sbt_enc_back dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .cfg_hart('0),
      .cfg_data('0),
      .hart_enable(1'b1),
      .fabric_reset(fabric_reset),
      .me_push(1'b0),
      .me_entry('0),
      .bp_push('0),
      .bp_data('0),
      .evq_take(evq_take),
      .bq_take(bq_take),
      .fifo_free(8'd128),
      .fifo_wr_valid(fifo_wr_valid),
      .fifo_wr_data(fifo_wr_data),
      .fifo_wr_entry(fifo_wr_entry),
      .dp_push(dp_push),
      .dp_data(dp_data),
      .dp_take(dp_take),
      .data_idle(1'b1),
      .back_idle(back_idle)
  );

  // REFERENCE QUEUE
  logic [SBT_DP_W-1:0] reference[$];
  longint cycle;
  int unsigned errors;
  int unsigned checked;
  int credits;  // the data unit's count, back only through dp_take
  int take_due;

  // COVERAGE
  int unsigned push_bank[SBT_BE_DP_BANKS][Lanes+1];  // push count by the bank of its first entry
  int unsigned take_bank[SBT_BE_DP_BANKS][Heads+1];
  int unsigned full_cycles;
  int unsigned full_refill;  // credit spent in the cycle it came back to a full queue
  int unsigned busy_resets;
  int unsigned reset_takes;  // heads taken in the cycle a fabric reset arrives
  int unsigned reset_pushes;
  int unsigned wraps;
  int written;  // entries since the last reset, for the bank of the next push
  int taken_total;

  string section = "reset";

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d, %s: %s", cycle, section, what);
  endfunction

  // CHECKS
  // Outputs are sampled at the edge, before the queue updates. An entry
  // pushed in one cycle is a head in the next.
  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      reference.delete();
      credits = Depth;
      take_due = 0;
      written = 0;
      taken_total = 0;
    end else begin
      check();
    end
    cycle++;
  end

  task automatic check();
    int taken = int'(dut.sbt_eb_dp_pop);
    int pushed = int'(dp_push);
    for (int head = 0; head < Heads; head++) begin
      bit expect_valid = reference.size() > head;
      if (dut.sbt_eb_dp_valid[head] !== expect_valid)
        fail(
            $sformatf(
            "head %0d valid %0b with %0d entries", head, dut.sbt_eb_dp_valid[head], reference.size()
            ));
      if (expect_valid) begin
        checked++;
        if (dut.sbt_eb_dp_head[head*SBT_DP_W+:SBT_DP_W] !== reference[head])
          fail($sformatf(
               "head %0d is %h, expected %h",
               head,
               dut.sbt_eb_dp_head[head*SBT_DP_W+:SBT_DP_W],
               reference[head]
               ));
      end
    end
    if (int'(dp_take) !== take_due)
      fail($sformatf("dp_take %0d, expected %0d a cycle after the take", dp_take, take_due));
    if (taken > reference.size()) fail($sformatf("%0d taken from %0d", taken, reference.size()));

    // Coverage
    if (reference.size() == Depth) full_cycles++;
    if (reference.size() - taken + pushed == Depth && dp_take != 0 && pushed != 0) full_refill++;
    if (fabric_reset && reference.size() != 0) busy_resets++;
    if (fabric_reset && taken != 0) reset_takes++;
    if (fabric_reset && pushed != 0) reset_pushes++;
    if (!fabric_reset) begin
      push_bank[written%SBT_BE_DP_BANKS][pushed]++;
      take_bank[taken_total%SBT_BE_DP_BANKS][taken]++;
      if (written % Depth + pushed > Depth) wraps++;
    end

    // Update, with the credits counted from dp_take alone
    credits += int'(dp_take) - pushed;
    take_due = fabric_reset ? 0 : taken;
    for (int k = 0; k < taken && reference.size() != 0; k++) void'(reference.pop_front());
    if (fabric_reset) begin
      reference.delete();
      credits = Depth;
      written = 0;
      taken_total = 0;
    end else begin
      for (int k = 0; k < pushed; k++) reference.push_back(dp_data[k*SBT_DP_W+:SBT_DP_W]);
      written += pushed;
      taken_total += taken;
    end
    if (credits < 0) fail("pushed past the credits");
    if (credits + reference.size() + take_due != Depth)
      fail($sformatf(
           "credits %0d with %0d entries held and %0d due", credits, reference.size(), take_due));
  endtask

  // STIMULUS
  int push_percent;
  int take_percent;
  int reset_per_mille;
  int reset_left;

  function automatic logic [SBT_DP_W-1:0] random_entry();
    logic [SBT_DP_W-1:0] value;
    for (int bit_index = 0; bit_index < SBT_DP_W; bit_index += 32) begin
      value = (value << 32) | SBT_DP_W'($urandom);
    end
    return value;
  endfunction

  // Pushes follow the credits, and a credit can be spent in the cycle it
  // comes back. A fabric reset lasts 1 to 4 cycles.
  task automatic drive();
    int space = credits + int'(dp_take);
    int count = $urandom_range(99) < push_percent ? $urandom_range(1, Lanes) : 0;
    if (reset_left > 0) reset_left--;
    else if ($urandom_range(999) < reset_per_mille) reset_left = $urandom_range(1, 4);
    fabric_reset = reset_left > 0;
    if (count > space) count = space;
    dp_push = SBT_DP_PUSH_W'(count);
    for (int k = 0; k < Lanes; k++) dp_data[k*SBT_DP_W+:SBT_DP_W] = random_entry();
    take_want = $urandom_range(99) < take_percent ? $urandom_range(1, Heads) : 0;
  endtask

  task automatic traffic(input int push, input int take, input int resets, input int cycles);
    push_percent = push;
    take_percent = take;
    reset_per_mille = resets;
    repeat (cycles) begin
      @(negedge clk_core);
      drive();
    end
  endtask

  task automatic push_only(input int count);
    @(negedge clk_core);
    fabric_reset = 1'b0;
    take_want = 0;
    dp_push = SBT_DP_PUSH_W'(count);
    for (int k = 0; k < Lanes; k++) dp_data[k*SBT_DP_W+:SBT_DP_W] = random_entry();
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    reset_left = 0;
    take_want = 0;
    repeat (4) @(negedge clk_core);

    // Traffic from the first cycle out of reset, filled to the brim
    section = "fill";
    rst_core_n = 1'b1;
    push_percent = 100;
    take_percent = 0;
    reset_per_mille = 0;
    drive();
    traffic(100, 0, 0, 12);
    traffic(100, 100, 0, 40);
    traffic(0, 100, 0, 20);

    // Every push count from every start bank, drained by every take count
    section = "banks";
    for (int start = 0; start < SBT_BE_DP_BANKS; start++) begin
      for (int count = 1; count <= Lanes; count++) begin
        automatic int pad = (start - written % SBT_BE_DP_BANKS + SBT_BE_DP_BANKS) % SBT_BE_DP_BANKS;
        if (pad != 0) push_only(pad);
        push_only(count);
        traffic(0, 100, 0, 6);
      end
    end

    // Near empty and near full
    section = "balance";
    traffic(40, 90, 0, 400);
    traffic(100, 30, 0, 400);
    traffic(100, 90, 0, 400);
    traffic(0, 100, 0, 20);

    // Fabric resets with the queue busy, and traffic straight after each
    section = "fabric reset";
    traffic(100, 0, 0, 8);
    traffic(100, 100, 0, 1);
    fabric_reset = 1'b1;
    take_want = 3;
    @(negedge clk_core);
    fabric_reset = 1'b0;
    drive();
    traffic(90, 60, 20, 600);

    // Random phases of every balance
    section = "random";
    for (int phase = 0; phase < 200; phase++) begin
      traffic($urandom_range(100), $urandom_range(100), $urandom_range(3) == 0 ? $urandom_range(20
              ) : 0, $urandom_range(20, 200));
    end

    // A core reset in mid-traffic, with traffic in the first cycle after it
    section = "core reset";
    traffic(90, 50, 0, 30);
    rst_core_n = 1'b0;
    fabric_reset = 1'b0;
    reset_left = 0;
    dp_push = '0;
    take_want = 0;
    repeat (3) @(negedge clk_core);
    rst_core_n = 1'b1;
    drive();
    traffic(90, 50, 0, 300);
    traffic(0, 100, 0, 20);

    report();
    $finish;
  end

  task automatic report();
    int unsigned holes = 0;
    for (int bank = 0; bank < SBT_BE_DP_BANKS; bank++) begin
      for (int count = 1; count <= Lanes; count++) if (push_bank[bank][count] == 0) holes++;
      for (int count = 1; count <= Heads; count++) if (take_bank[bank][count] == 0) holes++;
    end
    $display("heads checked %0d, full cycles %0d, refills at full %0d, wraps %0d", checked,
             full_cycles, full_refill, wraps);
    $display("busy fabric resets %0d, takes in a reset cycle %0d, pushes in one %0d", busy_resets,
             reset_takes, reset_pushes);
    if (holes != 0) fail($sformatf("%0d push or take counts never met a bank", holes));
    if (full_cycles == 0 || full_refill == 0 || busy_resets == 0 || reset_takes == 0 ||
        reset_pushes == 0 || wraps == 0)
      fail("a corner was not reached");
    if (errors == 0) $display("PASS: tb_sbt_dp_queue seed %0d", seed);
    else $display("FAIL: tb_sbt_dp_queue seed %0d, %0d errors", seed, errors);
  endtask

endmodule
