// Completion record writer

module hnl_job_cpl_writer
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input hnl_queue_view_t [NUM_QUEUES-1:0] i_view,

    // Entry table
    input hnl_entry_state_e [CPL_ENTRIES-1:0]                            i_ent_state,
    input logic             [CPL_ENTRIES-1:0]                            i_ent_discard,
    input logic             [CPL_ENTRIES-1:0]                            i_ent_drop,
    input logic             [CPL_ENTRIES-1:0][              QUEUE_W-1:0] i_ent_queue,
    input logic             [CPL_ENTRIES-1:0][           RING_IDX_W-1:0] i_ent_pos,
    input logic             [CPL_ENTRIES-1:0][AXI_ADDR_W-1:CPL_ADDR_LSB] i_ent_addr,
    input logic             [CPL_ENTRIES-1:0]                            i_ent_counts_valid,
    input hnl_job_status_e  [CPL_ENTRIES-1:0]                            i_ent_code,
    input hnl_op_e          [CPL_ENTRIES-1:0]                            i_ent_op,
    input logic             [CPL_ENTRIES-1:0][                     31:0] i_ent_tag,
    input logic             [CPL_ENTRIES-1:0][           RING_IDX_W-1:0] i_ent_ring_idx,

    // Entry updates
    output logic                o_free_valid,
    output logic [JOB_ID_W-1:0] o_free_entry,
    output logic                o_issue_valid,
    output logic [JOB_ID_W-1:0] o_issue_entry,
    output logic                o_rsp_free_valid,
    output logic [JOB_ID_W-1:0] o_rsp_free_entry,

    // Written flags and failed writes
    output logic                  o_set_valid,
    output logic [   QUEUE_W-1:0] o_set_queue,
    output logic [RING_IDX_W-1:0] o_set_pos,
    output logic                  o_fail_valid,
    output logic [   QUEUE_W-1:0] o_fail_queue,
    output logic [RING_IDX_W-1:0] o_fail_pos,

    // Job counts
    output logic                    o_counts_rd_en,
    output logic [    JOB_ID_W-1:0] o_counts_rd_addr,
    input  logic [CPL_COUNTS_W-1:0] i_counts_rd_data,

    // Completion writes
    output logic           o_wreq_valid,
    output hnl_dma_wreq_t  o_wreq,
    input  logic           i_wreq_ready,
    output logic           o_wdata_valid,
    output hnl_dma_wdata_t o_wdata,
    input  logic           i_wdata_ready,
    input  logic           i_wresp_valid,
    input  hnl_dma_wresp_t i_wresp
);

  localparam int OUT_W = QUEUE_W + JOB_ID_W + RING_IDX_W;
  localparam int GROUPS = 4;
  localparam int GROUP_SIZE = CPL_ENTRIES / GROUPS;

  typedef struct packed {
    logic [QUEUE_W-1:0]    queue_id;
    logic [JOB_ID_W-1:0]   entry;
    logic [RING_IDX_W-1:0] pos;
  } out_tag_t;

  // One candidate of the pick tree
  typedef struct packed {
    logic                 valid;
    logic [QUEUE_W-1:0]   rank;
    logic [POS_CMP_W-1:0] pos;
    logic [JOB_ID_W-1:0]  entry;
  } candidate_t;

  hnl_cpl_writer_state_e                    state_r;
  logic                  [     QUEUE_W-1:0] last_queue_r;
  logic                                     pick_valid_r;
  logic                  [    JOB_ID_W-1:0] pick_entry_r;
  logic                  [     QUEUE_W-1:0] cur_queue_r;
  logic                  [    JOB_ID_W-1:0] cur_entry_r;
  logic                  [  RING_IDX_W-1:0] cur_pos_r;
  logic                  [  AXI_ADDR_W-1:0] cur_addr_r;
  logic                  [  AXI_DATA_W-1:0] beat_r;
  logic                  [CPL_WR_CNT_W-1:0] out_total_r;

  candidate_t            [      GROUPS-1:0] group_r;
  candidate_t            [      GROUPS-1:0] group_best;
  // The rank and position of the final pick are not needed past the compare
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t                               best;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     pick_live;
  logic                                     pick_drop;
  logic                                     issue;
  logic                                     out_push;
  logic                                     out_ready;
  logic                                     out_valid;
  out_tag_t                                 out_head;
  out_tag_t                                 out_tag;
  logic                                     rsp_take;
  logic                                     rsp_failed;
  logic                                     rsp_dropped;

  // ---------------------------------------------------------------------------
  // Pick an ended job: round robin over queues, lowest position within one
  // ---------------------------------------------------------------------------

  // Decide whether the right candidate of a match wins, the left one on a tie.
  // The entry number takes no part in the compare.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic right_wins(candidate_t left, candidate_t right);
    return right.valid && (!left.valid || right.rank < left.rank
        || (right.rank == left.rank && pos_before(right.pos, left.pos)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the winner of a left-first tree of eight, one-hot. Every match is
  // decided at once from the outcomes of all pairs, so the depth is one
  // compare and a few gates rather than three compares in series. The result
  // is the tree's own for every input, also where positions lie too far apart
  // for pos_before to be an order.
  function automatic logic [GROUP_SIZE-1:0] tree_winner(candidate_t [GROUP_SIZE-1:0] leaf);
    logic [GROUP_SIZE-1:0][GROUP_SIZE-1:0] right_ahead;
    logic [GROUP_SIZE-1:0] reach;
    logic [GROUP_SIZE-1:0] reach_after;

    // Compare every pair
    right_ahead = '0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      for (int j = i + 1; j < GROUP_SIZE; j++) begin
        right_ahead[i][j] = right_wins(leaf[i], leaf[j]);
      end
    end

    // Keep the entries that win each level of the tree
    reach = '1;
    for (int level = 0; level < $clog2(GROUP_SIZE); level++) begin
      for (int k = 0; k < GROUP_SIZE; k++) begin
        int span;
        int base;
        logic win;
        span = 1 << level;
        base = k - k % (2 * span);
        if (k < base + span) begin
          win = 1'b1;
          for (int b = base + span; b < base + 2 * span; b++) begin
            if (reach[b] && right_ahead[k][b]) begin
              win = 1'b0;
            end
          end
        end else begin
          win = 1'b0;
          for (int a = base; a < base + span; a++) begin
            if (reach[a] && right_ahead[a][k]) begin
              win = 1'b1;
            end
          end
        end
        reach_after[k] = reach[k] && win;
      end
      reach = reach_after;
    end
    return reach;
  endfunction

  // Select the winner's rank, position and entry
  function automatic candidate_t select_winner(logic [GROUP_SIZE-1:0] winner,
                                               candidate_t [GROUP_SIZE-1:0] leaf);
    logic [$bits(candidate_t)-1:0] picked;
    picked = '0;
    for (int k = 0; k < GROUP_SIZE; k++) begin
      picked = picked | (leaf[k] & {$bits(candidate_t){winner[k]}});
    end
    return picked;
  endfunction

  // Register each entry's rank against the pointer of the next cycle, so that
  // neither the pointer nor the entry's queue reaches the pick tree. The rank
  // can lag the queue by a cycle only after an allocation, while the entry is
  // still fetching and no candidate.
  logic [QUEUE_W-1:0] last_queue_nxt;
  logic [CPL_ENTRIES-1:0][QUEUE_W-1:0] ent_rank_r;

  function automatic logic [QUEUE_W-1:0] queue_rank(logic [QUEUE_W-1:0] queue,
                                                    logic [QUEUE_W-1:0] last);
    return queue - last - 1'b1;
  endfunction

  // Pick in two registered stages, the best of each group of eight entries
  // and then the best of the groups, because one pick over all 32 does not
  // fit the clock period
  always_comb begin
    candidate_t [GROUP_SIZE-1:0] stage;
    logic [GROUP_SIZE-1:0] winner;

    // Pick within each group
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < GROUP_SIZE; k++) begin
        int e;
        e = g * GROUP_SIZE + k;
        stage[k].valid = i_ent_state[e] == ENT_DONE;
        stage[k].rank = ent_rank_r[e];
        stage[k].pos = i_ent_pos[e][POS_CMP_W-1:0];
        stage[k].entry = JOB_ID_W'(e);
      end
      winner = tree_winner(stage);
      group_best[g] = select_winner(winner, stage);

      // Take valid from every candidate, as the winner is valid whenever one is
      group_best[g].valid = 1'b0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        group_best[g].valid |= stage[k].valid;
      end
    end

    // Pick among the groups, padded to eight with invalid candidates
    stage = '0;
    for (int g = 0; g < GROUPS; g++) begin
      stage[g] = group_r[g];
    end
    winner = tree_winner(stage);
    best = select_winner(winner, stage);
    best.valid = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      best.valid |= stage[g].valid;
    end
  end

  // Rank the entries from the pointer that the next cycle holds
  assign last_queue_nxt = issue ? i_ent_queue[pick_entry_r] : last_queue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_rank_r <= '0;
    end else begin
      for (int e = 0; e < CPL_ENTRIES; e++) begin
        ent_rank_r[e] <= queue_rank(i_ent_queue[e], last_queue_nxt);
      end
    end
  end

  // The registered pick can be two cycles old, so check that it is still an ended job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      pick_valid_r <= 1'b0;
      pick_entry_r <= '0;
    end else begin
      group_r <= group_best;
      pick_valid_r <= best.valid;
      pick_entry_r <= best.entry;
    end
  end

  assign pick_live = pick_valid_r && (i_ent_state[pick_entry_r] == ENT_DONE);
  assign pick_drop = i_ent_discard[pick_entry_r] || i_ent_drop[pick_entry_r];
  assign issue = pick_live && !pick_drop && (state_r == CPLW_IDLE)
      && (out_total_r < CPL_WR_CNT_W'(CPL_WR_MAX));

  // Free discarded fetches and dropped records without a write
  assign o_free_valid = pick_live && pick_drop;
  assign o_free_entry = pick_entry_r;
  assign o_issue_valid = issue;
  assign o_issue_entry = pick_entry_r;

  // Read the job counts from the registered entry, a cycle after the pick, so that the pick
  // does not reach the counts memory. The read repeats while the request waits, because
  // the memory keeps no read data, and each word read joins the record.
  assign o_counts_rd_en = (state_r == CPLW_READ) || (state_r == CPLW_REQ);
  assign o_counts_rd_addr = cur_entry_r;

  // ---------------------------------------------------------------------------
  // Build the record and send it
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CPLW_IDLE;
      last_queue_r <= QUEUE_W'(NUM_QUEUES - 1);
      cur_queue_r <= '0;
      cur_entry_r <= '0;
      cur_pos_r <= '0;
      cur_addr_r <= '0;
      beat_r <= '0;
    end else begin
      case (state_r)
        CPLW_IDLE: begin
          if (issue) begin
            state_r <= CPLW_READ;
            last_queue_r <= i_ent_queue[pick_entry_r];
            cur_queue_r <= i_ent_queue[pick_entry_r];
            cur_entry_r <= pick_entry_r;
            cur_pos_r <= i_ent_pos[pick_entry_r];
          end
        end
        CPLW_READ: begin
          logic [31:0] status_word;
          cur_addr_r <= {i_ent_addr[cur_entry_r], CPL_ADDR_LSB'(0)};
          status_word = '0;
          status_word[CPL_STATUS_CODE_LSB+:8] = i_ent_code[cur_entry_r];
          status_word[CPL_STATUS_OP_LSB+:8] = 8'(i_ent_op[cur_entry_r]);
          status_word[CPL_STATUS_RING_IDX_LSB+:RING_IDX_W] = i_ent_ring_idx[cur_entry_r];
          beat_r <= '0;
          beat_r[CPL_TAG*8+:32] <= i_ent_tag[cur_entry_r];
          beat_r[CPL_STATUS*8+:32] <= status_word;
          state_r <= CPLW_REQ;
        end
        CPLW_REQ: begin
          if (i_ent_counts_valid[cur_entry_r]) begin
            beat_r[CPL_BLOCKS*8+:CPL_COUNTS_W] <= i_counts_rd_data;
          end
          if (i_wreq_ready) begin
            state_r <= CPLW_DATA;
          end
        end
        CPLW_DATA: begin
          if (i_wdata_ready) begin
            state_r <= CPLW_IDLE;
          end
        end
        default: state_r <= CPLW_IDLE;
      endcase
    end
  end

  assign o_wreq_valid = i_rst_n && (state_r == CPLW_REQ);
  assign o_wreq.addr = cur_addr_r;
  assign o_wreq.bytes = XFER_LEN_W'(CPL_BYTES);
  assign o_wreq.job_id = JOB_ID_W'(cur_queue_r);
  assign o_wreq.buffer = WBUF_CPL_RING;
  assign o_wdata_valid = i_rst_n && (state_r == CPLW_DATA);
  assign o_wdata.data = beat_r;
  assign o_wdata.last = 1'b1;

  // ---------------------------------------------------------------------------
  // Responses, in request order
  // ---------------------------------------------------------------------------

  assign out_push = o_wreq_valid && i_wreq_ready;
  assign out_tag.queue_id = cur_queue_r;
  assign out_tag.entry = cur_entry_r;
  assign out_tag.pos = cur_pos_r;
  assign rsp_take = i_wresp_valid && i_rst_n;
  assign rsp_failed = i_wresp.error;

  hnl_sync_fifo #(
      .DEPTH(CPL_WR_MAX),
      .WIDTH(OUT_W)
  ) u_outstanding (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_tag),
      .o_valid(out_valid),
      .i_ready(rsp_take),
      .o_data (out_head)
  );

  // A record at or above a failed position sets no flag
  assign rsp_dropped = i_view[out_head.queue_id].failed && !pos_before(
      out_head.pos[POS_CMP_W-1:0], i_view[out_head.queue_id].fail_pos[POS_CMP_W-1:0]
  );

  assign o_set_valid = rsp_take && !rsp_failed && !rsp_dropped;
  assign o_set_queue = out_head.queue_id;
  assign o_set_pos = out_head.pos;
  assign o_fail_valid = rsp_take && rsp_failed;
  assign o_fail_queue = out_head.queue_id;
  assign o_fail_pos = out_head.pos;

  assign o_rsp_free_valid = rsp_take;
  assign o_rsp_free_entry = out_head.entry;

  // Count writes from issue to response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_total_r <= '0;
    end else begin
      out_total_r <= out_total_r + CPL_WR_CNT_W'(issue) - CPL_WR_CNT_W'(rsp_take);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic unused_rsp;
  assign unused_rsp = ^{i_wresp.out_of_bounds};

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wresp_valid |-> out_valid)
  else $error("%m: completion write response without a request");

  a_outstanding_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready)
  else $error("%m: more completion writes outstanding than tracked");

  a_wreq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wreq_valid && !i_wreq_ready |=> o_wreq_valid && $stable(
      o_wreq
  ))
  else $error("%m: completion request dropped before it was taken");

  a_wdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wdata_valid && !i_wdata_ready |=> o_wdata_valid && $stable(
      o_wdata
  ))
  else $error("%m: completion data dropped before it was taken");

  // A record goes to its own position, inside the room that software has acknowledged
  a_write_own_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wreq_valid |-> o_wreq.addr == i_view[cur_queue_r].cpl_base
          + (AXI_ADDR_W'(cur_pos_r & i_view[cur_queue_r].cpl_mask) << CPL_ADDR_LSB)
          && RING_ROOM_W'(RING_IDX_W'(cur_pos_r - i_view[cur_queue_r].cpl_tail))
             <= RING_ROOM_W'(i_view[cur_queue_r].cpl_mask))
  else $error("%m: record of position %0d sent to %h", cur_pos_r, o_wreq.addr);

  a_write_at_or_past_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wreq_valid |-> RING_ROOM_W'(RING_IDX_W'(cur_pos_r - i_view[cur_queue_r].cpl_head)) < RING_ROOM_W'(CPL_FLAGS))
  else $error("%m: record of position %0d written behind the head", cur_pos_r);

  a_issue_done_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> i_ent_state[pick_entry_r] == ENT_DONE && !i_ent_discard[pick_entry_r])
  else $error("%m: record written before its job reported done");

  a_response_entry_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take |-> i_ent_state[out_head.entry] == ENT_WRITE)
  else $error("%m: response for an entry that is not being written");

  for (genvar e = 0; e < CPL_ENTRIES; e++) begin : g_check
    a_rank_follows_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ent_state[e] == ENT_DONE |-> ent_rank_r[e] == queue_rank(
        i_ent_queue[e], last_queue_r
    ))
    else $error("%m: entry %0d rank differs from the pointer's", e);
  end

  a_flag_on_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_set_valid |-> rsp_take && !i_wresp.error)
  else $error("%m: written flag set without an OKAY response");
`endif

  // The pick's tree needs groups of a power of two, and the groups must fit one tree
  if (GROUP_SIZE < 2 || (GROUP_SIZE & (GROUP_SIZE - 1)) != 0 || GROUP_SIZE * GROUPS != CPL_ENTRIES
      || GROUPS > GROUP_SIZE) begin : g_bad_pick_size
    $error("the record pick takes %0d entries in %0d groups of a power of two", CPL_ENTRIES, GROUPS);
  end

endmodule
