// Completion writer proof harness

module hnl_fv_cpl_writer
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter int BOUND = 15
) (
    input logic i_clk,

    // Queue state, oldest entries and the entry table, every field free
    input hnl_queue_view_t  [ NUM_QUEUES-1:0]                 i_view,
    input logic             [ NUM_QUEUES-1:0]                 i_head_valid,
    input logic             [ NUM_QUEUES-1:0][  JOB_ID_W-1:0] i_head_entry,
    input hnl_entry_state_e [CPL_ENTRIES-1:0]                 i_ent_state,
    input logic             [CPL_ENTRIES-1:0]                 i_ent_discard,
    input logic             [CPL_ENTRIES-1:0]                 i_ent_counts_valid,
    input hnl_job_status_e  [CPL_ENTRIES-1:0]                 i_ent_code,
    input hnl_op_e          [CPL_ENTRIES-1:0]                 i_ent_op,
    input logic             [CPL_ENTRIES-1:0][          31:0] i_ent_tag,
    input logic             [CPL_ENTRIES-1:0][RING_IDX_W-1:0] i_ent_ring_idx,
    input logic             [CPL_COUNTS_W-1:0]                i_counts_rd_data,

    // Completion port
    input logic           i_wresp_error,
    input logic           i_wresp_oob
);

  localparam int WAIT_W = $clog2(BOUND + 2);

  logic rst_n;
  logic started_r = 1'b0;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  logic [NUM_QUEUES-1:0] head_pop;
  logic [NUM_QUEUES-1:0] pop_free;
  logic issue_valid;
  logic [JOB_ID_W-1:0] issue_entry;
  logic rsp_free_valid;
  logic [JOB_ID_W-1:0] rsp_free_entry;
  logic [NUM_QUEUES-1:0] wr_issue;
  logic [NUM_QUEUES-1:0] wr_ok;
  logic [NUM_QUEUES-1:0] halt_desc;
  logic [NUM_QUEUES-1:0] halt_cpl;
  logic [NUM_QUEUES-1:0] drop_pop;
  logic [NUM_QUEUES-1:0] drop_rsp;
  logic [NUM_QUEUES-1:0][CPL_WR_CNT_W-1:0] out_cnt;
  logic counts_rd_en;
  logic [JOB_ID_W-1:0] counts_rd_addr;
  logic wreq_valid;
  hnl_dma_wreq_t wreq;
  logic wdata_valid;
  hnl_dma_wdata_t wdata;
  logic [CPL_WR_CNT_W-1:0] open_r;
  hnl_dma_wresp_t wresp;

  assign wresp.error = i_wresp_error;
  assign wresp.out_of_bounds = i_wresp_oob;

  // The bound is stated for a DMA that takes each record at once and answers
  // every write in the cycle after its data
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + CPL_WR_CNT_W'(wdata_valid) - CPL_WR_CNT_W'(open_r != '0);
    end
  end

  hnl_job_cpl_writer u_writer (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_view(i_view),
      .i_head_valid(i_head_valid),
      .i_head_entry(i_head_entry),
      .o_head_pop(head_pop),
      .i_ent_state(i_ent_state),
      .i_ent_discard(i_ent_discard),
      .i_ent_counts_valid(i_ent_counts_valid),
      .i_ent_code(i_ent_code),
      .i_ent_op(i_ent_op),
      .i_ent_tag(i_ent_tag),
      .i_ent_ring_idx(i_ent_ring_idx),
      .o_pop_free(pop_free),
      .o_issue_valid(issue_valid),
      .o_issue_entry(issue_entry),
      .o_rsp_free_valid(rsp_free_valid),
      .o_rsp_free_entry(rsp_free_entry),
      .o_wr_issue(wr_issue),
      .o_wr_ok(wr_ok),
      .o_halt_desc(halt_desc),
      .o_halt_cpl(halt_cpl),
      .o_drop_pop(drop_pop),
      .o_drop_rsp(drop_rsp),
      .o_out_cnt(out_cnt),
      .o_counts_rd_en(counts_rd_en),
      .o_counts_rd_addr(counts_rd_addr),
      .i_counts_rd_data(i_counts_rd_data),
      .o_wreq_valid(wreq_valid),
      .o_wreq(wreq),
      .i_wreq_ready(1'b1),
      .o_wdata_valid(wdata_valid),
      .o_wdata(wdata),
      .i_wdata_ready(1'b1),
      .i_wresp_valid(open_r != '0),
      .i_wresp(wresp)
  );

  // ---------------------------------------------------------------------------
  // Followed queue: its head job done, kept, with ring room
  // ---------------------------------------------------------------------------

  logic [QUEUE_W-1:0] queue_id;
  logic [JOB_ID_W-1:0] head;
  logic ready;
  logic ready_r;
  logic [JOB_ID_W-1:0] head_r;
  hnl_queue_view_t view_r;
  logic [WAIT_W-1:0] wait_r;

  // No reset and no initial value, so the solver picks the queue once
  always_ff @(posedge i_clk) queue_id <= queue_id;

  assign head = i_head_entry[queue_id];
  assign ready = i_head_valid[queue_id] && i_ent_state[head] == ENT_DONE && !i_ent_discard[head]
      && !i_view[queue_id].dropping
      && (RING_ROOM_W'(i_view[queue_id].wr_ptr - i_view[queue_id].cpl_tail)
          < (RING_ROOM_W'(1) << i_view[queue_id].cpl_size));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ready_r <= 1'b0;
      head_r <= '0;
      view_r <= '0;
      wait_r <= '0;
    end else begin
      ready_r <= ready && !(issue_valid && issue_entry == head && wr_issue[queue_id]);
      head_r <= head;
      view_r <= i_view[queue_id];
      wait_r <= (ready && !(issue_valid && wr_issue[queue_id]))
          ? ((wait_r == WAIT_W'(BOUND + 1)) ? wait_r : wait_r + 1'b1) : '0;
    end
  end

  // The job manager holds a waiting head as it is: the same entry, still done,
  // and a queue state that changes only by adding ring room
  a_env_head_held :
  assume property (@(posedge i_clk) !rst_n || !ready_r
      || (i_head_valid[queue_id] && head == head_r && i_ent_state[head] == ENT_DONE
          && !i_ent_discard[head] && !i_view[queue_id].dropping
          && i_view[queue_id].wr_ptr == view_r.wr_ptr && i_view[queue_id].cpl_tail == view_r.cpl_tail
          && i_view[queue_id].cpl_size == view_r.cpl_size));

  // A finished head job with ring room is issued within BOUND cycles
  p_record_bound :
  assert property (@(posedge i_clk) !rst_n || int'(wait_r) <= BOUND);

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  // The writer counts a record from its issue to its response, and the DMA
  // answers each record in the cycle after its data
  a_inv_writer :
  assert property (@(posedge i_clk) !rst_n
      || (int'(u_writer.out_total_r) <= CPL_WR_MAX
          && int'(u_writer.out_total_r) == int'(u_writer.u_outstanding.count_r)
             + int'(u_writer.state_r == CPLW_READ || u_writer.state_r == CPLW_REQ)
          && int'(u_writer.u_outstanding.count_r)
             == int'(open_r) + int'(u_writer.state_r == CPLW_DATA)));

  // The followed queue's registered ring room is that of its view a cycle
  // ago, and a waiting head was ready a cycle ago
  a_inv_room :
  assert property (@(posedge i_clk) !rst_n
      || ((!ready_r || u_writer.ring_room_r[queue_id]
               == (RING_ROOM_W'(view_r.wr_ptr - view_r.cpl_tail)
                   < (RING_ROOM_W'(1) << view_r.cpl_size)))
          && (wait_r == '0 || ready_r)));

endmodule
