// Descriptor fetch proof harness

module hnl_fv_job_fetch
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,

    // Queue state and the DMA side, every field free
    input logic                             i_enable,
    input hnl_queue_view_t [NUM_QUEUES-1:0] i_view,
    input logic                             i_desc_req_ready,
    input logic                             i_desc_rdata_valid,
    input hnl_dma_rdata_t                   i_desc_rdata,
    input logic            [NUM_QUEUES-1:0] i_stage_pop,

    // Entries freed, up to two a cycle as the completion writer frees them
    input logic               i_free_valid,
    input logic [QUEUE_W-1:0] i_free_queue,
    input logic               i_rsp_free_valid,
    input logic [QUEUE_W-1:0] i_rsp_free_queue
);

  localparam int COUNT_W = PENDING_W + QUEUE_W + 1;

  logic rst_n;
  logic started_r = 1'b0;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  logic                                                          desc_req_valid;
  hnl_dma_req_t                                                  desc_req;
  logic                                                          desc_rdata_ready;
  logic                                                          alloc_valid;
  logic               [             JOB_ID_W-1:0]                alloc_entry;
  logic               [              QUEUE_W-1:0]                alloc_queue;
  logic               [           RING_IDX_W-1:0]                alloc_ring_idx;
  logic                                                          ret_valid;
  logic               [             JOB_ID_W-1:0]                ret_entry;
  hnl_fetch_outcome_e                                            ret_outcome;
  hnl_job_status_e                                               ret_code;
  hnl_op_e                                                       ret_op;
  logic               [                     31:0]                ret_tag;
  logic               [           NUM_QUEUES-1:0]                fetch_issue;
  logic               [           NUM_QUEUES-1:0]                desc_consumed;
  logic               [           NUM_QUEUES-1:0]                desc_error;
  logic               [           NUM_QUEUES-1:0]                cpl_take;
  logic               [           RING_IDX_W-1:0]                ret_pos;
  logic               [AXI_ADDR_W-1:CPL_ADDR_LSB]                ret_addr;
  logic               [           NUM_QUEUES-1:0]                stage_valid;
  hnl_job_t           [           NUM_QUEUES-1:0]                stage_job;

  // ---------------------------------------------------------------------------
  // Entries held per queue, kept as the job manager keeps them
  // ---------------------------------------------------------------------------

  logic               [           NUM_QUEUES-1:0][PENDING_W-1:0] held_r;
  logic               [              COUNT_W-1:0]                held_total;
  logic               [              COUNT_W-1:0]                free_count;
  logic               [          CPL_ENTRIES-1:0]                entry_free;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_held
    logic taken;
    logic freed;
    logic answered;

    assign taken = alloc_valid && (alloc_queue == QUEUE_W'(q));
    assign freed = i_free_valid && (i_free_queue == QUEUE_W'(q));
    assign answered = i_rsp_free_valid && (i_rsp_free_queue == QUEUE_W'(q));

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        held_r[q] <= '0;
      end else begin
        held_r[q] <= held_r[q] + PENDING_W'(taken) - PENDING_W'(freed) - PENDING_W'(answered);
      end
    end
  end

  // Free the entries that no queue holds, lowest first
  always_comb begin
    held_total = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_total = held_total + COUNT_W'(held_r[q]);
    end
    free_count = (held_total < COUNT_W'(CPL_ENTRIES)) ? COUNT_W'(CPL_ENTRIES) - held_total : '0;
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      entry_free[e] = COUNT_W'(e) < free_count;
    end
  end

  hnl_job_fetch u_fetch (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_enable(i_enable),
      .i_view(i_view),
      .i_held_cnt(held_r),
      .i_entry_free(entry_free),
      .o_desc_req_valid(desc_req_valid),
      .o_desc_req(desc_req),
      .i_desc_req_ready(i_desc_req_ready),
      .i_desc_rdata_valid(i_desc_rdata_valid),
      .i_desc_rdata(i_desc_rdata),
      .o_desc_rdata_ready(desc_rdata_ready),
      .o_alloc_valid(alloc_valid),
      .o_alloc_entry(alloc_entry),
      .o_alloc_queue(alloc_queue),
      .o_alloc_ring_idx(alloc_ring_idx),
      .o_ret_valid(ret_valid),
      .o_ret_entry(ret_entry),
      .o_ret_outcome(ret_outcome),
      .o_ret_code(ret_code),
      .o_ret_op(ret_op),
      .o_ret_tag(ret_tag),
      .o_fetch_issue(fetch_issue),
      .o_desc_consumed(desc_consumed),
      .o_desc_error(desc_error),
      .o_cpl_take(cpl_take),
      .o_ret_pos(ret_pos),
      .o_ret_addr(ret_addr),
      .o_stage_valid(stage_valid),
      .o_stage_job(stage_job),
      .i_stage_pop(i_stage_pop)
  );

  // ---------------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------------

  // The writer frees only entries that a queue holds
  a_env_free_held :
  assume property (@(posedge i_clk) !rst_n || frees_held());

  function automatic logic frees_held();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (int'(i_free_valid && i_free_queue == QUEUE_W'(q))
          + int'(i_rsp_free_valid && i_rsp_free_queue == QUEUE_W'(q)) > int'(held_r[q])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Entries a queue still lacks of its reserve
  function automatic int lacking(int q);
    return (int'(held_r[q]) < CPL_QUEUE_RESERVE) ? CPL_QUEUE_RESERVE - int'(held_r[q]) : 0;
  endfunction

  function automatic int all_lacking();
    int total;
    total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      total += lacking(q);
    end
    return total;
  endfunction

  // The free entries cover what every queue lacks of its reserve
  p_reserve_kept :
  assert property (@(posedge i_clk) !rst_n
      || (int'(held_total) <= CPL_ENTRIES && int'(free_count) >= all_lacking()));

  // Every queue that holds fewer than its reserve still finds a free entry
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_reserve
    p_reserve_entry :
    assert property (@(posedge i_clk) !rst_n || int'(held_r[q]) >= CPL_QUEUE_RESERVE
        || entry_free != '0);
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  // A fetch of q leaves a free entry for what every other queue lacks
  function automatic logic fetch_fits(int q);
    int others;
    others = 0;
    for (int r = 0; r < NUM_QUEUES; r++) begin
      if (r != q) begin
        others += lacking(r);
      end
    end
    return int'(free_count) > others;
  endfunction

  // The registered room of a queue that can be granted holds on the present
  // counts: since it was taken, no grant raised a count
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_room
    logic fits;

    assign fits = fetch_fits(q);

    a_inv_room :
    assert property (@(posedge i_clk) !rst_n || !u_fetch.room_r[q] || u_fetch.req_valid_r || fits);
  end

endmodule
