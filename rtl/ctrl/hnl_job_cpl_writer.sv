// Completion record writer

module hnl_job_cpl_writer
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input hnl_queue_view_t [NUM_QUEUES-1:0] i_view,

    // Oldest entry of each queue
    input  logic [NUM_QUEUES-1:0]               i_head_valid,
    input  logic [NUM_QUEUES-1:0][JOB_ID_W-1:0] i_head_entry,
    output logic [NUM_QUEUES-1:0]               o_head_pop,

    // Entry table
    input hnl_entry_state_e [CPL_ENTRIES-1:0]                 i_ent_state,
    input logic             [CPL_ENTRIES-1:0]                 i_ent_discard,
    input logic             [CPL_ENTRIES-1:0]                 i_ent_counts_valid,
    input hnl_job_status_e  [CPL_ENTRIES-1:0]                 i_ent_code,
    input hnl_op_e          [CPL_ENTRIES-1:0]                 i_ent_op,
    input logic             [CPL_ENTRIES-1:0][          31:0] i_ent_tag,
    input logic             [CPL_ENTRIES-1:0][RING_IDX_W-1:0] i_ent_ring_idx,

    // Entry updates
    output logic [NUM_QUEUES-1:0] o_pop_free,
    output logic                  o_issue_valid,
    output logic [  JOB_ID_W-1:0] o_issue_entry,
    output logic                  o_rsp_free_valid,
    output logic [  JOB_ID_W-1:0] o_rsp_free_entry,

    // Queue events
    output logic [NUM_QUEUES-1:0] o_wr_issue,
    output logic [NUM_QUEUES-1:0] o_wr_ok,
    output logic [NUM_QUEUES-1:0] o_halt_desc,
    output logic [NUM_QUEUES-1:0] o_halt_cpl,
    output logic [NUM_QUEUES-1:0] o_drop_pop,
    output logic [NUM_QUEUES-1:0] o_drop_rsp,
    output logic [NUM_QUEUES-1:0][CPL_WR_CNT_W-1:0] o_out_cnt,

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

  localparam int OUT_W = QUEUE_W + JOB_ID_W;

  typedef struct packed {
    logic [QUEUE_W-1:0]  queue_id;
    logic [JOB_ID_W-1:0] entry;
  } out_tag_t;

  hnl_cpl_writer_state_e                                      state_r;
  logic                  [     QUEUE_W-1:0]                   last_queue_r;
  logic                  [     QUEUE_W-1:0]                   cur_queue_r;
  logic                  [    JOB_ID_W-1:0]                   cur_entry_r;
  logic                  [  AXI_ADDR_W-1:0]                   cur_addr_r;
  logic                  [  NUM_QUEUES-1:0][  AXI_ADDR_W-1:0] ring_addr_r;
  logic                  [  AXI_DATA_W-1:0]                   beat_r;
  logic                  [  NUM_QUEUES-1:0][CPL_WR_CNT_W-1:0] out_cnt_r;
  logic                  [CPL_WR_CNT_W-1:0]                   out_total_r;
  logic                  [  NUM_QUEUES-1:0]                   ring_room_r;

  logic                  [  NUM_QUEUES-1:0]                   writable;
  logic                  [  NUM_QUEUES-1:0]                   pick;
  logic                  [     QUEUE_W-1:0]                   pick_queue;
  logic                  [    JOB_ID_W-1:0]                   pick_entry;
  logic                                                       issue;
  logic                                                       out_push;
  logic                                                       out_ready;
  logic                                                       out_valid;
  out_tag_t                                                   out_head;
  out_tag_t                                                   out_tag;
  logic                                                       rsp_take;
  logic                                                       rsp_failed;

  // ---------------------------------------------------------------------------
  // Pick the next record in queue order
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic done;
      done = i_head_valid[q] && (i_ent_state[i_head_entry[q]] == ENT_DONE);

      // Drop records of a halted queue and discarded fetches without a write
      o_pop_free[q] = done && (i_ent_discard[i_head_entry[q]] || i_view[q].dropping);
      o_drop_pop[q] = done && !i_ent_discard[i_head_entry[q]] && i_view[q].dropping;

      // A full ring holds the record back
      writable[q] = done && !i_ent_discard[i_head_entry[q]] && !i_view[q].dropping
          && ring_room_r[q];
    end
  end

  assign pick = rr_pick_queue(writable, last_queue_r);
  assign pick_queue = queue_index(pick);
  assign pick_entry = i_head_entry[pick_queue];
  assign issue = (state_r == CPLW_IDLE) && (pick != '0)
      && (out_total_r < CPL_WR_CNT_W'(CPL_WR_MAX));

  always_comb begin
    o_head_pop = o_pop_free;
    o_wr_issue = '0;
    if (issue) begin
      o_head_pop[pick_queue] = 1'b1;
      o_wr_issue[pick_queue] = 1'b1;
    end
  end

  assign o_issue_valid = issue;
  assign o_issue_entry = pick_entry;

  // Read the job counts from the registered entry, a cycle after the pick, so that the pick
  // does not reach the counts memory. They join the record while its request waits.
  assign o_counts_rd_en = (state_r == CPLW_READ);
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
      cur_addr_r <= '0;
      beat_r <= '0;
    end else begin
      case (state_r)
        CPLW_IDLE: begin
          if (issue) begin
            state_r <= CPLW_READ;
            last_queue_r <= pick_queue;
            cur_queue_r <= pick_queue;
            cur_entry_r <= pick_entry;
          end
        end
        CPLW_READ: begin
          logic [31:0] status_word;
          cur_addr_r <= ring_addr_r[cur_queue_r];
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

  always_comb begin
    o_wr_ok = '0;
    o_halt_desc = '0;
    o_halt_cpl = '0;
    o_drop_rsp = '0;
    if (rsp_take) begin
      if (rsp_failed || i_view[out_head.queue_id].dropping) begin
        o_drop_rsp[out_head.queue_id] = 1'b1;
        o_halt_cpl[out_head.queue_id] = rsp_failed && !i_view[out_head.queue_id].halted;
      end else begin
        o_wr_ok[out_head.queue_id] = 1'b1;
        o_halt_desc[out_head.queue_id] = (i_ent_code[out_head.entry] == JOB_DESC_ERROR);
      end
    end
  end

  assign o_rsp_free_valid = rsp_take;
  assign o_rsp_free_entry = out_head.entry;

  // Room and next record address of each ring, registered: issues are four
  // cycles apart, so each one sees the pointer step of the one before, and
  // acknowledgements only add room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_room_r <= '0;
      ring_addr_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [RING_IDX_W-1:0] slot;
        ring_room_r[q] <= RING_ROOM_W'(i_view[q].wr_ptr - i_view[q].cpl_tail)
            < (RING_ROOM_W'(1) << i_view[q].cpl_size);

        // An address is read only in the cycle after its queue's issue, which needs a head
        slot = i_view[q].wr_ptr & RING_IDX_W'((RING_ROOM_W'(1) << i_view[q].cpl_size) - 1'b1);
        if ((state_r == CPLW_IDLE) && i_head_valid[q]) begin
          ring_addr_r[q] <= i_view[q].cpl_base + (AXI_ADDR_W'(slot) << 5);
        end
      end
    end
  end

  // Count writes from issue to response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_cnt_r   <= '0;
      out_total_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        out_cnt_r[q] <= out_cnt_r[q] + CPL_WR_CNT_W'(o_wr_issue[q])
            - CPL_WR_CNT_W'(rsp_take && out_head.queue_id == QUEUE_W'(q));
      end
      out_total_r <= out_total_r + CPL_WR_CNT_W'(issue) - CPL_WR_CNT_W'(rsp_take);
    end
  end

  assign o_out_cnt = out_cnt_r;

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

  a_issue_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> RING_ROOM_W'(i_view[pick_queue].wr_ptr - i_view[pick_queue].cpl_tail)
                < (RING_ROOM_W'(1) << i_view[pick_queue].cpl_size))
  else $error("%m: completion written into a full ring");

  a_issue_done_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> i_ent_state[pick_entry] == ENT_DONE && !i_ent_discard[pick_entry])
  else $error("%m: record written before its job reported done");

  a_response_entry_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take |-> i_ent_state[out_head.entry] == ENT_WRITE)
  else $error("%m: response for an entry that is not being written");
`endif

endmodule
