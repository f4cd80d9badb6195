`timescale 1ns / 1ps

package tb_backend_pkg;

  // One pass as the former sees it
  typedef struct {
    string name;
    bit first;
    bit last;
    bit flush;
    logic [3:0] lanes;
    logic [39:0] ctrl;
    logic [31:0] map;
    logic [4:0] map_count;
    logic [1:0] op_valid;
    logic [1:0][1:0] op_lane;
    logic [1:0][63:0] op_value;
    logic [1:0][3:0] op_length;
    logic [1:0] op_form;
    logic [1:0] op_hit;
    logic [1:0][3:0] op_index;
    bit has_payload;
    logic [188:0] payload;
  } pass_t;

  pass_t expect_q[$];
  int unsigned errors;
  int unsigned passes_checked;
  int unsigned ops_checked;
  int unsigned hits_checked;
  int unsigned xor_checked;
  int unsigned length_seen[9];
  int ready_percent = 100;

  // Former ready patterns: random, low runs of a set length, low only in
  // the cycle a pass reaches s4, or high only in that cycle
  typedef enum {
    READY_RANDOM,
    READY_RUNS,
    READY_FALL_ON_ARRIVAL,
    READY_RISE_ON_ARRIVAL
  } ready_mode_t;
  ready_mode_t ready_mode = READY_RANDOM;
  int ready_low_cycles = 1;
  bit pass_arriving;  // a pass enters s4 at the next edge

  logic [1:0] expect_va_code;
  logic [5:0] expect_bmap;
  logic [15:0] expect_sync_config;
  logic [7:0] expect_data_config;

  function automatic logic [63:0] low_bytes(input logic [63:0] value, input int length);
    logic [63:0] mask = (length >= 8) ? '1 : ((64'd1 << (8 * length)) - 64'd1);
    return value & mask;
  endfunction

  function automatic void fail(input string what);
    $error("%s", what);
    errors++;
  endfunction

  // Hold a recorded pass against the next expected one
  function automatic void check_pass(input pass_t got, input logic [1:0] va_code,
                                     input logic [5:0] bmap, input logic [15:0] sync_config,
                                     input logic [7:0] data_config);
    pass_t want;
    string where;
    if (expect_q.size() == 0) begin
      fail($sformatf("pass with lanes %b arrived with nothing expected", got.lanes));
      return;
    end
    want  = expect_q.pop_front();
    where = want.name;
    passes_checked++;
    if (va_code !== expect_va_code || bmap !== expect_bmap || sync_config !== expect_sync_config ||
        data_config !== expect_data_config) begin
      fail($sformatf(
           "%s: config va %0d bmap %0d sync %h data %h, expected %0d %0d %h %h",
           where,
           va_code,
           bmap,
           sync_config,
           data_config,
           expect_va_code,
           expect_bmap,
           expect_sync_config,
           expect_data_config
           ));
    end
    if (got.first !== want.first || got.last !== want.last || got.flush !== want.flush ||
        got.lanes !== want.lanes) begin
      fail($sformatf(
           "%s: lanes %b first %0b last %0b flush %0b, expected %b %0b %0b %0b",
           where,
           got.lanes,
           got.first,
           got.last,
           got.flush,
           want.lanes,
           want.first,
           want.last,
           want.flush
           ));
    end
    if (got.ctrl !== want.ctrl || got.map !== want.map || got.map_count !== want.map_count) begin
      fail($sformatf(
           "%s: entry fields %h %h %0d, expected %h %h %0d",
           where,
           got.ctrl,
           got.map,
           got.map_count,
           want.ctrl,
           want.map,
           want.map_count
           ));
    end
    if (got.op_valid !== want.op_valid) begin
      fail($sformatf("%s: ops %b, expected %b", where, got.op_valid, want.op_valid));
    end
    for (int k = 0; k < 2; k++) begin
      if (!want.op_valid[k] || got.op_valid[k] !== 1'b1) continue;
      ops_checked++;
      if (got.op_lane[k] !== want.op_lane[k]) begin
        fail($sformatf(
             "%s: op %0d on lane %0d, expected lane %0d", where, k, got.op_lane[k], want.op_lane[k]
             ));
      end
      if (got.op_length[k] !== want.op_length[k] || got.op_form[k] !== want.op_form[k] || low_bytes(
              got.op_value[k], int'(want.op_length[k])
          ) !== low_bytes(
              want.op_value[k], int'(want.op_length[k])
          )) begin
        fail($sformatf(
             "%s: op %0d value %h length %0d form %0b, expected %h %0d %0b",
             where,
             k,
             got.op_value[k],
             got.op_length[k],
             got.op_form[k],
             want.op_value[k],
             want.op_length[k],
             want.op_form[k]
             ));
      end
      if (got.op_hit[k] !== want.op_hit[k] || (want.op_hit[k] && got.op_index[k] !== want.op_index[k])) begin
        fail($sformatf(
             "%s: op %0d hit %0b index %0d, expected %0b %0d",
             where,
             k,
             got.op_hit[k],
             got.op_index[k],
             want.op_hit[k],
             want.op_index[k]
             ));
      end
      if (want.op_hit[k]) hits_checked++;
      if (want.op_form[k]) xor_checked++;
      length_seen[want.op_length[k]]++;
    end
    if (want.has_payload && got.payload !== want.payload) begin
      fail($sformatf("%s: payload %h, expected %h", where, got.payload, want.payload));
    end
  endfunction

endpackage
