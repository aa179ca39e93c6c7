// Core slot and block status cover points

module hnl_core_cover
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [NUM_SLOTS-1:0] slot_busy,
    input logic      [NUM_SLOTS-1:0] i_dispatch_valid,
    input hnl_stop_e [NUM_SLOTS-1:0] i_slot_stop,
    input hnl_stop_e [NUM_SLOTS-1:0] i_slot_stop_next,
    input logic      [NUM_SLOTS-1:0] perm_wr_valid,
    input logic      [NUM_SLOTS-1:0] perm_rd_valid,
    input logic                      i_load_done_valid,
    input logic                      i_load_done_error,
    input logic      [NUM_SLOTS-1:0] load_valid,
    input logic                      i_load_req_wait,
    input logic      [NUM_SLOTS-1:0] i_copy_head_valid,
    input hnl_copy_head_t            i_copy_head
);

  logic [NUM_SLOTS-1:0] stop_abort;
  logic [NUM_SLOTS-1:0] stop_bus_error;
  logic [NUM_SLOTS-1:0] stop_next_abort;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      stop_abort[s] = slot_busy[s] && (i_slot_stop[s] == STOP_ABORT);
      stop_bus_error[s] = slot_busy[s] && (i_slot_stop[s] == STOP_BUS_ERROR);
      stop_next_abort[s] = i_slot_stop_next[s] == STOP_ABORT;
    end
  end

  // Fields of profiles that a slot copied for a decode job
  covergroup profile_run_cg with function sample (hnl_profile_t profile);
    `include "hnl_profile_limit_points.svh"
  endgroup

  profile_run_cg profile_run = new();

  always @(posedge i_clk) begin
    if (i_rst_n && (i_copy_head_valid != '0) && !i_copy_head.empty) begin
      profile_run.sample(i_copy_head.profile.fields);
    end
  end

  c_core_both_slots_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slot_busy == '1);

  c_core_next_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_dispatch_valid & slot_busy) != '0);

  c_core_abort_next_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_next_abort != '0);

  c_core_copy_beside_lower_call :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (perm_wr_valid & perm_rd_valid) != '0);

  c_core_abort_running_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_abort != '0);

  c_core_bus_error_running_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_bus_error != '0);

  c_core_load_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done_valid && i_load_done_error);

  c_core_load_wait_turn :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (load_valid == '1) && i_load_req_wait);

endmodule

bind hnl_core hnl_core_cover u_core_cover (.*);
