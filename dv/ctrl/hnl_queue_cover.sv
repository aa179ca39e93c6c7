// Queue state cover points

module hnl_queue_cover
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input hnl_queue_write_t [NUM_QUEUES-1:0]                  write_hit_r,
    input logic             [NUM_QUEUES-1:0]                  ctrl_refused,
    input logic             [NUM_QUEUES-1:0]                  write_refused,
    input logic             [NUM_QUEUES-1:0]                  i_idle,
    input logic             [NUM_QUEUES-1:0]                  aborting_r,
    input logic             [NUM_QUEUES-1:0]                  abort_done_r,
    input logic             [NUM_QUEUES-1:0]                  halted_r,
    input hnl_queue_cause_e [NUM_QUEUES-1:0]                  cause_r,
    input logic             [NUM_QUEUES-1:0]                  tail_pending_r,
    input logic             [NUM_QUEUES-1:0]                  tail_too_far,
    input logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] desc_tail_r,
    input logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] desc_head_r,
    input logic             [NUM_QUEUES-1:0][RING_SIZE_W-1:0] desc_size_r,
    input logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] abort_count_r
);

  logic [NUM_QUEUES-1:0] abort_running;
  logic [NUM_QUEUES-1:0] abort_discarded;
  logic [NUM_QUEUES-1:0] halt_desc;
  logic [NUM_QUEUES-1:0] halt_cpl;
  logic [NUM_QUEUES-1:0] desc_ring_full;
  logic [NUM_QUEUES-1:0] ctrl_taken;
  logic [NUM_QUEUES-1:0] ctrl_denied;
  logic [NUM_QUEUES-1:0] config_denied;

  // Per-queue conditions, reduced over the queues below
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_running[q] = aborting_r[q] && !i_idle[q];
      abort_discarded[q] = abort_done_r[q] && (abort_count_r[q] != '0);
      halt_desc[q] = halted_r[q] && (cause_r[q] == Q_CAUSE_DESC_ERROR);
      halt_cpl[q] = halted_r[q] && (cause_r[q] == Q_CAUSE_CPL_WRITE_ERROR);
      desc_ring_full[q] = RING_ROOM_W'(desc_tail_r[q] - desc_head_r[q])
          == (RING_ROOM_W'(1) << desc_size_r[q]);
      ctrl_denied[q] = write_hit_r[q].ctrl && ctrl_refused[q];
      ctrl_taken[q] = write_hit_r[q].ctrl && !ctrl_refused[q] && (halted_r[q] || abort_done_r[q]);
      config_denied[q] = write_refused[q] && !write_hit_r[q].ctrl;
    end
  end

  c_abort_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_running != '0);

  c_abort_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_done_r != '0);

  c_abort_discards_posted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_discarded != '0);

  c_halt_desc_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt_desc != '0);

  c_halt_cpl_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt_cpl != '0);

  c_ctrl_refused_while_stopping :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_denied != '0);

  c_enable_after_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_taken != '0);

  c_config_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) config_denied != '0);

  c_desc_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) desc_ring_full != '0);

  c_doorbell_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (tail_pending_r & tail_too_far) != '0);

endmodule

bind hnl_job_queue_regs hnl_queue_cover u_queue_cover (.*);
