// Total of the block checkers

  // Wait for every checker or the time limit, then pass or fail on the totals
  task automatic finish_checks(string name);
    int total_checks;
    int total_errors;
    fork
      wait (&done);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "%s: FAIL, timed out with checkers done %b", name, done);
      end
    join_any
    disable fork;

    total_checks = 0;
    total_errors = 0;
    for (int index = 0; index < NUM_CHECKERS; index++) begin
      total_checks += checks[index];
      total_errors += errors[index];
    end
    if (total_errors != 0 || total_checks == 0) begin
      $fatal(1, "%s: FAIL, %0d errors in %0d checks", name, total_errors, total_checks);
    end
    $display("%s: PASS, %0d checks", name, total_checks);
    $finish;
  endtask
