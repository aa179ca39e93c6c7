// Threshold engine member formation

module hnl_engine_member
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  hnl_eng_row_t                                        i_row,
    input  hnl_eng_ctx_t                                        i_ctx,
    input  logic                [   UNIT_W-1:0]                 i_units,
    input  logic                [ROW_STEPS-1:0]                 i_par_valid,
    input  hnl_eng_lane_t       [ROW_LANES-1:0]                 i_lanes,
    input  logic                [ROW_STEPS-1:0][     LLR_W-1:0] i_par_llr,
    output hnl_eng_row_t                                        o_row,
    output hnl_eng_ctx_t                                        o_ctx,
    output hnl_eng_member_row_t                                 o_members,
    output hnl_eng_parity_row_t                                 o_parity,
    output hnl_eng_window_sel_t [ NUM_TAPS-1:0][SEL_COPIES-1:0] o_member_sels,
    output logic                [HIST_ROWS-1:0]                 o_vote_sel,
    output logic                [ NUM_TAPS-1:0][ ROW_STEPS-1:0] o_before_start
);

  hnl_eng_row_t row_r;
  hnl_eng_ctx_t ctx_r;
  hnl_eng_member_row_t members_r;
  hnl_eng_parity_row_t parity_r;
  hnl_eng_member_row_t members;
  hnl_eng_parity_row_t parity;
  logic out_of_range;

  // Synthesis would join equal registers and put the whole window back on one select net,
  // so the copies are kept
  (* keep *) hnl_eng_window_sel_t [NUM_TAPS-1:0][SEL_COPIES-1:0] member_sels_r;

  logic [HIST_ROWS-1:0] vote_sel_r;
  logic [NUM_TAPS-1:0][ROW_STEPS-1:0] before_start_r;
  logic [NUM_TAPS-1:0][ROW_STEPS-1:0] before_start;

  // Place position s*k+i at step s of stream i
  always_comb begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        members[step][stream] = KNOWN_ZERO_MEMBER;
        for (int k = 1; k <= K_MAX; k++) begin
          if (i_ctx.k == K_W'(k) && stream < k
              && step * k + stream < int'(i_units) * UNIT_LANES
              && !i_lanes[step*k+stream].known_zero) begin
            members[step][stream] =
                info_member(i_lanes[step*k+stream].llr, i_lanes[step*k+stream].apriori);
          end
        end
      end
    end
  end

  // Form the parity members
  always_comb begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      parity[step] = KNOWN_ZERO_MEMBER;
      if (i_par_valid[step]) begin
        parity[step] = parity_member(i_par_llr[step]);
      end
    end
  end

  // Steps before the call's first step are known zeros
  always_comb begin
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      for (int step = 0; step < ROW_STEPS; step++) begin
        before_start[tap][step] =
            ({i_row.index, ROT_W'(step)} < (ROW_W + ROT_W)'(i_ctx.tap_delay[tap]));
      end
    end
  end

  // Flag values that the symmetric ranges exclude
  always_comb begin
    out_of_range = 1'b0;
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      if (lane < int'(i_units) * UNIT_LANES && !i_lanes[lane].known_zero
          && (i_lanes[lane].llr == LLR_W'(-LLR_MAX - 1)
          || i_lanes[lane].apriori == EXT_W'(-EXT_MAX - 1))) begin
        out_of_range = 1'b1;
      end
    end
    for (int step = 0; step < ROW_STEPS; step++) begin
      if (i_par_valid[step] && i_par_llr[step] == LLR_W'(-LLR_MAX - 1)) begin
        out_of_range = 1'b1;
      end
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
      members_r <= members;
      parity_r  <= parity;
    end
    if (i_row.valid) begin
      before_start_r <= before_start;
    end
    if (i_row.valid && i_row.first) begin
      ctx_r <= i_ctx;
    end
  end

  // Load the ring selects at call start and step them with every row
  always_ff @(posedge i_clk) begin
    if (i_row.valid && i_row.first) begin
      vote_sel_r <= ring_slot((DELAY_W - ROT_W)'(i_ctx.vote_delay));
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        for (int copy = 0; copy < SEL_COPIES; copy++) begin
          member_sels_r[tap][copy] <= window_select(DELAY_W'(i_ctx.tap_delay[tap]));
        end
      end
    end else if (i_row.valid) begin
      vote_sel_r <= ring_advance(vote_sel_r);
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        for (int copy = 0; copy < SEL_COPIES; copy++) begin
          member_sels_r[tap][copy].slot <= ring_advance(member_sels_r[tap][copy].slot);
        end
      end
    end
  end

  assign o_row = row_r;
  assign o_ctx = ctx_r;
  assign o_members = members_r;
  assign o_parity = parity_r;
  assign o_member_sels = member_sels_r;
  assign o_vote_sel = vote_sel_r;
  assign o_before_start = before_start_r;

  // Assertions
  a_units_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid |-> i_units <= UNIT_W'(i_ctx.k))
  else $error("%m: row of %0d units for k = %0d", i_units, i_ctx.k);

  a_inputs_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row.valid |-> !out_of_range)
  else $error("%m: LLR or a-priori outside the symmetric range");

  a_vote_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid && i_row.first |-> i_ctx.vote_delay != '0
      && int'(i_ctx.vote_delay) <= HIST_ROWS)
  else $error("%m: vote delay of %0d rows outside the ring", i_ctx.vote_delay);

  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_row.valid
  ) && (!i_row.valid || !$isunknown(
      i_row
  )))
  else $error("%m: row control is X");

  for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_select_copies
    a_select_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        row_r.valid |-> member_sels_r[tap] === {SEL_COPIES{member_sels_r[tap][0]}})
    else $error("%m: window select copies of tap %0d disagree", tap);
  end

endmodule
