// Permutation copy of one job slot

module hnl_core_perm
  import hnl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mem_en,

    // Profile copy
    input logic                          i_wr_valid,
    input logic            [GROUP_W-1:0] i_wr_row,
    input hnl_perm_group_t               i_wr_data,

    // Lower call reads
    input  logic                          i_rd_valid,
    input  logic            [GROUP_W-1:0] i_rd_row,
    output hnl_perm_group_t               o_rd_data
);

  localparam int PERM_ROW_W = $clog2(PERM_ROWS);

  logic enable;
  logic [PERM_ROW_W-1:0] address;

  assign enable  = (i_wr_valid || i_rd_valid) && i_mem_en;
  assign address = i_wr_valid ? PERM_ROW_W'(i_wr_row) : PERM_ROW_W'(i_rd_row);

  hnl_ram_1rw #(
      .DEPTH(PERM_ROWS),
      .WIDTH(LANES * PERM_W)
  ) u_ram (
      .i_clk(i_clk),
      .i_en(enable),
      .i_we(i_wr_valid),
      .i_addr(address),
      .i_wr_data(i_wr_data),
      .o_rd_data(o_rd_data)
  );

  // Assertions
  a_copy_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_valid && i_rd_valid))
  else $error("%m: permutation written while a lower call reads it");

  a_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_valid || i_rd_valid) |-> i_mem_en)
  else $error("%m: access while memories are disabled");

  a_write_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> int'(i_wr_row) < PERM_ROWS)
  else $error("%m: row %0d past the permutation", i_wr_row);

  a_read_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> int'(i_rd_row) < PERM_ROWS)
  else $error("%m: row %0d past the permutation", i_rd_row);

endmodule
