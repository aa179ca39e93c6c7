// Macro tiling check and random data of the RAM checkers

  // Confirm that the macro view tiled this configuration as planned
`ifdef HNL_ASIC_MACROS
  if (EXPECT_MACROS) begin : g_expect_macros
    initial begin
      $display("%s: %0d x %0d macros of %0d x %0d", NAME, u_dut.g_macro.ROWS,
               u_dut.g_macro.COLUMNS, u_dut.g_macro.MACRO_DEPTH, u_dut.g_macro.MACRO_WIDTH);
      if (u_dut.g_macro.ROWS != EXPECT_ROWS || u_dut.g_macro.COLUMNS != EXPECT_COLUMNS) begin
        $display("ERROR: %s: expected %0d x %0d macros", NAME, EXPECT_ROWS, EXPECT_COLUMNS);
        o_errors++;
      end
    end
  end
`endif

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction
