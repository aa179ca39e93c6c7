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
    output hnl_eng_row_t                                                         o_row,
    output hnl_eng_ctx_t                                                         o_ctx,
    output hnl_eng_vote_row_t                                                    o_votes
);

  typedef logic signed [MSG_W-1:0] message_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [REL_W-1:0] rel_t;

  hnl_eng_row_t row_r;
  hnl_eng_ctx_t ctx_r;
  hnl_eng_vote_row_t votes_r;
  logic [FB_POSITIONS-1:0] syndrome_r;
  logic [ROW_W-1:0] index_r;

  logic [ROW_STEPS-1:0][K_MAX-1:0][J_MAX-1:0] corrections;
  logic [ROW_STEPS-1:0][K_MAX-1:0] flips;
  logic [FB_PADDED-1:0] updates;
  logic [FB_POSITIONS-1:0] syndrome_nxt;
  hnl_eng_vote_row_t votes;

  // Read the feedback parity of check l+b for every tap b of bit l
  always_comb begin
    logic [FB_PADDED-1:0] padded;
    logic [FB_WINDOW-1:0] window;
    hnl_eng_fb_sel_t select;
    padded = FB_PADDED'(syndrome_r);
    for (int stream = 0; stream < K_MAX; stream++) begin
      for (int index = 0; index < J_MAX; index++) begin
        select = i_sels[stream*J_MAX+index];
        window = '0;
        for (int row = 0; row < ROW_STEPS; row++) begin
          window = window | ({FB_WINDOW{select.row[row]}} & padded[row*ROW_STEPS+:FB_WINDOW]);
        end
        for (int step = 0; step < ROW_STEPS; step++) begin
          corrections[step][stream][index] = |(select.rotate & window[step+:ROW_STEPS]);
        end
      end
    end
  end

  // Correct the message signs and decide the row
  always_comb begin
    message_t message;
    sum_t [J_MAX-1:0] terms;
    sum_t sum;
    sum_t vote;
    rel_t rel;
    hnl_eng_member_t member;
    for (int step = 0; step < ROW_STEPS; step++) begin
      for (int stream = 0; stream < K_MAX; stream++) begin
        member = i_members[step][stream];
        for (int index = 0; index < J_MAX; index++) begin
          message = message_t'(i_messages[step][stream][index]);
          terms[index] = corrections[step][stream][index] ? -SUM_W'(message) : SUM_W'(message);
        end
        sum = (terms[0] + terms[1]) + (terms[2] + terms[3]) + (terms[4] + terms[5]);
        rel = member.sign ? -REL_W'(member.mag) : REL_W'(member.mag);
        vote = SUM_W'(rel) + sum;
        votes[step][stream].known_zero = member.known_zero;
        votes[step][stream].hard = member.hard;
        votes[step][stream].error = vote[VOTE_W-1];
        votes[step][stream].sum = sum;
        flips[step][stream] = !member.known_zero && (vote[VOTE_W-1] ^ member.sign);
      end
    end
  end

  // Add each bit's flip to its checks l+b
  always_comb begin
    logic [FB_WINDOW-1:0] rotated;
    logic [FB_PADDED-1:0] placed;
    hnl_eng_fb_sel_t select;
    updates = '0;
    for (int stream = 0; stream < K_MAX; stream++) begin
      for (int index = 0; index < J_MAX; index++) begin
        select = i_sels[stream*J_MAX+index];
        rotated = '0;
        for (int rotate = 0; rotate < ROW_STEPS; rotate++) begin
          for (int step = 0; step < ROW_STEPS; step++) begin
            rotated[step+rotate] = rotated[step+rotate] | (select.rotate[rotate] & flips[step][stream]);
          end
        end
        placed = '0;
        for (int row = 0; row < ROW_STEPS; row++) begin
          placed[row*ROW_STEPS+:FB_WINDOW] =
              placed[row*ROW_STEPS+:FB_WINDOW] | ({FB_WINDOW{select.row[row]}} & rotated);
        end
        updates = updates ^ placed;
      end
    end
  end

  // Move to the next row's checks, and clear after the call's last row
  always_comb begin
    syndrome_nxt = '0;
    if (!i_row.last) begin
      syndrome_nxt = FB_POSITIONS'((FB_PADDED'(syndrome_r) ^ updates) >> ROW_STEPS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
      syndrome_r <= '0;
    end else begin
      row_r <= i_row;
      if (i_row.valid) begin
        syndrome_r <= syndrome_nxt;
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

  a_selects_of_call :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid |-> i_sels == feedback_selects(i_ctx.feedback, i_ctx.tap_valid, i_ctx.tap_delay))
  else $error("%m: feedback selects of another call");

  a_definite_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row.valid && !i_ctx.feedback |-> corrections == '0 && updates == '0)
  else $error("%m: correction in a definite call");

  a_votes_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row.valid |-> !$isunknown(o_votes))
  else $error("%m: vote is X");

endmodule
