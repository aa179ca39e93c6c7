// Dispatch cover points

module hnl_dispatch_cover
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter int NUM_CORES_P = NUM_CORES
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input hnl_queue_view_t [NUM_QUEUES-1:0]     view,
    input logic            [NUM_QUEUES-1:0]     runnable,
    input logic            [NUM_QUEUES-1:0]     run_pick,
    input logic                                 run_start,
    input logic            [NUM_QUEUES-1:0]     flush,
    input logic            [ NUM_CORES_P-1:0]   wake_target
);

  logic [NUM_QUEUES-1:0] high;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      high[q] = view[q].high_priority;
    end
  end

  c_dispatch_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_start && (run_pick & high) != '0);

  c_dispatch_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_start && (run_pick & ~high) != '0);

  c_dispatch_high_over_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start && (run_pick & high) != '0 && (runnable & ~high) != '0);

  c_dispatch_round_robin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start && ($countones(runnable & high) > 1
                    || ((runnable & high) == '0 && $countones(runnable) > 1)));

  c_dispatch_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush != '0);

  c_dispatch_wake :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wake_target != '0);

endmodule

bind hnl_job_mgr hnl_dispatch_cover #(.NUM_CORES_P(NUM_CORES_P)) u_dispatch_cover (.*);
