task check_flops_in_reset;
  begin
    check_reset_flops;
    $display("reset flops before the first clock edge: %0d checked, %0d unknown", reset_flops,
             unknown_flops);
    if (unknown_flops != 0) fail("flops with a reset pin unknown in the reset");
    if (reset_flops == 0) fail("no reset flop checked");
  end
endtask

task check_flops_at_release;
  begin
    check_reset_flops;
    $display("reset flops at the release: %0d checked, %0d unknown", reset_flops, unknown_flops);
    if (unknown_flops != 0) fail("flops with a reset pin unknown after the reset");
  end
endtask
