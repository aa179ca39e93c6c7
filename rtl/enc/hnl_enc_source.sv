// Encoder column source

module hnl_enc_source
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Permutation copy
    input logic                            i_perm_valid,
    input logic            [ENC_ROW_W-1:0] i_perm_group,
    input hnl_perm_group_t                 i_perm_entries,

    // Job
    input logic                                      i_start,
    input logic                                      i_enable,
    input logic [          CHAIN_W-1:0]              i_chain_len,
    input logic [            MSC_W-1:0]              i_msc,
    input logic [          GROUP_W-1:0]              i_groups,
    input logic [      SUBBLOCKS_MAX:0][GROUP_W-1:0] i_sub_start,
    input logic [      ENC_CHUNK_W-1:0]              i_tail_chunks,
    input logic [ENC_BLOCK_COUNT_W-1:0]              i_blocks_loaded,
    input logic [        ENC_COL_W-1:0]              i_par_released,

    // Block store reads
    output logic [ENC_BUF_W-1:0]                o_rd_buf,
    output logic [ENC_ROW_W-1:0]                o_upper_row,
    input  logic [    LANES-1:0]                i_upper_bits,
    output logic [    BANKS-1:0][ENC_ROW_W-1:0] o_lower_rows,
    input  logic [    BANKS-1:0]                i_lower_bits,

    // Groups to the component encoders
    output logic                                           o_group_valid,
    output hnl_enc_token_t                                 o_group_token,
    output logic           [ENC_COMPONENTS-1:0][LANES-1:0] o_group_bits,

    output logic o_column_read,
    output logic o_idle
);

  localparam int PERM_ROW_W = LANES * PERM_W;
  localparam int BANK_W = 4;

  // Issue state
  logic active_r;
  logic [ENC_COL_W-1:0] column_r;
  logic [GROUP_W-1:0] group_r;
  logic [MSC_W-1:0] sub_r;
  logic [1:0] phase_r;
  logic [ENC_CHUNK_W:0] tail_hold_r;

  logic [ENC_COL_W-1:0] columns;
  logic blocks_ok;
  logic half_ok;
  logic can_start;
  logic [GROUP_W-1:0] issue_group;
  logic [MSC_W-1:0] issue_sub;
  logic [1:0] issue_phase;
  logic issue_last;
  logic issue;
  logic [ENC_COL_W-1:0] source_block;
  logic source_valid;
  logic sub_advance;

  // Permutation RAM
  logic perm_en;
  logic [$clog2(PERM_ROWS)-1:0] perm_addr;
  logic [PERM_ROW_W-1:0] perm_rd_data;
  hnl_perm_group_t perm_entries;

  // Crossbar stage
  logic b_valid_r;
  hnl_enc_token_t b_token_r;
  logic b_source_r;
  logic [ENC_BUF_W-1:0] b_buf_r;
  logic [ENC_ROW_W-1:0] b_row_r;
  logic [BANKS-1:0][ENC_ROW_W-1:0] bank_rows;
  logic [LANES-1:0] bank_seen;

  // Read stage
  logic c_valid_r;
  hnl_enc_token_t c_token_r;
  logic c_source_r;
  logic [ENC_BUF_W-1:0] c_buf_r;
  logic [ENC_ROW_W-1:0] c_row_r;
  logic [BANKS-1:0][ENC_ROW_W-1:0] c_bank_rows_r;
  logic [LANES-1:0][BANK_W-1:0] c_lane_bank_r;
  logic [LANES-1:0] lower_lanes;

  // Output stage
  logic out_valid_r;
  hnl_enc_token_t out_token_r;
  logic [ENC_COMPONENTS-1:0][LANES-1:0] out_bits_r;

  // Start a column when its blocks are loaded and its parity half is free
  assign columns = ENC_COL_W'(i_chain_len) + ENC_COL_W'(i_msc);
  assign blocks_ok = (column_r >= ENC_COL_W'(i_chain_len))
      ? (i_blocks_loaded == ENC_BLOCK_COUNT_W'(i_chain_len))
      : (i_blocks_loaded > ENC_BLOCK_COUNT_W'(column_r));
  assign half_ok = i_par_released + ENC_COL_W'(2) > column_r;
  assign can_start = i_enable && !active_r && (column_r < columns) && blocks_ok && half_ok;

  assign issue_group = active_r ? group_r : '0;
  assign issue_sub = active_r ? sub_r : '0;
  assign issue_phase = active_r ? phase_r : '0;
  assign issue_last = issue_group == i_groups - 1'b1;

  // Hold a column's last group until the tail unit can take its snapshot
  assign issue = (active_r || can_start) && (!issue_last || (tail_hold_r == '0));

  assign source_block = column_r - ENC_COL_W'(issue_sub);
  assign source_valid = (column_r >= ENC_COL_W'(issue_sub))
      && (source_block < ENC_COL_W'(i_chain_len));
  assign sub_advance = (issue_sub < i_msc) && (issue_group + 1'b1 == i_sub_start[issue_sub+1'b1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      column_r <= '0;
      group_r <= '0;
      sub_r <= '0;
      phase_r <= '0;
      tail_hold_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b0;
      column_r <= '0;
      group_r <= '0;
      sub_r <= '0;
      phase_r <= '0;
      tail_hold_r <= '0;
    end else begin
      if (issue && issue_last) begin
        tail_hold_r <= (ENC_CHUNK_W + 1)'(i_tail_chunks) + 1'b1;
      end else if (tail_hold_r != '0) begin
        tail_hold_r <= tail_hold_r - 1'b1;
      end

      if (issue) begin
        if (issue_last) begin
          active_r <= 1'b0;
          column_r <= column_r + 1'b1;
        end else begin
          active_r <= 1'b1;
          group_r <= issue_group + 1'b1;
          sub_r <= sub_advance ? issue_sub + 1'b1 : issue_sub;
          phase_r <= (issue_phase == 2'd2) ? 2'd0 : issue_phase + 1'b1;
        end
      end
    end
  end

  // Read a permutation row with each group
  assign perm_en   = i_perm_valid || issue;
  assign perm_addr = i_perm_valid ? i_perm_group : issue_group[$clog2(PERM_ROWS)-1:0];

  hnl_ram_1rw #(
      .DEPTH(PERM_ROWS),
      .WIDTH(PERM_ROW_W)
  ) u_perm (
      .i_clk    (i_clk),
      .i_en     (perm_en),
      .i_we     (i_perm_valid),
      .i_addr   (perm_addr),
      .i_wr_data(i_perm_entries),
      .o_rd_data(perm_rd_data)
  );

  assign perm_entries = perm_rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_token_r <= '0;
      b_source_r <= 1'b0;
      b_buf_r <= '0;
      b_row_r <= '0;
    end else begin
      b_valid_r <= issue;
      if (issue) begin
        b_token_r.half <= column_r[0];
        b_token_r.first <= issue_group == '0;
        b_token_r.last <= issue_last;
        b_token_r.phase <= issue_phase;
        b_source_r <= source_valid;
        b_buf_r <= source_block[ENC_BUF_W-1:0];
        b_row_r <= issue_group[ENC_ROW_W-1:0];
      end
    end
  end

  // Route lane rows to banks
  always_comb begin
    bank_rows = '0;
    bank_seen = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (perm_entries[lane][BANK_W-1:0] == BANK_W'(bank)) begin
          bank_rows[bank] = bank_rows[bank] | perm_entries[lane][PERM_W-1:BANK_W];
          bank_seen[bank] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_token_r <= '0;
      c_source_r <= 1'b0;
      c_buf_r <= '0;
      c_row_r <= '0;
      c_bank_rows_r <= '0;
      c_lane_bank_r <= '0;
    end else begin
      c_valid_r <= b_valid_r;
      if (b_valid_r) begin
        c_token_r <= b_token_r;
        c_source_r <= b_source_r;
        c_buf_r <= b_buf_r;
        c_row_r <= b_row_r;
        c_bank_rows_r <= bank_rows;
        for (int lane = 0; lane < LANES; lane++) begin
          c_lane_bank_r[lane] <= perm_entries[lane][BANK_W-1:0];
        end
      end
    end
  end

  // Read the source block
  assign o_rd_buf = c_buf_r;
  assign o_upper_row = c_row_r;
  assign o_lower_rows = c_bank_rows_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lower_lanes[lane] = i_lower_bits[c_lane_bank_r[lane]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_token_r <= '0;
      out_bits_r  <= '0;
    end else begin
      out_valid_r <= c_valid_r;
      if (c_valid_r) begin
        out_token_r   <= c_token_r;
        out_bits_r[0] <= c_source_r ? i_upper_bits : '0;
        out_bits_r[1] <= c_source_r ? lower_lanes : '0;
      end
    end
  end

  assign o_group_valid = out_valid_r;
  assign o_group_token = out_token_r;
  assign o_group_bits = out_bits_r;
  assign o_column_read = c_valid_r && c_token_r.last;
  assign o_idle = !active_r && !b_valid_r && !c_valid_r && !out_valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_perm_copy_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_perm_valid && issue))
  else $error("%m: permutation copy during a column");

  a_perm_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> bank_seen == '1)
  else $error("%m: permutation group breaks the bank rule (banks %h)", bank_seen);

  a_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> issue_group < i_groups)
  else $error("%m: group %0d past the block", issue_group);

  a_column_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> column_r < columns)
  else $error("%m: column %0d past the chain", column_r);

  a_known_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && c_source_r |-> !$isunknown(
      {i_upper_bits, lower_lanes}
  ))
  else $error("%m: column read an unwritten row");
`endif

endmodule
