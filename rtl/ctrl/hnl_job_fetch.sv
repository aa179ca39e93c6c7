// Descriptor fetch and staging

module hnl_job_fetch
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                             i_enable,
    input hnl_queue_view_t [ NUM_QUEUES-1:0]                i_view,
    input logic            [ NUM_QUEUES-1:0][PENDING_W-1:0] i_held_cnt,
    input logic            [CPL_ENTRIES-1:0]                i_entry_free,

    // Descriptor reads
    output logic           o_desc_req_valid,
    output hnl_dma_req_t   o_desc_req,
    input  logic           i_desc_req_ready,
    input  logic           i_desc_rdata_valid,
    input  hnl_dma_rdata_t i_desc_rdata,
    output logic           o_desc_rdata_ready,

    // Entry allocation and fetch results
    output logic                                o_alloc_valid,
    output logic               [  JOB_ID_W-1:0] o_alloc_entry,
    output logic               [   QUEUE_W-1:0] o_alloc_queue,
    output logic               [RING_IDX_W-1:0] o_alloc_ring_idx,
    output logic                                o_ret_valid,
    output logic               [  JOB_ID_W-1:0] o_ret_entry,
    output hnl_fetch_outcome_e                  o_ret_outcome,
    output hnl_job_status_e                     o_ret_code,
    output hnl_op_e                             o_ret_op,
    output logic               [          31:0] o_ret_tag,

    // Queue events
    output logic [NUM_QUEUES-1:0] o_fetch_issue,
    output logic [NUM_QUEUES-1:0] o_desc_consumed,
    output logic [NUM_QUEUES-1:0] o_desc_error,
    output logic [NUM_QUEUES-1:0] o_cpl_take,
    output logic [RING_IDX_W-1:0] o_ret_pos,
    output logic [AXI_ADDR_W-1:CPL_ADDR_LSB] o_ret_addr,

    // Staged jobs, one FIFO per queue
    output logic     [NUM_QUEUES-1:0] o_stage_valid,
    output hnl_job_t [NUM_QUEUES-1:0] o_stage_job,
    input  logic     [NUM_QUEUES-1:0] i_stage_pop
);

  localparam int RETURN_W = QUEUE_W + JOB_ID_W + RING_IDX_W;
  localparam int JOB_W = $bits(hnl_job_t);
  localparam int LACK_W = $clog2(CPL_QUEUE_RESERVE + 1);
  localparam int CLAIM_W = PENDING_W + QUEUE_W + 1;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [JOB_ID_W-1:0] entry;
    logic [RING_IDX_W-1:0] ring_idx;
  } fetch_tag_t;

  logic                                           req_valid_r;
  hnl_dma_req_t                                   req_r;
  logic         [   QUEUE_W-1:0]                  last_high_r;
  logic         [   QUEUE_W-1:0]                  last_low_r;
  logic         [NUM_QUEUES-1:0][FETCH_CNT_W-1:0] fetch_cnt_r;
  logic         [NUM_QUEUES-1:0][STAGE_CNT_W-1:0] staged_cnt_r;
  logic                                           beat_second_r;
  logic         [AXI_DATA_W-1:0]                  beat0_r;
  logic                                           beat_error_r;
  logic         [NUM_QUEUES-1:0]                  room_r;
  logic         [NUM_QUEUES-1:0][     LACK_W-1:0] lack;
  logic         [   CLAIM_W-1:0]                  held_total;
  logic         [NUM_QUEUES-1:0]                  entry_room;
  logic         [NUM_QUEUES-1:0][ AXI_ADDR_W-1:0] next_addr_r;

  logic         [NUM_QUEUES-1:0]                  eligible;
  logic         [NUM_QUEUES-1:0]                  high;
  logic         [NUM_QUEUES-1:0]                  grant;
  logic         [   QUEUE_W-1:0]                  grant_queue;
  logic                                           grant_valid;
  logic         [  JOB_ID_W-1:0]                  free_entry;
  logic                                           any_free;
  logic                                           return_ready;
  logic                                           return_valid;
  fetch_tag_t                                     return_tag;
  fetch_tag_t                                     grant_tag;
  logic                                           beat_take;
  logic                                           desc_done;
  logic         [AXI_DATA_W-1:0]                  beat1;
  logic                                           desc_failed;
  logic                                           queue_stopped;
  logic                                           bad_descriptor;
  hnl_job_t                                       parsed;
  logic         [NUM_QUEUES-1:0]                  stage_push;
  logic         [NUM_QUEUES-1:0]                  stage_ready;

  // ---------------------------------------------------------------------------
  // Pick a queue to fetch from
  // ---------------------------------------------------------------------------

  // Lowest free completion buffer entry
  always_comb begin
    free_entry = '0;
    any_free   = 1'b0;
    for (int e = CPL_ENTRIES - 1; e >= 0; e--) begin
      if (i_entry_free[e]) begin
        free_entry = JOB_ID_W'(e);
        any_free   = 1'b1;
      end
    end
  end

  // Count the entries each queue lacks of its reserve
  always_comb begin
    held_total = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      lack[q] = (i_held_cnt[q] < PENDING_W'(CPL_QUEUE_RESERVE))
          ? LACK_W'(PENDING_W'(CPL_QUEUE_RESERVE) - i_held_cnt[q]) : '0;
      held_total = held_total + CLAIM_W'(i_held_cnt[q]);
    end
  end

  // Leave a free entry for what every other queue lacks
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [CLAIM_W-1:0] claimed;
      claimed = held_total;
      for (int r = 0; r < NUM_QUEUES; r++) begin
        if (r != q) begin
          claimed = claimed + CLAIM_W'(lack[r]);
        end
      end
      entry_room[q] = claimed < CLAIM_W'(CPL_ENTRIES);
    end
  end

  // A queue fetches only with a completion entry outside the other queues'
  // reserves, with room in its ring for every record it has in flight, and
  // with the new record position inside its written flags. A descriptor takes
  // its position when it returns, so the reads in flight count too. The room
  // and the next address are registered: grants are at least two cycles apart,
  // so each grant sees the effect of the one before, and every other change to
  // them, a freed entry included, only adds room.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= '0;
      next_addr_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [RING_ROOM_W-1:0] ring_used;
        logic [RING_ROOM_W-1:0] ahead;
        ring_used = RING_ROOM_W'(RING_IDX_W'(i_view[q].cpl_alloc - i_view[q].cpl_tail))
            + RING_ROOM_W'(fetch_cnt_r[q]);
        ahead = RING_ROOM_W'(RING_IDX_W'(i_view[q].cpl_alloc - i_view[q].cpl_head))
            + RING_ROOM_W'(fetch_cnt_r[q]);
        room_r[q] <= (i_view[q].fetch_ptr != i_view[q].desc_tail)
            && entry_room[q]
            && (ring_used <= RING_ROOM_W'(i_view[q].cpl_mask))
            && (ahead < RING_ROOM_W'(CPL_FLAGS))
            && (32'(fetch_cnt_r[q]) + 32'(staged_cnt_r[q]) < STAGE_DEPTH);
        next_addr_r[q] <= i_view[q].desc_base
            + (AXI_ADDR_W'(i_view[q].fetch_ptr & i_view[q].desc_mask) << 6);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      high[q] = i_view[q].high_priority;
      eligible[q] = i_enable && i_view[q].enabled && !i_view[q].aborting && !i_view[q].halted
          && !i_view[q].failed && !i_view[q].desc_stop && !i_view[q].bounds_pending && room_r[q]
          && any_free && return_ready && !req_valid_r;
    end
  end

  assign grant = class_pick(eligible, high, last_high_r, last_low_r);
  assign grant_valid = grant != '0;
  assign grant_queue = queue_index(grant);

  assign grant_tag.queue_id = grant_queue;
  assign grant_tag.entry = free_entry;
  assign grant_tag.ring_idx = i_view[grant_queue].fetch_ptr;

  assign o_alloc_valid = grant_valid;
  assign o_alloc_entry = free_entry;
  assign o_alloc_queue = grant_queue;
  assign o_alloc_ring_idx = grant_tag.ring_idx;
  assign o_fetch_issue = grant;

  // Hold the read request until the DMA takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r <= '0;
      last_high_r <= QUEUE_W'(NUM_QUEUES - 1);
      last_low_r <= QUEUE_W'(NUM_QUEUES - 1);
    end else begin
      if (req_valid_r && i_desc_req_ready) begin
        req_valid_r <= 1'b0;
      end
      if (grant_valid) begin
        req_valid_r  <= 1'b1;
        req_r.addr   <= next_addr_r[grant_queue];
        req_r.bytes  <= XFER_LEN_W'(DESC_BYTES);
        req_r.job_id <= free_entry;
        if (high[grant_queue]) begin
          last_high_r <= grant_queue;
        end else begin
          last_low_r <= grant_queue;
        end
      end
    end
  end

  assign o_desc_req_valid = i_rst_n && req_valid_r;
  assign o_desc_req = req_r;

  // Remember which queue and entry each read belongs to
  hnl_sync_fifo #(
      .DEPTH(FETCH_MAX),
      .WIDTH(RETURN_W)
  ) u_return_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_valid),
      .o_ready(return_ready),
      .i_data (grant_tag),
      .o_valid(return_valid),
      .i_ready(desc_done),
      .o_data (return_tag)
  );

  // ---------------------------------------------------------------------------
  // Collect the two beats of a descriptor
  // ---------------------------------------------------------------------------

  assign o_desc_rdata_ready = i_rst_n;
  assign beat_take = i_desc_rdata_valid && o_desc_rdata_ready;
  assign desc_done = beat_take && i_desc_rdata.last;
  assign beat1 = i_desc_rdata.data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_second_r <= 1'b0;
      beat0_r <= '0;
      beat_error_r <= 1'b0;
    end else if (beat_take) begin
      if (i_desc_rdata.last) begin
        beat_second_r <= 1'b0;
        beat_error_r  <= 1'b0;
      end else begin
        beat_second_r <= 1'b1;
        beat0_r <= i_desc_rdata.data;
        beat_error_r <= i_desc_rdata.error;
      end
    end
  end

  // Unpack the descriptor
  always_comb begin
    logic [31:0] control;
    control = beat0_r[DESC_CONTROL*8+:32];
    parsed = '0;
    parsed.job_id = return_tag.entry;
    parsed.queue = return_tag.queue_id;
    parsed.ring_idx = return_tag.ring_idx;
    parsed.op = hnl_op_e'(control[DESC_OP_LSB+:DESC_OP_W]);
    parsed.profile = control[DESC_PROFILE_LSB+:PROFILE_IDX_W];
    parsed.flag_et = control[DESC_FLAG_ET_BIT];
    parsed.flag_harq_combine = control[DESC_FLAG_HARQ_COMBINE_BIT];
    parsed.flag_harq_store = control[DESC_FLAG_HARQ_STORE_BIT];
    parsed.flag_stream = control[DESC_FLAG_STREAM_BIT];
    parsed.channel = control[DESC_CHANNEL_LSB+:DESC_CHANNEL_W];
    parsed.chain_len = control[DESC_CHAIN_LSB+:CHAIN_W];
    parsed.tag = beat0_r[DESC_TAG*8+:32];
    parsed.in_addr = beat0_r[DESC_IN_ADDR*8+:AXI_ADDR_W];
    parsed.out_addr = beat0_r[DESC_OUT_ADDR*8+:AXI_ADDR_W];
    parsed.status_addr = beat0_r[DESC_STATUS_ADDR*8+:AXI_ADDR_W];
    parsed.harq_in_addr = beat1[(DESC_HARQ_IN_ADDR-BEAT_BYTES)*8+:AXI_ADDR_W];
    parsed.harq_out_addr = beat1[(DESC_HARQ_OUT_ADDR-BEAT_BYTES)*8+:AXI_ADDR_W];
    parsed.in_len = beat1[(DESC_IN_LEN-BEAT_BYTES)*8+:32];
    parsed.out_len = beat1[(DESC_OUT_LEN-BEAT_BYTES)*8+:32];
    parsed.status_len = beat1[(DESC_STATUS_LEN-BEAT_BYTES)*8+:32];
    parsed.harq_len = beat1[(DESC_HARQ_LEN-BEAT_BYTES)*8+:32];
  end

  // Decide what the descriptor becomes
  assign desc_failed = beat_error_r || i_desc_rdata.error;
  assign queue_stopped = i_view[return_tag.queue_id].aborting || i_view[return_tag.queue_id].halted
      || i_view[return_tag.queue_id].failed || i_view[return_tag.queue_id].desc_stop;
  assign bad_descriptor = !(parsed.op == OP_ENCODE || parsed.op == OP_DECODE)
      || (parsed.chain_len == '0) || (parsed.op == OP_ENCODE && parsed.flag_stream);

  always_comb begin
    o_ret_valid = desc_done;
    o_ret_entry = return_tag.entry;
    o_ret_op = desc_failed ? OP_NONE : parsed.op;
    o_ret_tag = desc_failed ? '0 : parsed.tag;
    o_ret_code = JOB_OK;
    o_desc_consumed = '0;
    o_desc_error = '0;
    o_cpl_take = '0;
    stage_push = '0;
    if (queue_stopped) begin
      o_ret_outcome = FETCH_DISCARD;
    end else if (desc_failed) begin
      o_ret_outcome = FETCH_COMPLETE;
      o_ret_code = JOB_DESC_ERROR;
      o_desc_consumed[return_tag.queue_id] = desc_done;
      o_cpl_take[return_tag.queue_id] = desc_done;
      o_desc_error[return_tag.queue_id] = desc_done;
    end else if (bad_descriptor) begin
      o_ret_outcome = FETCH_COMPLETE;
      o_ret_code = JOB_BAD_DESCRIPTOR;
      o_desc_consumed[return_tag.queue_id] = desc_done;
      o_cpl_take[return_tag.queue_id] = desc_done;
    end else begin
      o_ret_outcome = FETCH_STAGED;
      o_desc_consumed[return_tag.queue_id] = desc_done;
      o_cpl_take[return_tag.queue_id] = desc_done;
      stage_push[return_tag.queue_id] = desc_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Staging FIFOs and their reservations
  // ---------------------------------------------------------------------------

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_stage
    logic return_here;

    assign return_here = desc_done && (return_tag.queue_id == QUEUE_W'(q));

    hnl_sync_fifo #(
        .DEPTH(STAGE_DEPTH),
        .WIDTH(JOB_W)
    ) u_stage_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage_push[q]),
        .o_ready(stage_ready[q]),
        .i_data (parsed),
        .o_valid(o_stage_valid[q]),
        .i_ready(i_stage_pop[q]),
        .o_data (o_stage_job[q])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fetch_cnt_r[q]  <= '0;
        staged_cnt_r[q] <= '0;
      end else begin
        fetch_cnt_r[q] <= fetch_cnt_r[q] + FETCH_CNT_W'(grant[q]) - FETCH_CNT_W'(return_here);
        staged_cnt_r[q] <= staged_cnt_r[q] + STAGE_CNT_W'(stage_push[q])
            - STAGE_CNT_W'(i_stage_pop[q] && o_stage_valid[q]);
      end
    end
  end

  // A descriptor that returns takes the next record position of its queue.
  // Returns of one queue are two beats apart, so the registered next address
  // has caught up with the position taken by the one before.
  assign o_ret_pos  = i_view[return_tag.queue_id].cpl_alloc;
  assign o_ret_addr = i_view[return_tag.queue_id].cpl_next_addr[AXI_ADDR_W-1:CPL_ADDR_LSB];

  // Assertions
