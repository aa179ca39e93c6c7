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

    // Pick the jobs to follow
    input logic i_pick_first,
    input logic i_pick_second
);

  localparam int COUNT_W = 4;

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
      .i_ret_entry(u_mgr.ret_entry),
      .i_ret_outcome(u_mgr.ret_outcome),
      .i_head_entry(u_mgr.order_head_entry),
      .i_view(u_mgr.view),
      .i_pop_free(u_mgr.pop_free),
      .i_rsp_free_valid(u_mgr.rsp_free_valid),
      .i_rsp_free_entry(u_mgr.rsp_free_entry),
      .i_cur_entry(u_mgr.u_cpl_writer.cur_entry_r),
      .i_wdata_fire(cpl_wdata_valid && i_cpl_wdata_ready),
      .i_wdata(cpl_wdata),
      .i_wreq(cpl_wreq)
  );

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  localparam int ORDER_PTR_W = $clog2(CPL_QUEUE_CAP);
  localparam int RETURN_PTR_W = $clog2(FETCH_MAX);
  localparam int STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int OUT_PTR_W = $clog2(CPL_WR_MAX);

  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [JOB_ID_W-1:0] entry;
    logic [RING_IDX_W-1:0] ring_idx;
  } fetch_tag_t;

  typedef struct packed {
    logic [QUEUE_W-1:0]  queue_id;
    logic [JOB_ID_W-1:0] entry;
  } out_tag_t;

  // View every FIFO that names entries as a list, oldest first
  logic [NUM_QUEUES-1:0][CPL_QUEUE_CAP-1:0][JOB_ID_W-1:0] order_list;
  logic [NUM_QUEUES-1:0][CPL_QUEUE_CAP-1:0] order_held;
  fetch_tag_t [FETCH_MAX-1:0] return_list;
  logic [FETCH_MAX-1:0] return_held;
  logic [NUM_QUEUES-1:0][STAGE_DEPTH-1:0][JOB_ID_W-1:0] stage_list;
  logic [NUM_QUEUES-1:0][STAGE_DEPTH-1:0] stage_held;
  out_tag_t [CPL_WR_MAX-1:0] out_list;
  logic [CPL_WR_MAX-1:0] out_held;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_lists
    for (genvar k = 0; k < CPL_QUEUE_CAP; k++) begin : g_order
      assign order_list[q][k] = u_mgr.g_order[q].u_order_fifo.entries_r[
          next_index(u_mgr.g_order[q].u_order_fifo.rd_ptr_r, k)];
      assign order_held[q][k] = k < int'(u_mgr.g_order[q].u_order_fifo.count_r);
    end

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

  // The order FIFOs are not a power of two deep
  function automatic logic [ORDER_PTR_W-1:0] next_index(logic [ORDER_PTR_W-1:0] ptr, int k);
    logic [ORDER_PTR_W:0] sum;
    sum = (ORDER_PTR_W + 1)'(ptr) + (ORDER_PTR_W + 1)'(k);
    return ORDER_PTR_W'((sum >= (ORDER_PTR_W + 1)'(CPL_QUEUE_CAP))
                        ? sum - (ORDER_PTR_W + 1)'(CPL_QUEUE_CAP) : sum);
  endfunction

  // FIFO pointers and counts agree
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_fifo_check
    a_inv_order_fifo :
    assert property (@(posedge i_clk) !rst_n
        || (int'(u_mgr.g_order[q].u_order_fifo.count_r) <= CPL_QUEUE_CAP
            && int'(u_mgr.g_order[q].u_order_fifo.rd_ptr_r) < CPL_QUEUE_CAP
            && u_mgr.g_order[q].u_order_fifo.wr_ptr_r
               == next_index(u_mgr.g_order[q].u_order_fifo.rd_ptr_r,
                             int'(u_mgr.g_order[q].u_order_fifo.count_r))));
    // The order FIFO's head and flags are registers that follow its count
    a_inv_order_head :
    assert property (@(posedge i_clk) !rst_n
        || (u_mgr.g_order[q].u_order_fifo.g_head.valid_r
            == (u_mgr.g_order[q].u_order_fifo.count_r != '0)
            && u_mgr.g_order[q].u_order_fifo.g_head.ready_r
               == (int'(u_mgr.g_order[q].u_order_fifo.count_r) != CPL_QUEUE_CAP)
            && (!u_mgr.g_order[q].u_order_fifo.g_head.valid_r
                || u_mgr.g_order[q].u_order_fifo.g_head.head_r
                   == order_list[q][0])));
    a_inv_stage_fifo :
    assert property (@(posedge i_clk) !rst_n
        || (int'(u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r) <= STAGE_DEPTH
            && u_mgr.u_fetch.g_stage[q].u_stage_fifo.wr_ptr_r
               == STAGE_PTR_W'(u_mgr.u_fetch.g_stage[q].u_stage_fifo.rd_ptr_r
                               + u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r)));

    // No queue overfills its order or staging FIFO: the fetch grant reads
    // its room from a register, so the count may be at the limit while a
    // request is still held
    a_inv_order_room :
    assert property (@(posedge i_clk) !rst_n
        || (u_mgr.pending_cnt_r[q] == PENDING_W'(u_mgr.g_order[q].u_order_fifo.count_r)
            && int'(u_mgr.held_cnt[q]) <= CPL_QUEUE_CAP
            && (!u_mgr.u_fetch.room_r[q] || u_mgr.u_fetch.req_valid_r
                || int'(u_mgr.held_cnt[q]) < CPL_QUEUE_CAP)));
    a_inv_out_count :
    assert property (@(posedge i_clk) !rst_n
        || int'(u_mgr.u_cpl_writer.out_cnt_r[q]) == writes_of(q)
           + int'(writer_reading() && u_mgr.u_cpl_writer.cur_queue_r == QUEUE_W'(q)));

    a_inv_stage_room :
    assert property (@(posedge i_clk) !rst_n
        || (int'(u_mgr.u_fetch.staged_cnt_r[q]) == int'(u_mgr.u_fetch.g_stage[q].u_stage_fifo.count_r)
            && int'(u_mgr.u_fetch.fetch_cnt_r[q]) == returns_of(q)
            && int'(u_mgr.u_fetch.fetch_cnt_r[q]) + int'(u_mgr.u_fetch.staged_cnt_r[q]) <= STAGE_DEPTH
            && (!u_mgr.u_fetch.room_r[q] || u_mgr.u_fetch.req_valid_r
                || int'(u_mgr.u_fetch.fetch_cnt_r[q]) + int'(u_mgr.u_fetch.staged_cnt_r[q])
                   < STAGE_DEPTH)));
  end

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

  function automatic logic writer_reading();
    return u_mgr.u_cpl_writer.state_r == CPLW_READ || u_mgr.u_cpl_writer.state_r == CPLW_REQ;
  endfunction

  function automatic int writes_of(int q);
    int count;
    count = 0;
    for (int k = 0; k < CPL_WR_MAX; k++) begin
      if (out_held[k] && int'(out_list[k].queue_id) == q) begin
        count++;
      end
    end
    return count;
  endfunction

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

  // Where each followed entry is, by its state, whether or not a job on it is followed
  for (genvar f = 0; f < 2; f++) begin : g_follow
    logic armed;
    logic [JOB_ID_W-1:0] entry;
    logic [QUEUE_W-1:0] queue_id;
    logic [RING_IDX_W-1:0] ring_idx;
    logic written;
    hnl_entry_state_e state;
    int in_return;
    int in_stage;
    int in_order;
    int in_units;
    int in_out;
    int order_pos;
    int out_pos;
    logic in_writer;

    if (f == 0) begin : g_first
      assign armed = u_props.first_r.armed;
      assign written = u_props.first_r.written;
      assign ring_idx = u_props.first_r.ring_idx;
    end else begin : g_second
      assign armed = u_props.second_r.armed;
      assign written = u_props.second_r.written;
      assign ring_idx = u_props.second_r.ring_idx;
    end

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
      in_order = 0;
      order_pos = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int k = 0; k < STAGE_DEPTH; k++) begin
          if (stage_held[q][k] && stage_list[q][k] == entry) begin
            in_stage += (q == int'(queue_id)) ? 1 : 2;
          end
        end
        for (int k = CPL_QUEUE_CAP - 1; k >= 0; k--) begin
          if (order_held[q][k] && order_list[q][k] == entry) begin
            in_order += (q == int'(queue_id)) ? 1 : 2;
            order_pos = k;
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
          in_out++;
          out_pos = k;
        end
      end
    end

    // Every structure that names the entry agrees with its state: fetched,
    // staged, running, in its queue's order until it is issued, then in the
    // writer and among the writes waiting for their response
    a_inv_fetching :
    assert property (@(posedge i_clk) !rst_n || in_return == int'(state == ENT_FETCH));
    a_inv_staged :
    assert property (@(posedge i_clk) !rst_n || in_stage == int'(state == ENT_STAGED));
    a_inv_running :
    assert property (@(posedge i_clk) !rst_n || in_units == int'(state == ENT_RUN));
    a_inv_ordered :
    assert property (@(posedge i_clk) !rst_n
        || in_order == int'(state != ENT_FREE && state != ENT_WRITE));
    a_inv_writing :
    assert property (@(posedge i_clk) !rst_n
        || (int'(in_writer && u_mgr.u_cpl_writer.state_r != CPLW_DATA) + in_out
            == int'(state == ENT_WRITE)
            && (!(in_writer && u_mgr.u_cpl_writer.state_r == CPLW_DATA)
                || (in_out == 1 && out_pos == int'(u_mgr.u_cpl_writer.u_outstanding.count_r) - 1))));
    a_inv_discard :
    assert property (@(posedge i_clk) !rst_n || !u_mgr.ent_discard_r[entry]
        || state == ENT_DONE || state == ENT_FREE);

    // The record being built names the entry's queue and ring index
    a_inv_record :
    assert property (@(posedge i_clk) !rst_n || !in_writer
        || (u_mgr.u_cpl_writer.cur_queue_r == queue_id
            && (u_mgr.u_cpl_writer.state_r == CPLW_READ
                || u_mgr.u_cpl_writer.beat_r[CPL_STATUS*8+CPL_STATUS_RING_IDX_LSB+:RING_IDX_W]
                   == u_mgr.ent_ring_idx_r[entry])));

    // A followed job owns its entry until the entry is free, and its record
    // counts as written once the writer has sent the data
    a_inv_followed :
    assert property (@(posedge i_clk) !rst_n || !armed
        || (state != ENT_FREE && u_mgr.ent_ring_idx_r[entry] == ring_idx
            && written == (state == ENT_WRITE && !in_writer)));
  end

  // The followed jobs are the ones on the followed entries, and a discarded
  // fetch of the first is excused from its record
  a_inv_first :
  assert property (@(posedge i_clk) !rst_n || !u_props.first_r.armed
      || (u_props.first_r.entry == follow_entry[0]
          && u_props.first_r.queue_id == g_follow[0].queue_id
          && (!u_mgr.ent_discard_r[follow_entry[0]] || u_props.first_r.excused)));
  a_inv_second :
  assert property (@(posedge i_clk) !rst_n || !u_props.second_r.armed
      || (u_props.second_r.entry == follow_entry[1]
          && u_props.second_r.queue_id == g_follow[1].queue_id));

  // The second job is behind the first in their queue's order
  a_inv_order :
  assert property (@(posedge i_clk) !rst_n || !(u_props.first_r.armed && u_props.second_r.armed)
      || (u_props.second_r.queue_id == u_props.first_r.queue_id
          && follow_entry[1] != follow_entry[0]
          && (g_follow[0].in_order == 0
              || (g_follow[1].in_order == 1 && g_follow[0].order_pos < g_follow[1].order_pos))));

  function automatic logic return_queue_ok(logic [JOB_ID_W-1:0] entry, logic [QUEUE_W-1:0] queue_id);
    for (int k = 0; k < FETCH_MAX; k++) begin
      if (return_held[k] && return_list[k].entry == entry && return_list[k].queue_id != queue_id) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endmodule
