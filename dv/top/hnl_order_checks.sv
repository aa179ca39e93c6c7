// Job and DMA ordering checks

// Job manager: each record written once at its own position, shown only after
// its OKAY response, and the head and the writer within their bounds
module hnl_order_job_checks
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter int BOUND = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_alloc_valid,
    input logic [  JOB_ID_W-1:0] i_alloc_entry,
    input logic [   QUEUE_W-1:0] i_alloc_queue,
    input logic [RING_IDX_W-1:0] i_alloc_ring_idx,
    input logic                  i_ret_valid,
    input logic [RING_IDX_W-1:0] i_ret_pos,
    input logic [  JOB_ID_W-1:0] i_ret_entry,
    input hnl_fetch_outcome_e    i_ret_outcome,

    input hnl_entry_state_e [CPL_ENTRIES-1:0] i_ent_state,
    input logic             [CPL_ENTRIES-1:0] i_ent_discard,
    input logic             [CPL_ENTRIES-1:0] i_ent_drop,
    input hnl_queue_view_t  [ NUM_QUEUES-1:0] i_view,
    input logic             [ NUM_QUEUES-1:0] i_head_step,
    input logic             [ NUM_QUEUES-1:0] i_flags_clear,

    input logic                    i_issue_valid,
    input logic                    i_free_valid,
    input logic [    JOB_ID_W-1:0] i_free_entry,
    input logic                    i_rsp_free_valid,
    input logic [    JOB_ID_W-1:0] i_rsp_free_entry,
    input logic                    i_rsp_error,
    input logic [    JOB_ID_W-1:0] i_cur_entry,
    input logic                    i_writer_idle,
    input logic [CPL_WR_CNT_W-1:0] i_out_total,

    input logic           i_wreq_valid,
    input logic           i_wreq_ready,
    input hnl_dma_wreq_t  i_wreq,
    input logic           i_wdata_valid,
    input logic           i_wdata_ready,
    input hnl_dma_wdata_t i_wdata
);

  logic [CPL_ENTRIES-1:0] live_r;
  logic [CPL_ENTRIES-1:0] written_r;
  logic [CPL_ENTRIES-1:0] excused_r;
  logic [CPL_ENTRIES-1:0][QUEUE_W-1:0] queue_r;
  logic [CPL_ENTRIES-1:0][RING_IDX_W-1:0] ring_r;
  logic [CPL_ENTRIES-1:0][RING_IDX_W-1:0] pos_r;
  logic [NUM_QUEUES-1:0][CPL_FLAGS-1:0] answered_r;
  logic [NUM_QUEUES-1:0] fail_seen_r;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] fail_pos_r;
  logic [7:0] wait_r;

  logic record_fire;
  logic request_fire;
  logic [RING_IDX_W-1:0] record_ring_idx;
  logic [CPL_ENTRIES-1:0] freed;
  logic [CPL_ENTRIES-1:0] may_drop;
  logic [QUEUE_W-1:0] answer_queue;
  logic [RING_IDX_W-1:0] answer_pos;
  logic answer_shown;
  logic writable;
  int records_seen;
  int positions_shown;

  assign record_fire = i_wdata_valid && i_wdata_ready;
  assign request_fire = i_wreq_valid && i_wreq_ready;
  assign record_ring_idx = i_wdata.data[CPL_STATUS*8+CPL_STATUS_RING_IDX_LSB+:RING_IDX_W];
  assign answer_queue = queue_r[i_rsp_free_entry];
  assign answer_pos = pos_r[i_rsp_free_entry];

  // An answer shows its record unless it failed or lies at or above a failed position
  assign answer_shown = i_rsp_free_valid && !i_rsp_error
      && !(fail_seen_r[answer_queue]
           && ((answer_pos - fail_pos_r[answer_queue]) & 16'h8000) == '0);

  // Find entries leaving the table and entries whose record may be dropped
  always_comb begin
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      freed[e] = (i_rsp_free_valid && i_rsp_free_entry == JOB_ID_W'(e))
          || (i_free_valid && i_free_entry == JOB_ID_W'(e));
      may_drop[e] = (i_ret_valid && i_ret_entry == JOB_ID_W'(e) && i_ret_outcome == FETCH_DISCARD)
          || i_ent_drop[e];
    end
  end

  // Track every entry from its fetch until it is free, and every answered position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      written_r <= '0;
      excused_r <= '0;
      queue_r <= '0;
      ring_r <= '0;
      pos_r <= '0;
      answered_r <= '0;
      fail_seen_r <= '0;
      fail_pos_r <= '0;
      records_seen <= 0;
      positions_shown <= 0;
    end else begin
      records_seen <= records_seen + int'(record_fire);
      for (int e = 0; e < CPL_ENTRIES; e++) begin
        if (live_r[e] && may_drop[e]) begin
          excused_r[e] <= 1'b1;
        end
        if (freed[e]) begin
          live_r[e] <= 1'b0;
        end
      end
      if (record_fire) begin
        written_r[i_cur_entry] <= 1'b1;
      end
      if (i_alloc_valid) begin
        live_r[i_alloc_entry] <= 1'b1;
        written_r[i_alloc_entry] <= 1'b0;
        excused_r[i_alloc_entry] <= 1'b0;
        queue_r[i_alloc_entry] <= i_alloc_queue;
        ring_r[i_alloc_entry] <= i_alloc_ring_idx;
      end
      if (i_ret_valid && i_ret_outcome != FETCH_DISCARD) begin
        pos_r[i_ret_entry] <= i_ret_pos;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_head_step[q]) begin
          answered_r[q][i_view[q].cpl_head[CPL_FLAG_W-1:0]] <= 1'b0;
          positions_shown <= positions_shown + 1;
        end
        if (i_flags_clear[q]) begin
          answered_r[q] <= '0;
          fail_seen_r[q] <= 1'b0;
        end
      end
      if (answer_shown) begin
        answered_r[answer_queue][answer_pos[CPL_FLAG_W-1:0]] <= 1'b1;
      end
      if (i_rsp_free_valid && i_rsp_error && (!fail_seen_r[answer_queue]
          || ((answer_pos - fail_pos_r[answer_queue]) & 16'h8000) != '0)) begin
        fail_seen_r[answer_queue] <= 1'b1;
        fail_pos_r[answer_queue] <= answer_pos;
      end
    end
  end

  // Count the cycles in which an ended job waits while the writer could take it
  always_comb begin
    writable = 1'b0;
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (i_ent_state[e] == ENT_DONE && !i_ent_discard[e] && !i_ent_drop[e]) begin
        writable = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (!(writable && i_writer_idle && int'(i_out_total) < CPL_WR_MAX) || i_issue_valid) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // Report what was followed
  final $display("%m: %0d completion records checked, %0d positions shown", records_seen,
                 positions_shown);

  // Assertions
  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_fire |-> live_r[i_cur_entry] && !written_r[i_cur_entry])
  else $error("%m: record of entry %0d written twice or for no job", i_cur_entry);

  a_record_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_fire |-> record_ring_idx == ring_r[i_cur_entry]
                      && QUEUE_W'(i_wreq.job_id) == queue_r[i_cur_entry])
  else $error("%m: record of entry %0d names ring index %0d of queue %0d", i_cur_entry,
              record_ring_idx, i_wreq.job_id);

  a_record_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_fire |-> i_wreq.addr == i_view[queue_r[i_cur_entry]].cpl_base
          + (AXI_ADDR_W'(pos_r[i_cur_entry] & i_view[queue_r[i_cur_entry]].cpl_mask) << 5)
          && RING_ROOM_W'(pos_r[i_cur_entry] - i_view[queue_r[i_cur_entry]].cpl_tail)
             <= RING_ROOM_W'(i_view[queue_r[i_cur_entry]].cpl_mask))
  else $error("%m: record of position %0d sent to 0x%0h", pos_r[i_cur_entry], i_wreq.addr);

  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_alloc_valid, i_ret_valid, i_rsp_free_valid, i_free_valid, i_head_step,
                   record_fire})
      && (!record_fire || !$isunknown({i_cur_entry, record_ring_idx, i_wreq.job_id})))
  else $error("%m: unknown handshake or record field");

  a_writer_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r) <= BOUND)
  else $error("%m: an ended job waited %0d cycles for an idle writer", wait_r);

  for (genvar e = 0; e < CPL_ENTRIES; e++) begin : g_entry_check
    a_record_not_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[e] && freed[e] |->
            (written_r[e] && i_rsp_free_valid && i_rsp_free_entry == JOB_ID_W'(e))
            || (!written_r[e] && (excused_r[e] || may_drop[e])))
    else $error("%m: entry %0d left the table without its record", e);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    logic [CPL_FLAG_W-1:0] head_slot;
    assign head_slot = i_view[q].cpl_head[CPL_FLAG_W-1:0];

    a_shown_after_okay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_head_step[q] |-> answered_r[q][head_slot])
    else $error("%m: queue %0d head passed position %0d before its OKAY response", q,
                i_view[q].cpl_head);

    a_answer_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        answer_shown && answer_queue == QUEUE_W'(q) |-> !answered_r[q][answer_pos[CPL_FLAG_W-1:0]])
    else $error("%m: queue %0d position %0d answered twice", q, answer_pos);

    a_head_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        answered_r[q][head_slot] && !i_flags_clear[q] |-> i_head_step[q])
    else $error("%m: queue %0d head waits at written position %0d", q, i_view[q].cpl_head);
  end

