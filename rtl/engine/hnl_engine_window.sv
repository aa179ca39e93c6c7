// Tap window over a row ring

module hnl_engine_window
  import hnl_engine_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic                                                          i_active,
    input  logic                [ROW_STEPS-1:0][    WIDTH-1:0]            i_incoming,
    input  logic                [HIST_ROWS-1:0][ROW_STEPS-1:0][WIDTH-1:0] i_slots,
    input  hnl_eng_window_sel_t                                           i_select,
    output logic                [ROW_STEPS-1:0][    WIDTH-1:0]            o_lanes
);

  logic [  ROW_STEPS-1:0][WIDTH-1:0] newer;
  logic [  ROW_STEPS-1:0][WIDTH-1:0] older;
  logic [  ROW_STEPS-1:0][WIDTH-1:0] newer_slot;
  logic [2*ROW_STEPS-1:0][WIDTH-1:0] pair;

  // Select the two rows the window spans. The newer row sits one slot after the older.
  always_comb begin
    older = '0;
    newer_slot = '0;
    for (int slot = 0; slot < HIST_ROWS; slot++) begin
      if (i_select.slot[slot]) begin
        older = older | i_slots[slot];
        newer_slot = newer_slot | i_slots[(slot+1)%HIST_ROWS];
      end
    end
  end

  assign newer = i_select.incoming ? i_incoming : newer_slot;

  // Rotate the pair by the delay's step offset
  assign pair  = {newer, older};

  always_comb begin
    for (int lane = 0; lane < ROW_STEPS; lane++) begin
      o_lanes[lane] = '0;
      for (int rotate = 0; rotate < ROW_STEPS; rotate++) begin
        if (i_select.rotate[rotate]) begin
          o_lanes[lane] = o_lanes[lane] | pair[ROW_STEPS+lane-rotate];
        end
      end
    end
  end

  // Assertions
  a_select_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |-> $onehot(
      i_select.slot
  ) && $onehot(
      i_select.rotate
  ))
  else $error("%m: window select is not one-hot");

endmodule
