// Threshold engine input gearbox

module hnl_engine_gearbox
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_in_take,
    input  logic          [             LANES-1:0][LLR_W-1:0] i_in_llr,
    input  logic          [             LANES-1:0][EXT_W-1:0] i_in_apriori,
    input  logic          [             LANES-1:0]            i_in_known_zero,
    input  logic          [            UNIT_W-1:0]            i_fill,
    input  logic          [            UNIT_W-1:0]            i_consume,
    input  logic                                              i_par_take,
    input  logic          [PAR_STEPS_PER_WORD-1:0][LLR_W-1:0] i_par_llr,
    input  logic                                              i_par_pop,
    input  logic          [                   1:0]            i_quarter,
    output hnl_eng_lane_t [         ROW_LANES-1:0]            o_lanes,
    output logic          [         ROW_STEPS-1:0][LLR_W-1:0] o_par_llr
);

  typedef hnl_eng_lane_t [UNIT_LANES-1:0] unit_t;
  typedef logic [PAR_STEPS_PER_WORD-1:0][LLR_W-1:0] par_word_t;

  unit_t [IN_UNITS-1:0] units_r;
  unit_t [IN_UNITS-1:0] units_nxt;
  unit_t [BEAT_UNITS-1:0] beat_units;
  logic [UNIT_W-1:0] base;
  par_word_t par_words_r[PAR_FIFO_DEPTH];
  logic par_wr_ptr_r;
  logic par_rd_ptr_r;
  par_word_t par_head;

  // Split the beat into units
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_units[lane/UNIT_LANES][lane%UNIT_LANES] = '{
          known_zero: i_in_known_zero[lane],
          llr: i_in_llr[lane],
          apriori: i_in_apriori[lane]
      };
    end
  end

  // Drop the consumed units and append the beat behind the rest
  assign base = i_fill - i_consume;

  always_comb begin
    for (int unit = 0; unit < IN_UNITS; unit++) begin
      units_nxt[unit] = '0;
      for (int shift = 0; shift <= K_MAX; shift++) begin
        if (i_consume == UNIT_W'(shift) && unit + shift < IN_UNITS) begin
          units_nxt[unit] = units_r[unit+shift];
        end
      end
      for (int beat_unit = 0; beat_unit < BEAT_UNITS; beat_unit++) begin
        if (i_in_take && base == UNIT_W'(unit - beat_unit) && unit >= beat_unit) begin
          units_nxt[unit] = beat_units[beat_unit];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_in_take || i_consume != '0) begin
      units_r <= units_nxt;
    end
  end

  assign o_lanes = units_r[ROW_LANES/UNIT_LANES-1:0];

  // Queue parity words
  always_ff @(posedge i_clk) begin
    if (i_par_take) begin
      par_words_r[par_wr_ptr_r] <= i_par_llr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      par_wr_ptr_r <= 1'b0;
      par_rd_ptr_r <= 1'b0;
    end else begin
      if (i_par_take) begin
        par_wr_ptr_r <= !par_wr_ptr_r;
      end
      if (i_par_pop) begin
        par_rd_ptr_r <= !par_rd_ptr_r;
      end
    end
  end

  // Read the head word's quarter for this row
  assign par_head = par_words_r[par_rd_ptr_r];

  always_comb begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      o_par_llr[step] = par_head[{i_quarter, 3'(step)}];
    end
  end

  // Assertions
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_take |-> int'(base) + BEAT_UNITS <= IN_UNITS)
  else $error("%m: beat taken with no room");

  a_consume_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_consume <= i_fill && int'(i_consume) <= K_MAX)
  else $error("%m: row takes %0d units of %0d", i_consume, i_fill);

endmodule
