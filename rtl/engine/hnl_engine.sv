// Threshold engine

module hnl_engine
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_call_valid,
    output logic          o_call_ready,
    input  hnl_eng_call_t i_call,
    input  logic          i_in_valid,
    output logic          o_in_ready,
    input  hnl_eng_in_t   i_in,
    input  logic          i_par_valid,
    output logic          o_par_ready,
    input  hnl_eng_par_t  i_par,
    output logic          o_out_valid,
    output hnl_eng_out_t  o_out,
    output logic          o_idle
);

  // Control to gearbox
  logic in_take;
  logic [UNIT_W-1:0] in_fill;
  logic [UNIT_W-1:0] in_consume;
  logic par_take;
  logic par_pop;
  logic ctrl_busy;

  // Row issue
  hnl_eng_row_t issue_row;
  hnl_eng_ctx_t issue_ctx;
  logic [UNIT_W-1:0] issue_units;
  logic [1:0] issue_quarter;
  logic [ROW_STEPS-1:0] issue_par_valid;
  hnl_eng_lane_t [ROW_LANES-1:0] issue_lanes;
  logic [ROW_STEPS-1:0][LLR_W-1:0] issue_par_llr;

  // Members
  hnl_eng_row_t member_row;
  hnl_eng_ctx_t member_ctx;
  hnl_eng_member_row_t members;
  hnl_eng_parity_row_t parity_members;
  hnl_eng_window_sel_t [NUM_TAPS-1:0][SEL_COPIES-1:0] member_sels;
  logic [HIST_ROWS-1:0] vote_sel;
  logic [NUM_TAPS-1:0][ROW_STEPS-1:0] before_start;

  // Syndrome groups
  hnl_eng_row_t syndrome_row;
  hnl_eng_ctx_t syndrome_ctx;
  hnl_eng_min_t [ROW_STEPS-1:0][NUM_GROUPS-1:0] syndrome_groups;
  logic [ROW_STEPS-1:0] syndrome_parity;
  hnl_eng_member_row_t syndrome_vote_members;

  // Check summaries
  hnl_eng_row_t check_row;
  hnl_eng_ctx_t check_ctx;
  hnl_eng_check_row_t checks;
  hnl_eng_member_row_t check_vote_members;
  hnl_eng_window_sel_t [NUM_TAPS-1:0][CHECK_SEL_COPIES-1:0] check_sels;

  // Messages
  hnl_eng_row_t message_row;
  logic [ROW_LANES-1:0] message_lane_valid;
  logic [FB_ENABLES-1:0] message_register_valid;
  hnl_eng_ctx_t message_ctx;
  logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] messages;
  hnl_eng_member_row_t message_members;
  hnl_eng_fb_sel_copies_t feedback_sels;
  hnl_eng_fb_taps_t feedback_taps;

  // Results, whose row and context the output gearbox reads only in part
  /* verilator lint_off UNUSEDSIGNAL */
  hnl_eng_row_t result_row;
  hnl_eng_ctx_t result_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  hnl_eng_result_row_t results;
  logic vote_busy;
  logic outbox_empty;

  hnl_engine_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_call_valid   (i_call_valid),
      .o_call_ready   (o_call_ready),
      .i_call         (i_call),
      .i_in_valid     (i_in_valid),
      .o_in_ready     (o_in_ready),
      .i_in_last      (i_in.last),
      .i_par_valid    (i_par_valid),
      .o_par_ready    (o_par_ready),
      .i_par_last     (i_par.last),
      .o_in_take      (in_take),
      .o_in_fill      (in_fill),
      .o_in_consume   (in_consume),
      .o_par_take     (par_take),
      .o_par_pop      (par_pop),
      .o_row          (issue_row),
      .o_row_units    (issue_units),
      .o_row_quarter  (issue_quarter),
      .o_row_par_valid(issue_par_valid),
      .o_ctx          (issue_ctx),
      .o_busy         (ctrl_busy)
  );

  hnl_engine_gearbox u_gearbox (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_in_take      (in_take),
      .i_in_llr       (i_in.llr),
      .i_in_apriori   (i_in.apriori),
      .i_in_known_zero(i_in.known_zero),
      .i_fill         (in_fill),
      .i_consume      (in_consume),
      .i_par_take     (par_take),
      .i_par_llr      (i_par.llr),
      .i_par_pop      (par_pop),
      .i_quarter      (issue_quarter),
      .o_lanes        (issue_lanes),
      .o_par_llr      (issue_par_llr)
  );

  hnl_engine_member u_member (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_row         (issue_row),
      .i_ctx         (issue_ctx),
      .i_units       (issue_units),
      .i_par_valid   (issue_par_valid),
      .i_lanes       (issue_lanes),
      .i_par_llr     (issue_par_llr),
      .o_row         (member_row),
      .o_ctx         (member_ctx),
      .o_members     (members),
      .o_parity      (parity_members),
      .o_member_sels (member_sels),
      .o_vote_sel    (vote_sel),
      .o_before_start(before_start)
  );

  hnl_engine_syndrome u_syndrome (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_row         (member_row),
      .i_ctx         (member_ctx),
      .i_members     (members),
      .i_parity      (parity_members),
      .i_member_sels (member_sels),
      .i_vote_sel    (vote_sel),
      .i_before_start(before_start),
      .o_row         (syndrome_row),
      .o_ctx         (syndrome_ctx),
      .o_groups      (syndrome_groups),
      .o_parity      (syndrome_parity),
      .o_vote_members(syndrome_vote_members)
  );

  hnl_engine_check u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_row         (syndrome_row),
      .i_ctx         (syndrome_ctx),
      .i_groups      (syndrome_groups),
      .i_parity      (syndrome_parity),
      .i_vote_members(syndrome_vote_members),
      .o_row         (check_row),
      .o_ctx         (check_ctx),
      .o_checks      (checks),
      .o_vote_members(check_vote_members),
      .o_check_sels  (check_sels)
  );

  hnl_engine_message u_message (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_row           (check_row),
      .i_ctx           (check_ctx),
      .i_checks        (checks),
      .i_vote_members  (check_vote_members),
      .i_check_sels    (check_sels),
      .o_row           (message_row),
      .o_lane_valid    (message_lane_valid),
      .o_register_valid(message_register_valid),
      .o_ctx           (message_ctx),
      .o_messages      (messages),
      .o_members       (message_members),
      .o_feedback_sels (feedback_sels),
      .o_feedback_taps (feedback_taps)
  );

  hnl_engine_vote u_vote (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_row           (message_row),
      .i_lane_valid    (message_lane_valid),
      .i_register_valid(message_register_valid),
      .i_ctx           (message_ctx),
      .i_messages      (messages),
      .i_members       (message_members),
      .i_feedback_sels (feedback_sels),
      .i_feedback_taps (feedback_taps),
      .o_row           (result_row),
      .o_ctx           (result_ctx),
      .o_results       (results),
      .o_busy          (vote_busy)
  );

  hnl_engine_outbox u_outbox (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (result_row.valid),
      .i_first    (result_row.first),
      .i_last     (result_row.last),
      .i_k        (result_ctx.k),
      .i_units    (result_ctx.unit_count),
      .i_slot     (result_ctx.slot),
      .i_comp     (result_ctx.comp),
      .i_results  (results),
      .o_out_valid(o_out_valid),
      .o_out      (o_out),
      .o_empty    (outbox_empty)
  );

  // Report idle once every stage has drained
  assign o_idle = !ctrl_busy && !member_row.valid && !syndrome_row.valid && !check_row.valid
      && !message_row.valid && !vote_busy && outbox_empty;

  // Assertions
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_out_valid, o_idle}))
  else $error("%m: output valid or idle is X");

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_call_ready, o_in_ready, o_par_ready}
  ))
  else $error("%m: ready is X");

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_out_valid)
  else $error("%m: output while idle");

endmodule