endmodule

// DMA: bursts inside a page and their request, outstanding limits, answers matched
module hnl_order_dma_checks
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_rd_req_valid [NUM_RD_CLIENTS],
    input logic           i_rd_req_ready [NUM_RD_CLIENTS],
    input hnl_dma_req_t   i_rd_req       [NUM_RD_CLIENTS],
    input logic           i_rd_data_valid[NUM_RD_CLIENTS],
    input logic           i_rd_data_ready[NUM_RD_CLIENTS],
    input hnl_dma_rdata_t i_rd_data      [NUM_RD_CLIENTS],

    input logic           i_wr_req_valid [NUM_WR_ENGINE],
    input logic           i_wr_req_ready [NUM_WR_ENGINE],
    input hnl_dma_wreq_t  i_wr_req       [NUM_WR_ENGINE],
    input logic           i_wr_resp_valid[NUM_WR_ENGINE],
    input hnl_dma_wresp_t i_wr_resp      [NUM_WR_ENGINE],

    input logic                       i_bounds_wr_valid,
    input logic        [JOB_ID_W-1:0] i_bounds_wr_job,
    input hnl_wbuf_e                  i_bounds_wr_buf,
    input hnl_bounds_t                i_bounds_wr,

    input logic [  AXI_ID_W-1:0] i_awid,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [ AXI_LEN_W-1:0] i_awlen,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [  AXI_ID_W-1:0] i_bid,
    input logic [           1:0] i_bresp,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [  AXI_ID_W-1:0] i_arid,
    input logic [AXI_ADDR_W-1:0] i_araddr,
    input logic [ AXI_LEN_W-1:0] i_arlen,
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic                  i_rlast,
    input logic                  i_rvalid,
    input logic                  i_rready
);

  localparam int END_W = AXI_ADDR_W + 1;

  typedef struct {
    logic in_bounds;
    logic [END_W-1:0] first;
    logic [END_W-1:0] last_end;
    int beats;
    int seen;
    int bursts;
    int answered;
    logic error;
    int index;
  } xfer_t;

  xfer_t rd_open[NUM_RD_CLIENTS][$];
  xfer_t wr_open[NUM_WR_ENGINE][$];

  logic [BOUNDS_ENTRIES-1:0] entry_valid;
  logic [AXI_ADDR_W-1:0] entry_base[BOUNDS_ENTRIES];
  logic [END_W-1:0] entry_limit[BOUNDS_ENTRIES];

  int rd_total;
  int wr_total;
  int bursts_seen;
  int answers_seen;
  logic ar_fire;
  logic aw_fire;
  logic r_end;
  logic b_fire;
  logic burst_orphan;
  logic burst_outside;
  logic answer_orphan;
  logic answer_wrong;
  logic bounds_under_write;

  assign ar_fire = i_arvalid && i_arready;
  assign aw_fire = i_awvalid && i_awready;
  assign r_end = i_rvalid && i_rready && i_rlast;
  assign b_fire = i_bvalid && i_bready;

  // Beat-aligned span of a request
  function automatic xfer_t make_xfer(logic [AXI_ADDR_W-1:0] addr, logic [XFER_LEN_W-1:0] bytes);
    xfer_t xfer;
    xfer.first = END_W'({addr[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}});
    xfer.last_end = END_W'(addr) + END_W'(bytes);
    xfer.beats = int'((xfer.last_end - xfer.first + END_W'(BEAT_BYTES - 1)) >> BEAT_LSB);
    xfer.in_bounds = 1'b1;
    xfer.seen = 0;
    xfer.bursts = 0;
    xfer.answered = 0;
    xfer.error = 1'b0;
    xfer.index = 0;
    return xfer;
  endfunction

  // Follow every request, burst and answer
  always_ff @(posedge i_clk) begin
    burst_orphan <= 1'b0;
    burst_outside <= 1'b0;
    answer_orphan <= 1'b0;
    answer_wrong <= 1'b0;
    bounds_under_write <= 1'b0;
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_open[c].delete();
      for (int c = 0; c < NUM_WR_ENGINE; c++) wr_open[c].delete();
      entry_valid <= '0;
      rd_total <= 0;
      wr_total <= 0;
      bursts_seen = 0;
      answers_seen = 0;
    end else begin
      bursts_seen += int'(ar_fire) + int'(aw_fire);
      rd_total <= rd_total + int'(ar_fire) - int'(r_end);
      wr_total <= wr_total + int'(aw_fire) - int'(b_fire);

      // Reads
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (i_rd_req_valid[c] && i_rd_req_ready[c]) begin
          rd_open[c].push_back(make_xfer(i_rd_req[c].addr, i_rd_req[c].bytes));
        end
      end
      if (ar_fire) begin
        automatic int c = int'(i_arid);
        automatic bit found = 0;
        if (c < NUM_RD_CLIENTS) begin
          for (int k = 0; k < rd_open[c].size(); k++) begin
            if (!found && rd_open[c][k].seen < rd_open[c][k].beats) begin
              found = 1;
              if (END_W'(i_araddr) < rd_open[c][k].first || END_W'(i_araddr)
                  + END_W'((int'(i_arlen) + 1) * BEAT_BYTES)
                  > rd_open[c][k].first + END_W'(rd_open[c][k].beats * BEAT_BYTES)) begin
                burst_outside <= 1'b1;
              end
              rd_open[c][k].seen += int'(i_arlen) + 1;
              rd_open[c][k].bursts++;
            end
          end
        end
        if (!found) burst_orphan <= 1'b1;
      end
      if (r_end && int'(i_rid) < NUM_RD_CLIENTS) begin
        automatic int c = int'(i_rid);
        automatic bit found = 0;
        for (int k = 0; k < rd_open[c].size(); k++) begin
          if (!found && rd_open[c][k].answered < rd_open[c][k].bursts) begin
            found = 1;
            rd_open[c][k].answered++;
          end
        end
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (i_rd_data_valid[c] && i_rd_data_ready[c] && i_rd_data[c].last) begin
          answers_seen++;
          if (rd_open[c].size() == 0) begin
            answer_orphan <= 1'b1;
          end else begin
            automatic xfer_t head = rd_open[c].pop_front();
            if (head.seen != head.beats || head.answered != head.bursts) answer_wrong <= 1'b1;
          end
        end
      end

      // Writes
      for (int c = 0; c < NUM_WR_ENGINE; c++) begin
        if (i_wr_req_valid[c] && i_wr_req_ready[c]) begin
          automatic xfer_t xfer = make_xfer(i_wr_req[c].addr, i_wr_req[c].bytes);
          automatic int index = int'({i_wr_req[c].job_id, i_wr_req[c].buffer});
          xfer.index = index;
          xfer.in_bounds = entry_valid[index] && i_wr_req[c].bytes != '0
              && i_wr_req[c].addr >= entry_base[index] && xfer.last_end <= entry_limit[index];
          wr_open[c].push_back(xfer);
        end
      end
      if (aw_fire) begin
        automatic int c = int'(i_awid) - int'(WR_CLIENT_CPL);
        automatic bit found = 0;
        if (c >= 0 && c < NUM_WR_ENGINE) begin
          for (int k = 0; k < wr_open[c].size(); k++) begin
            if (!found && wr_open[c][k].in_bounds && wr_open[c][k].seen < wr_open[c][k].beats) begin
              found = 1;
              if (END_W'(i_awaddr) < wr_open[c][k].first || END_W'(i_awaddr)
                  + END_W'((int'(i_awlen) + 1) * BEAT_BYTES)
                  > wr_open[c][k].first + END_W'(wr_open[c][k].beats * BEAT_BYTES)) begin
                burst_outside <= 1'b1;
              end
              wr_open[c][k].seen += int'(i_awlen) + 1;
              wr_open[c][k].bursts++;
            end
          end
        end
        if (!found) burst_orphan <= 1'b1;
      end
      if (b_fire) begin
        automatic int c = int'(i_bid) - int'(WR_CLIENT_CPL);
        automatic bit found = 0;
        if (c >= 0 && c < NUM_WR_ENGINE) begin
          for (int k = 0; k < wr_open[c].size(); k++) begin
            if (!found && wr_open[c][k].answered < wr_open[c][k].bursts) begin
              found = 1;
              wr_open[c][k].answered++;
              wr_open[c][k].error |= i_bresp[1];
            end
          end
        end
      end
      for (int c = 0; c < NUM_WR_ENGINE; c++) begin
        if (i_wr_resp_valid[c]) begin
          answers_seen++;
          if (wr_open[c].size() == 0) begin
            answer_orphan <= 1'b1;
          end else begin
            automatic xfer_t head = wr_open[c].pop_front();
            if (i_wr_resp[c].out_of_bounds !== !head.in_bounds) answer_wrong <= 1'b1;
            if (head.in_bounds && (head.seen != head.beats || head.answered != head.bursts
                                || i_wr_resp[c].error !== head.error)) begin
              answer_wrong <= 1'b1;
            end
          end
        end
      end

      // Bounds table copy
      if (i_bounds_wr_valid) begin
        automatic int index = int'({i_bounds_wr_job, i_bounds_wr_buf});
        entry_valid[index] <= 1'b1;
        entry_base[index] <= i_bounds_wr.base;
        entry_limit[index] <= END_W'(i_bounds_wr.base) + END_W'(i_bounds_wr.bytes);
        for (int c = 0; c < NUM_WR_ENGINE; c++) begin
          for (int k = 0; k < wr_open[c].size(); k++) begin
            if (wr_open[c][k].index == index) begin
              bounds_under_write <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Report what was followed
  final $display("%m: %0d bursts and %0d client answers checked", bursts_seen, answers_seen);

  // Assertions
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid |-> i_araddr[BEAT_LSB-1:0] == '0 && int'(i_arlen) < AXI_MAX_BEATS
                    && int'(i_araddr[11:0]) + (int'(i_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("%m: read burst at %h, %0d beats, leaves its 4 KB page", i_araddr, i_arlen + 1);

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid |-> i_awaddr[BEAT_LSB-1:0] == '0 && int'(i_awlen) < AXI_MAX_BEATS
                    && int'(i_awaddr[11:0]) + (int'(i_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("%m: write burst at %h, %0d beats, leaves its 4 KB page", i_awaddr, i_awlen + 1);

  a_bus_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({ar_fire, aw_fire, r_end, b_fire, i_bounds_wr_valid}))
  else $error("%m: unknown bus handshake");

  for (genvar c = 0; c < NUM_WR_ENGINE; c++) begin : g_answer_known
    a_answer_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !$isunknown(i_wr_resp_valid[c]) && (!i_wr_resp_valid[c] || !$isunknown(i_wr_resp[c])))
    else $error("%m: unknown answer on write client %0d", c);
  end

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_read_known
    a_read_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !$isunknown(i_rd_data_valid[c] && i_rd_data_ready[c])
        && (!(i_rd_data_valid[c] && i_rd_data_ready[c]) || !$isunknown(i_rd_data[c].last)))
    else $error("%m: unknown answer on read client %0d", c);
  end

  a_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_total <= AXI_MAX_READS)
  else $error("%m: %0d reads outstanding", rd_total);

  a_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_total <= AXI_MAX_WRITES)
  else $error("%m: %0d writes outstanding", wr_total);

  a_burst_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !burst_orphan)
  else $error("%m: a burst belongs to no open request inside its bounds");

  a_burst_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !burst_outside)
  else $error("%m: a burst leaves the beats of its request");

  a_answer_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !answer_orphan)
  else $error("%m: a client was answered with no request open");

  a_answer_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !answer_wrong)
  else $error("%m: an answer disagrees with the bounds, bursts or errors of its request");

  a_bounds_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bounds_under_write)
  else $error("%m: a bounds entry was rewritten while a write naming it waited");

