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

  localparam int GROUP_LANES = 4;
  localparam int UNIT_GROUPS = UNIT_LANES / GROUP_LANES;
  localparam int IN_GROUPS = IN_UNITS * UNIT_GROUPS;
  localparam int GROUP_STEPS = 4;
  localparam int WORD_GROUPS = PAR_STEPS_PER_WORD / GROUP_STEPS;
  localparam int ROW_GROUPS = ROW_STEPS / GROUP_STEPS;

  typedef hnl_eng_lane_t [UNIT_LANES-1:0] unit_t;
  typedef logic [PAR_STEPS_PER_WORD-1:0][LLR_W-1:0] par_word_t;

  unit_t [IN_UNITS-1:0] units_r;
  unit_t [IN_UNITS-1:0] units_nxt;
  unit_t [BEAT_UNITS-1:0] beat_units;
  logic [IN_GROUPS-1:0][UNIT_W-1:0] base;
  par_word_t par_words_r[PAR_FIFO_DEPTH];
  logic [UNIT_W-1:0] fill_nxt;

  // The fill level and the parity pointers are held here once per group of four lanes or
  // steps, so that neither the control's fill level nor one pointer flop selects across a
  // whole buffer. Synthesis would join equal registers, so the copies are kept.
  (* keep *) logic [IN_GROUPS-1:0][UNIT_W-1:0] fill_r;
  (* keep *) logic [WORD_GROUPS-1:0] par_wr_ptr_r;
  (* keep *) logic [ROW_GROUPS-1:0] par_rd_ptr_r;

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
  always_comb begin
    for (int group = 0; group < IN_GROUPS; group++) begin
      base[group] = fill_r[group] - i_consume;
    end
  end

  always_comb begin
    for (int unit = 0; unit < IN_UNITS; unit++) begin
      for (int lane = 0; lane < UNIT_LANES; lane++) begin
        units_nxt[unit][lane] = '0;
        for (int shift = 0; shift <= K_MAX; shift++) begin
          if (i_consume == UNIT_W'(shift) && unit + shift < IN_UNITS) begin
            units_nxt[unit][lane] = units_r[unit+shift][lane];
          end
        end
        for (int beat_unit = 0; beat_unit < BEAT_UNITS; beat_unit++) begin
          if (i_in_take && base[(unit*UNIT_LANES+lane)/GROUP_LANES] == UNIT_W'(unit - beat_unit)
              && unit >= beat_unit) begin
            units_nxt[unit][lane] = beat_units[beat_unit][lane];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_in_take || i_consume != '0) begin
      units_r <= units_nxt;
    end
  end

  // Track the fill level beside the control's own
  assign fill_nxt = fill_r[0] - i_consume + (i_in_take ? UNIT_W'(BEAT_UNITS) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      fill_r <= {IN_GROUPS{fill_nxt}};
    end
  end

  assign o_lanes = units_r[ROW_LANES/UNIT_LANES-1:0];

  // Queue parity words
  always_ff @(posedge i_clk) begin
    for (int step = 0; step < PAR_STEPS_PER_WORD; step++) begin
      if (i_par_take) begin
        par_words_r[par_wr_ptr_r[step/GROUP_STEPS]][step] <= i_par_llr[step];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      par_wr_ptr_r <= '0;
      par_rd_ptr_r <= '0;
    end else begin
      if (i_par_take) begin
        par_wr_ptr_r <= ~par_wr_ptr_r;
      end
      if (i_par_pop) begin
        par_rd_ptr_r <= ~par_rd_ptr_r;
      end
    end
  end

  // Read the head word's quarter for this row
  always_comb begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      o_par_llr[step] = par_words_r[par_rd_ptr_r[step/GROUP_STEPS]][{i_quarter, 3'(step)}];
    end
  end

  // Assertions
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_take |-> int'(base[0]) + BEAT_UNITS <= IN_UNITS)
  else $error("%m: beat taken with no room");

  a_fill_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r == {IN_GROUPS{i_fill}})
  else $error("%m: fill copies %0d disagree with the control's %0d", fill_r[0], i_fill);

  a_pointer_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (par_wr_ptr_r == '0 || par_wr_ptr_r == '1) && (par_rd_ptr_r == '0 || par_rd_ptr_r == '1))
  else $error("%m: parity pointer copies disagree");

  a_consume_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_consume <= i_fill && int'(i_consume) <= K_MAX)
  else $error("%m: row takes %0d units of %0d", i_consume, i_fill);

endmodule
