// Kept parity of one column and component

module hnl_enc_parity_half
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // Kept bits in step order, first restarts the column and last closes it
    input logic                        i_valid,
    input logic [           LANES-1:0] i_bits,
    input logic [ENC_LANE_COUNT_W-1:0] i_count,
    input logic                        i_first,
    input logic                        i_last,
    input logic [          STEP_W-1:0] i_expected,

    // Word read for the stream
    input  logic [ENC_WORD_IDX_W-1:0] i_rd_word,
    output logic [    ENC_WORD_W-1:0] o_rd_data,

    output logic o_done,
    output logic o_busy
);

  localparam int FILL_W = 6;
  localparam int JOIN_W = ENC_WORD_W + LANES;

  logic [ENC_WORD_W-1:0] words_r[ENC_PAR_WORDS];
  logic [ENC_WORD_W-1:0] stage_r;
  logic [FILL_W-1:0] fill_r;
  logic [ENC_WORD_IDX_W-1:0] word_r;
  logic [STEP_W-1:0] total_r;
  logic flush_r;
  logic busy_r;
  logic full_valid_r;
  logic [ENC_WORD_IDX_W-1:0] full_word_r;
  logic [ENC_WORD_W-1:0] full_data_r;

  logic [ENC_WORD_W-1:0] base_stage;
  logic [FILL_W-1:0] base_fill;
  logic [ENC_WORD_IDX_W-1:0] base_word;
  logic [JOIN_W-1:0] joined;
  logic [FILL_W:0] new_fill;
  logic word_full;

  // Append the beat
  assign base_stage = i_first ? '0 : stage_r;
  assign base_fill = i_first ? '0 : fill_r;
  assign base_word = i_first ? '0 : word_r;
  assign joined = JOIN_W'(base_stage) | (JOIN_W'(i_bits) << base_fill);
  assign new_fill = (FILL_W + 1)'(base_fill) + (FILL_W + 1)'(i_count);
  assign word_full = new_fill[FILL_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      fill_r  <= '0;
      word_r  <= '0;
      total_r <= '0;
      flush_r <= 1'b0;
      busy_r  <= 1'b0;
    end else if (i_start) begin
      stage_r <= '0;
      fill_r  <= '0;
      word_r  <= '0;
      total_r <= '0;
      flush_r <= 1'b0;
      busy_r  <= 1'b0;
    end else if (i_valid) begin
      busy_r  <= 1'b1;
      total_r <= (i_first ? '0 : total_r) + STEP_W'(i_count);
      flush_r <= i_last;
      if (word_full) begin
        stage_r <= ENC_WORD_W'(joined[JOIN_W-1:ENC_WORD_W]);
        fill_r  <= new_fill[FILL_W-1:0];
        word_r  <= base_word + 1'b1;
      end else begin
        stage_r <= joined[ENC_WORD_W-1:0];
        fill_r  <= new_fill[FILL_W-1:0];
        word_r  <= base_word;
      end
    end else if (flush_r) begin
      flush_r <= 1'b0;
      busy_r  <= 1'b0;
    end
  end

  // Hold each full word for a cycle before it is written. The input valid would otherwise
  // select the data of every word in the buffer, and that net is too wide to meet the clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_valid_r <= 1'b0;
    end else begin
      full_valid_r <= i_valid && word_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && word_full) begin
      full_word_r <= base_word;
      full_data_r <= joined[ENC_WORD_W-1:0];
    end
  end

  // Write full and closing words. The closing word follows its column's last full word, so
  // both can land in the same cycle and never in the same word.
  always_ff @(posedge i_clk) begin
    for (int word = 0; word < ENC_PAR_WORDS; word++) begin
      logic full_here;
      logic closing_here;
      full_here = full_valid_r && (full_word_r == ENC_WORD_IDX_W'(word));
      closing_here = flush_r && (fill_r != '0) && (word_r == ENC_WORD_IDX_W'(word));
      if (full_here || closing_here) begin
        words_r[word] <= full_here ? full_data_r : stage_r;
      end
    end
  end

  // Read a word
  always_comb begin
    o_rd_data = '0;
    if (i_rd_word < ENC_WORD_IDX_W'(ENC_PAR_WORDS)) begin
      o_rd_data = words_r[i_rd_word];
    end
  end
  assign o_done = flush_r && !i_valid;
  assign o_busy = busy_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_input_at_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && flush_r))
  else $error("%m: input while closing a column");

  a_bits_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_bits & ~enc_lane_mask(
      i_count
  )) == '0)
  else $error("%m: bits above the count");

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && word_full |-> base_word < ENC_WORD_IDX_W'(ENC_PAR_WORDS))
  else $error("%m: column parity past the buffer");

  a_one_word_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      full_valid_r && flush_r && (fill_r != '0) |-> full_word_r != word_r)
  else $error("%m: full and closing word written to one place");

  a_kept_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> total_r == i_expected)
  else $error("%m: column kept %0d parity bits, profile says %0d", total_r, i_expected);
`endif

endmodule
