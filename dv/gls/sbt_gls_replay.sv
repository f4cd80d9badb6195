`timescale 1ps / 1ps

module sbt_gls_replay #(
    parameter HART = 0
) (
    clk,
    cycle,
    time_count,
    stall,
    rt_valid,
    rt_start,
    rt_count,
    rt_size,
    rt_kind,
    rt_taken,
    rt_target,
    rt_priv,
    rt_context,
    rt_cause,
    mr_valid,
    mr_block,
    mr_offset,
    mr_store,
    mr_addr
);

  // Shared include files declare more constants than the bench uses.
  `include "sbt_defs.vh"

  localparam LINE_W = 8 * 256;

  input wire clk;
  input wire [31:0] cycle;  // core cycles since the reset release, -1 before
  input wire [SBT_TIME_W-1:0] time_count;
  input wire stall;
  output reg [SBT_LANES-1:0] rt_valid;
  output reg [SBT_LANES*SBT_ADDR_W-1:0] rt_start;
  output reg [SBT_LANES*SBT_COUNT_W-1:0] rt_count;
  output reg [SBT_LANES*SBT_SIZE_W-1:0] rt_size;
  output reg [SBT_LANES*SBT_KIND_W-1:0] rt_kind;
  output reg [SBT_LANES-1:0] rt_taken;
  output reg [SBT_LANES*SBT_ADDR_W-1:0] rt_target;
  output reg [SBT_LANES*SBT_PRIV_W-1:0] rt_priv;
  output reg [SBT_LANES*SBT_CTX_W-1:0] rt_context;
  output reg [SBT_LANES*SBT_CAUSE_W-1:0] rt_cause;
  output reg [SBT_MEM_LANES-1:0] mr_valid;
  output reg [SBT_MEM_LANES*SBT_MEM_BLOCK_W-1:0] mr_block;
  output reg [SBT_MEM_LANES*SBT_MEM_OFFSET_W-1:0] mr_offset;
  output reg [SBT_MEM_LANES-1:0] mr_store;
  output reg [SBT_MEM_LANES*SBT_ADDR_W-1:0] mr_addr;

  // STATE
  integer errors = 0;
  integer groups_driven = 0;
  integer groups_deferred = 0;
  integer memory_driven = 0;
  integer first_cycle = -1;
  integer last_driven = -1;  // sampling cycle of the last group driven
  reg finished = 1'b0;
  integer records_fd;
  reg [LINE_W-1:0] line;
  reg line_valid = 1'b0;
  integer next_cycle = -1;
  reg [SBT_TIME_W-1:0] next_timebase;
  reg [1023:0] out_dir;
  reg [1023:0] path;
  integer fields;
  integer driven_fd;
  integer stall_seed;
  integer stall_run = 0;  // cycles that stall has been seen high
  integer stall_lag = 0;
  integer delay = 0;  // cycles the replay runs behind its drive log
  reg held;

  task fail;
    input [LINE_W-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("[%0t] ERROR: hart %0d: %0s", $time, HART, message);
    end
  endtask

  // RECORDS FILE
  // The drive log of the model (G and R lines) is read one line ahead.
  task read_line;
    begin
      line_valid = 1'b0;
      while (!line_valid && !$feof(
          records_fd
      )) begin
        line = 0;
        if ($fgets(line, records_fd) > 0 && line[LINE_W-1:LINE_W-8] == 0 && line != 0)
          line_valid = 1'b1;
      end
    end
  endtask

  function [7:0] first_char;
    input [LINE_W-1:0] text;
    integer i;
    begin
      first_char = 0;
      for (i = LINE_W / 8 - 1; i >= 0; i = i - 1) begin
        if (first_char == 0 && text[8*i+:8] != 0) first_char = text[8*i+:8];
      end
    end
  endfunction

  task read_group_header;
    begin
      next_cycle = -1;
      if (line_valid) begin
        fields = 0;
        if (first_char(line) == "G") fields = $sscanf(line, "G %d %h", next_cycle, next_timebase);
        if (fields != 2) begin
          fail("records file: expected a G line");
          next_cycle = -1;
        end
        read_line;
      end
      if (next_cycle < 0) finished = 1'b1;
    end
  endtask

  // LANES
  // Unused lanes carry varying values, which the encoder must ignore.
  task clear_lanes;
    integer lane;
    begin
      rt_valid = 0;
      for (lane = 0; lane < SBT_LANES; lane = lane + 1) begin
        rt_start[lane*SBT_ADDR_W+:SBT_ADDR_W]  = {$random, $random};
        rt_target[lane*SBT_ADDR_W+:SBT_ADDR_W] = {$random, $random};
      end
      rt_count = 0;
      rt_size = 0;
      rt_kind = 0;
      rt_taken = 0;
      rt_priv = 0;
      rt_context = 0;
      rt_cause = 0;
      mr_valid = 0;
      for (lane = 0; lane < SBT_MEM_LANES; lane = lane + 1) begin
        mr_block[lane*SBT_MEM_BLOCK_W+:SBT_MEM_BLOCK_W] = $random;
        mr_offset[lane*SBT_MEM_OFFSET_W+:SBT_MEM_OFFSET_W] = $random;
        mr_store[lane] = $random;
        mr_addr[lane*SBT_ADDR_W+:SBT_ADDR_W] = {$random, $random};
      end
    end
  endtask

  task drive_group;
    integer lane;
    reg [SBT_ADDR_W-1:0] start;
    reg [SBT_ADDR_W-1:0] target;
    integer count;
    integer size;
    integer kind;
    integer taken;
    integer priv;
    reg [SBT_CTX_W-1:0] context_id;
    reg [SBT_CAUSE_W-1:0] cause;
    integer block;
    integer offset;
    integer store;
    reg [SBT_ADDR_W-1:0] address;
    begin
      if (delay == 0 && next_timebase !== time_count)
        fail("drive log timebase differs from the bench timebase");
      $fwrite(driven_fd, "G %0d %0h\n", cycle + 1, time_count);
      lane = 0;
      while (line_valid && first_char(
          line
      ) == "R") begin
        fields = $sscanf(
            line,
            "R %h %d %d %d %d %h %d %h %h",
            start,
            count,
            size,
            kind,
            taken,
            target,
            priv,
            context_id,
            cause
        );
        if (fields != 9 || lane >= SBT_LANES) begin
          fail("records file: bad R line");
        end else begin
          rt_valid[lane] = 1'b1;
          rt_start[lane*SBT_ADDR_W+:SBT_ADDR_W] = start;
          rt_count[lane*SBT_COUNT_W+:SBT_COUNT_W] = count;
          rt_size[lane*SBT_SIZE_W+:SBT_SIZE_W] = size;
          rt_kind[lane*SBT_KIND_W+:SBT_KIND_W] = kind;
          rt_taken[lane] = taken;
          rt_target[lane*SBT_ADDR_W+:SBT_ADDR_W] = target;
          rt_priv[lane*SBT_PRIV_W+:SBT_PRIV_W] = priv;
          rt_context[lane*SBT_CTX_W+:SBT_CTX_W] = context_id;
          rt_cause[lane*SBT_CAUSE_W+:SBT_CAUSE_W] = cause;
          $fwrite(driven_fd, "R %016h %0d %0d %0d %0d %016h %0d %08h %02h\n", start, count, size,
                  kind, taken, target, priv, context_id, cause);
        end
        lane = lane + 1;
        read_line;
      end
      if (lane == 0) fail("records file: group without records");

      // Memory records follow the group's R lines and fill the lanes from 0.
      lane = 0;
      while (line_valid && first_char(
          line
      ) == "M") begin
        fields = $sscanf(line, "M %d %d %d %h", block, offset, store, address);
        if (fields != 4 || lane >= SBT_MEM_LANES) begin
          fail("records file: bad M line");
        end else begin
          mr_valid[lane] = 1'b1;
          mr_block[lane*SBT_MEM_BLOCK_W+:SBT_MEM_BLOCK_W] = block;
          mr_offset[lane*SBT_MEM_OFFSET_W+:SBT_MEM_OFFSET_W] = offset;
          mr_store[lane] = store;
          mr_addr[lane*SBT_ADDR_W+:SBT_ADDR_W] = address;
          $fwrite(driven_fd, "M %0d %0d %0d %016h\n", block, offset, store, address);
          memory_driven = memory_driven + 1;
        end
        lane = lane + 1;
        read_line;
      end
      groups_driven = groups_driven + 1;
      if (delay != 0) groups_deferred = groups_deferred + 1;
      last_driven = cycle + 1;
    end
  endtask

  initial begin
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "";
    $sformat(path, "%0shart%0d.rec", out_dir, HART);
    records_fd = $fopen(path, "r");
    $sformat(path, "%0shart%0d.drv", out_dir, HART);
    driven_fd = $fopen(path, "w");
    if (driven_fd == 0) fail("cannot write its driven groups");
    if (!$value$plusargs("seed=%d", stall_seed)) stall_seed = 1;
    stall_seed = stall_seed + 7919 * HART;
    if (records_fd == 0) begin
      fail("cannot open its records file");
      finished = 1'b1;
    end else begin
      read_line;
      read_group_header;
      first_cycle = next_cycle;
    end
    clear_lanes;
  end

  // DRIVE
  // Inputs change at the falling edge, half a cycle ahead of the sampling
  // edge of cycle + 1. The core may go on presenting groups for up to two
  // cycles after stall rises, and each stall draws how many of them it
  // uses. A group that falls due while held slides back with every later
  // one.
  integer sampling_cycle;

  always @(negedge clk) begin
    sampling_cycle = cycle + 1;
    if (stall === 1'b1) begin
      if (stall_run == 0) stall_lag = {$random(stall_seed)} % 3;
      stall_run = stall_run + 1;
    end else begin
      stall_run = 0;
    end
    held = stall_run > stall_lag;
    clear_lanes;
    if (next_cycle >= 0 && sampling_cycle == next_cycle + delay) begin
      if (held) begin
        delay = delay + 1;
      end else begin
        drive_group;
        read_group_header;
      end
    end else if (next_cycle >= 0 && sampling_cycle > next_cycle + delay) begin
      fail("records file: group cycles out of order");
      next_cycle = -1;
      finished   = 1'b1;
    end
    if (finished && driven_fd != 0) begin
      $fclose(driven_fd);
      driven_fd = 0;
    end
  end

endmodule
