// Data unit of M104 against the mutated copy, with shared register-file read data.

module sbt_enc_data_m104_miter (
    clk_core,
    rst_core_n,
    cfg_hart,
    cfg_data,
    hart_enable,
    fabric_reset,
    dq_push,
    dq_data,
    dp_take
);

  // Shared include files declare more constants than the miter uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_de_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire [SBT_CFG_DATA_W-1:0] cfg_data;
  input wire hart_enable;
  input wire fabric_reset;
  input wire [SBT_DQ_PUSH_W-1:0] dq_push;
  input wire [SBT_DQ_BANKS*SBT_DE_W-1:0] dq_data;
  input wire [SBT_DP_PUSH_W-1:0] dp_take;

  // GOLD AND GATE
  wire [SBT_DQ_PUSH_W-1:0] gold_dq_take;
  wire [SBT_DP_PUSH_W-1:0] gold_dp_push;
  wire [SBT_DP_LANES*SBT_DP_W-1:0] gold_dp_data;
  wire gold_data_idle;
  wire [SBT_DQ_PUSH_W-1:0] gate_dq_take;
  wire [SBT_DP_PUSH_W-1:0] gate_dp_push;
  wire [SBT_DP_LANES*SBT_DP_W-1:0] gate_dp_data;
  wire gate_data_idle;

  sbt_enc_data u_gold (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .cfg_hart    (cfg_hart),
      .cfg_data    (cfg_data),
      .hart_enable (hart_enable),
      .fabric_reset(fabric_reset),
      .dq_push     (dq_push),
      .dq_data     (dq_data),
      .dq_take     (gold_dq_take),
      .dp_push     (gold_dp_push),
      .dp_data     (gold_dp_data),
      .dp_take     (dp_take),
      .data_idle   (gold_data_idle)
  );

  sbt_enc_data_gate u_gate (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .cfg_hart    (cfg_hart),
      .cfg_data    (cfg_data),
      .hart_enable (hart_enable),
      .fabric_reset(fabric_reset),
      .dq_push     (dq_push),
      .dq_data     (dq_data),
      .dq_take     (gate_dq_take),
      .dp_push     (gate_dp_push),
      .dp_data     (gate_dp_data),
      .dp_take     (dp_take),
      .data_idle   (gate_data_idle)
  );

  // RESET
  reg step_zero = 1'b1;
  reg core_released;  // a core edge has passed out of reset

  always @(posedge clk_core) begin
    step_zero <= 1'b0;
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_released <= 1'b0;
    end else begin
      core_released <= 1'b1;
    end
  end

  // INPUT FROM THE BACK END
  // In the encoder, dp_take is the registered output of sbt_enc_back, whose
  // flop is reset to zero by the same rst_core_n, so no take arrives before
  // the first core edge out of reset. No other input is constrained. The
  // queue's write register follows fabric_reset, not the clear, so dq_push
  // needs no assumption.
  always @(*) begin
    if (step_zero) assume (!rst_core_n);
    if (!core_released) assume (dp_take == {SBT_DP_PUSH_W{1'b0}});
  end

`define BOTH(name) (u_gold.name == u_gate.name)
`define DQ(name) (u_gold.u_dq.name == u_gate.u_dq.name)
`define DC(name) (u_gold.u_dcmp.name == u_gate.u_dcmp.name)

  // FLOPS WITH A RESET
  reg same_strides;
  integer index;

  always @(*) begin
    same_strides = 1'b1;
    for (index = 0; index < SBT_DT_ENTRIES; index = index + 1) begin
      same_strides = same_strides && `DC(sbt_dc_stride_q[index]);
    end
  end

  wire same_unit = `BOTH(sbt_ed_enable_q) && `BOTH(sbt_ed_va_code) && `BOTH(sbt_ed_table_code) &&
      `BOTH(data_idle);
  wire same_queue = `DQ(sbt_dq_push_q) && `DQ(sbt_dq_wr_ptr) && `DQ(sbt_dq_rd_ptr) && `DQ(take_count);
  wire same_compressor = `DC(sbt_dc_valid_s1) && `DC(sbt_dc_item_s1) && `DC(sbt_dc_live_q) &&
      `DC(sbt_dc_prev_q) && `DC(sbt_dc_valid_s2) && `DC(sbt_dc_valid_s3) && `DC(sbt_dc_valid_s4) &&
      same_strides && `DC(sbt_dc_buf_wr_q) && `DC(sbt_dc_buf_rd_q) && `DC(sbt_dc_buf_fill_q) &&
      `DC(sbt_dc_groups_q) && `DC(sbt_dc_pay_wr_q) && `DC(sbt_dc_pay_rd_q) && `DC(sbt_dc_phase_q) && `DC(sbt_dc_tokens_q) && `DC(sbt_dc_done_q) &&
      `DC(sbt_dc_map_q) && `DC(sbt_dc_map_count_q) && `DC(sbt_dc_credit_q) && `DC(dp_push);

  // FLOPS WITHOUT A RESET
  reg same_tables;
  reg same_buffer;

  always @(*) begin
    same_tables = 1'b1;
    for (index = 0; index < SBT_DT_ENTRIES; index = index + 1) begin
      same_tables = same_tables && `DC(sbt_dc_last_q[index]);
    end
    same_buffer = 1'b1;
    for (index = 0; index < SBT_DC_GROUPS; index = index + 1) begin
      same_buffer = same_buffer && `DC(sbt_dc_buf_item[index]) && `DC(sbt_dc_buf_hit[index]) &&
          `DC(sbt_dc_buf_less[index]) && `DC(sbt_dc_buf_before[index]) && `DC(sbt_dc_buf_after[index]);
    end
  end

  wire same_stages = `DQ(sbt_dq_push_data_q) && `DC(sbt_dc_before_s1) && `DC(sbt_dc_after_s1) &&
      `DC(sbt_dc_index_s1) && `DC(sbt_dc_addr_s1) && `DC(sbt_dc_item_s2) && `DC(sbt_dc_before_s2) &&
      `DC(sbt_dc_after_s2) && `DC(sbt_dc_addr_s2) && `DC(sbt_dc_ref_s2) && `DC(sbt_dc_hold_s2) &&
      `DC(sbt_dc_fwd_s2) && `DC(sbt_dc_index_s2) && `DC(sbt_dc_item_s3) && `DC(sbt_dc_before_s3) &&
      `DC(sbt_dc_after_s3) && `DC(sbt_dc_low_s3) && `DC(sbt_dc_carry_s3) && `DC(sbt_dc_high_sum_s3) &&
      `DC(sbt_dc_hold_s3) && `DC(sbt_dc_fwd_s3) && `DC(sbt_dc_index_s3) && `DC(sbt_dc_item_s4) &&
      `DC(sbt_dc_before_s4) && `DC(sbt_dc_after_s4) && `DC(sbt_dc_delta_s4) && `DC(sbt_dc_hold_s4) &&
      `DC(sbt_dc_fwd_s4) && `DC(sbt_dc_index_s4) && `DC(dp_data);

  // Bank state and macro pins
  // The script removes the macros and gives both copies the same read data,
  // which holds because every macro pin matches. The read check fails if
  // the script did not take.
  wire [SBT_DQ_BANKS-1:0] same_bank;
  wire [SBT_DQ_BANKS-1:0] bank_empty;
  wire [SBT_DQ_BANKS-1:0] same_read;
  wire [SBT_DQ_BANKS*SBT_DE_WORDS-1:0] same_pins;
  wire [SBT_DQ_BANKS-1:0] same_payload_pins;

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < SBT_DQ_BANKS; bank = bank + 1) begin : g_bank
      assign same_bank[bank] = `DQ(g_bank[bank].wr_row) && `DQ(g_bank[bank].wr_row_seen) &&
          `DQ(g_bank[bank].rd_row) && `DQ(g_bank[bank].head_valid);
      assign same_read[bank] = `DQ(g_bank[bank].rd_word) &&
          `DC(g_payload[bank].u_ram.rd_data);
      assign bank_empty[bank] = u_gold.u_dq.g_bank[bank].wr_row == {SBT_DQ_ROW_CNT_W{1'b0}} &&
          u_gold.u_dq.g_bank[bank].wr_row_seen == {SBT_DQ_ROW_CNT_W{1'b0}} &&
          u_gold.u_dq.g_bank[bank].rd_row == {SBT_DQ_ROW_CNT_W{1'b0}} &&
          !u_gold.u_dq.g_bank[bank].head_valid;
      assign same_payload_pins[bank] = `DC(g_payload[bank].u_ram.wr_enable) &&
          `DC(g_payload[bank].u_ram.sbt_ram_wr_addr) &&
          `DC(g_payload[bank].u_ram.sbt_ram_wr_data) && `DC(g_payload[bank].u_ram.rd_enable) &&
          `DC(g_payload[bank].u_ram.rd_addr);
      for (word = 0; word < SBT_DE_WORDS; word = word + 1) begin : g_word
        assign same_pins[bank*SBT_DE_WORDS+word] = `DQ(g_bank[bank].g_word[word].u_ram.wr_enable) &&
            `DQ(g_bank[bank].g_word[word].u_ram.sbt_ram_wr_addr) &&
            `DQ(g_bank[bank].g_word[word].u_ram.sbt_ram_wr_data) &&
            `DQ(g_bank[bank].g_word[word].u_ram.rd_enable) &&
            `DQ(g_bank[bank].g_word[word].u_ram.rd_addr);
      end
    end
  endgenerate

  // POWER-ON STATE
  // Flops without a reset start alike in both copies.
  always @(*) begin
    if (step_zero) begin
      assume (same_stages && same_tables && same_buffer);
    end
  end

  // RING POINTERS
  // The read-set buffer is not a power of two deep. A pointer past the
  // last slot would read an undefined entry, which the two copies could
  // see differently, so gold's pointers are proved to stay in range.
  always @(*) begin
    assert (u_gold.u_dcmp.sbt_dc_buf_wr_q < SBT_DC_GROUPS);
    assert (u_gold.u_dcmp.sbt_dc_buf_rd_q < SBT_DC_GROUPS);
  end

  // PROPERTIES
  // The gate's clear differs from gold only until the first core edge out
  // of reset. Every flop with a clear then still holds its reset value, so
  // the clear changes nothing but the credit added from dp_take.
  always @(*) begin
    assert (gate_dq_take == gold_dq_take);
    assert (gate_dp_push == gold_dp_push);
    assert (gate_dp_data == gold_dp_data);
    assert (gate_data_idle == gold_data_idle);
    assert (same_pins == {(SBT_DQ_BANKS * SBT_DE_WORDS) {1'b1}});
    assert (same_payload_pins == {SBT_DQ_BANKS{1'b1}});
    assert (same_read == {SBT_DQ_BANKS{1'b1}});

    assert (same_unit && same_queue && same_compressor);
    assert (same_bank == {SBT_DQ_BANKS{1'b1}});
    assert (same_stages && same_tables && same_buffer);
    if (core_released) assert (`BOTH(sbt_ed_clear_q));

    if (!core_released) begin
      assert (!u_gold.sbt_ed_clear_q && u_gate.sbt_ed_clear_q);
      assert (u_gold.u_dq.sbt_dq_push_q == {SBT_DQ_PUSH_W{1'b0}});
      assert (u_gold.u_dq.sbt_dq_wr_ptr == {(SBT_DQ_PTR_W + 1) {1'b0}});
      assert (u_gold.u_dq.sbt_dq_rd_ptr == {(SBT_DQ_PTR_W + 1) {1'b0}});
      assert (u_gold.u_dq.take_count == {SBT_DQ_PUSH_W{1'b0}});
      assert (bank_empty == {SBT_DQ_BANKS{1'b1}});
      assert (!u_gold.u_dcmp.sbt_dc_valid_s1 && !u_gold.u_dcmp.sbt_dc_valid_s2);
      assert (!u_gold.u_dcmp.sbt_dc_valid_s3 && !u_gold.u_dcmp.sbt_dc_valid_s4);
      assert (u_gold.u_dcmp.sbt_dc_item_s1 == {SBT_DQ_BANKS{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_live_q == {SBT_DT_ENTRIES{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_prev_q == {SBT_ADDR_W{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_buf_wr_q == {SBT_DC_GROUP_PTR_W{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_buf_rd_q == {SBT_DC_GROUP_PTR_W{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_buf_fill_q == {SBT_DC_GROUP_CNT_W{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_groups_q == {SBT_DC_GROUP_CNT_W{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_pay_wr_q == {SBT_DC_PAY_PTR_W{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_pay_rd_q == {SBT_DC_PAY_PTR_W{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_phase_q == SBT_DC_PHASE_BEFORE);
      assert (u_gold.u_dcmp.sbt_dc_tokens_q == 3'd0);
      assert (u_gold.u_dcmp.sbt_dc_done_q == {SBT_DQ_BANKS{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_map_q == {SBT_DMAP_BITS{1'b0}});
      assert (u_gold.u_dcmp.sbt_dc_map_count_q == 5'd0);
      assert (u_gold.u_dcmp.sbt_dc_credit_q == SBT_DP_DEPTH[SBT_DP_CREDIT_W-1:0]);
      assert (u_gold.u_dcmp.dp_push == {SBT_DP_PUSH_W{1'b0}});
    end
  end

`undef BOTH
`undef DQ
`undef DC

endmodule
