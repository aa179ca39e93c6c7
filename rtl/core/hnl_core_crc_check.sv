// Target block CRC check

module hnl_core_crc_check
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Check request
    input  logic                  i_start,
    input  logic [XHAT_ROW_W-1:0] i_base,
    input  logic [   GROUP_W-1:0] i_groups,
    input  logic [       T_W-1:0] i_payload_bits,
    input  logic [           5:0] i_crc_len,
    input  logic [     CRC_W-1:0] i_crc_poly,
    input  logic [     CRC_W-1:0] i_crc_init,
    output logic                  o_done,
    output logic                  o_pass,

    // Decision store rows
    output logic                  o_rd_valid,
    output logic [XHAT_ROW_W-1:0] o_rd_row,
    input  logic [     LANES-1:0] i_rd_bits
);

  logic busy_r;
  logic [GROUP_W-1:0] row_r;
  logic [XHAT_ROW_W-1:0] addr_r;
  logic data_valid_r;
  logic data_last_r;
  hnl_row_kind_e data_kind_r;
  logic [T_W-1:0] payload_bits_r;
  logic [5:0] crc_len_r;
  logic [CRC_W-1:0] poly_r;
  logic [LANES-1:0] lookahead_r;
  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] received_r;
  logic finish_r;
  logic done_r;
  logic pass_r;
  logic [CRC_W-1:0] crc_nxt;
  logic [CRC_W-1:0] received_nxt;

  assign crc_nxt = crc_row_lookahead(crc_r, i_rd_bits, data_kind_r, poly_r, lookahead_r);
  assign received_nxt = crc_collect(received_r, i_rd_bits, data_kind_r);

  // Read one row a cycle and fold it in a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      row_r <= '0;
      addr_r <= '0;
      data_valid_r <= 1'b0;
      data_last_r <= 1'b0;
      data_kind_r <= ROW_PAYLOAD;
      payload_bits_r <= '0;
      crc_len_r <= '0;
      poly_r <= '0;
      lookahead_r <= LANES'(1);
      crc_r <= '0;
      received_r <= '0;
      finish_r <= 1'b0;
      done_r <= 1'b0;
      pass_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      finish_r <= data_valid_r && data_last_r;
      data_valid_r <= busy_r;
      data_last_r <= busy_r && (row_r == i_groups - GROUP_W'(1));
      if (busy_r) begin
        data_kind_r <= row_kind(row_r, payload_bits_r);
      end

      // Take the lookahead of the new polynomial in the first row's cycle
      if (busy_r && !data_valid_r) begin
        lookahead_r <= crc_lookahead(poly_r);
      end
      if (i_start) begin
        busy_r <= 1'b1;
        row_r <= '0;
        addr_r <= i_base;
        payload_bits_r <= i_payload_bits;
        crc_len_r <= i_crc_len;
        poly_r <= i_crc_poly;
        crc_r <= i_crc_init;
        received_r <= '0;
      end else if (busy_r) begin
        row_r  <= row_r + 1'b1;
        addr_r <= addr_r + 1'b1;
        if (row_r == i_groups - GROUP_W'(1)) begin
          busy_r <= 1'b0;
        end
      end
      if (data_valid_r) begin
        crc_r <= crc_nxt;
        received_r <= received_nxt;
      end

      // Compare a cycle after the last row to keep the CRC chain short
      if (finish_r) begin
        done_r <= 1'b1;
        pass_r <= crc_match(crc_r, received_r, crc_len_r);
      end
    end
  end

  assign o_rd_valid = busy_r;
  assign o_rd_row = addr_r;
  assign o_done = done_r;
  assign o_pass = pass_r;

  // Assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r && !data_valid_r)
  else $error("%m: check started while one runs");

  a_lookahead_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_valid_r |-> crc_nxt == crc_row(
      crc_r, i_rd_bits, data_kind_r, poly_r
  ))
  else $error("%m: lookahead CRC fold differs from the bit-serial one");

  a_crc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_crc_len inside {6'd16, 6'd24, 6'd32})
  else $error("%m: CRC length %0d", i_crc_len);

endmodule
