// Tap window over a row history

module hnl_engine_window
  import hnl_engine_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic                                                          i_active,
    input  logic                [  HIST_ROWS:0][ROW_STEPS-1:0][WIDTH-1:0] i_rows,
    input  hnl_eng_window_sel_t                                           i_select,
    output logic                [ROW_STEPS-1:0][    WIDTH-1:0]            o_lanes
);

  logic [  ROW_STEPS-1:0][WIDTH-1:0] newer;
  logic [  ROW_STEPS-1:0][WIDTH-1:0] older;
  logic [2*ROW_STEPS-1:0][WIDTH-1:0] pair;

  // Select the two rows the window spans
  always_comb begin
    newer = '0;
    older = '0;
    for (int row = 0; row <= HIST_ROWS; row++) begin
      if (i_select.row[row]) begin
        newer = newer | i_rows[row];
      end
      if (row < HIST_ROWS && i_select.row[row]) begin
        older = older | i_rows[row+1];
      end
    end
  end

  // Rotate the pair by the delay's step offset
  assign pair = {newer, older};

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
      i_select.row
  ) && $onehot(
      i_select.rotate
  ))
  else $error("%m: window select is not one-hot");

  a_last_row_unrotated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && i_select.row[HIST_ROWS] |-> i_select.rotate[0])
  else $error("%m: window reaches past the oldest row");

endmodule
