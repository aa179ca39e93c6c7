// Verdict CRC check

module hnl_core_crc_check
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Check request
    input  logic                                    i_start,
    input  logic                                    i_check_next,
    input  logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] i_base,
    input  logic [     GROUP_W-1:0]                 i_groups,
    input  logic [         T_W-1:0]                 i_payload_bits,
    input  logic [             5:0]                 i_crc_len,
    input  logic [       CRC_W-1:0]                 i_crc_poly,
    input  logic [       CRC_W-1:0]                 i_crc_init,
    output logic                                    o_done,
    output logic [CHECK_BLOCKS-1:0]                 o_pass,

    // Decision store rows, one port per checked block
    output logic [CHECK_BLOCKS-1:0]                 o_rd_valid,
    output logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] o_rd_row,
    input  logic [CHECK_BLOCKS-1:0][     LANES-1:0] i_rd_bits
);

  // Shared row sequence
  logic busy_r;
  logic [GROUP_W-1:0] row_r;
  logic data_valid_r;
  logic data_last_r;
  hnl_row_kind_e data_kind_r;
  logic [T_W-1:0] payload_bits_r;
  logic [5:0] crc_len_r;
  logic [CRC_W-1:0] poly_r;
  logic [LANES-1:0] lookahead_r;
  logic finish_r;
  logic done_r;

  // CRC state of each block
  logic [CHECK_BLOCKS-1:0] enable_r;
  logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] addr_r;
  logic [CHECK_BLOCKS-1:0][CRC_W-1:0] crc_r;
  logic [CHECK_BLOCKS-1:0][CRC_W-1:0] received_r;
  logic [CHECK_BLOCKS-1:0] pass_r;
  logic [CHECK_BLOCKS-1:0][CRC_W-1:0] crc_nxt;
  logic [CHECK_BLOCKS-1:0][CRC_W-1:0] received_nxt;

  // Fold a row into each state
  for (genvar block = 0; block < CHECK_BLOCKS; block++) begin : g_fold
    assign crc_nxt[block] = crc_row_lookahead(
        crc_r[block], i_rd_bits[block], data_kind_r, poly_r, lookahead_r
    );
    assign received_nxt[block] = crc_collect(received_r[block], i_rd_bits[block], data_kind_r);
  end

  // Read one row a cycle and fold it in a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      row_r <= '0;
      data_valid_r <= 1'b0;
      data_last_r <= 1'b0;
      data_kind_r <= ROW_PAYLOAD;
      payload_bits_r <= '0;
      crc_len_r <= '0;
      poly_r <= '0;
      lookahead_r <= LANES'(1);
      finish_r <= 1'b0;
      done_r <= 1'b0;
      enable_r <= '0;
      addr_r <= '0;
      crc_r <= '0;
      received_r <= '0;
      pass_r <= '0;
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

      // Start both states together, the second only for block t+1
      if (i_start) begin
        busy_r <= 1'b1;
        row_r <= '0;
        payload_bits_r <= i_payload_bits;
        crc_len_r <= i_crc_len;
        poly_r <= i_crc_poly;
        enable_r <= {i_check_next, 1'b1};
        addr_r <= i_base;
        for (int block = 0; block < CHECK_BLOCKS; block++) begin
          crc_r[block] <= i_crc_init;
          received_r[block] <= '0;
        end
      end else if (busy_r) begin
        row_r <= row_r + 1'b1;
        for (int block = 0; block < CHECK_BLOCKS; block++) begin
          addr_r[block] <= addr_r[block] + 1'b1;
        end
        if (row_r == i_groups - GROUP_W'(1)) begin
          busy_r <= 1'b0;
        end
      end

      // Fold the rows of the enabled blocks
      for (int block = 0; block < CHECK_BLOCKS; block++) begin
        if (data_valid_r && enable_r[block]) begin
          crc_r[block] <= crc_nxt[block];
          received_r[block] <= received_nxt[block];
        end
      end

      // Compare a cycle after the last row to keep the CRC chain short
      if (finish_r) begin
        done_r <= 1'b1;
        for (int block = 0; block < CHECK_BLOCKS; block++) begin
          pass_r[block] <= enable_r[block] && crc_match(crc_r[block], received_r[block], crc_len_r);
        end
      end
    end
  end

  assign o_rd_valid = {CHECK_BLOCKS{busy_r}} & enable_r;
  assign o_rd_row = addr_r;
  assign o_done = done_r;
  assign o_pass = pass_r;

  // Assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r && !data_valid_r)
  else $error("%m: check started while one runs");

  a_target_lookahead_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_valid_r |-> crc_nxt[0] == crc_row(
      crc_r[0], i_rd_bits[0], data_kind_r, poly_r
  ))
  else $error("%m: lookahead CRC fold of the target differs from the bit-serial one");

  a_next_lookahead_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_valid_r && enable_r[1] |-> crc_nxt[1] == crc_row(
      crc_r[1], i_rd_bits[1], data_kind_r, poly_r
  ))
  else $error("%m: lookahead CRC fold of block t+1 differs from the bit-serial one");

  a_crc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_crc_len inside {6'd16, 6'd24, 6'd32})
  else $error("%m: CRC length %0d", i_crc_len);

  a_blocks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_check_next |-> i_base[0] != i_base[1])
  else $error("%m: block t+1 read from the target's buffer");

  a_ports_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid[1] |-> o_rd_valid[0] ##1 XHAT_ROW_W'(addr_r[1] - addr_r[0])
      == $past(
      XHAT_ROW_W'(addr_r[1] - addr_r[0])
  ))
  else $error("%m: block t+1 read out of step with the target");

  a_target_always :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> enable_r[0])
  else $error("%m: check runs without the target");

endmodule
