// Threshold engine votes and extrinsics

module hnl_engine_vote
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  hnl_eng_row_t                                                         i_row,
    input  logic                [ROW_STEPS-1:0]                                  i_step_valid,
    input  hnl_eng_ctx_t                                                         i_ctx,
    input  logic                [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] i_messages,
    input  hnl_eng_member_row_t                                                  i_members,
    input  hnl_eng_fb_sel_copies_t                                               i_feedback_sels,
    input  hnl_eng_fb_taps_t                                                     i_feedback_taps,
    output hnl_eng_row_t                                                         o_row,
    output hnl_eng_ctx_t                                                         o_ctx,
    output hnl_eng_result_row_t                                                  o_results,
    output logic                                                                 o_busy
);

  localparam int PRODUCT_STAGE = 0;
  localparam int RESULT_STAGE = 1;
  localparam int NUM_STAGES = 2;
  localparam int ROUND = 1 << (SCALE_FRAC - 1);

  // The scale multiply is split over two stages at this bit of the scale
  localparam int SCALE_SPLIT = 3;
  localparam int LOW_W = SUM_W + SCALE_SPLIT;
  localparam int HIGH_W = SUM_W + SCALE_W - SCALE_SPLIT;

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [HIGH_W-1:0] high_t;

  hnl_eng_row_t row_r[NUM_STAGES];
  hnl_eng_ctx_t ctx_r[NUM_STAGES];

  // One copy of the call's scale for each multiplier. Synthesis would join equal registers and
  // put all 32 multipliers back on one net, so the copies are kept.
  (* keep *) logic [ROW_STEPS-1:0][K_MAX-1:0][SCALE_W-1:0] scale_r;

  low_t [ROW_STEPS-1:0][K_MAX-1:0] low_r;
  high_t [ROW_STEPS-1:0][K_MAX-1:0] high_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] error_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] hard_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] known_zero_r;

  hnl_eng_result_row_t results_r;

  // One copy of the product stage's row valid for the results of each step. Synthesis would join
  // equal registers, so the copies are kept.
  (* keep *) logic [ROW_STEPS-1:0] product_step_valid_r;

  hnl_eng_row_t feedback_row;
  logic [ROW_STEPS-1:0] feedback_step_valid;
  hnl_eng_ctx_t feedback_ctx;
  hnl_eng_vote_row_t votes;
  low_t [ROW_STEPS-1:0][K_MAX-1:0] lows;
  high_t [ROW_STEPS-1:0][K_MAX-1:0] highs;
  hnl_eng_result_row_t results;
  hnl_eng_row_t [NUM_STAGES-1:0] stage_in;
  hnl_eng_ctx_t [NUM_STAGES-1:0] stage_ctx;

  // Correct the message signs and decide each row
  hnl_engine_feedback u_feedback (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_row     (i_row),
      .i_step_valid(i_step_valid),
      .i_ctx     (i_ctx),
      .i_messages(i_messages),
      .i_members (i_members),
      .i_sels    (i_feedback_sels),
      .i_taps    (i_feedback_taps),
      .o_row     (feedback_row),
      .o_step_valid(feedback_step_valid),
      .o_ctx     (feedback_ctx),
      .o_votes   (votes)
  );

  // Chain the row and context through the two stages after feedback
  assign stage_in[PRODUCT_STAGE] = feedback_row;
  assign stage_in[RESULT_STAGE] = row_r[PRODUCT_STAGE];
  assign stage_ctx[PRODUCT_STAGE] = feedback_ctx;
  assign stage_ctx[RESULT_STAGE] = ctx_r[PRODUCT_STAGE];

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        row_r[stage] <= '0;
      end else begin
        row_r[stage] <= stage_in[stage];
      end
    end

    always_ff @(posedge i_clk) begin
      if (stage_in[stage].valid && stage_in[stage].first) begin
        ctx_r[stage] <= stage_ctx[stage];
      end
    end
  end

  // Load the scale copies while the call's first row is in the feedback stage
  always_ff @(posedge i_clk) begin
    if (i_row.valid && i_row.first) begin
      scale_r <= {(ROW_STEPS * K_MAX) {i_ctx.scale}};
    end
  end

  // Multiply the message sum by the two parts of the scale
  always_comb begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        lows[step][stream] = LOW_W'(votes[step][stream].sum)
            * signed'({1'b0, scale_r[step][stream][SCALE_SPLIT-1:0]});
        highs[step][stream] = HIGH_W'(votes[step][stream].sum)
            * signed'({1'b0, scale_r[step][stream][SCALE_W-1:SCALE_SPLIT]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      if (feedback_step_valid[step]) begin
        low_r[step] <= lows[step];
        high_r[step] <= highs[step];
        for (int stream = 0; stream < K_MAX; stream++) begin
          error_r[step][stream] <= votes[step][stream].error;
          hard_r[step][stream] <= votes[step][stream].hard;
          known_zero_r[step][stream] <= votes[step][stream].known_zero;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_step_valid_r <= '0;
    end else begin
      product_step_valid_r <= feedback_step_valid;
    end
  end

  // Join the two parts, round, saturate and return to the bit domain
  always_comb begin
    product_t product;
    product_t rounded;
    logic signed [EXT_W-1:0] extrinsic;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        product = PROD_W'(low_r[step][stream]) + (PROD_W'(high_r[step][stream]) <<< SCALE_SPLIT);
        rounded = (product + PROD_W'(ROUND)) >>> SCALE_FRAC;
        if (rounded > PROD_W'(EXT_MAX)) begin
          extrinsic = EXT_W'(EXT_MAX);
        end else if (rounded < -PROD_W'(EXT_MAX)) begin
          extrinsic = -EXT_W'(EXT_MAX);
        end else begin
          extrinsic = EXT_W'(rounded);
        end
        results[step][stream].written = !known_zero_r[step][stream];
        results[step][stream].xhat = hard_r[step][stream] ^ error_r[step][stream];
        results[step][stream].ext = hard_r[step][stream] ? -extrinsic : extrinsic;
        if (known_zero_r[step][stream]) begin
          results[step][stream] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      if (product_step_valid_r[step]) begin
        results_r[step] <= results[step];
      end
    end
  end

  assign o_row = row_r[RESULT_STAGE];
  assign o_ctx = ctx_r[RESULT_STAGE];
  assign o_results = results_r;
  assign o_busy = feedback_row.valid || row_r[PRODUCT_STAGE].valid || row_r[RESULT_STAGE].valid;

  // Assertions
  a_unused_taps_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row.valid |-> unused_messages_zero(
      i_messages, i_ctx.tap_valid
  ))
  else $error("%m: message on an unused tap");

  a_step_valid_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      feedback_step_valid == {ROW_STEPS{feedback_row.valid}}
      && product_step_valid_r == {ROW_STEPS{row_r[PRODUCT_STAGE].valid}})
  else $error("%m: row valid copies disagree");

  a_scale_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      feedback_row.valid |-> scale_r == {(ROW_STEPS * K_MAX) {feedback_ctx.scale}})
  else $error("%m: scale copies disagree with the call context");

  a_results_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row.valid |-> !$isunknown(o_results))
  else $error("%m: result is X");

  function automatic logic unused_messages_zero(
      logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] row_messages,
      logic [NUM_TAPS-1:0] tap_valid);
    logic silent;
    silent = 1'b1;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        for (int index = 0; index < J_MAX; index++) begin
          if (!tap_valid[stream*J_MAX+index] && row_messages[step][stream][index] != '0) begin
            silent = 1'b0;
          end
        end
      end
    end
    return silent;
  endfunction

endmodule
