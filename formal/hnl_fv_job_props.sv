// Job manager record properties for the proofs

module hnl_fv_job_props
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pick the jobs to follow
    input logic i_pick_first,
    input logic i_pick_second,

    // Fetch
    input logic                  i_alloc_valid,
    input logic [  JOB_ID_W-1:0] i_alloc_entry,
    input logic [   QUEUE_W-1:0] i_alloc_queue,
    input logic [RING_IDX_W-1:0] i_alloc_ring_idx,
    input logic                  i_ret_valid,
    input logic [RING_IDX_W-1:0] i_ret_pos,
    input logic [  JOB_ID_W-1:0] i_ret_entry,
    input hnl_fetch_outcome_e    i_ret_outcome,

    // Queue state and written flags
    input hnl_queue_view_t [NUM_QUEUES-1:0]                i_view,
    input logic            [NUM_QUEUES-1:0]                i_head_step,
    input logic            [NUM_QUEUES-1:0]                i_flags_clear,
    input logic            [NUM_QUEUES-1:0][CPL_FLAGS-1:0] i_written,
    input logic            [CPL_ENTRIES-1:0]               i_ent_drop,

    // Completion writer
    input logic                  i_free_valid,
    input logic [  JOB_ID_W-1:0] i_free_entry,
    input logic                  i_rsp_free_valid,
    input logic [  JOB_ID_W-1:0] i_rsp_free_entry,
    input logic                  i_rsp_error,
    input logic                  i_set_valid,
    input logic [   QUEUE_W-1:0] i_set_queue,
    input logic [RING_IDX_W-1:0] i_set_pos,
    input logic [  JOB_ID_W-1:0] i_cur_entry,
    input logic                  i_wreq_fire,
    input hnl_dma_wreq_t         i_wreq,
    input logic                  i_wdata_fire,
    input hnl_dma_wdata_t        i_wdata
);

  // A followed job holds its entry from its fetch until the entry is free,
  // taking its position when its descriptor returns, then waits for the head
  // to pass its position
  typedef struct packed {
    logic held;
    logic waiting;
    logic [JOB_ID_W-1:0] entry;
    logic [QUEUE_W-1:0] queue_id;
    logic [RING_IDX_W-1:0] ring_idx;
    logic [RING_IDX_W-1:0] pos;
    logic placed;
    logic written;
    logic shown_ok;
    logic excused;
  } follow_t;

  follow_t first_r;
  follow_t second_r;

  logic [RING_IDX_W-1:0] record_ring_idx;
  logic [QUEUE_W-1:0] record_queue;
  logic first_record;
  logic second_record;
  logic first_freed;
  logic second_freed;
  logic first_passed;
  logic second_passed;
  logic first_gone;
  logic second_gone;
  logic first_set;
  logic second_set;

  assign record_ring_idx = i_wdata.data[CPL_STATUS*8+CPL_STATUS_RING_IDX_LSB+:RING_IDX_W];
  assign record_queue = QUEUE_W'(i_wreq.job_id);

  function automatic logic entry_freed(logic [JOB_ID_W-1:0] entry);
    return (i_rsp_free_valid && i_rsp_free_entry == entry) || (i_free_valid && i_free_entry == entry);
  endfunction

  // A record may be left unwritten only when its fetch was discarded or it lies at or above a failed position
  function automatic logic may_drop(follow_t job);
    return (i_ret_valid && i_ret_entry == job.entry && i_ret_outcome == FETCH_DISCARD)
        || i_ent_drop[job.entry];
  endfunction

  function automatic logic tracked(follow_t job);
    return (job.held && job.placed) || job.waiting;
  endfunction

  function automatic logic placed_now(follow_t job);
    return job.held && i_ret_valid && i_ret_entry == job.entry && i_ret_outcome != FETCH_DISCARD;
  endfunction

  function automatic logic head_at(follow_t job);
    return i_view[job.queue_id].cpl_head == job.pos;
  endfunction

  function automatic logic set_at(follow_t job);
    return i_set_valid && i_set_queue == job.queue_id
        && i_set_pos[CPL_FLAG_W-1:0] == job.pos[CPL_FLAG_W-1:0];
  endfunction

  assign first_record = first_r.held && i_wdata_fire && i_cur_entry == first_r.entry;
  assign second_record = second_r.held && i_wdata_fire && i_cur_entry == second_r.entry;
  assign first_freed = first_r.held && entry_freed(first_r.entry);
  assign second_freed = second_r.held && entry_freed(second_r.entry);
  assign first_passed = tracked(first_r) && i_head_step[first_r.queue_id] && head_at(first_r);
  assign second_passed = tracked(second_r) && i_head_step[second_r.queue_id] && head_at(second_r);
  assign first_set = tracked(first_r) && set_at(first_r);
  assign second_set = tracked(second_r) && set_at(second_r);

  // Tracking ends when the head passes the position, when a restart after a
  // failed write drops it, or when the entry leaves without a record
  assign first_gone = first_passed || (tracked(first_r) && i_flags_clear[first_r.queue_id])
      || (first_freed && !first_r.written);
  assign second_gone = second_passed || (tracked(second_r) && i_flags_clear[second_r.queue_id])
      || (second_freed && !second_r.written);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r  <= '0;
      second_r <= '0;
    end else begin
      if (placed_now(first_r)) begin
        first_r.placed <= 1'b1;
        first_r.pos <= i_ret_pos;
      end
      if (first_record) begin
        first_r.written <= 1'b1;
      end
      if (first_r.held && may_drop(first_r)) begin
        first_r.excused <= 1'b1;
      end
      if (first_set) begin
        first_r.shown_ok <= 1'b1;
      end
      if (first_freed) begin
        first_r.held <= 1'b0;
        first_r.waiting <= first_r.written;
      end
      if (first_gone) begin
        first_r.held <= 1'b0;
        first_r.waiting <= 1'b0;
      end
      if (i_alloc_valid && i_pick_first && !first_r.held && !first_r.waiting && !second_r.held
          && !second_r.waiting) begin
        first_r <= '{held: 1'b1, entry: i_alloc_entry, queue_id: i_alloc_queue,
                     ring_idx: i_alloc_ring_idx, default: '0};
      end

      if (placed_now(second_r)) begin
        second_r.placed <= 1'b1;
        second_r.pos <= i_ret_pos;
      end
      if (second_record) begin
        second_r.written <= 1'b1;
      end
      if (second_r.held && may_drop(second_r)) begin
        second_r.excused <= 1'b1;
      end
      if (second_set) begin
        second_r.shown_ok <= 1'b1;
      end
      if (second_freed) begin
        second_r.held <= 1'b0;
        second_r.waiting <= second_r.written;
      end
      if (second_gone) begin
        second_r.held <= 1'b0;
        second_r.waiting <= 1'b0;
      end
      if (i_alloc_valid && i_pick_second && tracked(first_r) && !second_r.held
          && !second_r.waiting && i_alloc_queue == first_r.queue_id
          && i_alloc_entry != first_r.entry) begin
        second_r <= '{held: 1'b1, entry: i_alloc_entry, queue_id: i_alloc_queue,
                      ring_idx: i_alloc_ring_idx, default: '0};
      end
    end
  end

