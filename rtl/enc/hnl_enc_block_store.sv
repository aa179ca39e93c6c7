// Encoder block buffers

module hnl_enc_block_store
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row write from the loader
    input logic                 i_wr_valid,
    input logic [ENC_BUF_W-1:0] i_wr_buf,
    input logic [ENC_ROW_W-1:0] i_wr_row,
    input logic [    LANES-1:0] i_wr_data,

    // Natural row and one row per bank for the permuted read
    input  logic [ENC_BUF_W-1:0]                i_rd_buf,
    input  logic [ENC_ROW_W-1:0]                i_upper_row,
    output logic [    LANES-1:0]                o_upper_bits,
    input  logic [    BANKS-1:0][ENC_ROW_W-1:0] i_lower_rows,
    output logic [    BANKS-1:0]                o_lower_bits,

    // Systematic read, four rows a word
    input  logic [ ENC_BUF_W-1:0] i_sys_buf,
    input  logic [           3:0] i_sys_word,
    output logic [ENC_WORD_W-1:0] o_sys_bits
);

  logic [LANES-1:0] rows_r[ENC_BUFFERS][ENC_ROWS];

  // Write one row
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      rows_r[i_wr_buf][i_wr_row] <= i_wr_data;
    end
  end

  // Read both columns
  assign o_upper_bits = rows_r[i_rd_buf][i_upper_row];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      o_lower_bits[bank] = rows_r[i_rd_buf][i_lower_rows[bank]][bank];
    end
  end

  // Read a stream word
  always_comb begin
    for (int part = 0; part < ENC_ROWS_PER_WORD; part++) begin
      o_sys_bits[part*LANES+:LANES] = rows_r[i_sys_buf][{i_sys_word, 2'(part)}];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !$isunknown(
      {i_wr_buf, i_wr_row}
  ))
  else $error("%m: write address is X");
`endif

endmodule
