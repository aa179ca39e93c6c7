// Completion writer proof harness

module hnl_fv_cpl_writer
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter int BOUND = 3
) (
    input logic i_clk,

    // Queue state and the entry table, every field free
    input hnl_queue_view_t  [ NUM_QUEUES-1:0]                            i_view,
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
    input logic             [CPL_COUNTS_W-1:0]                           i_counts_rd_data,

    // Completion port
    input logic i_wresp_error,
    input logic i_wresp_oob
);

  localparam int WAIT_W = $clog2(BOUND + 2);

  logic rst_n;
  logic started_r = 1'b0;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  logic free_valid;
  logic [JOB_ID_W-1:0] free_entry;
  logic issue_valid;
  logic [JOB_ID_W-1:0] issue_entry;
  logic rsp_free_valid;
  logic [JOB_ID_W-1:0] rsp_free_entry;
  logic set_valid;
  logic [QUEUE_W-1:0] set_queue;
  logic [RING_IDX_W-1:0] set_pos;
  logic fail_valid;
  logic [QUEUE_W-1:0] fail_queue;
  logic [RING_IDX_W-1:0] fail_pos;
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
      .i_ent_state(i_ent_state),
      .i_ent_discard(i_ent_discard),
      .i_ent_drop(i_ent_drop),
      .i_ent_queue(i_ent_queue),
      .i_ent_pos(i_ent_pos),
      .i_ent_addr(i_ent_addr),
      .i_ent_counts_valid(i_ent_counts_valid),
      .i_ent_code(i_ent_code),
      .i_ent_op(i_ent_op),
      .i_ent_tag(i_ent_tag),
      .i_ent_ring_idx(i_ent_ring_idx),
      .o_free_valid(free_valid),
      .o_free_entry(free_entry),
      .o_issue_valid(issue_valid),
      .o_issue_entry(issue_entry),
      .o_rsp_free_valid(rsp_free_valid),
      .o_rsp_free_entry(rsp_free_entry),
      .o_set_valid(set_valid),
      .o_set_queue(set_queue),
      .o_set_pos(set_pos),
      .o_fail_valid(fail_valid),
      .o_fail_queue(fail_queue),
      .o_fail_pos(fail_pos),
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
  // Followed entry: ended, kept, waiting for an idle writer with room
  // ---------------------------------------------------------------------------

  logic [JOB_ID_W-1:0] entry;
  logic ready;
  logic ready_r;
  logic [WAIT_W-1:0] wait_r;
  logic idle;

  // No reset and no initial value, so the solver picks the entry once
  always_ff @(posedge i_clk) entry <= entry;

  assign idle = u_writer.state_r == CPLW_IDLE && int'(u_writer.out_total_r) < CPL_WR_MAX;
  assign ready = i_ent_state[entry] == ENT_DONE && !i_ent_discard[entry] && !i_ent_drop[entry];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ready_r <= 1'b0;
      wait_r <= '0;
    end else begin
      ready_r <= ready && !(issue_valid && issue_entry == entry);
      if (!(ready && idle) || issue_valid || free_valid) begin
        wait_r <= '0;
      end else if (wait_r != WAIT_W'(BOUND + 1)) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  // The job manager holds a waiting entry as it is: still done and kept, on
  // its queue and position, until the writer takes it
  a_env_entry_held :
  assume property (@(posedge i_clk) !rst_n || !ready_r || ready);

  // Every ended job stays ended, on its queue and position, until the writer
  // issues or frees it, as in the job manager; a drop mark may still rise
  hnl_entry_state_e [CPL_ENTRIES-1:0] state_r;
  logic [CPL_ENTRIES-1:0] discard_r;
  logic [CPL_ENTRIES-1:0] drop_r;
  logic [CPL_ENTRIES-1:0][QUEUE_W-1:0] queue_r;
  logic [CPL_ENTRIES-1:0][RING_IDX_W-1:0] pos_r;
  logic [CPL_ENTRIES-1:0] acted_r;

  always_ff @(posedge i_clk) begin
    state_r <= i_ent_state;
    discard_r <= i_ent_discard;
    drop_r <= i_ent_drop;
    queue_r <= i_ent_queue;
    pos_r <= i_ent_pos;
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      acted_r[e] <= (issue_valid && issue_entry == JOB_ID_W'(e))
          || (free_valid && free_entry == JOB_ID_W'(e));
    end
  end

  a_env_done_held :
  assume property (@(posedge i_clk) !rst_n || !started_r || done_held());

  function automatic logic done_held();
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (state_r[e] == ENT_DONE && !acted_r[e]
          && !(i_ent_state[e] == ENT_DONE && i_ent_discard[e] == discard_r[e]
               && (i_ent_drop[e] || !drop_r[e]) && i_ent_queue[e] == queue_r[e]
               && i_ent_pos[e] == pos_r[e])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // While an ended job waits and the writer is idle with room, the writer
  // issues a record or frees a dropped one within BOUND cycles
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

  // A waiting entry was ready a cycle ago, and a pick two cycles old is a
  // candidate or was one
  a_inv_wait :
  assert property (@(posedge i_clk) !rst_n || wait_r == '0 || ready_r);

endmodule