`ifdef HNL_FV_JOB_ONCE
  // A job's record is written once at most, for its own queue and ring index
  p_record_once :
  assert property (@(posedge i_clk) !i_rst_n || !(first_record && first_r.written));
  p_record_fields :
  assert property (@(posedge i_clk) !i_rst_n || !first_record
      || (record_ring_idx == first_r.ring_idx && record_queue == first_r.queue_id));

  // The write goes to the job's own position, inside the room software acknowledged
  p_record_position :
  assert property (@(posedge i_clk) !i_rst_n || !(first_r.held && i_wreq_fire
      && i_cur_entry == first_r.entry)
      || (i_wreq.addr == i_view[first_r.queue_id].cpl_base
          + (AXI_ADDR_W'(first_r.pos & i_view[first_r.queue_id].cpl_mask) << CPL_ADDR_LSB)
          && RING_ROOM_W'(RING_IDX_W'(first_r.pos - i_view[first_r.queue_id].cpl_tail))
             <= RING_ROOM_W'(i_view[first_r.queue_id].cpl_mask)));

  // A job leaves the table written and answered, or dropped by a discard or a failure
  p_record_not_lost :
  assert property (@(posedge i_clk) !i_rst_n || !first_freed
      || (first_r.written && i_rsp_free_valid && i_rsp_free_entry == first_r.entry)
      || (!first_r.written && (first_r.excused || may_drop(first_r))));

  // The written flag of the position is set once, by the job's own OKAY response
  p_flag_once :
  assert property (@(posedge i_clk) !i_rst_n || !first_set
      || (!first_r.shown_ok && i_rsp_free_valid && i_rsp_free_entry == first_r.entry
          && !i_rsp_error && first_r.held));

  // The head passes the position only after the OKAY response
  p_shown_after_okay :
  assert property (@(posedge i_clk) !i_rst_n || !first_passed || first_r.shown_ok);

  // The head moves on in the cycle after the flag at its position is set
  p_head_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(tracked(first_r) && head_at(first_r)
      && i_written[first_r.queue_id][first_r.pos[CPL_FLAG_W-1:0]]) || i_head_step[first_r.queue_id]);
`endif

`ifdef HNL_FV_JOB_ORDER
  // The head shows a later job of the queue only after the earlier one
  p_record_order :
  assert property (@(posedge i_clk) !i_rst_n || !second_passed || !tracked(first_r));
`endif

endmodule
