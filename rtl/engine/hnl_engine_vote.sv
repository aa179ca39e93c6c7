// Threshold engine votes and extrinsics

module hnl_engine_vote
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  hnl_eng_row_t                                                         i_row,
    input  hnl_eng_ctx_t                                                         i_ctx,
    input  logic                [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] i_messages,
    input  hnl_eng_member_row_t                                                  i_members,
    output hnl_eng_row_t                                                         o_row,
    output hnl_eng_ctx_t                                                         o_ctx,
    output hnl_eng_result_row_t                                                  o_results,
    output logic                                                                 o_busy
);

  localparam int SUM_STAGE = 0;
  localparam int PRODUCT_STAGE = 1;
  localparam int RESULT_STAGE = 2;
  localparam int NUM_STAGES = 3;
  localparam int ROUND = 1 << (SCALE_FRAC - 1);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic signed [PROD_W-1:0] product_t;

  hnl_eng_row_t row_r[NUM_STAGES];
  hnl_eng_ctx_t ctx_r[NUM_STAGES];

  // One copy of the call's scale for the four multipliers of each step. Synthesis would join
  // equal registers and put all 32 multipliers back on one net, so the copies are kept.
  (* keep *) logic [ROW_STEPS-1:0][SCALE_W-1:0] scale_r;

  sum_t [ROW_STEPS-1:0][K_MAX-1:0] sum_r;
  rel_t [ROW_STEPS-1:0][K_MAX-1:0] rel_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] hard_sum_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] known_zero_sum_r;

  product_t [ROW_STEPS-1:0][K_MAX-1:0] product_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] error_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] hard_product_r;
  logic [ROW_STEPS-1:0][K_MAX-1:0] known_zero_product_r;

  hnl_eng_result_row_t results_r;

  sum_t [ROW_STEPS-1:0][K_MAX-1:0] sums;
  rel_t [ROW_STEPS-1:0][K_MAX-1:0] rels;
  product_t [ROW_STEPS-1:0][K_MAX-1:0] products;
  logic [ROW_STEPS-1:0][K_MAX-1:0] errors;
  hnl_eng_result_row_t results;
  hnl_eng_row_t [NUM_STAGES-1:0] stage_in;
  hnl_eng_ctx_t [NUM_STAGES-1:0] stage_ctx;

  // Chain the row and context through the three stages
  assign stage_in[SUM_STAGE] = i_row;
  assign stage_in[PRODUCT_STAGE] = row_r[SUM_STAGE];
  assign stage_in[RESULT_STAGE] = row_r[PRODUCT_STAGE];
  assign stage_ctx[SUM_STAGE] = i_ctx;
  assign stage_ctx[PRODUCT_STAGE] = ctx_r[SUM_STAGE];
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

  // Sum the J messages and restore the member reliability
  always_comb begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        sums[step][stream] = (SUM_W'(signed'(i_messages[step][stream][0]))
            + SUM_W'(signed'(i_messages[step][stream][1])))
            + (SUM_W'(signed'(i_messages[step][stream][2]))
            + SUM_W'(signed'(i_messages[step][stream][3])))
            + (SUM_W'(signed'(i_messages[step][stream][4]))
            + SUM_W'(signed'(i_messages[step][stream][5])));
        rels[step][stream] = i_members[step][stream].sign
            ? -REL_W'(i_members[step][stream].mag) : REL_W'(i_members[step][stream].mag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_in[SUM_STAGE].valid && stage_in[SUM_STAGE].first) begin
      scale_r <= {ROW_STEPS{i_ctx.scale}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_in[SUM_STAGE].valid) begin
      sum_r <= sums;
      rel_r <= rels;
      for (int step = 0; step < ROW_STEPS; step++) begin
        for (int stream = 0; stream < K_MAX; stream++) begin
          hard_sum_r[step][stream] <= i_members[step][stream].hard;
          known_zero_sum_r[step][stream] <= i_members[step][stream].known_zero;
        end
      end
    end
  end

  // Vote and scale the message sum
  always_comb begin
    sum_t vote;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        vote = SUM_W'(rel_r[step][stream]) + sum_r[step][stream];
        errors[step][stream] = vote[VOTE_W-1];
        products[step][stream] = PROD_W'(sum_r[step][stream]) * signed'({1'b0, scale_r[step]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_in[PRODUCT_STAGE].valid) begin
      product_r <= products;
      error_r <= errors;
      hard_product_r <= hard_sum_r;
      known_zero_product_r <= known_zero_sum_r;
    end
  end

  // Round, saturate and return to the bit domain
  always_comb begin
    product_t rounded;
    logic signed [EXT_W-1:0] extrinsic;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        rounded = (product_r[step][stream] + PROD_W'(ROUND)) >>> SCALE_FRAC;
        if (rounded > PROD_W'(EXT_MAX)) begin
          extrinsic = EXT_W'(EXT_MAX);
        end else if (rounded < -PROD_W'(EXT_MAX)) begin
          extrinsic = -EXT_W'(EXT_MAX);
        end else begin
          extrinsic = EXT_W'(rounded);
        end
        results[step][stream].written = !known_zero_product_r[step][stream];
        results[step][stream].xhat = hard_product_r[step][stream] ^ error_r[step][stream];
        results[step][stream].ext = hard_product_r[step][stream] ? -extrinsic : extrinsic;
        if (known_zero_product_r[step][stream]) begin
          results[step][stream] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_in[RESULT_STAGE].valid) begin
      results_r <= results;
    end
  end

  assign o_row = row_r[RESULT_STAGE];
  assign o_ctx = ctx_r[RESULT_STAGE];
  assign o_results = results_r;
  assign o_busy = row_r[SUM_STAGE].valid || row_r[PRODUCT_STAGE].valid || row_r[RESULT_STAGE].valid;

  // Assertions
  a_unused_taps_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row.valid |-> unused_messages_zero(
      i_messages, i_ctx.tap_valid
  ))
  else $error("%m: message on an unused tap");

  a_scale_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_r[SUM_STAGE].valid |-> scale_r == {ROW_STEPS{ctx_r[SUM_STAGE].scale}})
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
