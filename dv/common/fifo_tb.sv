// Synchronous FIFO testbench

module fifo_tb;

  localparam int NUM_CHECKERS = 6;
  localparam int TIMEOUT_CYCLES = 100000;

  logic clk;
  logic [NUM_CHECKERS-1:0] done;
  int checks[NUM_CHECKERS];
  int errors[NUM_CHECKERS];

  initial clk = 1'b0;

  always #5 clk = !clk;

  fifo_check #(
      .NAME ("fifo 1x8"),
      .DEPTH(1),
      .WIDTH(8)
  ) u_single (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_checks(checks[0]),
      .o_errors(errors[0])
  );

  // Depth that is no power of two
  fifo_check #(
      .NAME ("fifo 3x8"),
      .DEPTH(3),
      .WIDTH(8)
  ) u_odd (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_checks(checks[1]),
      .o_errors(errors[1])
  );

  fifo_check #(
      .NAME ("fifo 8x40"),
      .DEPTH(8),
      .WIDTH(40)
  ) u_wide (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_checks(checks[2]),
      .o_errors(errors[2])
  );

  // Head and flags held in flops
  fifo_check #(
      .NAME("fifo 1x8, registered head"),
      .DEPTH(1),
      .WIDTH(8),
      .REGISTER_HEAD(1'b1)
  ) u_single_head (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_checks(checks[3]),
      .o_errors(errors[3])
  );

  fifo_check #(
      .NAME("fifo 3x8, registered head"),
      .DEPTH(3),
      .WIDTH(8),
      .REGISTER_HEAD(1'b1)
  ) u_odd_head (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_checks(checks[4]),
      .o_errors(errors[4])
  );

  fifo_check #(
      .NAME("fifo 20x5, registered head"),
      .DEPTH(20),
      .WIDTH(5),
      .REGISTER_HEAD(1'b1)
  ) u_order_head (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_checks(checks[5]),
      .o_errors(errors[5])
  );

  initial begin
    int total_checks;
    int total_errors;

    // Wait for every checker or the time limit
    fork
      wait (&done);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "fifo_tb: FAIL, timed out with checkers done %b", done);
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
      $fatal(1, "fifo_tb: FAIL, %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("fifo_tb: PASS, %0d checks", total_checks);
    $finish;
  end

endmodule
