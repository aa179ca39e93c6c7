// Threshold engine check minima

module hnl_engine_check
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  hnl_eng_row_t                                        i_row,
    input  hnl_eng_ctx_t                                        i_ctx,
    input  hnl_eng_min_t        [ROW_STEPS-1:0][NUM_GROUPS-1:0] i_groups,
    input  logic                [ROW_STEPS-1:0]                 i_parity,
    input  hnl_eng_member_row_t                                 i_vote_members,
    output hnl_eng_row_t                                        o_row,
    output hnl_eng_ctx_t                                        o_ctx,
    output hnl_eng_check_row_t                                  o_checks,
    output hnl_eng_member_row_t                                 o_vote_members,
    output hnl_eng_window_sel_t [ NUM_TAPS-1:0][CHECK_SEL_COPIES-1:0] o_check_sels
);

  hnl_eng_row_t row_r;
  hnl_eng_ctx_t ctx_r;
  hnl_eng_check_row_t checks_r;
  hnl_eng_member_row_t vote_members_r;
  hnl_eng_check_row_t checks;

  // Synthesis would join equal registers and put the whole window back on one select net,
  // so the copies are kept
  (* keep *) hnl_eng_window_sel_t [NUM_TAPS-1:0][CHECK_SEL_COPIES-1:0] check_sels_r;

  // Merge the seven groups in three levels
  always_comb begin
    hnl_eng_min_t low;
    hnl_eng_min_t high;
    for (int check = 0; check < ROW_STEPS; check++) begin
      low = min_merge(
        min_merge(
          i_groups[check][0], i_groups[check][1]
        ),
        min_merge(
          i_groups[check][2], i_groups[check][3])
      );
      high = min_merge(min_merge(i_groups[check][4], i_groups[check][5]),
                       i_groups[check][NUM_TAP_GROUPS]);
      checks[check].minima = min_merge(low, high);
      checks[check].parity = i_parity[check];
    end
  end

  // Register the row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else begin
      row_r <= i_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row.valid) begin
      checks_r <= checks;
    end
    if (i_row.valid && i_row.vote) begin
      vote_members_r <= i_vote_members;
    end
    if (i_row.valid && i_row.first) begin
      ctx_r <= i_ctx;
    end
  end

  // Load the ring selects at call start and step them with every row
  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      for (int copy = 0; copy < CHECK_SEL_COPIES; copy++) begin
        if (i_row.valid && i_row.first) begin
          check_sels_r[tap][copy] <= window_select(i_ctx.check_delay[tap]);
        end else if (i_row.valid) begin
          check_sels_r[tap][copy].slot <= ring_advance(check_sels_r[tap][copy].slot);
        end
      end
    end
  end

  assign o_row = row_r;
  assign o_ctx = ctx_r;
  assign o_checks = checks_r;
  assign o_vote_members = vote_members_r;
  assign o_check_sels = check_sels_r;

  // Assertions
  a_minima_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row.valid |-> checks_ordered(o_checks))
  else $error("%m: min2 below min1");

  a_delay_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid && i_row.first |-> delays_in_ring(
      i_ctx.check_delay
  ))
  else $error("%m: check delay past the ring");

  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row.valid |-> !$isunknown(o_checks))
  else $error("%m: check summary is X");

  for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_select_copies
    a_select_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        row_r.valid |-> check_sels_r[tap] === {CHECK_SEL_COPIES{check_sels_r[tap][0]}})
    else $error("%m: window select copies of tap %0d disagree", tap);
  end

  function automatic logic delays_in_ring(logic [NUM_TAPS-1:0][DELAY_W-1:0] delays);
    logic in_ring;
    in_ring = 1'b1;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      if (int'(delays[tap]) > HIST_ROWS * ROW_STEPS) begin
        in_ring = 1'b0;
      end
    end
    return in_ring;
  endfunction

  function automatic logic checks_ordered(hnl_eng_check_row_t row);
    logic ordered;
    ordered = 1'b1;
    for (int check = 0; check < ROW_STEPS; check++) begin
      if (row[check].minima.min2 < row[check].minima.min1) begin
        ordered = 1'b0;
      end
    end
    return ordered;
  endfunction

endmodule
