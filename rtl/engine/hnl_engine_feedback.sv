// Threshold engine decision feedback

module hnl_engine_feedback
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
    input  hnl_eng_fb_sel_copies_t                                               i_sels,
    input  hnl_eng_fb_taps_t                                                     i_taps,
    output hnl_eng_row_t                                                         o_row,
    output logic                [ROW_STEPS-1:0]                                  o_step_valid,
    output hnl_eng_ctx_t                                                         o_ctx,
    output hnl_eng_vote_row_t                                                    o_votes
);

  localparam int PAIRS = J_MAX / 2;
  localparam int FLIP_GROUPS = 4;
  localparam int GROUP_DELAYS = (M_MAX + 1) / FLIP_GROUPS;
  localparam int FOLD_TERMS = K_MAX * ROW_STEPS;
  localparam int FOLD_LEVELS = $clog2(FOLD_TERMS);

  typedef logic signed [MSG_W-1:0] message_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [REL_W-1:0] rel_t;

  hnl_eng_row_t row_r;
  hnl_eng_ctx_t ctx_r;
  hnl_eng_vote_row_t votes_r;
  logic [ROW_W-1:0] index_r;

  // One copy of the row valid for the registers of each step of the next stage, kept
  (* keep *) logic [ROW_STEPS-1:0] step_valid_r;

  // One copy of the register for the taps of each stream. Synthesis would join equal
  // registers and put every tap read back on one net, so the copies are kept.
  (* keep *) logic [K_MAX-1:0][FB_POSITIONS-1:0] syndrome_r;

  logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0] corrections;
  // Synthesis would move the pair additions behind the correction select, into the loop, so
  // the pair sums are kept as formed
  (* keep *) sum_t [ROW_STEPS-1:0][K_MAX-1:0][PAIRS-1:0][1:0] choices;
  rel_t [ROW_STEPS-1:0][K_MAX-1:0] rels;
  logic [ROW_STEPS-1:0][K_MAX-1:0] flips;
  logic [K_MAX-1:0][FLIP_GROUPS-1:0] group_used;
  (* keep *) logic [ROW_STEPS-1:0][K_MAX-1:0][FLIP_GROUPS-1:0] group_flips;
  logic [ROW_STEPS-1:0][K_MAX-1:0] vote_signs;
  logic [ROW_STEPS-1:0][K_MAX-1:0] vote_errors;
  logic [FB_POSITIONS-1:0] updates;
  (* keep *) logic [FB_POSITIONS-1:0][FOLD_TERMS-1:0] flip_terms;
  logic [FB_POSITIONS-1:0] syndrome_nxt;
  hnl_eng_vote_row_t votes;

  // Read the parity of check l+b for every tap b of bit l, as a row select and a rotation
  always_comb begin
    logic [FB_PADDED-1:0] padded;
    logic [FB_WINDOW-1:0] window;
    logic [ROW_STEPS-1:0] candidates;
    hnl_eng_fb_sel_t select;
    for (int stream = 0; stream < K_MAX; stream++) begin
      padded = FB_PADDED'(syndrome_r[stream]);
      for (int index = 0; index < J_MAX; index++) begin
        for (int lane = 0; lane < FB_WINDOW; lane++) begin
          select = i_sels[lane*FB_SEL_COPIES/FB_WINDOW][stream*J_MAX+index];
          for (int row = 0; row < ROW_STEPS; row++) begin
            candidates[row] = select.row[row] & padded[row*ROW_STEPS+lane];
          end
          window[lane] = |candidates;
        end
        for (int step = 0; step < ROW_STEPS; step++) begin
          select = i_sels[step*FB_SEL_COPIES/ROW_STEPS][stream*J_MAX+index];
          corrections[step][stream][index] = |(select.rotate & window[step+:ROW_STEPS]);
        end
      end
    end
  end

  // Form the sum and the difference of each pair of messages beside the parity read. Their
  // complements give the other two corrections, less one.
  always_comb begin
    sum_t first;
    sum_t second;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        for (int pair = 0; pair < PAIRS; pair++) begin
          first = SUM_W'(message_t'(i_messages[step][stream][2*pair]));
          second = SUM_W'(message_t'(i_messages[step][stream][2*pair+1]));
          choices[step][stream][pair][0] = fast_sum(first, second, SUM_W'(0));
          choices[step][stream][pair][1] = fast_sum(~first, second, SUM_W'(1));
        end
        rels[step][stream] = i_members[step][stream].sign ? -REL_W'(i_members[step][stream].mag)
            : REL_W'(i_members[step][stream].mag);
      end
    end
  end

  // Pick each pair's correction and decide the row. Only the vote's sign is in the loop.
  always_comb begin
    sum_t [PAIRS-1:0] picked;
    logic [PAIRS-1:0] carry_ins;
    logic [PAIRS-1:0][1:0] picks;
    logic negative;
    logic known_zero;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        picks = corrections[step][stream];
        for (int pair = 0; pair < PAIRS; pair++) begin
          case (picks[pair])
            2'd0: picked[pair] = choices[step][stream][pair][0];
            2'd1: picked[pair] = choices[step][stream][pair][1];
            2'd2: picked[pair] = ~choices[step][stream][pair][1];
            default: picked[pair] = ~choices[step][stream][pair][0];
          endcase
          carry_ins[pair] = picks[pair][1];
        end
        negative = vote_negative(SUM_W'(rels[step][stream]), picked, carry_ins);
        known_zero = i_members[step][stream].known_zero;
        votes[step][stream].known_zero = known_zero;
        votes[step][stream].hard = i_members[step][stream].hard;
        votes[step][stream].error = negative;
        votes[step][stream].sum = picked[0] + picked[1] + picked[2] + SUM_W'(carry_ins[0])
            + SUM_W'(carry_ins[1]) + SUM_W'(carry_ins[2]);
        flips[step][stream] = !known_zero && (negative ^ i_members[step][stream].sign);
        vote_signs[step][stream] = (SUM_W'(rels[step][stream]) + votes[step][stream].sum) < 0;
        vote_errors[step][stream] = negative;
      end
    end
  end

  // Add three terms into two
  function automatic logic [1:0][SUM_W-1:0] carry_save(sum_t a, sum_t b, sum_t c);
    logic [1:0][SUM_W-1:0] pair;
    pair[0] = a ^ b ^ c;
    pair[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // Add three terms with a prefix tree
  function automatic sum_t fast_sum(sum_t a, sum_t b, sum_t c);
    logic [1:0][SUM_W-1:0] pair;
    logic [SUM_W-1:0] generate_bits;
    logic [SUM_W-1:0] propagate_bits;
    logic [SUM_W-1:0] half_sum;
    pair = carry_save(a, b, c);
    half_sum = pair[0] ^ pair[1];
    generate_bits = pair[0] & pair[1];
    propagate_bits = half_sum;
    for (int span = 1; span < SUM_W; span = span * 2) begin
      for (int bit_index = SUM_W - 1; bit_index >= span; bit_index--) begin
        generate_bits[bit_index] = generate_bits[bit_index]
            | (propagate_bits[bit_index] & generate_bits[bit_index-span]);
        propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
      end
    end
    return half_sum ^ {generate_bits[SUM_W-2:0], 1'b0};
  endfunction

  // Take the sign of the vote through a carry-save stage and a prefix tree, because synthesis
  // builds each adder as a ripple chain that does not fit the loop. The three carry inputs take
  // the empty lowest bits of the two carry vectors and the carry into the prefix tree.
  function automatic logic vote_negative(sum_t rel, sum_t [PAIRS-1:0] pairs,
                                         logic [PAIRS-1:0] carry_ins);
    localparam int LEAVES = 16;
    logic [1:0][SUM_W-1:0] first_pair;
    logic [1:0][SUM_W-1:0] final_pair;
    logic [LEAVES-1:0] generate_bits;
    logic [LEAVES-1:0] propagate_bits;
    first_pair = carry_save(pairs[0], pairs[1], pairs[2]);
    first_pair[1][0] = carry_ins[0];
    final_pair = carry_save(first_pair[0], first_pair[1], rel);
    final_pair[1][0] = carry_ins[1];
    generate_bits = '0;
    propagate_bits = '1;
    generate_bits[0] = carry_ins[2];
    propagate_bits[0] = 1'b0;
    for (int bit_index = 0; bit_index < SUM_W - 1; bit_index++) begin
      generate_bits[bit_index+1] = final_pair[0][bit_index] & final_pair[1][bit_index];
      propagate_bits[bit_index+1] = final_pair[0][bit_index] ^ final_pair[1][bit_index];
    end
    for (int span = 1; span < LEAVES; span = span * 2) begin
      for (int node = 0; node < LEAVES; node = node + 2 * span) begin
        generate_bits[node] = generate_bits[node+span]
            | (propagate_bits[node+span] & generate_bits[node]);
        propagate_bits[node] = propagate_bits[node+span] & propagate_bits[node];
      end
    end
    return final_pair[0][SUM_W-1] ^ final_pair[1][SUM_W-1] ^ generate_bits[0];
  endfunction

  // Gate each flip by the streams' delay groups first. A flip reaches up to 64 checks, and
  // the gated copies differ, so synthesis cannot join them back onto one net.
  always_comb begin
    for (int stream = 0; stream < K_MAX; stream++) begin
      for (int group = 0; group < FLIP_GROUPS; group++) begin
        group_used[stream][group] = |i_taps[stream][group*GROUP_DELAYS+:GROUP_DELAYS];
        for (int step = 0; step < ROW_STEPS; step++) begin
          group_flips[step][stream][group] = flips[step][stream] & group_used[stream][group];
        end
      end
    end
  end

  // Add each bit's flip to its checks l+b
  always_comb begin
    flip_terms = '0;
    for (int stream = 0; stream < K_MAX; stream++) begin
      for (int step = 0; step < ROW_STEPS; step++) begin
        for (int delay = 0; delay <= M_MAX; delay++) begin
          flip_terms[step+delay][stream*ROW_STEPS+step] =
              group_flips[step][stream][delay/GROUP_DELAYS] & i_taps[stream][delay];
        end
      end
    end
  end

  // Fold each check's flips in a tree of two-input XORs. The terms and levels are kept, because
  // synthesis otherwise builds the tree of full adders, whose sum output is twice as slow.
  for (genvar level = 1; level <= FOLD_LEVELS; level++) begin : g_fold
    localparam int NODES = FOLD_TERMS >> level;
    (* keep *) logic [FB_POSITIONS-1:0][NODES-1:0] nodes;

    if (level == 1) begin : g_leaves
      always_comb begin
        for (int position = 0; position < FB_POSITIONS; position++) begin
          for (int node = 0; node < NODES; node++) begin
            nodes[position][node] =
                flip_terms[position][2*node] ^ flip_terms[position][2*node+1];
          end
        end
      end
    end else begin : g_inner
      always_comb begin
        for (int position = 0; position < FB_POSITIONS; position++) begin
          for (int node = 0; node < NODES; node++) begin
            nodes[position][node] = g_fold[level-1].nodes[position][2*node]
                ^ g_fold[level-1].nodes[position][2*node+1];
          end
        end
      end
    end
  end

  always_comb begin
    for (int position = 0; position < FB_POSITIONS; position++) begin
      updates[position] = g_fold[FOLD_LEVELS].nodes[position][0];
    end
  end

  // Move to the next row's checks, and clear after the call's last row
  always_comb begin
    syndrome_nxt = '0;
    if (!i_row.last) begin
      syndrome_nxt = (syndrome_r[0] ^ updates) >> ROW_STEPS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
      step_valid_r <= '0;
      syndrome_r <= '0;
    end else begin
      row_r <= i_row;
      step_valid_r <= i_step_valid;
      for (int copy = 0; copy < K_MAX; copy++) begin
        if (i_step_valid[copy]) begin
          syndrome_r[copy] <= syndrome_nxt;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      if (i_step_valid[step]) begin
        votes_r[step] <= votes[step];
      end
    end
    if (i_row.valid) begin
      index_r <= i_row.index;
    end
    if (i_row.valid && i_row.first) begin
      ctx_r <= i_ctx;
    end
  end

  assign o_row = row_r;
  assign o_step_valid = step_valid_r;
  assign o_ctx = ctx_r;
  assign o_votes = votes_r;

  // Assertions
  a_step_valid_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid == {ROW_STEPS{i_row.valid}})
  else $error("%m: row valid copies disagree");

  a_cleared_at_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid && i_row.first |-> syndrome_r == '0)
  else $error("%m: feedback register not clear at a call's first row");

  a_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid && !i_row.first |-> i_row.index == index_r + 1'b1)
  else $error("%m: row %0d follows row %0d", i_row.index, index_r);

  a_register_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syndrome_r == {K_MAX{syndrome_r[0]}})
  else $error("%m: feedback register copies disagree");

  a_selects_of_call :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid |-> i_sels == {FB_SEL_COPIES{
        feedback_selects(i_ctx.feedback, i_ctx.tap_valid, i_ctx.tap_delay)
      }}
      && i_taps == feedback_tap_set(i_ctx.feedback, i_ctx.tap_valid, i_ctx.tap_delay))
  else $error("%m: feedback selects of another call");

  a_definite_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid && !i_ctx.feedback |-> corrections == '0 && updates == '0)
  else $error("%m: correction in a definite call");

  a_sign_of_vote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid |-> vote_signs == vote_errors)
  else $error("%m: vote sign disagrees with the vote");

  a_votes_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row.valid |-> !$isunknown(o_votes))
  else $error("%m: vote is X");

endmodule
