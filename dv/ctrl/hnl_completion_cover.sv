// Completion record cover points

module hnl_completion_cover
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           o_wdata_valid,
    input logic           i_wdata_ready,
    input hnl_dma_wdata_t o_wdata,
    input logic           o_wreq_valid,
    input logic           i_wreq_ready,
    input hnl_queue_view_t [NUM_QUEUES-1:0] i_view,
    input logic [QUEUE_W-1:0] cur_queue_r,
    input logic [RING_IDX_W-1:0] cur_pos_r
);

  logic [31:0] status_word;

  assign status_word = o_wdata.data[CPL_STATUS*8+:32];

  // Status and operation of every record written
  covergroup job_status_cg;
    status: coverpoint status_word[CPL_STATUS_CODE_LSB+:CPL_STATUS_CODE_W] {
      bins ok = {JOB_OK};
      bins profile_empty = {JOB_PROFILE_EMPTY};
      bins length_error = {JOB_LENGTH_ERROR};
      bins bus_error = {JOB_BUS_ERROR};
      bins aborted = {JOB_ABORTED};
      bins desc_error = {JOB_DESC_ERROR};
      bins bad_descriptor = {JOB_BAD_DESCRIPTOR};
    }
    operation: coverpoint status_word[CPL_STATUS_OP_LSB+:CPL_STATUS_OP_W] {
      bins none = {OP_NONE}; bins encode = {OP_ENCODE}; bins decode = {OP_DECODE};
    }
  endgroup

  job_status_cg job_status = new();

  // A record written while the head waits below it
  c_record_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wreq_valid && i_wreq_ready && cur_pos_r != i_view[cur_queue_r].cpl_head);

  always @(posedge i_clk) begin
    if (i_rst_n && o_wdata_valid && i_wdata_ready) begin
      job_status.sample();
    end
  end

endmodule

bind hnl_job_cpl_writer hnl_completion_cover u_completion_cover (.*);
