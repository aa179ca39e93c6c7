// Job manager proof harness

module hnl_fv_job_mgr
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter int USED_SLOTS  = 2,
    parameter int USED_QUEUES = 2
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
    input logic            [SLOT_UNITS-1:0] i_slot_free,
    input logic            [SLOT_UNITS-1:0] i_slot_retiring,
    input logic            [SLOT_UNITS-1:0] i_done_valid,
    input hnl_job_result_t [SLOT_UNITS-1:0] i_done_result,
    input logic                             i_enc_free,
    input logic                             i_enc_done_valid,
    input hnl_job_result_t                  i_enc_done_result,
    input logic            [ NUM_CORES-1:0] i_core_awake,
    input logic            [ NUM_CORES-1:0] i_core_waking,

    // Pick the jobs to follow
    input logic i_pick_first,
    input logic i_pick_second
);

  localparam int COUNT_W = 4;

  logic rst_n;
  logic started_r = 1'b0;
  hnl_reg_req_t req;
  logic [SLOT_UNITS-1:0] slot_free;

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
  logic            [    SLOT_UNITS-1:0]          dispatch_valid;
  hnl_job_t                                      dispatch_job;
  logic            [    SLOT_UNITS-1:0]          done_ready;
  hnl_stop_e       [    SLOT_UNITS-1:0]          slot_stop;
  hnl_stop_e       [    SLOT_UNITS-1:0]          slot_stop_next;
  logic                                          enc_dispatch_valid;
  logic                                          enc_done_ready;
  hnl_stop_e                                     enc_stop;
  logic            [     NUM_CORES-1:0]          wake;
  logic            [    NUM_QUEUES-1:0]          irq;
  logic                                          busy;
  logic                                          enc_busy;
  logic            [    SLOT_UNITS-1:0]          slot_busy;

  // Keep the proof small: software reaches only the first queues, and only the
  // first decoder slots ever report free, so the rest of the design folds away
  always_comb begin
    req = i_req;
    req.addr[9:8] = i_req.addr[9:8] & 2'(USED_QUEUES - 1);
    slot_free = i_slot_free & SLOT_UNITS'((1 << USED_SLOTS) - 1);
  end

  hnl_job_mgr u_mgr (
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
      .i_slot_free(slot_free),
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
  logic [NUM_UNITS-1:0] unit_run_r;
  logic [NUM_UNITS-1:0][JOB_ID_W-1:0] unit_job_r;
  logic [NUM_UNITS-1:0] unit_next_r;
  logic [NUM_UNITS-1:0][JOB_ID_W-1:0] unit_job_next_r;
  logic [NUM_UNITS-1:0] unit_dispatch;
  logic [NUM_UNITS-1:0] unit_done_valid;
  logic [NUM_UNITS-1:0] unit_done_fire;
  hnl_job_result_t [NUM_UNITS-1:0] unit_result;
  logic [NUM_UNITS-1:0] held_valid_r;
  logic desc_beat;

  assign desc_beat = i_desc_rdata_valid && desc_rdata_ready;
  assign unit_dispatch = {enc_dispatch_valid, dispatch_valid};
  assign unit_done_valid = {i_enc_done_valid, i_done_valid};
  assign unit_done_fire = unit_done_valid & {enc_done_ready, done_ready};

  always_comb begin
    unit_result[SLOT_UNITS-1:0] = i_done_result;
    unit_result[ENC_UNIT] = i_enc_done_result;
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
      for (int u = 0; u < NUM_UNITS; u++) begin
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
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (unit_done_valid[u] && unit_result[u].job_id != unit_job_r[u]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction


  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  hnl_fv_job_props u_props (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_pick_first(i_pick_first),
      .i_pick_second(i_pick_second),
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

endmodule
