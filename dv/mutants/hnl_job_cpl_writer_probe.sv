// Completion writer as the job manager drives it

module hnl_job_cpl_writer_probe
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

  logic                  settled_r;
  logic [NUM_QUEUES-1:0] head_valid;

  // Hold the heads invalid in the first cycle after a reset, as the empty order FIFOs do
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= 1'b1;
    end
  end

  assign head_valid = settled_r ? i_head_valid : '0;

  hnl_job_cpl_writer u_writer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_view            (i_view),
      .i_head_valid      (head_valid),
      .i_head_entry      (i_head_entry),
      .o_head_pop        (o_head_pop),
      .i_ent_state       (i_ent_state),
      .i_ent_discard     (i_ent_discard),
      .i_ent_counts_valid(i_ent_counts_valid),
      .i_ent_code        (i_ent_code),
      .i_ent_op          (i_ent_op),
      .i_ent_tag         (i_ent_tag),
      .i_ent_ring_idx    (i_ent_ring_idx),
      .o_pop_free        (o_pop_free),
      .o_issue_valid     (o_issue_valid),
      .o_issue_entry     (o_issue_entry),
      .o_rsp_free_valid  (o_rsp_free_valid),
      .o_rsp_free_entry  (o_rsp_free_entry),
      .o_wr_issue        (o_wr_issue),
      .o_wr_ok           (o_wr_ok),
      .o_halt_desc       (o_halt_desc),
      .o_halt_cpl        (o_halt_cpl),
      .o_drop_pop        (o_drop_pop),
      .o_drop_rsp        (o_drop_rsp),
      .o_out_cnt         (o_out_cnt),
      .o_counts_rd_en    (o_counts_rd_en),
      .o_counts_rd_addr  (o_counts_rd_addr),
      .i_counts_rd_data  (i_counts_rd_data),
      .o_wreq_valid      (o_wreq_valid),
      .o_wreq            (o_wreq),
      .i_wreq_ready      (i_wreq_ready),
      .o_wdata_valid     (o_wdata_valid),
      .o_wdata           (o_wdata),
      .i_wdata_ready     (i_wdata_ready),
      .i_wresp_valid     (i_wresp_valid),
      .i_wresp           (i_wresp)
  );

endmodule