endmodule

bind hnl_job_mgr hnl_order_job_checks u_order_checks (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_alloc_valid(alloc_valid),
    .i_alloc_entry(alloc_entry),
    .i_alloc_queue(alloc_queue),
    .i_alloc_ring_idx(alloc_ring_idx),
    .i_ret_valid(ret_valid),
    .i_ret_pos(ret_pos),
    .i_ret_entry(ret_entry),
    .i_ret_outcome(ret_outcome),
    .i_ent_state(ent_state_r),
    .i_ent_discard(ent_discard_r),
    .i_ent_drop(ent_drop_r),
    .i_view(view),
    .i_head_step(head_step),
    .i_flags_clear(flags_clear),
    .i_issue_valid(issue_valid),
    .i_free_valid(free_valid),
    .i_free_entry(free_entry),
    .i_rsp_free_valid(rsp_free_valid),
    .i_rsp_free_entry(rsp_free_entry),
    .i_rsp_error(i_cpl_wresp.error),
    .i_cur_entry(u_cpl_writer.cur_entry_r),
    .i_writer_idle(u_cpl_writer.state_r == CPLW_IDLE),
    .i_out_total(u_cpl_writer.out_total_r),
    .i_wreq_valid(o_cpl_wreq_valid),
    .i_wreq_ready(i_cpl_wreq_ready),
    .i_wreq(o_cpl_wreq),
    .i_wdata_valid(o_cpl_wdata_valid),
    .i_wdata_ready(i_cpl_wdata_ready),
    .i_wdata(o_cpl_wdata)
);

