// Job manager ordering properties for the proofs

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
    input logic [  JOB_ID_W-1:0] i_ret_entry,
    input hnl_fetch_outcome_e    i_ret_outcome,

    // Queue order and state
    input logic            [NUM_QUEUES-1:0][JOB_ID_W-1:0] i_head_entry,
    input hnl_queue_view_t [NUM_QUEUES-1:0]               i_view,

    // Completion writer
    input logic           [    NUM_QUEUES-1:0] i_pop_free,
    input logic                                i_rsp_free_valid,
    input logic           [      JOB_ID_W-1:0] i_rsp_free_entry,
    input logic           [      JOB_ID_W-1:0] i_cur_entry,
    input logic                                i_wdata_fire,
    input hnl_dma_wdata_t                      i_wdata,
    input hnl_dma_wreq_t                       i_wreq
);

  typedef struct packed {
    logic armed;
    logic [JOB_ID_W-1:0] entry;
    logic [QUEUE_W-1:0] queue_id;
    logic [RING_IDX_W-1:0] ring_idx;
    logic written;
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

  assign record_ring_idx = i_wdata.data[CPL_STATUS*8+CPL_STATUS_RING_IDX_LSB+:RING_IDX_W];
  assign record_queue = QUEUE_W'(i_wreq.job_id);

  // An entry leaves the table through a popped drop or a write response
  function automatic logic entry_freed(logic [JOB_ID_W-1:0] entry);
    logic freed;
    freed = i_rsp_free_valid && i_rsp_free_entry == entry;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_pop_free[q] && i_head_entry[q] == entry) begin
        freed = 1'b1;
      end
    end
    return freed;
  endfunction

  // A record may be left unwritten only when its fetch was discarded or its queue drops records
  function automatic logic may_drop(follow_t job);
    return (i_ret_valid && i_ret_entry == job.entry && i_ret_outcome == FETCH_DISCARD)
        || i_view[job.queue_id].dropping;
  endfunction

  assign first_record = first_r.armed && i_wdata_fire && i_cur_entry == first_r.entry;
  assign second_record = second_r.armed && i_wdata_fire && i_cur_entry == second_r.entry;
  assign first_freed = first_r.armed && entry_freed(first_r.entry);
  assign second_freed = second_r.armed && entry_freed(second_r.entry);

  // Follow a job from its fetch until its entry is free again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r  <= '0;
      second_r <= '0;
    end else begin
      if (first_record) begin
        first_r.written <= 1'b1;
      end
      if (first_r.armed && may_drop(first_r)) begin
        first_r.excused <= 1'b1;
      end
      if (first_freed) begin
        first_r.armed <= 1'b0;
      end
      if (i_alloc_valid && i_pick_first && !first_r.armed && !second_r.armed) begin
        first_r <= '{armed: 1'b1, entry: i_alloc_entry, queue_id: i_alloc_queue,
                     ring_idx: i_alloc_ring_idx, default: '0};
      end

      if (second_record) begin
        second_r.written <= 1'b1;
      end
      if (second_freed) begin
        second_r.armed <= 1'b0;
      end
      if (i_alloc_valid && i_pick_second && first_r.armed && !second_r.armed
          && i_alloc_queue == first_r.queue_id) begin
        second_r <= '{armed: 1'b1, entry: i_alloc_entry, queue_id: i_alloc_queue,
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

  // A job leaves the table written and answered, or dropped by a discard or a halt
  p_record_not_lost :
  assert property (@(posedge i_clk) !i_rst_n || !first_freed
      || (first_r.written && i_rsp_free_valid && i_rsp_free_entry == first_r.entry)
      || (!first_r.written && (first_r.excused || may_drop(first_r))));
`endif

`ifdef HNL_FV_JOB_ORDER
  // A later job of the same queue is never written ahead of an earlier one still held
  p_record_order :
  assert property (@(posedge i_clk) !i_rst_n || !second_record || !first_r.armed
      || first_r.written);
`endif

endmodule
