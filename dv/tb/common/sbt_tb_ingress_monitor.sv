module sbt_tb_ingress_monitor (
    input logic clk,
    input logic rst_n,
    input logic present,
    input logic admit,
    input logic drop,
    input logic mark_ovf,
    input logic mark_stop,
    input logic restart,
    input logic untraced
);

  import sbt_tb_pkg::*;

  int hart;
  int fd;
  int open_session = -1;
  bit dropping;

  // HART FROM INSTANCE PATH
  // The last [n] in the path is the hart's generate index. An encoder-level
  // testbench has none, so its single hart is hart 0.
  initial begin
    string path;
    int position;
    path = $sformatf("%m");
    hart = 0;
    position = -1;
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "[") begin
        position = i;
        break;
      end
    end
    if (position >= 0) hart = path.substr(position + 1, path.len() - 1).atoi();
    if (hart < 0 || hart >= MAX_HARTS) begin
      fail($sformatf("ingress monitor %s: hart index %0d out of range", path, hart));
      hart = 0;
    end
  end

  function automatic void put(string code, longint unsigned cycle);
    if (open_session != session) begin
      if (fd != 0) $fclose(fd);
      open_session = session;
      fd = $fopen($sformatf("%shart%0d.%0d.dec", out_dir, hart, session), "w");
      if (fd == 0) fail($sformatf("hart %0d: cannot write decision log", hart));
    end
    if (fd != 0 && code != "") $fwrite(fd, "%0d %s\n", cycle, code);
  endfunction

  // DECISION LOG
  // The log gives every event the cycle in which its group was presented,
  // which the model matches against the drive log. A marker without a group
  // is moved back by the latency of the last decided group. Decisions are
  // sampled at the falling edge, where the cycle count is that of the rising
  // edge that produced them.
  localparam longint unsigned RESTART_BOUND = 32;
  longint unsigned latency;
  int latency_notes;
  longint unsigned logged_cycle;

  // The expected enable is logged at the cycle in which it is seen, not
  // moved back, because the model judges groups against it with a window.
  // W marks the end of the windows of the changes before it.
  bit enable_logged;
  bit enable_logged_valid;
  bit window_pending;

  always @(negedge clk) begin
    longint unsigned cycle;
    in_drop[hart] = dropping;
    if (open_session != session) begin
      put("", 0);
      enable_logged_valid = 1'b0;
    end

    if (enable_known && (!enable_logged_valid || enable_logged != enable_expected[hart])) begin
      put(enable_expected[hart] ? "E" : "X", core_cycle);
      enable_logged = enable_expected[hart];
      enable_logged_valid = 1'b1;
      window_pending = 1'b1;
    end
    if (window_pending && !enable_window[hart]) begin
      put("W", core_cycle);
      window_pending = 1'b0;
    end

    if (rst_n !== 1'b1) begin
      if (presented_cycles[hart].size() != 0)
        fail($sformatf(
             "hart %0d: %0d presented groups lost in the core reset, first of cycle %0d",
             hart,
             presented_cycles[hart].size(),
             presented_cycles[hart][0]
             ));
      presented_cycles[hart].delete();
    end else begin
      cycle = (core_cycle > latency) ? core_cycle - latency : 0;
      if (present === 1'b1) begin
        if (presented_cycles[hart].size() == 0) begin
          fail($sformatf("hart %0d: decision without a presented group", hart));
        end else begin
          cycle = presented_cycles[hart].pop_front();
          if (latency_high[hart] != 0 && core_cycle - cycle != latency && latency_notes < 5) begin
            note($sformatf(
                 "hart %0d: decision of cycle %0d came %0d cycles after it, not %0d",
                 hart,
                 cycle,
                 core_cycle - cycle,
                 latency
                 ));
            latency_notes++;
          end
          latency = core_cycle - cycle;
          if (latency < latency_low[hart]) latency_low[hart] = latency;
          if (latency > latency_high[hart]) latency_high[hart] = latency;
          // Tracing must resume within the resynchronization bound of the
          // interface specification after the core domain left reset.
          if (expect_admit_cycle[hart] != 0 && cycle >= expect_admit_cycle[hart]) begin
            if (admit === 1'b1) begin
              expect_admit_cycle[hart] = 0;
            end else if (cycle > expect_admit_cycle[hart] + RESTART_BOUND) begin
              fail($sformatf(
                   "hart %0d: no group admitted within %0d cycles of the reset, last of cycle %0d",
                   hart,
                   RESTART_BOUND,
                   cycle
                   ));
              expect_admit_cycle[hart] = 0;
            end
          end
        end
      end
      if (cycle < logged_cycle) cycle = logged_cycle;
      if (restart === 1'b1 || mark_ovf === 1'b1 || mark_stop === 1'b1 || present === 1'b1)
        logged_cycle = cycle;

      if (restart === 1'b1) begin
        put("R", cycle);
        restarts[hart]++;
      end
      if (mark_ovf === 1'b1) begin
        put("O", cycle);
        ovf_marks[hart]++;
      end
      if (mark_stop === 1'b1) begin
        put("S", cycle);
        stop_marks[hart]++;
        stop_mark_cycle[hart] = cycle;
      end
      if (present === 1'b1) begin
        present_groups[hart]++;
        decided_cycle[hart] = cycle;
        if (admit === 1'b1) begin
          put("A", cycle);
          admits[hart]++;
        end else if (drop === 1'b1) begin
          put("D", cycle);
          drops[hart]++;
        end else begin
          put("N", cycle);
        end
      end
    end
  end

  final if (fd != 0) $fclose(fd);

  // DROP STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dropping <= 1'b0;
    else if (fabric_in_reset) dropping <= 1'b0;
    else if (mark_ovf) dropping <= 1'b0;
    else if (drop) dropping <= 1'b1;
  end

  // LEGALITY
  decisions_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {present, admit, drop, mark_ovf, mark_stop, restart, untraced}
  ))
  else fail($sformatf("hart %0d: unknown ingress decision", hart));

  admit_or_drop :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(admit && drop))
  else fail($sformatf("hart %0d: group admitted and dropped together", hart));

  decision_needs_group :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (admit || drop) |-> present)
  else fail($sformatf("hart %0d: admit or drop without a group", hart));

  no_marker_with_admit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) admit |-> !(mark_ovf || mark_stop))
  else fail($sformatf("hart %0d: marker in the cycle of an admitted group", hart));

  ovf_after_drop :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || fabric_in_reset)
      mark_ovf |-> dropping)
  else fail($sformatf("hart %0d: overflow marker without a drop", hart));

  // A group that traces nothing takes no credit, so it passes during a drop.
  no_admit_while_dropping :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || fabric_in_reset)
      admit && !untraced |-> !dropping)
  else fail($sformatf("hart %0d: group admitted before the overflow marker", hart));

  untraced_never_dropped :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) present && untraced |-> !drop)
  else fail($sformatf("hart %0d: group that traces nothing dropped", hart));

  stop_after_ovf :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || fabric_in_reset)
      mark_stop && dropping |-> mark_ovf)
  else fail($sformatf("hart %0d: stop marker taken ahead of the overflow marker", hart));

  restart_alone :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) restart |-> !dropping)
  else fail($sformatf("hart %0d: restart with a drop pending", hart));

endmodule
