// Back-end op registers as the compressor, the cache and the former read them.

module sbt_backend_lane_view (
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
    view_addr_valid,
    view_lane,
    view_addr_s2,
    view_addr_s3,
    view_addr_s4,
    view_jtc_valid,
    view_jtc_s2,
    view_skid_lane
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sbt_defs.vh"
  `include "sbt_regs.vh"
  `include "sbt_be_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OPS = SBT_BE_LANES;
  localparam IDX_W = SBT_BE_LANE_IDX_W;
  localparam HALF_W = SBT_BE_HALF_W;
  localparam N = SBT_BE_JTC_ENTRIES;
  localparam ADDR_S2_W = 2 * SBT_ADDR_W;
  localparam ADDR_S3_W = 3 * HALF_W + 1 + SBT_ADDR_W;
  localparam ADDR_S4_W = SBT_ADDR_W + SBT_BE_ALEN_W + 1;
  localparam JTC_S2_W = 1 + SBT_ADDR_W + N + OPS;
  localparam SKID_LANE_LSB = SBT_BP_W + OPS * (SBT_BE_JTC_IDX_W + 2 + SBT_BE_ALEN_W + SBT_ADDR_W);
  localparam SKID_VALID_LSB = SKID_LANE_LSB + OPS * IDX_W;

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
  output wire [3*OPS-1:0] view_addr_valid;
  output wire [3*OPS*IDX_W-1:0] view_lane;
  output wire [OPS*ADDR_S2_W-1:0] view_addr_s2;
  output wire [OPS*ADDR_S3_W-1:0] view_addr_s3;
  output wire [OPS*ADDR_S4_W-1:0] view_addr_s4;
  output wire [2*OPS-1:0] view_jtc_valid;
  output wire [OPS*JTC_S2_W:0] view_jtc_s2;
  output wire [OPS*IDX_W-1:0] view_skid_lane;

  /* verilator lint_off PINCONNECTEMPTY */
  sbt_backend u_backend (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_hart     (cfg_hart),
      .hart_enable  (hart_enable),
      .fabric_reset (fabric_reset),
      .evq_valid    (evq_valid),
      .evq_entry    (evq_entry),
      .evq_pop      (),
      .bq_valid     (bq_valid),
      .bq_payload   (bq_payload),
      .bq_pop       (),
      .fifo_free    (fifo_free),
      .fifo_wr_valid(),
      .fifo_wr_data (),
      .fifo_wr_entry(),
      .be_idle      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // VALID BITS
  wire [OPS-1:0] addr_valid_s2;
  wire [OPS-1:0] addr_valid_s3;
  wire [OPS-1:0] addr_valid_s4;
  wire [OPS-1:0] jtc_valid_s2 = u_backend.u_jtc.sbt_jtc_valid_s2;
  wire [OPS-1:0] jtc_prev_write = u_backend.u_jtc.sbt_jtc_prev_write_q;

  assign addr_valid_s2 = {
    u_backend.u_addr.g_op[1].sbt_addr_valid_s2, u_backend.u_addr.g_op[0].sbt_addr_valid_s2
  };
  assign addr_valid_s3 = {
    u_backend.u_addr.g_op[1].sbt_addr_valid_s3, u_backend.u_addr.g_op[0].sbt_addr_valid_s3
  };
  assign addr_valid_s4 = {
    u_backend.u_addr.g_op[1].sbt_addr_valid_s4, u_backend.u_addr.g_op[0].sbt_addr_valid_s4
  };
  assign view_addr_valid = {addr_valid_s4, addr_valid_s3, addr_valid_s2};
  assign view_jtc_valid = {jtc_prev_write, jtc_valid_s2};

  // LANES CARRIED TO THE FORMER
  // The back end keeps no valid of its own for an op lane. The former reads
  // it under pass_op_valid, which is the compressor's op valid at s4.
  genvar op;
  generate
    for (op = 0; op < OPS; op = op + 1) begin : g_lane
      assign view_lane[(0*OPS+op)*IDX_W+:IDX_W] = u_backend.sbt_be_op_lane_s2[op*IDX_W+:IDX_W] & {IDX_W{addr_valid_s2[op]}};
      assign view_lane[(1*OPS+op)*IDX_W+:IDX_W] = u_backend.sbt_be_op_lane_s3[op*IDX_W+:IDX_W] & {IDX_W{addr_valid_s3[op]}};
      assign view_lane[(2*OPS+op)*IDX_W+:IDX_W] = u_backend.sbt_be_op_lane_s4[op*IDX_W+:IDX_W] & {IDX_W{addr_valid_s4[op]}};
    end
  endgenerate

  // A pass waiting in the skid slot carries its own op valid bits, and the
  // former reads each lane under them.
  generate
    for (op = 0; op < OPS; op = op + 1) begin : g_skid
      assign view_skid_lane[op*IDX_W+:IDX_W] = u_backend.sbt_be_skid[SKID_LANE_LSB+op*IDX_W+:IDX_W] &
          {IDX_W{u_backend.sbt_be_skid[SKID_VALID_LSB+op]}};
    end
  endgenerate

  // COMPRESSOR LANES
  assign view_addr_s2 = {
    {u_backend.u_addr.g_op[1].sbt_addr_target_s2, u_backend.u_addr.g_op[1].sbt_addr_ref_s2} & {ADDR_S2_W{addr_valid_s2[1]}},
    {u_backend.u_addr.g_op[0].sbt_addr_target_s2, u_backend.u_addr.g_op[0].sbt_addr_ref_s2} & {ADDR_S2_W{addr_valid_s2[0]}}
  };

  assign view_addr_s3 = {
    {
      u_backend.u_addr.g_op[1].sbt_addr_low_s3,
      u_backend.u_addr.g_op[1].sbt_addr_carry_s3,
      u_backend.u_addr.g_op[1].sbt_addr_target_hi_s3,
      u_backend.u_addr.g_op[1].sbt_addr_ref_hi_s3,
      u_backend.u_addr.g_op[1].sbt_addr_xor_s3
    } & {ADDR_S3_W{addr_valid_s3[1]}},
    {
      u_backend.u_addr.g_op[0].sbt_addr_low_s3,
      u_backend.u_addr.g_op[0].sbt_addr_carry_s3,
      u_backend.u_addr.g_op[0].sbt_addr_target_hi_s3,
      u_backend.u_addr.g_op[0].sbt_addr_ref_hi_s3,
      u_backend.u_addr.g_op[0].sbt_addr_xor_s3
    } & {ADDR_S3_W{addr_valid_s3[0]}}
  };

  // The former reads the value, length and form under pass_op_valid
  generate
    for (op = 0; op < OPS; op = op + 1) begin : g_value
      assign view_addr_s4[op*ADDR_S4_W+:ADDR_S4_W] = {
        u_backend.sbt_be_op_value_s4[op*SBT_ADDR_W+:SBT_ADDR_W],
        u_backend.sbt_be_op_length_s4[op*SBT_BE_ALEN_W+:SBT_BE_ALEN_W],
        u_backend.sbt_be_op_form_s4[op]
      } & {ADDR_S4_W{addr_valid_s4[op]}};
    end
  endgenerate

  // CACHE LOOKUPS
  // A previous-pass compare is read only where that pass inserted, and the
  // pair compare only when both ops are valid.
  generate
    for (op = 0; op < OPS; op = op + 1) begin : g_jtc
      assign view_jtc_s2[op*JTC_S2_W+:JTC_S2_W] = {
        u_backend.u_jtc.sbt_jtc_lookup_s2[op],
        u_backend.u_jtc.sbt_jtc_target_s2[op*SBT_ADDR_W+:SBT_ADDR_W],
        u_backend.u_jtc.sbt_jtc_eq_entry_s2[op],
        u_backend.u_jtc.sbt_jtc_eq_prev_s2[op] & jtc_prev_write
      } & {JTC_S2_W{jtc_valid_s2[op]}};
    end
  endgenerate
  assign view_jtc_s2[OPS*JTC_S2_W] = u_backend.u_jtc.sbt_jtc_eq_pair_s2 && (&jtc_valid_s2);

endmodule
