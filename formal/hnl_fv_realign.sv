// Write realigner proof harness

module hnl_fv_realign
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
  import hnl_realign_rules_pkg::*;
(
    input logic i_clk,

    // Write client side, every field free but the descriptor's rules
    input logic                  i_meta_valid,
    input hnl_realign_meta_t     i_meta,
    input logic                  i_in_valid,
    input logic [AXI_DATA_W-1:0] i_in_data,
    input logic                  i_out_ready,

    // Picks a descriptor to follow
    input logic i_pick
);

  logic started_r = 1'b0;
  logic rst_n;

  logic meta_ready;
  logic meta_done;
  logic meta_done_drop;
  logic in_ready;
  logic out_valid;
  logic [AXI_DATA_W-1:0] out_data;
  logic out_error;
  logic out_first;
  logic out_last;
  logic [LANE_IDX_W-1:0] out_head;
  logic [BEAT_BYTE_W-1:0] out_tail;
  logic idle;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  // The realigner as a write client instantiates it, with no input error
  hnl_dma_realign u_realign (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_meta_valid(i_meta_valid),
      .o_meta_ready(meta_ready),
      .i_meta(i_meta),
      .o_meta_done(meta_done),
      .o_meta_done_drop(meta_done_drop),
      .i_in_valid(i_in_valid),
      .o_in_ready(in_ready),
      .i_in_data(i_in_data),
      .i_in_error(1'b0),
      .o_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data(out_data),
      .o_out_error(out_error),
      .o_out_first(out_first),
      .o_out_last(out_last),
      .o_out_head(out_head),
      .o_out_tail(out_tail),
      .o_idle(idle)
  );

  logic [OWED_W-1:0] owed;
  logic armed;
  hnl_realign_meta_t follow_meta;
  logic [OWED_W-1:0] ahead;
  logic [INDEX_W-1:0] index;
  logic [INDEX_W-1:0] beats;

  hnl_fv_realign_rules u_rules (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_meta_valid(i_meta_valid),
      .i_meta_ready(meta_ready),
      .i_meta(i_meta),
      .i_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .i_out_first(out_first),
      .i_out_last(out_last),
      .i_out_head(out_head),
      .i_out_tail(out_tail),
      .i_idle(idle),
      .i_pick(i_pick),
      .o_owed(owed),
      .o_armed(armed),
      .o_meta(follow_meta),
      .o_ahead(ahead),
      .o_index(index),
      .o_beats(beats)
  );

  // ---------------------------------------------------------------------------
  // Invariants: the realigner's stages
  // ---------------------------------------------------------------------------

  // Short names for the realigner's state
  logic meta_valid;
  hnl_realign_meta_t meta;
  logic [BEATS_W-1:0] in_count;
  logic rot_valid;
  logic rot_first;
  logic rot_last;
  logic rot_flush;
  logic rot_drop;
  logic rot_emit;
  logic flush;
  logic started;
  logic out_held;

  assign meta_valid = u_realign.meta_valid_r;
  assign meta = u_realign.meta_r;
  assign in_count = u_realign.in_count_r;
  assign rot_valid = u_realign.rot_valid_r;
  assign rot_first = u_realign.rot_first_r;
  assign rot_last = u_realign.rot_last_r;
  assign rot_flush = u_realign.rot_flush_r;
  assign rot_drop = u_realign.rot_drop_r;
  assign rot_emit = u_realign.rot_emit;
  assign flush = u_realign.flush_r;
  assign started = u_realign.started_r;
  assign out_held = u_realign.out_valid_r;

  // Bus beats each stage still owes, in output order: the output register,
  // the pending flush, the rotated beat with its request's flush behind it,
  // and the rest of the descriptor being read in
  logic [OWED_W-1:0] rot_owed;
  logic [OWED_W-1:0] meta_owed;
  logic [OWED_W-1:0] flush_at;
  logic [OWED_W-1:0] rot_at;
  logic [OWED_W-1:0] meta_at;

  assign rot_owed = rot_valid ? OWED_W'(rot_emit) + OWED_W'(rot_last && rot_flush) : '0;
  assign meta_owed = (meta_valid && !meta.drop)
      ? OWED_W'(meta.in_beats) - OWED_W'(in_count) + OWED_W'(meta.flush) : '0;
  assign flush_at = OWED_W'(out_held);
  assign rot_at = flush_at + OWED_W'(flush);
  assign meta_at = rot_at + rot_owed;

  // The descriptor being read in is legal and not yet read to its end
  a_inv_meta :
  assert property (@(posedge i_clk) !rst_n
      || (meta_valid ? (meta_legal(meta) && in_count < meta.in_beats) : in_count == '0));

  // A rotated beat is never skipped nor a dropped flush. A beat that is not
  // its request's last has the descriptor beside it, and a last one has the
  // next descriptor unread behind it.
  a_inv_rot :
  assert property (@(posedge i_clk) !rst_n || !rot_valid
      || (!u_realign.rot_skip_r && !(rot_drop && rot_flush)
          && (rot_drop || rot_flush == (int'(u_realign.rot_tail_r) <= int'(u_realign.rot_head_r)))
          && (rot_last ? in_count == '0
                       : (meta_valid && in_count != '0 && rot_first == (in_count == 1)
                          && rot_drop == meta.drop && rot_flush == meta.flush
                          && u_realign.rot_head_r == meta.head
                          && u_realign.rot_tail_r == meta.tail))));

  // A flush waits behind a started request, and only the next request's first beat waits behind it
  a_inv_flush :
  assert property (@(posedge i_clk) !rst_n || !flush
      || (started && (rot_valid ? rot_first : in_count == '0)));

  // A request is started from its first beat out until its last
  a_inv_started :
  assert property (@(posedge i_clk) !rst_n || flush
      || started == (rot_valid ? (rot_emit && !rot_first)
                               : (meta_valid && !meta.drop && in_count != '0)));

  // The owed count is the sum of the stages
  a_inv_owed :
  assert property (@(posedge i_clk) !rst_n
      || owed == OWED_W'(out_held) + OWED_W'(flush) + rot_owed + meta_owed);

  // ---------------------------------------------------------------------------
  // Invariants: the followed descriptor's beats in the stages
  // ---------------------------------------------------------------------------

  logic [INDEX_W-1:0] left;
  logic [OWED_W:0] follow_end;

  assign left = beats - index;
  assign follow_end = {1'b0, ahead} + (OWED_W + 1)'(left);

  // Whether a stage's beat at an output position is the followed
  // descriptor's, and its index there
  function automatic logic followed_at(logic [OWED_W-1:0] position);
    return armed && index < beats && position >= ahead && {1'b0, position} < follow_end;
  endfunction

  function automatic logic [INDEX_W-1:0] index_at(logic [OWED_W-1:0] position);
    return index + INDEX_W'(position - ahead);
  endfunction

  a_inv_follow_count :
  assert property (@(posedge i_clk) !rst_n || !armed
      || (meta_legal(follow_meta) && index <= beats && (index == '0 || ahead == '0)
          && (index == beats || follow_end <= {1'b0, owed})));

  a_inv_follow_out :
  assert property (@(posedge i_clk) !rst_n || !(out_held && followed_at('0))
      || (u_realign.out_first_r == (index == '0) && u_realign.out_last_r == (index == beats - 1'b1)
          && u_realign.out_head_r == follow_meta.head && u_realign.out_tail_r == follow_meta.tail));

  a_inv_follow_flush :
  assert property (@(posedge i_clk) !rst_n || !(flush && followed_at(flush_at))
      || (index_at(flush_at) == beats - 1'b1 && follow_meta.flush
          && u_realign.flush_head_r == follow_meta.head
          && u_realign.flush_tail_r == follow_meta.tail));

  a_inv_follow_rot :
  assert property (@(posedge i_clk) !rst_n || !(rot_valid && rot_emit && followed_at(rot_at))
      || (index_at(rot_at) < INDEX_W'(follow_meta.in_beats)
          && rot_first == (index_at(rot_at) == '0)
          && rot_last == (index_at(rot_at) == INDEX_W'(follow_meta.in_beats) - 1'b1)
          && rot_flush == follow_meta.flush
          && u_realign.rot_head_r == follow_meta.head && u_realign.rot_tail_r == follow_meta.tail));

  a_inv_follow_rot_flush :
  assert property (@(posedge i_clk) !rst_n
      || !(rot_valid && rot_last && rot_flush && followed_at(rot_at + OWED_W'(rot_emit)))
      || (rot_emit && followed_at(rot_at) && index_at(rot_at + 1'b1) == beats - 1'b1));

  a_inv_follow_meta :
  assert property (@(posedge i_clk) !rst_n
      || !(meta_owed != '0 && armed && index < beats && {1'b0, meta_at} < follow_end
           && {1'b0, meta_at} + {1'b0, meta_owed} > {1'b0, ahead})
      || (meta_at >= ahead && {1'b0, meta_at} + {1'b0, meta_owed} == follow_end && meta == follow_meta
          && INDEX_W'(in_count) == index_at(meta_at)));

endmodule
