// Back-end passes as the former loads them.

module sbt_backend_pass_view (
    clk_core,
    rst_core_n,
    cfg_hart,
    hart_enable,
    fabric_reset,
    evq_valid,
    evq_entry,
    bq_valid,
    bq_payload,
    fifo_free,
    former_ready,
    view_pop,
    view_pass,
    view_valid,
    view_last,
    view_skid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Pass layout as packed by the back end
  localparam OPS = SBT_BE_LANES;
  localparam MAP_COUNT_W = SBT_ME_TARGET0 - SBT_ME_MAP_COUNT;
  localparam PASS_W = 3 + SBT_LANES + SBT_LANES * SBT_ML_W + SBT_MAP_W + MAP_COUNT_W + OPS * (3 +
      SBT_BE_LANE_IDX_W + SBT_ADDR_W + SBT_BE_ALEN_W + SBT_BE_JTC_IDX_W) + SBT_BP_W;

  input wire clk_core;
  input wire rst_core_n;
  input wire [SBT_HART_CFG_STALL_EN_LSB:0] cfg_hart;
  input wire hart_enable;
  input wire fabric_reset;
  input wire evq_valid;
  input wire [SBT_ME_W-1:0] evq_entry;
  input wire bq_valid;
  input wire [SBT_BP_W-1:0] bq_payload;
  input wire [SBT_FIFO_PTR_W:0] fifo_free;
  input wire former_ready;  // tied to the back end by the proof script
  output wire [2:0] view_pop;
  output wire [PASS_W-1:0] view_pass;
  output wire [3:0] view_valid;
  output wire [2:0] view_last;
  output wire [PASS_W-1:0] view_skid;

  wire evq_pop;
  wire bq_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  sbt_backend u_backend (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .evq_valid    (evq_valid),
      .evq_entry    (evq_entry),
      .evq_pop      (evq_pop),
      .bq_valid     (bq_valid),
      .bq_payload   (bq_payload),
      .bq_pop       (bq_pop),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(),
      .fifo_wr_data (),
      .fifo_wr_entry(),
      .be_idle      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire pass_load = u_backend.sbt_be_pass_load;

  // PASS AT THE FORMER
  // The former reads a pass only in the cycle it loads it.
  assign view_pop = {pass_load, bq_pop, evq_pop};
  assign view_pass = u_backend.sbt_be_pass & {PASS_W{pass_load}};

  // HELD PASSES
  // The valid bits of s2 to s4 and of the skid slot are left unmatched, so
  // that the proof keeps them beside the last flags they qualify. They are
  // shown here because every stage enable depends on them. The last flags
  // and the skid slot are shown under their valid bits, which the former
  // never sees directly. Without them the induction would start from stalled
  // states in which a held pass already differs.
  assign view_valid = {
    u_backend.sbt_be_skid_valid,
    u_backend.sbt_be_valid_s4,
    u_backend.sbt_be_valid_s3,
    u_backend.sbt_be_valid_s2
  };
  assign view_last = {
    u_backend.sbt_be_last_s4 & u_backend.sbt_be_valid_s4,
    u_backend.sbt_be_last_s3 & u_backend.sbt_be_valid_s3,
    u_backend.sbt_be_last_s2 & u_backend.sbt_be_valid_s2
  };
  assign view_skid = u_backend.sbt_be_skid & {PASS_W{u_backend.sbt_be_skid_valid}};

endmodule
