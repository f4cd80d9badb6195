package sbt_tb_pkg;

  // Icarus cannot read the top-level bench's package, so the gate-level
  // benches compile this part of it, which is all that the AXI memory
  // model uses. Both packages include the one random source, so a seed
  // gives the same traffic.
  int error_count;

  function automatic void fail(string message);
    error_count++;
    $display("[%0t] ERROR: %s", $time, message);
  endfunction

  function automatic void note(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  `include "dv/tb/common/sbt_tb_rand_source.svh"

endpackage
