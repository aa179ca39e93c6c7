// Common blocks lint top

module hnl_common_lint_top (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [ 4:0] i_enables,
    input  logic [ 8:0] i_rd_addr,
    input  logic [ 8:0] i_wr_addr,
    input  logic [99:0] i_wr_data,
    input  logic [99:0] i_wr_mask,
    output logic [15:0] o_small_1r1w_data,
    output logic [55:0] o_deep_1r1w_data,
    output logic [99:0] o_wide_1r1w_data,
    output logic [ 7:0] o_small_1rw_data,
    output logic [39:0] o_large_1rw_data,
    input  logic        i_gate_enable,
    input  logic        i_test_enable,
    output logic        o_gated_clk,
    input  logic        i_fifo_valid,
    input  logic [ 7:0] i_fifo_data,
    output logic        o_fifo_ready,
    output logic        o_fifo_valid,
    input  logic        i_fifo_ready,
    output logic [ 7:0] o_fifo_data
);

  // Registers only
  hnl_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_small_1r1w (
      .i_clk    (i_clk),
      .i_rd_en  (i_enables[0]),
      .i_rd_addr(i_rd_addr[4:0]),
      .o_rd_data(o_small_1r1w_data),
      .i_wr_en  (i_enables[1]),
      .i_wr_addr(i_wr_addr[4:0]),
      .i_wr_data(i_wr_data[15:0]),
      .i_wr_mask(i_wr_mask[15:0])
  );

  // Rows of macros, each narrower than the data
  hnl_ram_1r1w #(
      .DEPTH(448),
      .WIDTH(56)
  ) u_deep_1r1w (
      .i_clk    (i_clk),
      .i_rd_en  (i_enables[2]),
      .i_rd_addr(i_rd_addr[8:0]),
      .o_rd_data(o_deep_1r1w_data),
      .i_wr_en  (i_enables[3]),
      .i_wr_addr(i_wr_addr[8:0]),
      .i_wr_data(i_wr_data[55:0]),
      .i_wr_mask(i_wr_mask[55:0])
  );

  // Columns of macros
  hnl_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_wide_1r1w (
      .i_clk    (i_clk),
      .i_rd_en  (i_enables[2]),
      .i_rd_addr(i_rd_addr[5:0]),
      .o_rd_data(o_wide_1r1w_data),
      .i_wr_en  (i_enables[3]),
      .i_wr_addr(i_wr_addr[5:0]),
      .i_wr_data(i_wr_data[99:0]),
      .i_wr_mask(i_wr_mask[99:0])
  );

  hnl_ram_1rw #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_small_1rw (
      .i_clk    (i_clk),
      .i_en     (i_enables[4]),
      .i_we     (i_enables[1]),
      .i_addr   (i_rd_addr[3:0]),
      .i_wr_data(i_wr_data[7:0]),
      .o_rd_data(o_small_1rw_data)
  );

  hnl_ram_1rw #(
      .DEPTH(300),
      .WIDTH(40)
  ) u_large_1rw (
      .i_clk    (i_clk),
      .i_en     (i_enables[4]),
      .i_we     (i_enables[3]),
      .i_addr   (i_wr_addr[8:0]),
      .i_wr_data(i_wr_data[39:0]),
      .o_rd_data(o_large_1rw_data)
  );

  hnl_clock_gate u_clock_gate (
      .i_clk        (i_clk),
      .i_enable     (i_gate_enable),
      .i_test_enable(i_test_enable),
      .o_clk        (o_gated_clk)
  );

  // Depth that is no power of two
  hnl_sync_fifo #(
      .DEPTH(3),
      .WIDTH(8)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_fifo_valid),
      .o_ready(o_fifo_ready),
      .i_data (i_fifo_data),
      .o_valid(o_fifo_valid),
      .i_ready(i_fifo_ready),
      .o_data (o_fifo_data)
  );

endmodule
