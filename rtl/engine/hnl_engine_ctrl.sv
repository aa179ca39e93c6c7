// Threshold engine call control

module hnl_engine_ctrl
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_call_valid,
    output logic                          o_call_ready,
    input  hnl_eng_call_t                 i_call,
    input  logic                          i_in_valid,
    output logic                          o_in_ready,
    input  logic                          i_in_last,
    input  logic                          i_par_valid,
    output logic                          o_par_ready,
    input  logic                          i_par_last,
    output logic                          o_in_take,
    output logic          [   UNIT_W-1:0] o_in_fill,
    output logic          [   UNIT_W-1:0] o_in_consume,
    output logic                          o_par_take,
    output logic                          o_par_pop,
    output hnl_eng_row_t                  o_row,
    output logic          [   UNIT_W-1:0] o_row_units,
    output logic          [          1:0] o_row_quarter,
    output logic          [ROW_STEPS-1:0] o_row_par_valid,
    output hnl_eng_ctx_t                  o_ctx,
    output logic                          o_busy
);

  localparam int PAR_FILL_W = 2;

  hnl_eng_ctx_t pend_ctx_r;
  logic pend_valid_r;
  logic [BEAT_W-1:0] pend_beats_r;
  logic [PAR_COUNT_W-1:0] pend_words_r;
  hnl_eng_ctx_t cur_ctx_r;
  logic cur_valid_r;
  logic [ROW_W-1:0] cur_row_r;
  logic [CALL_UNITS_W-1:0] cur_units_r;
  logic [BEAT_W-1:0] cur_beats_r;
  logic [PAR_COUNT_W-1:0] cur_words_r;
  logic [UNIT_W-1:0] in_fill_r;
  logic [PAR_FILL_W-1:0] par_count_r;
  logic [CREDIT_W-1:0] credit_r;

  hnl_eng_ctx_t call_ctx;
  logic call_accept;
  logic in_feed_cur;
  logic in_feed_pend;
  logic in_take;
  logic in_last_expected;
  logic par_feed_cur;
  logic par_feed_pend;
  logic par_take;
  logic par_last_expected;
  logic info_row_r;
  logic par_row_r;
  logic last_row_r;
  logic [UNIT_W-1:0] need_r;
  logic [UNIT_W-1:0] need_nxt;
  logic [UNIT_W-1:0] in_fill_nxt;
  logic info_ok_r;
  logic credit_ok_r;
  logic [CREDIT_W-1:0] credit_nxt;
  logic [CREDIT_W:0] credit_nxt_sum;
  logic [K_W-1:0] k_nxt;
  logic [ROW_W-1:0] next_row;
  logic [CALL_UNITS_W-1:0] next_units;
  logic info_ok;
  logic par_ok;
  logic credit_ok;
  logic issue;
  logic finish;
  logic advance;
  logic par_pop;
  logic [UNIT_W-1:0] consume;
  logic [CREDIT_W:0] credit_sum;
  logic [CREDIT_W:0] credit_left;

  // Derive the call context
  function automatic hnl_eng_ctx_t call_context(hnl_eng_call_t call);
    hnl_eng_ctx_t ctx;
    logic [HIST_SEL_W-1:0] vote_delay;
    logic [DELAY_W-1:0] check_delay;
    logic [TAP_W-1:0] delay;
    int tap;
    ctx.slot = call.slot;
    ctx.comp = call.comp;
    ctx.k = call.k;
    ctx.feedback = call.feedback;
    ctx.offset = call.offset;
    ctx.scale = call.scale;
    ctx.t_len = call.t_len;
    ctx.n_par = call.n_par;
    ctx.unit_count = CALL_UNITS_W'(call.t_len >> 3);
    ctx.beats = BEAT_W'(call.t_len >> 4);
    ctx.par_words = PAR_COUNT_W'((32'(call.n_par) + 31) >> 5);
    ctx.info_rows = ROW_W'((32'(call.steps) + ROW_STEPS - 1) >> 3);
    vote_delay = HIST_SEL_W'((32'(call.m) + ROW_STEPS - 1) >> 3);
    ctx.vote_delay = vote_delay;
    ctx.rows = ctx.info_rows + ROW_W'(vote_delay);
    ctx.par_rows = ROW_W'({ctx.par_words, 2'b00});
    for (int stream = 0; stream < K_MAX; stream++) begin
      for (int index = 0; index < J_MAX; index++) begin
        tap = stream * J_MAX + index;
        ctx.tap_valid[tap] = (stream < int'(call.k)) && (index < int'(call.j));
        delay = ctx.tap_valid[tap] ? call.taps[stream][index] : '0;
        ctx.tap_delay[tap] = delay;
        check_delay = {vote_delay, 3'b000} - DELAY_W'(delay);
        ctx.check_delay[tap] = check_delay;
      end
    end
    return ctx;
  endfunction

  // Check that every used tap lies within the memory
  function automatic logic taps_in_range(logic [K_W-1:0] k, logic [J_W-1:0] j, logic [M_W-1:0] m,
                                         hnl_taps_t taps);
    logic in_range;
    in_range = 1'b1;
    for (int stream = 0; stream < K_MAX; stream++) begin
      for (int index = 0; index < J_MAX; index++) begin
        if (stream < int'(k) && index < int'(j) && taps[stream][index] > m) begin
          in_range = 1'b0;
        end
      end
    end
    return in_range;
  endfunction

  assign call_ctx = call_context(i_call);

  // Refuse every transfer while in reset
  assign o_call_ready = i_rst_n && !pend_valid_r;
  assign call_accept = i_call_valid && o_call_ready;

  // Feed input beats to the current call, then to the pending one
  assign in_feed_cur = cur_valid_r && (cur_beats_r != '0);
  assign in_feed_pend = !in_feed_cur && pend_valid_r && (pend_beats_r != '0);
  assign o_in_ready = i_rst_n && (in_feed_cur || in_feed_pend)
      && (int'(in_fill_r) <= IN_UNITS - BEAT_UNITS);
  assign in_take = o_in_ready && i_in_valid;
  assign in_last_expected = in_feed_cur ? (cur_beats_r == BEAT_W'(1))
      : (pend_beats_r == BEAT_W'(1));

  // Feed parity words the same way
  assign par_feed_cur = cur_valid_r && (cur_words_r != '0);
  assign par_feed_pend = !par_feed_cur && pend_valid_r && (pend_words_r != '0);
  assign o_par_ready = i_rst_n && (par_feed_cur || par_feed_pend)
      && (int'(par_count_r) < PAR_FIFO_DEPTH);
  assign par_take = o_par_ready && i_par_valid;
  assign par_last_expected = par_feed_cur ? (cur_words_r == PAR_COUNT_W'(1))
      : (pend_words_r == PAR_COUNT_W'(1));

  // Units that a row takes from the buffer
  function automatic logic [UNIT_W-1:0] row_need(logic [K_W-1:0] k, logic info_row,
                                                 logic [CALL_UNITS_W-1:0] unit_count);
    logic [UNIT_W-1:0] need;
    need = '0;
    if (info_row) begin
      need = UNIT_W'(unit_count);
      if (CALL_UNITS_W'(k) < unit_count) begin
        need = UNIT_W'(k);
      end
    end
    return need;
  endfunction

  // Decide whether the current row can issue, from flags registered one row ahead. The fill and
  // credit compares are registered too, because issue and advance each drive some 200 flops.
  assign info_ok = info_ok_r;
  assign par_ok = !par_row_r || (par_count_r != '0);
  assign credit_sum = {1'b0, credit_r} + (CREDIT_W + 1)'(BEAT_UNITS);

  // Pace rows to 16 positions a cycle, so k = 3 and 4 never outrun the output
  assign credit_ok = credit_ok_r;
  assign issue = cur_valid_r && info_ok && par_ok && credit_ok;
  assign consume = issue ? need_r : '0;
  assign credit_left = credit_sum - (issue ? (CREDIT_W + 1)'(cur_ctx_r.k) : '0);
  assign par_pop = issue && par_row_r && ((cur_row_r[1:0] == 2'd3) || last_row_r);
  assign finish = issue && last_row_r;
  assign advance = pend_valid_r && (!cur_valid_r || finish);

  // Hold the pending call
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
      pend_beats_r <= '0;
      pend_words_r <= '0;
    end else begin
      if (call_accept) begin
        pend_valid_r <= 1'b1;
        pend_beats_r <= call_ctx.beats;
        pend_words_r <= call_ctx.par_words;
      end else if (advance) begin
        pend_valid_r <= 1'b0;
      end else begin
        if (in_take && in_feed_pend) begin
          pend_beats_r <= pend_beats_r - 1'b1;
        end
        if (par_take && par_feed_pend) begin
          pend_words_r <= pend_words_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (call_accept) begin
      pend_ctx_r <= call_ctx;
    end
  end

  // Step the current call
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_row_r   <= '0;
      cur_units_r <= '0;
      cur_beats_r <= '0;
      cur_words_r <= '0;
    end else if (advance) begin
      cur_valid_r <= 1'b1;
      cur_row_r   <= '0;
      cur_units_r <= pend_ctx_r.unit_count;
      cur_beats_r <= pend_beats_r - BEAT_W'(in_take && in_feed_pend);
      cur_words_r <= pend_words_r - PAR_COUNT_W'(par_take && par_feed_pend);
    end else if (finish) begin
      cur_valid_r <= 1'b0;
      cur_row_r   <= '0;
      cur_units_r <= '0;
    end else begin
      if (issue) begin
        cur_row_r   <= cur_row_r + 1'b1;
        cur_units_r <= next_units;
      end
      if (in_take && in_feed_cur) begin
        cur_beats_r <= cur_beats_r - 1'b1;
      end
      if (par_take && par_feed_cur) begin
        cur_words_r <= cur_words_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      cur_ctx_r <= pend_ctx_r;
    end
  end

  // Register the next row's flags and units
  assign next_row   = cur_row_r + 1'b1;
  assign next_units = cur_units_r - CALL_UNITS_W'(need_r);

  always_comb begin
    need_nxt = need_r;
    if (advance) begin
      need_nxt = row_need(pend_ctx_r.k, pend_ctx_r.info_rows != '0, pend_ctx_r.unit_count);
    end else if (finish) begin
      need_nxt = '0;
    end else if (issue) begin
      need_nxt = row_need(cur_ctx_r.k, next_row < cur_ctx_r.info_rows, next_units);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_row_r <= 1'b0;
      par_row_r  <= 1'b0;
      last_row_r <= 1'b0;
    end else if (advance) begin
      info_row_r <= (pend_ctx_r.info_rows != '0);
      par_row_r  <= (pend_ctx_r.par_rows != '0);
      last_row_r <= (pend_ctx_r.rows == ROW_W'(1));
    end else if (finish) begin
      info_row_r <= 1'b0;
      par_row_r  <= 1'b0;
      last_row_r <= 1'b0;
    end else if (issue) begin
      info_row_r <= (next_row < cur_ctx_r.info_rows);
      par_row_r  <= (next_row < cur_ctx_r.par_rows);
      last_row_r <= (next_row == cur_ctx_r.rows - 1'b1);
    end
  end

  // Track buffer fill and row credit
  assign in_fill_nxt = in_fill_r - consume + (in_take ? UNIT_W'(BEAT_UNITS) : '0);
  assign credit_nxt = (credit_left > (CREDIT_W + 1)'(CREDIT_MAX)) ? CREDIT_W'(CREDIT_MAX)
      : CREDIT_W'(credit_left);
  assign credit_nxt_sum = {1'b0, credit_nxt} + (CREDIT_W + 1)'(BEAT_UNITS);
  assign k_nxt = advance ? pend_ctx_r.k : cur_ctx_r.k;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_fill_r <= '0;
      par_count_r <= '0;
      credit_r <= CREDIT_W'(CREDIT_MAX);
      need_r <= '0;
      info_ok_r <= 1'b1;
      credit_ok_r <= 1'b0;
    end else begin
      in_fill_r <= in_fill_nxt;
      par_count_r <= par_count_r - PAR_FILL_W'(par_pop) + PAR_FILL_W'(par_take);
      credit_r <= credit_nxt;
      need_r <= need_nxt;
      info_ok_r <= (in_fill_nxt >= need_nxt);
      credit_ok_r <= (credit_nxt_sum >= (CREDIT_W + 1)'(k_nxt));
    end
  end

  // Drive the row issue
  always_comb begin
    o_row = '0;
    o_row.valid = issue;
    o_row.first = (cur_row_r == '0);
    o_row.last = last_row_r;
    o_row.vote = (cur_row_r >= ROW_W'(cur_ctx_r.vote_delay));
    o_row.vote_first = (cur_row_r == ROW_W'(cur_ctx_r.vote_delay));
    o_row.index = cur_row_r;
  end

  always_comb begin
    for (int step = 0; step < ROW_STEPS; step++) begin
      o_row_par_valid[step] = par_row_r && ({cur_row_r, 3'(step)} < cur_ctx_r.n_par);
    end
  end

  assign o_row_units = need_r;
  assign o_row_quarter = cur_row_r[1:0];
  assign o_ctx = cur_ctx_r;
  assign o_in_take = in_take;
  assign o_in_fill = in_fill_r;
  assign o_in_consume = consume;
  assign o_par_take = par_take;
  assign o_par_pop = par_pop;
  assign o_busy = pend_valid_r || cur_valid_r;

  // Assertions
  a_call_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_call_valid && !o_call_ready |=> i_call_valid && $stable(
      i_call
  ))
  else $error("%m: call dropped or changed while waiting");

  a_call_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      call_accept |-> i_call.k >= K_W'(1) && i_call.k <= K_W'(K_MAX)
      && (i_call.j == J_W'(4) || i_call.j == J_W'(6))
      && i_call.t_len != '0 && i_call.t_len[3:0] == '0 && int'(i_call.t_len) <= T_MAX
      && int'(i_call.n_par) == int'(i_call.steps) + int'(i_call.m)
      && int'(i_call.steps) * int'(i_call.k) >= int'(i_call.t_len)
      && (int'(i_call.steps) - 1) * int'(i_call.k) < int'(i_call.t_len))
  else $error("%m: call fields out of range");

  a_call_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) call_accept |-> taps_in_range(
      i_call.k, i_call.j, i_call.m, i_call.taps
  ))
  else $error("%m: tap delay past m");

  a_in_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_take |-> i_in_last == in_last_expected)
  else $error("%m: input beat last flag does not match the call length");

  a_par_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      par_take |-> i_par_last == par_last_expected)
  else $error("%m: parity beat last flag does not match the call length");

  a_next_call_after_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_take && in_feed_pend |-> !cur_valid_r || cur_beats_r == '0)
  else $error("%m: beat of the next call before the current call's last");

  a_next_parity_after_last_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      par_take && par_feed_pend |-> !cur_valid_r || cur_words_r == '0)
  else $error("%m: parity word of the next call before the current call's last");

  a_finish_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish |-> cur_beats_r == '0 && cur_words_r == '0
      && cur_units_r == CALL_UNITS_W'(need_r) && par_count_r >= PAR_FILL_W'(par_pop))
  else $error("%m: call ended before taking all its input");

  a_row_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> info_row_r == (cur_row_r < cur_ctx_r.info_rows)
      && par_row_r == (cur_row_r < cur_ctx_r.par_rows)
      && last_row_r == (cur_row_r == cur_ctx_r.rows - 1'b1)
      && need_r == row_need(
      cur_ctx_r.k, info_row_r, cur_units_r
  ))
  else $error("%m: registered row flags disagree with the row count");

  a_issue_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_ok_r == (in_fill_r >= need_r)
      && (!cur_valid_r || credit_ok_r == (credit_sum >= (CREDIT_W + 1)'(cur_ctx_r.k))))
  else $error("%m: registered fill or credit flag disagrees with its compare");

  a_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> cur_row_r < cur_ctx_r.rows)
  else $error("%m: row %0d past the call", cur_row_r);

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(in_fill_r) <= IN_UNITS && int'(par_count_r) <= PAR_FIFO_DEPTH
      && int'(credit_r) <= CREDIT_MAX)
  else $error("%m: buffer fill, parity count or credit out of range");

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !cur_valid_r && !pend_valid_r |-> in_fill_r == '0 && par_count_r == '0)
  else $error("%m: input left over with no call");

  a_no_transfer_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_call_ready && !o_in_ready && !o_par_ready)
  else $error("%m: ready while in reset");

  a_handshakes_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_call_valid, i_in_valid, i_par_valid}
  ))
  else $error("%m: valid is X");

endmodule
