// Phase results of a unit testbench

  int failures;
  int phase_failures;
  int phases_passed;
  int phases_failed;

  function automatic void fail(string message);
    failures++;
    phase_failures++;
    $display("ERROR %0t: %s", $time, message);
    if ($test$plusargs("first_failure")) $fatal(1, "stopped at the first failure");
  endfunction

  // Hold reset for the given cycles. The testbench's own check_quiet() runs in
  // each of them, since no port may accept or offer a transfer during reset.
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    @(negedge clk);
    repeat (cycles) begin
      @(negedge clk);
      check_quiet();
    end
    rst_n = 1'b1;
  endtask

  // Count the phase and start the next one with no errors
  function automatic void close_phase(string name, string counts);
    if (phase_failures == 0) begin
      phases_passed++;
      $display("PASS %s (%s)", name, counts);
    end else begin
      phases_failed++;
      $display("FAIL %s (%0d errors)", name, phase_failures);
    end
    phase_failures = 0;
  endfunction

  // Give the totals and end the run
  task automatic finish_test(string name);
    $display("%s: %0d passed, %0d failed", name, phases_passed, phases_failed);
    if (failures != 0) begin
      $error("%s: %0d errors", name, failures);
    end
    $finish;
  endtask