`ifndef SYNTHESIS
  logic unused_fields;
  assign unused_fields = ^{i_desc_rdata.bytes, beat0_r[255:232], beat0_r[191:168],
                           beat0_r[127:104], beat1[127:104], beat1[63:40]};

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req_valid && !i_desc_req_ready |=> o_desc_req_valid && $stable(
      o_desc_req
  ))
  else $error("%m: descriptor request dropped before it was taken");

  a_grant_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> (i_view[grant_queue].fetch_ptr != i_view[grant_queue].desc_tail))
  else $error("%m: fetch granted without posts");

  // The registered room is a cycle old, so check the grant on the present counts
  a_grant_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> entry_room[grant_queue])
  else $error("%m: queue %0d granted an entry that another queue's reserve needs", grant_queue);

  // Count the free entries against what all queues lack of their reserves
  int reserve_lack;

  always_comb begin
    reserve_lack = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      reserve_lack += int'(lack[q]);
    end
  end

  a_reserve_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(i_entry_free) >= reserve_lack)
  else
    $error(
        "%m: %0d free entries for reserves that lack %0d", $countones(i_entry_free), reserve_lack
    );

  a_grant_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |->
          RING_ROOM_W'(RING_IDX_W'(i_view[grant_queue].cpl_alloc - i_view[grant_queue].cpl_tail))
              + RING_ROOM_W'(fetch_cnt_r[grant_queue]) <= RING_ROOM_W'(i_view[grant_queue].cpl_mask)
          && RING_ROOM_W'(RING_IDX_W'(i_view[grant_queue].cpl_alloc - i_view[grant_queue].cpl_head))
              + RING_ROOM_W'(fetch_cnt_r[grant_queue]) < RING_ROOM_W'(CPL_FLAGS))
  else $error("%m: fetch granted without a record position in room");

  a_take_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_take != '0 |-> {o_ret_addr, CPL_ADDR_LSB'(0)} == i_view[return_tag.queue_id].cpl_base
          + (AXI_ADDR_W'(o_ret_pos & i_view[return_tag.queue_id].cpl_mask) << CPL_ADDR_LSB))
  else $error("%m: record position %0d given a stale address", o_ret_pos);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("%m: two queues granted a fetch");

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> return_valid)
  else $error("%m: descriptor data without a request");

  a_two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> (i_desc_rdata.last == beat_second_r))
  else $error("%m: a descriptor did not arrive as two beats");

  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> i_desc_rdata.bytes == BEAT_BYTE_W'(BEAT_BYTES))
  else $error("%m: descriptor beat with %0d bytes", i_desc_rdata.bytes);

  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stage_push & ~stage_ready) == '0)
  else $error("%m: staging FIFO overflow");

  a_allocated_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> i_entry_free[free_entry])
  else $error("%m: allocated an entry in use");

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    a_stage_reservation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(fetch_cnt_r[q]) + 32'(staged_cnt_r[q]) <= STAGE_DEPTH)
    else $error("%m: queue %0d holds more than its staging depth", q);
  end
`endif

endmodule
