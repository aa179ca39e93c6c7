// Threshold engine messages

module hnl_engine_message
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input hnl_eng_row_t i_row,
    input hnl_eng_ctx_t i_ctx,
    input hnl_eng_check_row_t i_checks,
    input hnl_eng_member_row_t i_vote_members,
    input hnl_eng_window_sel_t [NUM_TAPS-1:0][CHECK_SEL_COPIES-1:0] i_check_sels,
    output hnl_eng_row_t o_row,
    output logic [ROW_LANES-1:0] o_lane_valid,
    output logic [FB_ENABLES-1:0] o_register_valid,
    output hnl_eng_ctx_t o_ctx,
    output logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] o_messages,
    output hnl_eng_member_row_t o_members,
    output hnl_eng_fb_sel_copies_t o_feedback_sels,
    output hnl_eng_fb_taps_t o_feedback_taps
);

  hnl_eng_row_t row_r;
  hnl_eng_ctx_t ctx_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] messages_r;
  hnl_eng_member_row_t members_r;
  // Synthesis would join equal registers and put every tap read back on one select net, so the
  // copies are kept
  (* keep *) hnl_eng_fb_sel_copies_t feedback_sels_r;
  hnl_eng_fb_taps_t feedback_taps_r;

  // One copy of the row valid for the registers of each lane of the next stage and for each
  // half of each feedback register copy. Synthesis would join equal registers, so the copies
  // are kept.
  (* keep *) logic [ROW_LANES-1:0] lane_valid_r;
  (* keep *) logic [FB_ENABLES-1:0] register_valid_r;

  logic [HIST_ROWS-1:0][CHECK_ROW_BITS-1:0] slots;
  logic [NUM_TAPS-1:0][ROW_STEPS-1:0][CHECK_BITS-1:0] tap_checks;
  logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] messages;
  hnl_eng_row_t row_out;

  // Keep the check history in a ring of rows
  hnl_engine_ring #(
      .WIDTH(CHECK_ROW_BITS)
  ) u_ring (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(i_row.valid),
      .i_first(i_row.first),
      .i_row  (i_checks),
      .o_slots(slots)
  );

  // Read the check at l+b for every tap b of bit l
  for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_tap
    hnl_engine_window #(
        .WIDTH (CHECK_BITS),
        .COPIES(CHECK_SEL_COPIES)
    ) u_window (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_active(i_row.valid && i_row.vote),
        .i_incoming(i_checks),
        .i_slots (slots),
        .i_select(i_check_sels[tap]),
        .o_lanes (tap_checks[tap])
    );
  end

  // Form offset min-sum messages
  always_comb begin
    hnl_eng_check_t check;
    logic member_sign;
    logic [MAG_W-1:0] magnitude;
    logic [MAG_W-1:0] reduced;
    int tap;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        member_sign = i_vote_members[step][stream].sign;
        for (int index = 0; index < J_MAX; index++) begin
          tap = stream * J_MAX + index;
          check = tap_checks[tap][step];
          magnitude = check.minima.min1;
          if (check.minima.index == MEMBER_W'(tap)) begin
            magnitude = check.minima.min2;
          end
          reduced = (magnitude > MAG_W'(i_ctx.offset)) ? magnitude - MAG_W'(i_ctx.offset) : '0;
          messages[step][stream][index] = '0;
          if (i_ctx.tap_valid[tap]) begin
            messages[step][stream][index] = (check.parity ^ member_sign)
                ? -MSG_W'(reduced) : MSG_W'(reduced);
          end
        end
      end
    end
  end

  // Pass on vote rows only
  always_comb begin
    row_out = i_row;
    row_out.valid = i_row.valid && i_row.vote;
    row_out.first = i_row.vote_first;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
      lane_valid_r <= '0;
      register_valid_r <= '0;
    end else begin
      row_r <= row_out;
      lane_valid_r <= {ROW_LANES{row_out.valid}};
      register_valid_r <= {FB_ENABLES{row_out.valid}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_out.valid) begin
      messages_r <= messages;
      members_r  <= i_vote_members;
    end
    if (row_out.valid && row_out.first) begin
      ctx_r <= i_ctx;
    end
  end

  // Decode the feedback selects at the call's first row, which reaches this stage at least one
  // cycle before its first vote row and after the previous call's last vote row
  always_ff @(posedge i_clk) begin
    if (i_row.valid && i_row.first) begin
      feedback_sels_r <= {FB_SEL_COPIES{feedback_selects(
          i_ctx.feedback, i_ctx.tap_valid, i_ctx.tap_delay
      )}};
      feedback_taps_r <= feedback_tap_set(i_ctx.feedback, i_ctx.tap_valid, i_ctx.tap_delay);
    end
  end

  assign o_row = row_r;
  assign o_lane_valid = lane_valid_r;
  assign o_register_valid = register_valid_r;
  assign o_ctx = ctx_r;
  assign o_messages = messages_r;
  assign o_members = members_r;
  assign o_feedback_sels = feedback_sels_r;
  assign o_feedback_taps = feedback_taps_r;

  // Assertions
  a_valid_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid_r == {ROW_LANES{row_r.valid}} && register_valid_r == {FB_ENABLES{row_r.valid}})
  else $error("%m: row valid copies disagree");

  a_vote_rows_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_out.valid |-> !$isunknown(messages))
  else $error("%m: message is X");

  a_first_vote_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid && i_row.first |-> !i_row.vote)
  else $error("%m: call votes in its first row");

endmodule