bind hnl_dma hnl_order_dma_checks u_order_checks (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_req_valid(i_rd_req_valid),
    .i_rd_req_ready(o_rd_req_ready),
    .i_rd_req(i_rd_req),
    .i_rd_data_valid(o_rd_data_valid),
    .i_rd_data_ready(i_rd_data_ready),
    .i_rd_data(o_rd_data),
    .i_wr_req_valid(wr_req_valid),
    .i_wr_req_ready(wr_req_ready),
    .i_wr_req(wr_req),
    .i_wr_resp_valid(wr_resp_valid),
    .i_wr_resp(wr_resp),
    .i_bounds_wr_valid(i_bounds_wr_valid),
    .i_bounds_wr_job(i_bounds_wr_job),
    .i_bounds_wr_buf(i_bounds_wr_buf),
    .i_bounds_wr(i_bounds_wr),
    .i_awid(o_m_axi_awid),
    .i_awaddr(o_m_axi_awaddr),
    .i_awlen(o_m_axi_awlen),
    .i_awvalid(o_m_axi_awvalid),
    .i_awready(i_m_axi_awready),
    .i_bid(i_m_axi_bid),
    .i_bresp(i_m_axi_bresp),
    .i_bvalid(i_m_axi_bvalid),
    .i_bready(o_m_axi_bready),
    .i_arid(o_m_axi_arid),
    .i_araddr(o_m_axi_araddr),
    .i_arlen(o_m_axi_arlen),
    .i_arvalid(o_m_axi_arvalid),
    .i_arready(i_m_axi_arready),
    .i_rid(i_m_axi_rid),
    .i_rlast(i_m_axi_rlast),
    .i_rvalid(i_m_axi_rvalid),
    .i_rready(o_m_axi_rready)
);
