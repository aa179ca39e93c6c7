// Core slot and block status cover points

module hnl_core_cover
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [NUM_SLOTS-1:0] o_slot_free,
    input hnl_stop_e [NUM_SLOTS-1:0] i_slot_stop,
    input logic                      i_load_done_valid,
    input logic                      i_load_done_error
);

  logic [NUM_SLOTS-1:0] stop_abort;
  logic [NUM_SLOTS-1:0] stop_bus_error;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      stop_abort[s] = !o_slot_free[s] && (i_slot_stop[s] == STOP_ABORT);
      stop_bus_error[s] = !o_slot_free[s] && (i_slot_stop[s] == STOP_BUS_ERROR);
    end
  end

  c_core_both_slots_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_free == '0);

  c_core_abort_running_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_abort != '0);

  c_core_bus_error_running_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_bus_error != '0);

  c_core_load_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done_valid && i_load_done_error);

endmodule

bind hnl_core hnl_core_cover u_core_cover (.*);
