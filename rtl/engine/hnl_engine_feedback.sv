// Threshold engine decision feedback

module hnl_engine_feedback
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  hnl_eng_row_t                                                         i_row,
    input  hnl_eng_ctx_t                                                         i_ctx,
    input  logic                [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0][MSG_W-1:0] i_messages,
    input  hnl_eng_member_row_t                                                  i_members,
    input  hnl_eng_fb_sels_t                                                     i_sels,
    input  hnl_eng_fb_taps_t                                                     i_taps,
    output hnl_eng_row_t                                                         o_row,
    output hnl_eng_ctx_t                                                         o_ctx,
    output hnl_eng_vote_row_t                                                    o_votes
);

  localparam int PAIRS = J_MAX / 2;
  localparam int FLIP_COPIES = 4;
  localparam int COPY_DELAYS = (M_MAX + 1) / FLIP_COPIES;

  typedef logic signed [MSG_W-1:0] message_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [REL_W-1:0] rel_t;

  hnl_eng_row_t row_r;
  hnl_eng_ctx_t ctx_r;
  hnl_eng_vote_row_t votes_r;
  logic [ROW_W-1:0] index_r;

  // One copy of the register for the taps of each stream. Synthesis would join equal
  // registers and put every tap read back on one net, so the copies are kept.
  (* keep *) logic [K_MAX-1:0][FB_POSITIONS-1:0] syndrome_r;

  logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0] corrections;
  // Synthesis would move the pair additions behind the correction select, into the loop, so
  // the pair sums are kept as formed
  (* keep *) sum_t [ROW_STEPS-1:0][K_MAX-1:0][PAIRS-1:0][3:0] choices;
  rel_t [ROW_STEPS-1:0][K_MAX-1:0] rels;
  // Each flip reaches up to 64 checks, so it is formed in four kept copies, each of which
  // drives the checks of 16 delays
  (* keep *) logic [ROW_STEPS-1:0][K_MAX-1:0][FLIP_COPIES-1:0] flips;
  logic [ROW_STEPS-1:0][K_MAX-1:0] vote_signs;
  logic [ROW_STEPS-1:0][K_MAX-1:0] vote_errors;
  logic [FB_POSITIONS-1:0] updates;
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
        select = i_sels[stream*J_MAX+index];
        for (int lane = 0; lane < FB_WINDOW; lane++) begin
          for (int row = 0; row < ROW_STEPS; row++) begin
            candidates[row] = select.row[row] & padded[row*ROW_STEPS+lane];
          end
          window[lane] = |candidates;
        end
        for (int step = 0; step < ROW_STEPS; step++) begin
          corrections[step][stream][index] = |(select.rotate & window[step+:ROW_STEPS]);
        end
      end
    end
  end

  // Form the four corrected sums of each pair of messages beside the parity read
  always_comb begin
    sum_t first;
    sum_t second;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        for (int pair = 0; pair < PAIRS; pair++) begin
          first = SUM_W'(message_t'(i_messages[step][stream][2*pair]));
          second = SUM_W'(message_t'(i_messages[step][stream][2*pair+1]));
          choices[step][stream][pair][0] = first + second;
          choices[step][stream][pair][1] = ~first + second + SUM_W'(1);
          choices[step][stream][pair][2] = first + ~second + SUM_W'(1);
          choices[step][stream][pair][3] = ~first + ~second + SUM_W'(2);
        end
        rels[step][stream] = i_members[step][stream].sign ? -REL_W'(i_members[step][stream].mag)
            : REL_W'(i_members[step][stream].mag);
      end
    end
  end

  // Pick each pair's correction and decide the row. Only the vote's sign is in the loop.
  always_comb begin
    sum_t [PAIRS-1:0] picked;
    logic [PAIRS-1:0][1:0] picks;
    logic negative;
    logic known_zero;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        picks = corrections[step][stream];
        for (int pair = 0; pair < PAIRS; pair++) begin
          picked[pair] = choices[step][stream][pair][picks[pair]];
        end
        negative = vote_negative(SUM_W'(rels[step][stream]), picked);
        known_zero = i_members[step][stream].known_zero;
        votes[step][stream].known_zero = known_zero;
        votes[step][stream].hard = i_members[step][stream].hard;
        votes[step][stream].error = negative;
        votes[step][stream].sum = picked[0] + picked[1] + picked[2];
        for (int copy = 0; copy < FLIP_COPIES; copy++) begin
          flips[step][stream][copy] = !known_zero && (negative ^ i_members[step][stream].sign);
        end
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

  // Take the sign of the vote through a carry-save stage and a prefix tree, because synthesis
  // builds each adder as a ripple chain that does not fit the loop
  function automatic logic vote_negative(sum_t rel, sum_t [PAIRS-1:0] pairs);
    localparam int LEAVES = 16;
    logic [1:0][SUM_W-1:0] first_pair;
    logic [1:0][SUM_W-1:0] final_pair;
    logic [LEAVES-1:0] generate_bits;
    logic [LEAVES-1:0] propagate_bits;
    first_pair = carry_save(pairs[0], pairs[1], pairs[2]);
    final_pair = carry_save(first_pair[0], first_pair[1], rel);
    generate_bits = '0;
    propagate_bits = '1;
    for (int bit_index = 0; bit_index < SUM_W - 1; bit_index++) begin
      generate_bits[bit_index] = final_pair[0][bit_index] & final_pair[1][bit_index];
      propagate_bits[bit_index] = final_pair[0][bit_index] ^ final_pair[1][bit_index];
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

  // Fold a check's flips in a balanced tree
  function automatic logic xor_tree(logic [K_MAX*ROW_STEPS-1:0] bits);
    logic [K_MAX*ROW_STEPS-1:0] level;
    level = bits;
    for (int width = K_MAX * ROW_STEPS / 2; width >= 1; width = width / 2) begin
      for (int node = 0; node < width; node++) begin
        level[node] = level[2*node] ^ level[2*node+1];
      end
    end
    return level[0];
  endfunction

  // Add each bit's flip to its checks l+b, one XOR tree a check
  always_comb begin
    logic [FB_POSITIONS-1:0][K_MAX*ROW_STEPS-1:0] terms;
    terms = '0;
    for (int stream = 0; stream < K_MAX; stream++) begin
      for (int step = 0; step < ROW_STEPS; step++) begin
        for (int delay = 0; delay <= M_MAX; delay++) begin
          terms[step+delay][stream*ROW_STEPS+step] =
              flips[step][stream][delay/COPY_DELAYS] & i_taps[stream][delay];
        end
      end
    end
    for (int position = 0; position < FB_POSITIONS; position++) begin
      updates[position] = xor_tree(terms[position]);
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
      syndrome_r <= '0;
    end else begin
      row_r <= i_row;
      if (i_row.valid) begin
        syndrome_r <= {K_MAX{syndrome_nxt}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row.valid) begin
      votes_r <= votes;
      index_r <= i_row.index;
    end
    if (i_row.valid && i_row.first) begin
      ctx_r <= i_ctx;
    end
  end

  assign o_row = row_r;
  assign o_ctx = ctx_r;
  assign o_votes = votes_r;

  // Assertions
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
      i_row.valid |-> i_sels == feedback_selects(i_ctx.feedback, i_ctx.tap_valid, i_ctx.tap_delay)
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
