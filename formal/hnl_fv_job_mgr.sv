// Job manager proof harness

module hnl_fv_job_mgr
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter  int NUM_CORES_P = 1,
    parameter  int USED_QUEUES = 2,
    localparam int CORE_SLOTS  = NUM_CORES_P * NUM_SLOTS,
    localparam int UNITS       = CORE_SLOTS + 1
) (
    input logic i_clk,

    // Register bus and enable, every field free
    input logic         i_req_valid,
    input hnl_reg_req_t i_req,
    input logic         i_enable,

    // Descriptor reads
    input logic           i_desc_req_ready,
    input logic           i_desc_rdata_valid,
    input hnl_dma_rdata_t i_desc_rdata,

    // Completion writes
    input logic           i_cpl_wreq_ready,
    input logic           i_cpl_wdata_ready,
    input logic           i_cpl_wresp_valid,
    input hnl_dma_wresp_t i_cpl_wresp,

    // Units and cores
    input logic            [ CORE_SLOTS-1:0] i_slot_free,
    input logic            [ CORE_SLOTS-1:0] i_slot_retiring,
    input logic            [ CORE_SLOTS-1:0] i_done_valid,
    input hnl_job_result_t [ CORE_SLOTS-1:0] i_done_result,
    input logic                              i_enc_free,
    input logic                              i_enc_done_valid,
    input hnl_job_result_t                   i_enc_done_result,
    input logic            [NUM_CORES_P-1:0] i_core_awake,
    input logic            [NUM_CORES_P-1:0] i_core_waking,

    // Stream channels already taken, every bit free
    input logic [NUM_STREAM_CHANNELS-1:0] i_bound,

    // Pick the jobs to follow
    input logic i_pick_first,
    input logic i_pick_second
);

  localparam int COUNT_W = 4;
  localparam int CHANNEL_W = $clog2(NUM_STREAM_CHANNELS);

  logic rst_n;
  logic started_r = 1'b0;
  hnl_reg_req_t req;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  hnl_reg_rsp_t                                  rsp;
  logic                                          desc_req_valid;
  hnl_dma_req_t                                  desc_req;
  logic                                          desc_rdata_ready;
  logic                                          cpl_wreq_valid;
  hnl_dma_wreq_t                                 cpl_wreq;
  logic                                          cpl_wdata_valid;
  hnl_dma_wdata_t                                cpl_wdata;
  logic                                          bounds_wr_valid;
  logic            [      JOB_ID_W-1:0]          bounds_wr_job;
  hnl_wbuf_e                                     bounds_wr_buf;
  hnl_bounds_t                                   bounds_wr;
  logic            [    CORE_SLOTS-1:0]          dispatch_valid;
  hnl_job_t                                      dispatch_job;
  logic            [    CORE_SLOTS-1:0]          done_ready;
  hnl_stop_e       [    CORE_SLOTS-1:0]          slot_stop;
  hnl_stop_e       [    CORE_SLOTS-1:0]          slot_stop_next;
  logic                                          enc_dispatch_valid;
  logic                                          enc_done_ready;
  hnl_stop_e                                     enc_stop;
  logic            [   NUM_CORES_P-1:0]          wake;
  logic            [    NUM_QUEUES-1:0]          irq;
  logic                                          busy;
  logic                                          enc_busy;
  logic            [    CORE_SLOTS-1:0]          slot_busy;
  logic                                          bind_valid;
  logic            [     CHANNEL_W-1:0]          bind_channel;
  logic            [      JOB_ID_W-1:0]          bind_job;
  logic                                          release_valid;
  logic            [      JOB_ID_W-1:0]          release_job;
  logic            [   CPL_ENTRIES-1:0]          job_stop;

  // Keep the proof small: software reaches only the first queues
  always_comb begin
    req = i_req;
    req.addr[9:8] = i_req.addr[9:8] & 2'(USED_QUEUES - 1);
  end

  hnl_job_mgr #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_mgr (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_req_valid(i_req_valid),
      .i_req(req),
      .o_rsp(rsp),
      .i_enable(i_enable),
      .o_desc_req_valid(desc_req_valid),
      .o_desc_req(desc_req),
      .i_desc_req_ready(i_desc_req_ready),
      .i_desc_rdata_valid(i_desc_rdata_valid),
      .i_desc_rdata(i_desc_rdata),
      .o_desc_rdata_ready(desc_rdata_ready),
      .o_cpl_wreq_valid(cpl_wreq_valid),
      .o_cpl_wreq(cpl_wreq),
      .i_cpl_wreq_ready(i_cpl_wreq_ready),
      .o_cpl_wdata_valid(cpl_wdata_valid),
      .o_cpl_wdata(cpl_wdata),
      .i_cpl_wdata_ready(i_cpl_wdata_ready),
      .i_cpl_wresp_valid(i_cpl_wresp_valid),
      .i_cpl_wresp(i_cpl_wresp),
      .o_bounds_wr_valid(bounds_wr_valid),
      .o_bounds_wr_job(bounds_wr_job),
      .o_bounds_wr_buf(bounds_wr_buf),
      .o_bounds_wr(bounds_wr),
      .i_slot_free(i_slot_free),
      .i_slot_retiring(i_slot_retiring),
      .o_dispatch_valid(dispatch_valid),
      .o_dispatch_job(dispatch_job),
      .i_done_valid(i_done_valid),
      .i_done_result(i_done_result),
      .o_done_ready(done_ready),
      .o_slot_stop(slot_stop),
      .o_slot_stop_next(slot_stop_next),
      .i_enc_free(i_enc_free),
      .o_enc_dispatch_valid(enc_dispatch_valid),
      .i_enc_done_valid(i_enc_done_valid),
      .i_enc_done_result(i_enc_done_result),
      .o_enc_done_ready(enc_done_ready),
      .o_enc_stop(enc_stop),
      .o_bind_valid(bind_valid),
      .o_bind_channel(bind_channel),
      .o_bind_job(bind_job),
      .i_bound(i_bound),
      .o_release_valid(release_valid),
      .o_release_job(release_job),
      .o_job_stop(job_stop),
      .o_skip_valid(),
      .o_skip_channel(),
      .i_core_awake(i_core_awake),
      .i_core_waking(i_core_waking),
      .o_wake(wake),
      .o_irq(irq),
      .o_busy(busy),
      .o_enc_busy(enc_busy),
      .o_slot_busy(slot_busy)
  );

  // ---------------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] desc_open_r;
  logic beat_second_r;
  logic [COUNT_W-1:0] cpl_open_r;
  logic [UNITS-1:0] unit_run_r;
  logic [UNITS-1:0][JOB_ID_W-1:0] unit_job_r;
  logic [UNITS-1:0] unit_next_r;
  logic [UNITS-1:0][JOB_ID_W-1:0] unit_job_next_r;
  logic [UNITS-1:0] unit_dispatch;
  logic [UNITS-1:0] unit_done_valid;
  logic [UNITS-1:0] unit_done_fire;
  hnl_job_result_t [UNITS-1:0] unit_result;
  logic [UNITS-1:0] held_valid_r;
  logic desc_beat;

  assign desc_beat = i_desc_rdata_valid && desc_rdata_ready;
  assign unit_dispatch = {enc_dispatch_valid, dispatch_valid};
  assign unit_done_valid = {i_enc_done_valid, i_done_valid};
  assign unit_done_fire = unit_done_valid & {enc_done_ready, done_ready};

  always_comb begin
    unit_result[CORE_SLOTS-1:0] = i_done_result;
    unit_result[CORE_SLOTS] = i_enc_done_result;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      desc_open_r <= '0;
      beat_second_r <= 1'b0;
      cpl_open_r <= '0;
      unit_run_r <= '0;
      unit_job_r <= '0;
      unit_next_r <= '0;
      unit_job_next_r <= '0;
      held_valid_r <= '0;
    end else begin
      desc_open_r <= desc_open_r + COUNT_W'(desc_req_valid && i_desc_req_ready)
          - COUNT_W'(desc_beat && i_desc_rdata.last);
      if (desc_beat) begin
        beat_second_r <= !i_desc_rdata.last;
      end
      cpl_open_r <= cpl_open_r + COUNT_W'(cpl_wdata_valid && i_cpl_wdata_ready)
          - COUNT_W'(i_cpl_wresp_valid);
      // A slot holds up to two jobs and reports them done oldest first
      for (int u = 0; u < UNITS; u++) begin
        if (unit_done_fire[u]) begin
          if (unit_next_r[u]) begin
            unit_job_r[u]  <= unit_job_next_r[u];
            unit_next_r[u] <= 1'b0;
          end else begin
            unit_run_r[u] <= 1'b0;
          end
        end
        if (unit_dispatch[u]) begin
          if (unit_run_r[u] && !unit_done_fire[u]) begin
            unit_next_r[u] <= 1'b1;
            unit_job_next_r[u] <= dispatch_job.job_id;
          end else begin
            unit_run_r[u] <= 1'b1;
            unit_job_r[u] <= dispatch_job.job_id;
          end
        end
      end
      held_valid_r <= unit_done_valid & ~unit_done_fire;
    end
  end

  // The DMA returns each descriptor as two full beats, in request order, only for a request it took
  a_env_desc_taken :
  assume property (@(posedge i_clk) !rst_n || !i_desc_rdata_valid || desc_open_r != '0);
  a_env_desc_beats :
  assume property (@(posedge i_clk) !rst_n || !i_desc_rdata_valid
      || (i_desc_rdata.last == beat_second_r && i_desc_rdata.bytes == BEAT_BYTE_W'(BEAT_BYTES)));

  // Software sets no completion ring beyond half the ring index. This always
  // holds at the 16-bit index, and keeps the size register inside a narrower one.
  for (genvar q = 0; q < USED_QUEUES; q++) begin : g_env_ring
    a_env_ring_size :
    assume property (@(posedge i_clk) !rst_n || int'(u_mgr.view[q].cpl_size) < RING_IDX_W);
  end

  // The DMA answers a completion write only after it took the record
  a_env_cpl_taken :
  assume property (@(posedge i_clk) !rst_n || !i_cpl_wresp_valid || cpl_open_r != '0);

  // A unit reports done once for each job it was given, oldest first, and holds the report
  // until it is taken.
  // Only the job id of a held report is checked, because no property reads the rest.
  a_env_done_running :
  assume property (@(posedge i_clk) !rst_n || (unit_done_valid & ~unit_run_r) == '0);
  a_env_done_job :
  assume property (@(posedge i_clk) !rst_n || done_jobs_match());
  a_env_done_held :
  assume property (@(posedge i_clk) !rst_n || (held_valid_r & ~unit_done_valid) == '0);

  function automatic logic done_jobs_match();
    for (int u = 0; u < UNITS; u++) begin
      if (unit_done_valid[u] && unit_result[u].job_id != unit_job_r[u]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Follow two entries chosen by the solver, each from its allocation. No
  // reset and no initial value, so the choice is free and covers every entry.
  logic [1:0][JOB_ID_W-1:0] follow_entry;

  always_ff @(posedge i_clk) follow_entry <= follow_entry;

  hnl_fv_job_props u_props (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_pick_first(i_pick_first && u_mgr.alloc_entry == follow_entry[0]),
      .i_pick_second(i_pick_second && u_mgr.alloc_entry == follow_entry[1]),
      .i_alloc_valid(u_mgr.alloc_valid),
      .i_alloc_entry(u_mgr.alloc_entry),
      .i_alloc_queue(u_mgr.alloc_queue),
      .i_alloc_ring_idx(u_mgr.alloc_ring_idx),
      .i_ret_valid(u_mgr.ret_valid),
      .i_ret_pos(u_mgr.ret_pos),
      .i_ret_entry(u_mgr.ret_entry),
      .i_ret_outcome(u_mgr.ret_outcome),
      .i_view(u_mgr.view),
      .i_head_step(u_mgr.head_step),
      .i_flags_clear(u_mgr.flags_clear),
      .i_written(u_mgr.u_cpl_flags.written_r),
      .i_ent_drop(u_mgr.ent_drop_r),
      .i_free_valid(u_mgr.free_valid),
      .i_free_entry(u_mgr.free_entry),
      .i_rsp_free_valid(u_mgr.rsp_free_valid),
      .i_rsp_free_entry(u_mgr.rsp_free_entry),
      .i_rsp_error(i_cpl_wresp.error),
      .i_set_valid(u_mgr.set_valid),
      .i_set_queue(u_mgr.set_queue),
      .i_set_pos(u_mgr.set_pos),
      .i_cur_entry(u_mgr.u_cpl_writer.cur_entry_r),
      .i_wreq_fire(cpl_wreq_valid && i_cpl_wreq_ready),
      .i_wreq(cpl_wreq),
      .i_wdata_fire(cpl_wdata_valid && i_cpl_wdata_ready),
      .i_wdata(cpl_wdata)
  );

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  localparam int RETURN_PTR_W = $clog2(FETCH_MAX);
  localparam int STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int OUT_PTR_W = $clog2(CPL_WR_MAX);

  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [JOB_ID_W-1:0] entry;
    logic [RING_IDX_W-1:0] ring_idx;
  } fetch_tag_t;

  typedef struct packed {
    logic [QUEUE_W-1:0]    queue_id;
    logic [JOB_ID_W-1:0]   entry;
    logic [RING_IDX_W-1:0] pos;
  } out_tag_t;

  // View every FIFO that names entries as a list, oldest first
  fetch_tag_t [FETCH_MAX-1:0] return_list;
  logic [FETCH_MAX-1:0] return_held;
  logic [NUM_QUEUES-1:0][STAGE_DEPTH-1:0][JOB_ID_W-1:0] stage_list;
  logic [NUM_QUEUES-1:0][STAGE_DEPTH-1:0] stage_held;
  out_tag_t [CPL_WR_MAX-1:0] out_list;
  logic [CPL_WR_MAX-1:0] out_held;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_lists
    for (genvar k = 0; k < STAGE_DEPTH; k++) begin : g_stage
      hnl_job_t job;
      assign job = u_mgr.u_fetch.g_stage[q].u_stage_fifo.entries_r[
          u_mgr.u_fetch.g_stage[q].u_stage_fifo.rd_ptr_r + STAGE_PTR_W'(k)];
      assign stage_list[q][k] = job.job_id;
      assign stage_held[q][k] = k < int'(u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r);
    end
  end

  for (genvar k = 0; k < FETCH_MAX; k++) begin : g_return_list
    assign return_list[k] = u_mgr.u_fetch.u_return_fifo.entries_r[
        u_mgr.u_fetch.u_return_fifo.rd_ptr_r + RETURN_PTR_W'(k)];
    assign return_held[k] = k < int'(u_mgr.u_fetch.u_return_fifo.count_r);
  end

  for (genvar k = 0; k < CPL_WR_MAX; k++) begin : g_out_list
    assign out_list[k] = u_mgr.u_cpl_writer.u_outstanding.entries_r[
        u_mgr.u_cpl_writer.u_outstanding.rd_ptr_r + OUT_PTR_W'(k)];
    assign out_held[k] = k < int'(u_mgr.u_cpl_writer.u_outstanding.count_r);
  end

  function automatic logic writer_reading();
    return u_mgr.u_cpl_writer.state_r == CPLW_READ || u_mgr.u_cpl_writer.state_r == CPLW_REQ;
  endfunction

  // Distance between two ring indices, modulo the index width. A size cast
  // alone would take the difference at the wider width, which the RTL's room
  // checks do but which is no distance once the index wraps.
  function automatic logic [RING_ROOM_W-1:0] distance(logic [RING_IDX_W-1:0] to,
                                                      logic [RING_IDX_W-1:0] from);
    return RING_ROOM_W'(RING_IDX_W'(to - from));
  endfunction

  function automatic logic [RING_ROOM_W-1:0] ahead_of_head(int q, logic [RING_IDX_W-1:0] pos);
    return distance(pos, u_mgr.view[q].cpl_head);
  endfunction

  function automatic logic [RING_ROOM_W-1:0] fetched(int q);
    return distance(u_mgr.view[q].cpl_alloc, u_mgr.view[q].cpl_head);
  endfunction

  // Positions taken and reads in flight, each of which will take one
  function automatic logic [RING_ROOM_W-1:0] claimed(int q);
    return fetched(q) + RING_ROOM_W'(u_mgr.u_fetch.fetch_cnt_r[q]);
  endfunction

  function automatic logic [RING_ROOM_W-1:0] used(int q);
    return distance(u_mgr.view[q].cpl_alloc, u_mgr.view[q].cpl_tail)
        + RING_ROOM_W'(u_mgr.u_fetch.fetch_cnt_r[q]);
  endfunction

  function automatic logic fresh_address(int q);
    return u_mgr.view[q].cpl_next_addr == u_mgr.view[q].cpl_base
        + (AXI_ADDR_W'(u_mgr.view[q].cpl_alloc & u_mgr.view[q].cpl_mask) << CPL_ADDR_LSB);
  endfunction

  // An entry that holds a record position: one whose descriptor has returned
  // and was not discarded
  function automatic logic positioned(int e);
    return u_mgr.ent_state_r[e] != ENT_FREE && u_mgr.ent_state_r[e] != ENT_FETCH
        && !u_mgr.ent_discard_r[e];
  endfunction

  // FIFO pointers and counts agree, for the queues that software reaches
  for (genvar q = 0; q < USED_QUEUES; q++) begin : g_fifo_check
    a_inv_stage_fifo :
    assert property (@(posedge i_clk) !rst_n
        || (int'(u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r) <= STAGE_DEPTH
            && u_mgr.u_fetch.g_stage[q].u_stage_fifo.wr_ptr_r
               == STAGE_PTR_W'(u_mgr.u_fetch.g_stage[q].u_stage_fifo.rd_ptr_r
                               + u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r)));

    // No queue overfills its staging FIFO: the fetch grant reads its room
    // from a register, so the count may be at the limit while a request is
    // still held
    a_inv_stage_room :
    assert property (@(posedge i_clk) !rst_n
        || (int'(u_mgr.u_fetch.staged_cnt_r[q]) == int'(u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r)
            && int'(u_mgr.u_fetch.fetch_cnt_r[q]) == returns_of(q)
            && int'(u_mgr.u_fetch.fetch_cnt_r[q]) + int'(u_mgr.u_fetch.staged_cnt_r[q]) <= STAGE_DEPTH
            && (!u_mgr.u_fetch.room_r[q] || u_mgr.u_fetch.req_valid_r
                || int'(u_mgr.u_fetch.fetch_cnt_r[q]) + int'(u_mgr.u_fetch.staged_cnt_r[q])
                   < STAGE_DEPTH)));

    // Held entries and fetches are counted, and the positions claimed stay
    // inside the written flags; a registered room lets the next fetch claim one more
    a_inv_held :
    assert property (@(posedge i_clk) !rst_n
        || (int'(u_mgr.held_cnt_r[q]) == held_of(q) && fetching_of(q) == returns_of(q)));
    a_inv_window :
    assert property (@(posedge i_clk) !rst_n
        || (claimed(q) <= RING_ROOM_W'(CPL_FLAGS)
            && (!u_mgr.u_fetch.room_r[q] || u_mgr.u_fetch.req_valid_r
                || claimed(q) < RING_ROOM_W'(CPL_FLAGS))
            && (!u_mgr.view[q].failed
                || ahead_of_head(q, u_mgr.view[q].fail_pos) < fetched(q))));

    // A set flag lies between the head and the next position, and not at a
    // failed position; no entry left at its position is checked per entry
    a_inv_flags :
    assert property (@(posedge i_clk) !rst_n || flags_ok(q));

    // The ring mask is the one of the ring size, and the base is record aligned
    a_inv_ring :
    assert property (@(posedge i_clk) !rst_n
        || (u_mgr.view[q].cpl_mask
            == RING_IDX_W'((RING_ROOM_W'(1) << u_mgr.view[q].cpl_size) - 1'b1)
            && u_mgr.view[q].cpl_base[CPL_ADDR_LSB-1:0] == '0));

    // The next address is that of the next position whenever a descriptor of
    // the queue can return, and the registered room is that of the present
    // pointers whenever the queue can be granted a fetch
    a_inv_next_addr :
    assert property (@(posedge i_clk) !rst_n || fresh_address(q) || returns_of(q) == 0
        || !u_mgr.u_fetch.beat_second_r);
    a_inv_room :
    assert property (@(posedge i_clk) !rst_n || !u_mgr.u_fetch.room_r[q]
        || used(q) <= RING_ROOM_W'(u_mgr.view[q].cpl_mask)
        || u_mgr.u_fetch.req_valid_r || !u_mgr.view[q].enabled || u_mgr.view[q].bounds_pending);

    // The ring's used room and the reads in flight fit the largest ring, and
    // the queue's own ring while a read is in flight. The mask can change
    // only while the queue is idle, so with no read in flight.
    a_inv_used :
    assert property (@(posedge i_clk) !rst_n
        || (!u_mgr.view[q].cpl_mask[RING_IDX_W-1]
            && used(q) <= RING_ROOM_W'(1) << (RING_IDX_W - 1)
            && (u_mgr.u_fetch.fetch_cnt_r[q] == '0
                || used(q) <= RING_ROOM_W'(u_mgr.view[q].cpl_mask) + 1'b1)));

    // The tail lies at or behind the head, and the head at or behind the next position
    a_inv_tail :
    assert property (@(posedge i_clk) !rst_n
        || fetched(q) <= distance(u_mgr.view[q].cpl_alloc, u_mgr.view[q].cpl_tail));
  end

  // Software never reaches the other queues, so they stay disabled and empty
  for (genvar q = USED_QUEUES; q < NUM_QUEUES; q++) begin : g_unused_check
    a_inv_unused :
    assert property (@(posedge i_clk) !rst_n
        || (!u_mgr.view[q].enabled && !u_mgr.view[q].aborting && u_mgr.held_cnt_r[q] == '0
            && held_of(q) == 0 && u_mgr.u_fetch.fetch_cnt_r[q] == '0
            && u_mgr.u_fetch.staged_cnt_r[q] == '0
            && u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r == '0 && returns_of(q) == 0));
  end

  // Every entry with a position lies between its queue's head and next
  // position, inside the ring's room, with its own record address, and no
  // entry has every queue reached by software
  for (genvar e = 0; e < CPL_ENTRIES; e++) begin : g_entry_check
    a_inv_entry_queue :
    assert property (@(posedge i_clk) !rst_n || u_mgr.ent_state_r[e] == ENT_FREE
        || int'(u_mgr.ent_queue_r[e]) < USED_QUEUES);
    a_inv_entry_window :
    assert property (@(posedge i_clk) !rst_n || !positioned(e)
        || ahead_of_head(int'(u_mgr.ent_queue_r[e]), u_mgr.ent_pos_r[e])
           < fetched(int'(u_mgr.ent_queue_r[e])));
    a_inv_entry_room :
    assert property (@(posedge i_clk) !rst_n || !positioned(e)
        || (distance(u_mgr.ent_pos_r[e], u_mgr.view[u_mgr.ent_queue_r[e]].cpl_tail)
               <= RING_ROOM_W'(u_mgr.view[u_mgr.ent_queue_r[e]].cpl_mask)
            && ahead_of_head(int'(u_mgr.ent_queue_r[e]), u_mgr.ent_pos_r[e])
               <= distance(u_mgr.ent_pos_r[e], u_mgr.view[u_mgr.ent_queue_r[e]].cpl_tail)));
    // No two entries share a position; inside the window of written flags the low bits tell them apart
    for (genvar f = e + 1; f < CPL_ENTRIES; f++) begin : g_pair
      a_inv_distinct :
      assert property (@(posedge i_clk) !rst_n || !(positioned(e) && positioned(f))
          || u_mgr.ent_queue_r[e] != u_mgr.ent_queue_r[f]
          || u_mgr.ent_pos_r[e][CPL_FLAG_W-1:0] != u_mgr.ent_pos_r[f][CPL_FLAG_W-1:0]);
    end
    a_inv_entry_flag :
    assert property (@(posedge i_clk) !rst_n || !positioned(e)
        || !queue_flags(u_mgr.ent_queue_r[e])[u_mgr.ent_pos_r[e][CPL_FLAG_W-1:0]]);
    a_inv_entry_address :
    assert property (@(posedge i_clk) !rst_n || !positioned(e)
        || {u_mgr.ent_addr_r[e], CPL_ADDR_LSB'(0)} == u_mgr.view[u_mgr.ent_queue_r[e]].cpl_base
           + (AXI_ADDR_W'(u_mgr.ent_pos_r[e] & u_mgr.view[u_mgr.ent_queue_r[e]].cpl_mask)
              << CPL_ADDR_LSB));
  end

  // Every FIFO element names an entry in the matching state, of its queue,
  // and no entry twice; the writer's own entry is being written too
  for (genvar k = 0; k < CPL_WR_MAX; k++) begin : g_out_check
    a_inv_out_entry :
    assert property (@(posedge i_clk) !rst_n || !out_held[k]
        || (u_mgr.ent_state_r[out_list[k].entry] == ENT_WRITE
            && u_mgr.ent_queue_r[out_list[k].entry] == out_list[k].queue_id
            && u_mgr.ent_pos_r[out_list[k].entry] == out_list[k].pos
            && !u_mgr.ent_discard_r[out_list[k].entry]
            && !(writer_reading() && u_mgr.u_cpl_writer.cur_entry_r == out_list[k].entry)));
    for (genvar j = k + 1; j < CPL_WR_MAX; j++) begin : g_pair
      a_inv_out_distinct :
      assert property (@(posedge i_clk) !rst_n || !out_held[j]
          || out_list[k].entry != out_list[j].entry);
    end
  end

  for (genvar k = 0; k < FETCH_MAX; k++) begin : g_return_check
    a_inv_return_entry :
    assert property (@(posedge i_clk) !rst_n || !return_held[k]
        || (u_mgr.ent_state_r[return_list[k].entry] == ENT_FETCH
            && u_mgr.ent_queue_r[return_list[k].entry] == return_list[k].queue_id
            && int'(return_list[k].queue_id) < USED_QUEUES));
    for (genvar j = k + 1; j < FETCH_MAX; j++) begin : g_pair
      a_inv_return_distinct :
      assert property (@(posedge i_clk) !rst_n || !return_held[j]
          || return_list[k].entry != return_list[j].entry);
    end
  end

  for (genvar q = 0; q < USED_QUEUES; q++) begin : g_stage_check
    for (genvar k = 0; k < STAGE_DEPTH; k++) begin : g_element
      a_inv_stage_entry :
      assert property (@(posedge i_clk) !rst_n || !stage_held[q][k]
          || (u_mgr.ent_state_r[stage_list[q][k]] == ENT_STAGED
              && int'(u_mgr.ent_queue_r[stage_list[q][k]]) == q));
    end
    a_inv_stage_distinct :
    assert property (@(posedge i_clk) !rst_n || !stage_held[q][1]
        || stage_list[q][0] != stage_list[q][1]);
  end

  // Every entry holds a state of the list, and the units and the stored done
  // report name running entries
  a_inv_state_legal :
  assert property (@(posedge i_clk) !rst_n || states_legal());
  a_inv_units_running :
  assert property (@(posedge i_clk) !rst_n || units_running());

  function automatic logic states_legal();
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (u_mgr.ent_state_r[e] > ENT_WRITE) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Flags of the queues that software reaches, so the index stays small
  function automatic logic [CPL_FLAGS-1:0] queue_flags(logic [QUEUE_W-1:0] queue_id);
    return u_mgr.u_cpl_flags.written_r[queue_id[0]];
  endfunction

  function automatic logic units_running();
    logic [UNITS+CORE_SLOTS:0] held;
    logic [UNITS+CORE_SLOTS:0][JOB_ID_W-1:0] job;
    held = {u_mgr.done_store_r, u_mgr.unit_next_r, u_mgr.unit_busy_r};
    job = {u_mgr.done_job_r, u_mgr.unit_job_next_r, u_mgr.unit_job_r};
    for (int k = 0; k <= UNITS + CORE_SLOTS; k++) begin
      if (held[k] && u_mgr.ent_state_r[job[k]] != ENT_RUN) begin
        return 1'b0;
      end
      for (int j = k + 1; j <= UNITS + CORE_SLOTS; j++) begin
        if (held[k] && held[j] && job[k] == job[j]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_inv_writer_entry :
  assert property (@(posedge i_clk) !rst_n || !writer_reading()
      || (u_mgr.ent_state_r[u_mgr.u_cpl_writer.cur_entry_r] == ENT_WRITE
          && u_mgr.ent_queue_r[u_mgr.u_cpl_writer.cur_entry_r] == u_mgr.u_cpl_writer.cur_queue_r
          && u_mgr.ent_pos_r[u_mgr.u_cpl_writer.cur_entry_r] == u_mgr.u_cpl_writer.cur_pos_r
          && !u_mgr.ent_discard_r[u_mgr.u_cpl_writer.cur_entry_r]));

  a_inv_state_counts :
  assert property (@(posedge i_clk) !rst_n
      || (in_state(ENT_WRITE) == int'(u_mgr.u_cpl_writer.u_outstanding.count_r)
          + int'(writer_reading())
          && in_state(ENT_FETCH) == int'(u_mgr.u_fetch.u_return_fifo.count_r)));

  function automatic int in_state(hnl_entry_state_e state);
    int count;
    count = 0;
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (u_mgr.ent_state_r[e] == state) begin
        count++;
      end
    end
    return count;
  endfunction

  // A slot holds a next job only behind a first one
  a_inv_slot_next :
  assert property (@(posedge i_clk) !rst_n
      || (u_mgr.unit_next_r & ~u_mgr.unit_busy_r[CORE_SLOTS-1:0]) == '0);

  a_inv_return_fifo :
  assert property (@(posedge i_clk) !rst_n
      || (int'(u_mgr.u_fetch.u_return_fifo.count_r) <= FETCH_MAX
          && u_mgr.u_fetch.u_return_fifo.wr_ptr_r
             == RETURN_PTR_W'(u_mgr.u_fetch.u_return_fifo.rd_ptr_r
                              + u_mgr.u_fetch.u_return_fifo.count_r)));

  // Every fetch is a request still held or a read the DMA took, and both
  // sides agree on which descriptor beat comes next
  a_inv_desc :
  assert property (@(posedge i_clk) !rst_n
      || (int'(u_mgr.u_fetch.u_return_fifo.count_r)
          == int'(u_mgr.u_fetch.req_valid_r) + int'(desc_open_r)
          && beat_second_r == u_mgr.u_fetch.beat_second_r
          && (!beat_second_r || desc_open_r != '0)));

  // The writer counts a record from its issue to its response, and the
  // DMA has taken the data of every record it may answer
  a_inv_out_fifo :
  assert property (@(posedge i_clk) !rst_n
      || (int'(u_mgr.u_cpl_writer.out_total_r) <= CPL_WR_MAX
          && u_mgr.u_cpl_writer.u_outstanding.wr_ptr_r
             == OUT_PTR_W'(u_mgr.u_cpl_writer.u_outstanding.rd_ptr_r
                           + u_mgr.u_cpl_writer.u_outstanding.count_r)
          && int'(u_mgr.u_cpl_writer.out_total_r)
             == int'(u_mgr.u_cpl_writer.u_outstanding.count_r) + int'(writer_reading())
          && int'(u_mgr.u_cpl_writer.u_outstanding.count_r)
             == int'(cpl_open_r) + int'(u_mgr.u_cpl_writer.state_r == CPLW_DATA)));

  function automatic int returns_of(int q);
    int count;
    count = 0;
    for (int k = 0; k < FETCH_MAX; k++) begin
      if (return_held[k] && int'(return_list[k].queue_id) == q) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int fetching_of(int q);
    int count;
    count = 0;
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (u_mgr.ent_state_r[e] == ENT_FETCH && int'(u_mgr.ent_queue_r[e]) == q) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int held_of(int q);
    int count;
    count = 0;
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (u_mgr.ent_state_r[e] != ENT_FREE && int'(u_mgr.ent_queue_r[e]) == q) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic logic flags_ok(int q);
    for (int s = 0; s < CPL_FLAGS; s++) begin
      logic [RING_IDX_W-1:0] pos;
      pos = u_mgr.view[q].cpl_head + RING_IDX_W'((s - int'(u_mgr.view[q].cpl_head[CPL_FLAG_W-1:0]))
                                               & (CPL_FLAGS - 1));
      if (u_mgr.u_cpl_flags.written_r[q][s]) begin
        if (ahead_of_head(q, pos) >= fetched(q)) begin
          return 1'b0;
        end
        if (u_mgr.view[q].failed && pos == u_mgr.view[q].fail_pos) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Where each followed entry is, by its state, whether or not a job on it is followed
  for (genvar f = 0; f < 2; f++) begin : g_follow
    logic [JOB_ID_W-1:0] entry;
    logic [QUEUE_W-1:0] queue_id;
    hnl_entry_state_e state;
    int in_return;
    int in_stage;
    int in_units;
    int in_out;
    int out_pos;
    logic in_writer;

    assign entry = follow_entry[f];
    assign queue_id = u_mgr.ent_queue_r[entry];
    assign state = u_mgr.ent_state_r[entry];
    assign in_writer = u_mgr.u_cpl_writer.state_r != CPLW_IDLE
        && u_mgr.u_cpl_writer.cur_entry_r == entry;

    always_comb begin
      in_return = 0;
      for (int k = 0; k < FETCH_MAX; k++) begin
        if (return_held[k] && return_list[k].entry == entry) begin
          in_return += (return_list[k].queue_id == queue_id) ? 1 : 2;
        end
      end
      in_stage = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int k = 0; k < STAGE_DEPTH; k++) begin
          if (stage_held[q][k] && stage_list[q][k] == entry) begin
            in_stage += (q == int'(queue_id)) ? 1 : 2;
          end
        end
      end
      in_units = int'(u_mgr.done_store_r && u_mgr.done_job_r == entry);
      for (int u = 0; u < UNITS; u++) begin
        if (u_mgr.unit_busy_r[u] && u_mgr.unit_job_r[u] == entry) begin
          in_units++;
        end
      end
      for (int s = 0; s < CORE_SLOTS; s++) begin
        if (u_mgr.unit_next_r[s] && u_mgr.unit_job_next_r[s] == entry) begin
          in_units++;
        end
      end
      in_out = 0;
      out_pos = 0;
      for (int k = CPL_WR_MAX - 1; k >= 0; k--) begin
        if (out_held[k] && out_list[k].entry == entry) begin
          in_out += (out_list[k].queue_id == queue_id
                     && out_list[k].pos == u_mgr.ent_pos_r[entry]) ? 1 : 2;
          out_pos = k;
        end
      end
    end

    // Every structure that names the entry agrees with its state: fetched,
    // staged, running, then in the writer and among the writes waiting for
    // their response
    a_inv_fetching :
    assert property (@(posedge i_clk) !rst_n || in_return == int'(state == ENT_FETCH));
    a_inv_staged :
    assert property (@(posedge i_clk) !rst_n || in_stage == int'(state == ENT_STAGED));
    a_inv_running :
    assert property (@(posedge i_clk) !rst_n || in_units == int'(state == ENT_RUN));
    a_inv_writing :
    assert property (@(posedge i_clk) !rst_n
        || (int'(in_writer && u_mgr.u_cpl_writer.state_r != CPLW_DATA) + in_out
            == int'(state == ENT_WRITE)
            && (!(in_writer && u_mgr.u_cpl_writer.state_r == CPLW_DATA)
                || (in_out == 1 && out_pos == int'(u_mgr.u_cpl_writer.u_outstanding.count_r) - 1))));
    a_inv_discard :
    assert property (@(posedge i_clk) !rst_n || !u_mgr.ent_discard_r[entry]
        || state == ENT_DONE || state == ENT_FREE);

    // The record being built names the entry's queue, position and ring index
    a_inv_record :
    assert property (@(posedge i_clk) !rst_n || !in_writer
        || (u_mgr.u_cpl_writer.cur_queue_r == queue_id
            && u_mgr.u_cpl_writer.cur_pos_r == u_mgr.ent_pos_r[entry]
            && (u_mgr.u_cpl_writer.state_r == CPLW_READ
                || (u_mgr.u_cpl_writer.beat_r[CPL_STATUS*8+CPL_STATUS_RING_IDX_LSB+:RING_IDX_W]
                    == u_mgr.ent_ring_idx_r[entry]
                    && u_mgr.u_cpl_writer.cur_addr_r == {u_mgr.ent_addr_r[entry], CPL_ADDR_LSB'(0)}))));
  end

  // A followed job owns its entry until the entry is free, with its queue,
  // position and ring index, and its record counts as written once the
  // writer has sent the data. Once free it waits for the head with its flag
  // set, unless its answer was an error or came at or above a failed position.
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
  } follow_view_t;

  for (genvar f = 0; f < 2; f++) begin : g_followed
    follow_view_t job;

    if (f == 0) begin : g_first
      assign job = u_props.first_r;
    end else begin : g_second
      assign job = u_props.second_r;
    end

    a_inv_followed :
    assert property (@(posedge i_clk) !rst_n || !job.held
        || (job.entry == follow_entry[f] && g_follow[f].state != ENT_FREE && !job.waiting
            && u_mgr.ent_queue_r[job.entry] == job.queue_id
            && u_mgr.ent_ring_idx_r[job.entry] == job.ring_idx
            && job.placed == positioned(int'(job.entry))
            && (!job.placed || (u_mgr.ent_pos_r[job.entry] == job.pos
                && !u_mgr.u_cpl_flags.written_r[job.queue_id][job.pos[CPL_FLAG_W-1:0]]))
            && job.written == (g_follow[f].state == ENT_WRITE && !g_follow[f].in_writer)
            && !job.shown_ok
            && (!u_mgr.ent_discard_r[job.entry] || job.excused)));
    a_inv_waiting :
    assert property (@(posedge i_clk) !rst_n || !job.waiting
        || (!job.held && job.written && job.placed && int'(job.queue_id) < USED_QUEUES
            && job.entry == follow_entry[f]
            && ahead_of_head(int'(job.queue_id), job.pos) < fetched(int'(job.queue_id))
            && u_mgr.u_cpl_flags.written_r[job.queue_id][job.pos[CPL_FLAG_W-1:0]] == job.shown_ok
            && (job.shown_ok || u_mgr.view[job.queue_id].failed)));
    // No other entry holds the followed job's position
    a_inv_alone :
    assert property (@(posedge i_clk) !rst_n
        || !((job.held && job.placed) || job.waiting) || alone(job));
    a_inv_tracked_window :
    assert property (@(posedge i_clk) !rst_n || !job.held || !positioned(int'(job.entry))
        || ahead_of_head(int'(job.queue_id), job.pos) < fetched(int'(job.queue_id)));
  end

  function automatic logic fetching(follow_view_t job);
    return job.held && !job.placed && u_mgr.ent_state_r[job.entry] == ENT_FETCH;
  endfunction

  function automatic int return_slot(logic [JOB_ID_W-1:0] entry);
    for (int k = 0; k < FETCH_MAX; k++) begin
      if (return_held[k] && return_list[k].entry == entry) begin
        return k;
      end
    end
    return FETCH_MAX;
  endfunction

  function automatic logic alone(follow_view_t job);
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (positioned(e) && !(job.held && u_mgr.ent_queue_r[e] == job.queue_id
                             && JOB_ID_W'(e) == job.entry)
          && u_mgr.ent_queue_r[e] == job.queue_id && u_mgr.ent_pos_r[e] == job.pos) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The second job's descriptor returns after the first's, and it is placed
  // behind the first in their queue's positions. A first job whose fetch was
  // discarded takes no position, so the second can pass it.
  a_inv_fetch_order :
  assert property (@(posedge i_clk) !rst_n
      || !(fetching(u_props.first_r) && fetching(u_props.second_r))
      || return_slot(u_props.first_r.entry) < return_slot(u_props.second_r.entry));

  a_inv_order :
  assert property (@(posedge i_clk) !rst_n
      || !((u_props.second_r.held && u_props.second_r.placed) || u_props.second_r.waiting)
      || (!fetching(u_props.first_r)
          && (!((u_props.first_r.held && u_props.first_r.placed) || u_props.first_r.waiting)
              || (u_props.second_r.queue_id == u_props.first_r.queue_id
                  && follow_entry[1] != follow_entry[0]
                  && ahead_of_head(int'(u_props.first_r.queue_id), u_props.first_r.pos)
                     < ahead_of_head(int'(u_props.first_r.queue_id), u_props.second_r.pos)))));
  a_inv_second_held :
  assert property (@(posedge i_clk) !rst_n || !u_props.second_r.held
      || (u_props.second_r.queue_id == u_props.first_r.queue_id
          && follow_entry[1] != follow_entry[0]));

`ifdef HNL_FV_JOB_DROP
  // ---------------------------------------------------------------------------
  // Drop mark
  // ---------------------------------------------------------------------------

  // Keep the lowest failed position of each queue, as the write responses give it
  logic [NUM_QUEUES-1:0] failed_r;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] failed_pos_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_failed
    logic fail_here;

    assign fail_here = u_mgr.fail_valid && u_mgr.fail_queue == QUEUE_W'(q);

    always_ff @(posedge i_clk) begin
      if (!rst_n || u_mgr.flags_clear[q]) begin
        failed_r[q] <= 1'b0;
      end
      if (!rst_n) begin
        failed_pos_r[q] <= '0;
      end else if (fail_here && (!failed_r[q] || pos_before(
          u_mgr.fail_pos[POS_CMP_W-1:0], failed_pos_r[q][POS_CMP_W-1:0]))) begin
        failed_r[q] <= 1'b1;
        failed_pos_r[q] <= u_mgr.fail_pos;
      end
    end

    a_inv_failed :
    assert property (@(posedge i_clk) !rst_n
        || (failed_r[q] == u_mgr.view[q].failed
            && (!failed_r[q] || failed_pos_r[q] == u_mgr.view[q].fail_pos)));
  end

  // Every entry with a position at or above its queue's failed one carries the drop mark
  for (genvar e = 0; e < CPL_ENTRIES; e++) begin : g_drop_check
    a_inv_drop_mark :
    assert property (@(posedge i_clk) !rst_n || !positioned(e)
        || !failed_r[u_mgr.ent_queue_r[e]] || u_mgr.ent_drop_r[e]
        || pos_before(u_mgr.ent_pos_r[e][POS_CMP_W-1:0],
                      failed_pos_r[u_mgr.ent_queue_r[e]][POS_CMP_W-1:0]));
  end

  // From the cycle after a failed response, no job at or above the failed
  // position of its queue starts
  p_drop_not_started :
  assert property (@(posedge i_clk) !rst_n || !u_mgr.run_start || !failed_r[u_mgr.run_queue]
      || pos_before(u_mgr.ent_pos_r[u_mgr.seq_job_nxt_entry][POS_CMP_W-1:0],
                    failed_pos_r[u_mgr.run_queue][POS_CMP_W-1:0]));
`endif

`ifdef HNL_FV_JOB_COVER
  // ---------------------------------------------------------------------------
  // Failed write, drop and re-enable
  // ---------------------------------------------------------------------------

  logic fail_seen_r;
  logic drop_seen_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fail_seen_r <= 1'b0;
      drop_seen_r <= 1'b0;
    end else begin
      if (u_mgr.fail_valid) begin
        fail_seen_r <= 1'b1;
      end
      if (fail_seen_r && u_mgr.free_valid && u_mgr.ent_drop_r[u_mgr.free_entry]) begin
        drop_seen_r <= 1'b1;
      end
    end
  end

  c_failed_write :
  cover property (@(posedge i_clk) rst_n && u_mgr.fail_valid);
  c_dropped :
  cover property (@(posedge i_clk) rst_n && fail_seen_r && u_mgr.free_valid
      && u_mgr.ent_drop_r[u_mgr.free_entry]);
  c_enabled_again :
  cover property (@(posedge i_clk) rst_n && drop_seen_r && u_mgr.flags_clear != '0);
`endif

endmodule
