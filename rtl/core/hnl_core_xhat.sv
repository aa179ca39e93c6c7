// Decision store of one job slot

module hnl_core_xhat
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Channel decisions of a loaded block row
    input logic                  i_load_valid,
    input logic [XHAT_ROW_W-1:0] i_load_row,
    input logic [     LANES-1:0] i_load_bits,

    // Lower call decisions, one row per bank
    input  logic [BANKS-1:0]                 i_call_en,
    input  logic [BANKS-1:0][XHAT_ROW_W-1:0] i_call_row,
    input  logic [BANKS-1:0]                 i_call_bits,
    output logic [BANKS-1:0]                 o_call_old,

    // Verdict rows of the target and block t+1
    input  logic [CHECK_BLOCKS-1:0]                 i_check_valid,
    input  logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] i_check_row,
    output logic [CHECK_BLOCKS-1:0][     LANES-1:0] o_check_bits,

    // Output rows
    input  logic                  i_output_valid,
    input  logic [XHAT_ROW_W-1:0] i_output_row,
    output logic [     LANES-1:0] o_output_bits
);

  logic [BANKS-1:0][XHAT_ROWS-1:0] bits_r;
  logic [CHECK_BLOCKS-1:0][LANES-1:0] check_bits_r;
  logic [LANES-1:0] output_bits_r;

  // Write load rows and call decisions
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (i_load_valid && (int'(i_load_row) < XHAT_ROWS)) begin
        bits_r[bank][i_load_row] <= i_load_bits[bank];
      end
      if (i_call_en[bank] && (int'(i_call_row[bank]) < XHAT_ROWS)) begin
        bits_r[bank][i_call_row[bank]] <= i_call_bits[bank];
      end
    end
  end

  // Pick one row of a bank, reading rows past the store as zero
  function automatic logic row_bit(logic [XHAT_ROWS-1:0] bank_bits, logic [XHAT_ROW_W-1:0] row);
    logic [(1<<XHAT_ROW_W)-1:0] padded;
    padded = (1 << XHAT_ROW_W)'(bank_bits);
    return padded[row];
  endfunction

  // Read the old decisions under the call writes
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      o_call_old[bank] = row_bit(bits_r[bank], i_call_row[bank]);
    end
  end

  // Read whole rows a cycle after the request. An output row reads as zero in the cycle after
  // no request, so that the output unit can merge the two slots' rows without a select.
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < CHECK_BLOCKS; port++) begin
      if (i_check_valid[port]) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          check_bits_r[port][bank] <= row_bit(bits_r[bank], i_check_row[port]);
        end
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      output_bits_r[bank] <= i_output_valid && row_bit(bits_r[bank], i_output_row);
    end
  end

  assign o_check_bits  = check_bits_r;
  assign o_output_bits = output_bits_r;

  // Find call writes that land on a row
  function automatic logic [BANKS-1:0] call_rows_hit(logic [XHAT_ROW_W-1:0] row);
    logic [BANKS-1:0] hit;
    for (int bank = 0; bank < BANKS; bank++) begin
      hit[bank] = i_call_en[bank] && (i_call_row[bank] == row);
    end
    return hit;
  endfunction

  // Assertions
  a_load_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> int'(i_load_row) < XHAT_ROWS)
  else $error("%m: load row %0d past the store", i_load_row);

  a_check_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check_valid[0] |-> int'(i_check_row[0]) < XHAT_ROWS)
  else $error("%m: check row %0d past the store", i_check_row[0]);

  a_next_check_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check_valid[1] |-> int'(i_check_row[1]) < XHAT_ROWS)
  else $error("%m: block t+1 check row %0d past the store", i_check_row[1]);

  a_target_rows_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check_valid[0] |-> (call_rows_hit(
      i_check_row[0]
  ) == '0) && !(i_load_valid && (i_load_row == i_check_row[0])))
  else $error("%m: target row %0d written during a verdict", i_check_row[0]);

  a_next_rows_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check_valid[1] |-> (call_rows_hit(
      i_check_row[1]
  ) == '0) && !(i_load_valid && (i_load_row == i_check_row[1])))
  else $error("%m: block t+1 row %0d written during a verdict", i_check_row[1]);

  a_output_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_output_valid |-> int'(i_output_row) < XHAT_ROWS)
  else $error("%m: output row %0d past the store", i_output_row);

  a_load_apart_from_calls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_valid |-> (call_rows_hit(
      i_load_row
  ) == '0))
  else $error("%m: load row %0d written by a call in the same cycle", i_load_row);

endmodule
