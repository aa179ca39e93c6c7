// RAM wrappers testbench

module ram_tb;

  localparam int NUM_CHECKERS = 8;
  localparam int TIMEOUT_CYCLES = 200000;

  logic clk;
  logic four_state;
  logic probe;
  logic [NUM_CHECKERS-1:0] done;
  int checks[NUM_CHECKERS];
  int errors[NUM_CHECKERS];

  initial clk = 1'b0;

  always #5 clk = !clk;

  // Registers in every view
  ram_1r1w_check #(
      .NAME ("ram_1r1w 32x16"),
      .DEPTH(32),
      .WIDTH(16)
  ) u_small_1r1w (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[0]),
      .o_checks    (checks[0]),
      .o_errors    (errors[0])
  );

  // Four rows of 128x64 macros in the macro view
  ram_1r1w_check #(
      .NAME          ("ram_1r1w 448x56"),
      .DEPTH         (448),
      .WIDTH         (56),
      .EXPECT_MACROS (1'b1),
      .EXPECT_ROWS   (4),
      .EXPECT_COLUMNS(1)
  ) u_deep_1r1w (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[1]),
      .o_checks    (checks[1]),
      .o_errors    (errors[1])
  );

  // Two columns of 64x64 macros in the macro view
  ram_1r1w_check #(
      .NAME          ("ram_1r1w 64x100"),
      .DEPTH         (64),
      .WIDTH         (100),
      .EXPECT_MACROS (1'b1),
      .EXPECT_ROWS   (1),
      .EXPECT_COLUMNS(2)
  ) u_wide_1r1w (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[2]),
      .o_checks    (checks[2]),
      .o_errors    (errors[2])
  );

  ram_1rw_check #(
      .NAME ("ram_1rw 16x8"),
      .DEPTH(16),
      .WIDTH(8)
  ) u_small_1rw (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[3]),
      .o_checks    (checks[3]),
      .o_errors    (errors[3])
  );

  // Three rows of 128x64 macros in the macro view
  ram_1rw_check #(
      .NAME          ("ram_1rw 300x40"),
      .DEPTH         (300),
      .WIDTH         (40),
      .EXPECT_MACROS (1'b1),
      .EXPECT_ROWS   (3),
      .EXPECT_COLUMNS(1)
  ) u_large_1rw (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[4]),
      .o_checks    (checks[4]),
      .o_errors    (errors[4])
  );

  // Three rows of 256x256 macros in the macro view, as the parity store
  ram_1rw_check #(
      .NAME          ("ram_1rw 680x192"),
      .DEPTH         (680),
      .WIDTH         (192),
      .EXPECT_MACROS (1'b1),
      .EXPECT_ROWS   (3),
      .EXPECT_COLUMNS(1)
  ) u_parity_1rw (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[5]),
      .o_checks    (checks[5]),
      .o_errors    (errors[5])
  );

  // Four columns of 64x64 macros in the macro view, as a DMA write beat FIFO
  ram_1r1w_check #(
      .NAME          ("ram_1r1w 64x256"),
      .DEPTH         (64),
      .WIDTH         (256),
      .EXPECT_MACROS (1'b1),
      .EXPECT_ROWS   (1),
      .EXPECT_COLUMNS(4)
  ) u_beat_1r1w (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[6]),
      .o_checks    (checks[6]),
      .o_errors    (errors[6])
  );

  // One 128x64 macro in the macro view, holding its read data
  ram_1r1w_check #(
      .NAME          ("ram_1r1w 128x56 held"),
      .DEPTH         (128),
      .WIDTH         (56),
      .HOLD_READ     (1'b1),
      .EXPECT_MACROS (1'b1),
      .EXPECT_ROWS   (1),
      .EXPECT_COLUMNS(1)
  ) u_held_1r1w (
      .i_clk       (clk),
      .i_four_state(four_state),
      .o_done      (done[7]),
      .o_checks    (checks[7]),
      .o_errors    (errors[7])
  );

  initial begin
    int total_checks;
    int total_errors;

    // Find out whether X can be seen at all
    probe = 1'bx;
    four_state = $isunknown(probe);
`ifdef HNL_ASIC_MACROS
    $display("ram_tb: macro view, %0s simulator", four_state ? "four-state" : "two-state");
`else
    $display("ram_tb: register view, %0s simulator", four_state ? "four-state" : "two-state");
`endif
    if ($test$plusargs("four_state") && !four_state) begin
      $fatal(1, "ram_tb: FAIL, +four_state given but X is not visible");
    end

    // Wait for every checker or the time limit
    fork
      wait (&done);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "ram_tb: FAIL, timed out with checkers done %b", done);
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
      $fatal(1, "ram_tb: FAIL, %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("ram_tb: PASS, %0d checks", total_checks);
    $finish;
  end

endmodule
