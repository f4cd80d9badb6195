`timescale 1ns / 1ps

module tb_sbt_queues;

  `include "sbt_defs.vh"

  localparam int MainDepth = SBT_EVQ_DEPTH;
  localparam int BarrierDepth = SBT_BQ_DEPTH;
  localparam int MaxPush = SBT_BQ_BANKS;
  localparam longint MainLatency = 2;  // push to head, in cycles
  localparam longint BarrierLatency = 3;  // one more for the write register

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  logic clear = 1'b0;

  logic evq_push = 1'b0;
  logic [SBT_ME_W-1:0] evq_push_entry = '0;
  logic evq_pop = 1'b0;
  wire evq_head_valid;
  wire [SBT_ME_W-1:0] evq_head_entry;
  wire evq_take;
  wire evq_empty;

  logic [SBT_BQ_PUSH_W-1:0] bq_push = '0;
  logic [SBT_BQ_BANKS*SBT_BP_W-1:0] bq_push_data = '0;
  logic bq_pop = 1'b0;
  wire bq_head_valid;
  wire [SBT_BP_W-1:0] bq_head_payload;
  wire bq_take;
  wire bq_empty;

  always #1 clk_core = ~clk_core;

  sbt_evq u_evq (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clear     (clear),
      .push      (evq_push),
      .push_entry(evq_push_entry),
      .pop       (evq_pop),
      .head_valid(evq_head_valid),
      .head_entry(evq_head_entry),
      .take      (evq_take),
      .empty     (evq_empty)
  );

  sbt_bq u_bq (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .clear       (clear),
      .push        (bq_push),
      .push_data   (bq_push_data),
      .pop         (bq_pop),
      .head_valid  (bq_head_valid),
      .head_payload(bq_head_payload),
      .take        (bq_take),
      .empty       (bq_empty)
  );

  // REFERENCE QUEUES
  typedef struct {
    logic [SBT_ME_W-1:0] data;
    longint stamp;
  } main_item_t;

  typedef struct {
    logic [SBT_BP_W-1:0] data;
    longint stamp;
  } barrier_item_t;

  main_item_t main_ref[$];
  barrier_item_t barrier_ref[$];
  longint cycle;
  int unsigned errors;
  int unsigned main_checked;
  int unsigned barrier_checked;
  int barrier_written;  // payloads since the last clear, for the bank of the next push

  // CREDITS
  // The bench plays the front end: a push spends a credit, and a credit
  // comes back only through the queue's take output. A take is due exactly
  // one cycle after a head is taken, and a clear refills the credits and
  // drops the one in flight.
  bit main_take_due;
  bit barrier_take_due;
  int main_credits;
  int barrier_credits;
  bit use_credits;
  int unsigned main_credit_full;  // credit back with the queue full a cycle ago
  int unsigned barrier_credit_full;
  int unsigned main_credit_spent;  // credit spent in the cycle it came back
  int unsigned barrier_credit_spent;
  int unsigned main_credit_empty;  // credit back from a queue left empty
  int unsigned barrier_credit_empty;

  // COVERAGE
  int unsigned main_full;
  int unsigned barrier_full;
  int unsigned main_full_take;
  int unsigned barrier_full_take;
  int unsigned main_empty_pop;
  int unsigned barrier_empty_pop;
  int unsigned main_push_take;
  int unsigned barrier_push_take;
  int unsigned busy_clears;
  int unsigned main_low_take;  // take with at most two entries held
  int unsigned barrier_low_take;
  int unsigned main_high_take;  // take with at most two entries free
  int unsigned barrier_high_take;
  int unsigned main_held;  // head held for a cycle and then taken
  int unsigned barrier_held;
  bit main_was_held;
  bit barrier_was_held;
  int unsigned bank_pushes[SBT_BQ_BANKS][MaxPush+1];

  string section = "reset";

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d, %s: %s", cycle, section, what);
  endfunction

  // CHECKS
  // Outputs are sampled at the edge, before the queues update. A head is
  // expected exactly when the oldest entry was pushed the queue's latency
  // back.
  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      main_ref.delete();
      barrier_ref.delete();
      barrier_written = 0;
      main_take_due = 1'b0;
      barrier_take_due = 1'b0;
      main_credits = MainDepth;
      barrier_credits = BarrierDepth;
    end else begin
      check_main();
      check_barrier();
    end
    cycle++;
  end

  task automatic check_main();
    bit expect_valid = main_ref.size() != 0 && main_ref[0].stamp + MainLatency <= cycle;
    bit taken = evq_pop && expect_valid;
    if (evq_head_valid !== expect_valid)
      fail($sformatf("main head_valid %0b, expected %0b", evq_head_valid, expect_valid));
    if (evq_head_valid && expect_valid && evq_head_entry !== main_ref[0].data)
      fail($sformatf("main head %h, expected %h", evq_head_entry, main_ref[0].data));
    if (evq_take !== main_take_due)
      fail($sformatf(
           "main take %0b, expected %0b a cycle after the head was taken", evq_take, main_take_due
           ));
    if (evq_empty !== (main_ref.size() == 0))
      fail($sformatf("main empty %0b with %0d entries", evq_empty, main_ref.size()));
    if (evq_pop && !evq_head_valid) main_empty_pop++;
    if (main_ref.size() == MainDepth) main_full++;
    if (main_ref.size() == MainDepth && taken) main_full_take++;
    if (evq_push && taken) main_push_take++;
    if (evq_head_valid) main_checked++;
    if (taken && main_ref.size() <= 2) main_low_take++;
    if (taken && main_ref.size() >= MainDepth - 2) main_high_take++;
    if (taken && main_was_held) main_held++;
    main_was_held = evq_head_valid && !evq_pop && !clear;

    // Credits, counted from the take output alone
    if (evq_take && main_ref.size() + int'(taken) == MainDepth) main_credit_full++;
    if (evq_take && evq_push) main_credit_spent++;
    if (evq_take && main_ref.size() == 0) main_credit_empty++;
    main_credits += int'(evq_take) - int'(evq_push);
    main_take_due = taken && !clear;

    if (taken) void'(main_ref.pop_front());
    if (clear) begin
      main_ref.delete();
      main_credits = MainDepth;
    end else if (evq_push) main_ref.push_back('{data: evq_push_entry, stamp: cycle});
    if (main_credits + main_ref.size() + int'(main_take_due) != MainDepth)
      fail($sformatf(
           "main credits %0d with %0d entries held and %0d due",
           main_credits,
           main_ref.size(),
           main_take_due
           ));
    if (use_credits && main_credits < 0) fail("main pushed past its credits");
  endtask

  task automatic check_barrier();
    bit expect_valid = barrier_ref.size() != 0 && barrier_ref[0].stamp + BarrierLatency <= cycle;
    bit taken = bq_pop && expect_valid;
    if (bq_head_valid !== expect_valid)
      fail($sformatf("barrier head_valid %0b, expected %0b", bq_head_valid, expect_valid));
    if (bq_head_valid && expect_valid && bq_head_payload !== barrier_ref[0].data)
      fail($sformatf("barrier head %h, expected %h", bq_head_payload, barrier_ref[0].data));
    if (bq_take !== barrier_take_due)
      fail($sformatf(
           "barrier take %0b, expected %0b a cycle after the head was taken",
           bq_take,
           barrier_take_due
           ));
    if (bq_empty !== (barrier_ref.size() == 0))
      fail($sformatf("barrier empty %0b with %0d payloads", bq_empty, barrier_ref.size()));
    if (bq_pop && !bq_head_valid) barrier_empty_pop++;
    if (barrier_ref.size() == BarrierDepth) barrier_full++;
    if (barrier_ref.size() == BarrierDepth && taken) barrier_full_take++;
    if (bq_push != 0 && taken) barrier_push_take++;
    if (bq_head_valid) barrier_checked++;
    if (taken && barrier_ref.size() <= 2) barrier_low_take++;
    if (taken && barrier_ref.size() >= BarrierDepth - 2) barrier_high_take++;
    if (taken && barrier_was_held) barrier_held++;
    barrier_was_held = bq_head_valid && !bq_pop && !clear;

    // Credits, counted from the take output alone
    if (bq_take && barrier_ref.size() + int'(taken) == BarrierDepth) barrier_credit_full++;
    if (bq_take && bq_push != 0) barrier_credit_spent++;
    if (bq_take && barrier_ref.size() == 0) barrier_credit_empty++;
    barrier_credits += int'(bq_take) - int'(bq_push);
    barrier_take_due = taken && !clear;

    if (taken) void'(barrier_ref.pop_front());
    if (clear) begin
      barrier_ref.delete();
      barrier_written = 0;
      barrier_credits = BarrierDepth;
    end else begin
      bank_pushes[barrier_written%SBT_BQ_BANKS][bq_push]++;
      for (int k = 0; k < int'(bq_push); k++) begin
        barrier_ref.push_back('{data: bq_push_data[k*SBT_BP_W+:SBT_BP_W], stamp: cycle});
      end
      barrier_written += int'(bq_push);
    end
    if (barrier_credits + barrier_ref.size() + int'(barrier_take_due) != BarrierDepth)
      fail($sformatf(
           "barrier credits %0d with %0d payloads held and %0d due",
           barrier_credits,
           barrier_ref.size(),
           barrier_take_due
           ));
    if (use_credits && barrier_credits < 0) fail("barrier pushed past its credits");
  endtask

  // MACRO PORTS
  // No macro row is read in the cycle it is written, because the read would
  // return the old word.
  for (genvar word = 0; word < SBT_ME_WORDS; word++) begin : g_main_watch
    always @(posedge clk_core) begin
      if (rst_core_n && u_evq.g_word[word].u_ram.wr_enable && u_evq.g_word[word].u_ram.rd_enable &&
          u_evq.g_word[word].u_ram.wr_addr == u_evq.g_word[word].u_ram.rd_addr)
        fail($sformatf("main word %0d reads the row it writes", word));
    end
  end

  for (genvar bank = 0; bank < SBT_BQ_BANKS; bank++) begin : g_barrier_watch
    for (genvar word = 0; word < SBT_BP_WORDS; word++) begin : g_word
      always @(posedge clk_core) begin
        if (rst_core_n && u_bq.g_bank[bank].g_word[word].u_ram.wr_enable &&
            u_bq.g_bank[bank].g_word[word].u_ram.rd_enable &&
            u_bq.g_bank[bank].g_word[word].u_ram.wr_addr ==
            u_bq.g_bank[bank].g_word[word].u_ram.rd_addr)
          fail($sformatf("barrier bank %0d word %0d reads the row it writes", bank, word));
      end
    end
  end

  // STIMULUS
  int main_push_percent;
  int main_pop_percent;
  int barrier_push_percent;
  int barrier_pop_percent;
  int clear_per_mille;

  function automatic logic [SBT_ME_W-1:0] random_entry();
    logic [SBT_ME_W-1:0] value;
    for (int bit_index = 0; bit_index < SBT_ME_W; bit_index += 32) begin
      value = (value << 32) | SBT_ME_W'($urandom);
    end
    return value;
  endfunction

  function automatic logic [SBT_BP_W-1:0] random_payload();
    logic [SBT_BP_W-1:0] value;
    for (int bit_index = 0; bit_index < SBT_BP_W; bit_index += 32) begin
      value = (value << 32) | SBT_BP_W'($urandom);
    end
    return value;
  endfunction

  // Pushes stay within the credits the front end would hold, which are the
  // entries not yet taken at the last edge.
  // With use_credits set, pushes follow the credits instead, and a credit
  // can be spent in the cycle it comes back.
  task automatic drive();
    int barrier_space = BarrierDepth - barrier_ref.size();
    int main_space = MainDepth - main_ref.size();
    int count;
    if (use_credits) begin
      main_space = main_credits + int'(evq_take);
      barrier_space = barrier_credits + int'(bq_take);
    end
    clear = $urandom_range(999) < clear_per_mille;
    if (clear && (main_ref.size() != 0 || barrier_ref.size() != 0)) busy_clears++;
    evq_push = main_space > 0 && $urandom_range(99) < main_push_percent;
    evq_push_entry = random_entry();
    evq_pop = $urandom_range(99) < main_pop_percent;
    count = $urandom_range(99) < barrier_push_percent ? $urandom_range(1, MaxPush) : 0;
    if (count > barrier_space) count = barrier_space;
    bq_push = SBT_BQ_PUSH_W'(count);
    for (int k = 0; k < MaxPush; k++) bq_push_data[k*SBT_BP_W+:SBT_BP_W] = random_payload();
    bq_pop = $urandom_range(99) < barrier_pop_percent;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(negedge clk_core);
      drive();
    end
  endtask

  task automatic traffic(input int main_push, input int main_pop, input int barrier_push,
                         input int barrier_pop, input int clears, input int cycles);
    main_push_percent = main_push;
    main_pop_percent = main_pop;
    barrier_push_percent = barrier_push;
    barrier_pop_percent = barrier_pop;
    clear_per_mille = clears;
    run(cycles);
  endtask

  task automatic push_barrier(input int count);
    @(negedge clk_core);
    clear = 1'b0;
    evq_push = 1'b0;
    evq_pop = 1'b0;
    bq_pop = 1'b0;
    bq_push = SBT_BQ_PUSH_W'(count);
    for (int k = 0; k < MaxPush; k++) bq_push_data[k*SBT_BP_W+:SBT_BP_W] = random_payload();
  endtask

  // Reset is released at a falling edge, and the cycle after it already
  // carries traffic.
  task automatic release_reset(input int main_push, input int main_pop, input int barrier_push,
                               input int barrier_pop);
    main_push_percent = main_push;
    main_pop_percent = main_pop;
    barrier_push_percent = barrier_push;
    barrier_pop_percent = barrier_pop;
    clear_per_mille = 0;
    rst_core_n = 1'b1;
    drive();
  endtask

  task automatic idle(input int cycles);
    traffic(0, 0, 0, 0, 0, cycles);
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    idle(4);

    // +credit_only runs the credit phases alone, to show what each one
    // catches.
    if ($test$plusargs("credit_only")) begin
      release_reset(0, 0, 0, 0);
      credit_phases();
      idle(4);
      finish_credits();
    end

    // Fill both queues to the brim from the first cycle out of reset, hold,
    // then drain past empty
    release_reset(100, 0, 100, 0);
    traffic(100, 0, 100, 0, 0, 40);
    traffic(100, 100, 100, 100, 0, 20);
    traffic(0, 100, 0, 100, 0, 90);
    idle(3);

    // Every push count from every start bank
    for (int start = 0; start < SBT_BQ_BANKS; start++) begin
      for (int count = 1; count <= MaxPush; count++) begin
        automatic int pad = (start - barrier_written % SBT_BQ_BANKS + SBT_BQ_BANKS) % SBT_BQ_BANKS;
        if (pad != 0) push_barrier(pad);
        push_barrier(count);
        traffic(0, 0, 0, 100, 0, 12);
      end
    end

    // Clear with both queues busy, and traffic straight after it
    traffic(80, 30, 60, 40, 0, 50);
    traffic(100, 100, 100, 100, 0, 1);
    clear = 1'b1;
    traffic(80, 50, 60, 60, 0, 100);

    // Near empty, where every head is read in the cycle after its row is
    // written and a take can meet a push of the next entry
    traffic(0, 100, 0, 100, 0, 90);
    traffic(40, 90, 30, 90, 0, 400);
    traffic(60, 60, 50, 60, 0, 400);
    traffic(90, 90, 60, 90, 0, 400);

    // Near full, topped up as fast as entries are taken
    traffic(100, 0, 100, 0, 0, 80);
    traffic(100, 50, 100, 50, 0, 400);
    traffic(100, 90, 100, 90, 0, 400);
    traffic(100, 20, 100, 20, 0, 400);
    traffic(0, 100, 0, 100, 0, 90);

    // Random phases of every balance, some with clears
    for (int phase = 0; phase < 400; phase++) begin
      traffic($urandom_range(100), $urandom_range(100), $urandom_range(100), $urandom_range(100),
              $urandom_range(3) == 0 ? $urandom_range(10) : 0, $urandom_range(20, 300));
    end

    credit_phases();

    // A core reset in mid-traffic
    traffic(70, 50, 70, 50, 0, 60);
    @(negedge clk_core);
    rst_core_n = 1'b0;
    idle(3);
    release_reset(70, 50, 70, 50);
    traffic(70, 50, 70, 50, 0, 200);

    traffic(0, 100, 0, 100, 0, 100);
    idle(4);
    finish();
  end

  task automatic credit_phases();
    // Credit return at the full end: every credit spent, then each take
    // refills the queue in the cycle its credit comes back
    use_credits = 1'b1;
    section = "credits at the full end";
    traffic(100, 0, 100, 0, 0, 80);
    traffic(100, 30, 100, 30, 0, 300);
    traffic(100, 100, 100, 100, 0, 200);

    // Credit return at the empty end: every head taken as soon as it shows,
    // and pushed again on its credit
    section = "credits at the empty end";
    traffic(0, 100, 0, 100, 0, 80);
    traffic(100, 100, 25, 100, 0, 300);
    traffic(30, 100, 10, 100, 0, 300);

    // Clears with takes and credits in flight
    section = "credits across clears";
    traffic(90, 70, 80, 70, 15, 800);
    traffic(0, 100, 0, 100, 0, 80);
    use_credits = 1'b0;
    section = "after the credit phases";
  endtask

  task automatic finish_credits();
    if (main_credit_full == 0 || barrier_credit_full == 0) fail("no credit back from a full queue");
    if (main_credit_spent == 0 || barrier_credit_spent == 0)
      fail("no credit spent in the cycle it came back");
    if (main_credit_empty == 0 || barrier_credit_empty == 0)
      fail("no credit back from a queue left empty");
    if (errors == 0) $display("PASS sbt_evq sbt_bq credit phases seed %0d", seed);
    else $fatal(1, "FAIL sbt_evq sbt_bq credit phases seed %0d: %0d errors", seed, errors);
    $finish;
  endtask

  task automatic finish();
    if (main_ref.size() != 0 || barrier_ref.size() != 0)
      fail($sformatf(
           "%0d main and %0d barrier entries never came out", main_ref.size(), barrier_ref.size()));
    if (main_full == 0 || barrier_full == 0) fail("a queue never filled");
    if (main_full_take == 0 || barrier_full_take == 0) fail("no take from a full queue");
    if (main_empty_pop == 0 || barrier_empty_pop == 0) fail("no pop of an empty queue");
    if (main_push_take == 0 || barrier_push_take == 0) fail("no push and take in one cycle");
    if (busy_clears == 0) fail("no clear in mid-traffic");
    if (main_low_take == 0 || barrier_low_take == 0) fail("no take with the queue near empty");
    if (main_high_take == 0 || barrier_high_take == 0) fail("no take with the queue near full");
    if (main_held == 0 || barrier_held == 0) fail("no take of a head held for a cycle");
    if (main_credit_full == 0 || barrier_credit_full == 0) fail("no credit back from a full queue");
    if (main_credit_spent == 0 || barrier_credit_spent == 0)
      fail("no credit spent in the cycle it came back");
    if (main_credit_empty == 0 || barrier_credit_empty == 0)
      fail("no credit back from a queue left empty");
    if (main_credits != MainDepth || barrier_credits != BarrierDepth)
      fail($sformatf("credits %0d main and %0d barrier at the end", main_credits, barrier_credits));
    for (int bank = 0; bank < SBT_BQ_BANKS; bank++) begin
      for (int count = 1; count <= MaxPush; count++) begin
        if (bank_pushes[bank][count] == 0)
          fail($sformatf("no push of %0d payloads from bank %0d", count, bank));
      end
    end
    $display("takes near empty %0d main %0d barrier, near full %0d main %0d barrier",
             main_low_take, barrier_low_take, main_high_take, barrier_high_take);
    if (errors == 0)
      $display(
          "PASS sbt_evq sbt_bq seed %0d: %0d main heads, %0d barrier heads, %0d clears",
          seed,
          main_checked,
          barrier_checked,
          busy_clears
      );
    else $fatal(1, "FAIL sbt_evq sbt_bq seed %0d: %0d errors", seed, errors);
    $finish;
  endtask

  initial begin
    #2000000;
    $fatal(1, "FAIL sbt_evq sbt_bq: time-out");
  end

endmodule
