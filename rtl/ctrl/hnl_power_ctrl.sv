// Core power controller

module hnl_power_ctrl
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter int NUM_CORES_P = NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_CORES_P-1:0] i_core_busy,
    input  logic [NUM_CORES_P-1:0] i_wake,
    output logic [NUM_CORES_P-1:0] o_core_awake,
    output logic [NUM_CORES_P-1:0] o_core_waking,
    output logic [NUM_CORES_P-1:0] o_core_clk_en,
    output logic [NUM_CORES_P-1:0] o_core_mem_en
);

  hnl_core_power_e [NUM_CORES_P-1:0]                    state_r;
  logic            [NUM_CORES_P-1:0][POWER_COUNT_W-1:0] count_r;

  for (genvar c = 0; c < NUM_CORES_P; c++) begin : g_core
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[c] <= CORE_ASLEEP;
        count_r[c] <= '0;
      end else begin
        case (state_r[c])
          CORE_ASLEEP: begin
            if (i_wake[c]) begin
              state_r[c] <= CORE_WAKING;
              count_r[c] <= '0;
            end
          end
          CORE_WAKING: begin
            count_r[c] <= count_r[c] + 1'b1;
            if (count_r[c] == POWER_COUNT_W'(WAKE_CYCLES - 1)) begin
              state_r[c] <= CORE_AWAKE;
              count_r[c] <= '0;
            end
          end
          CORE_AWAKE: begin
            // Sleep only after a run of idle cycles with no dispatch, so a
            // job dispatched just now has time to raise the core's busy.
            if (i_core_busy[c] || i_wake[c]) begin
              if (count_r[c] != '0) begin
                count_r[c] <= '0;
              end
            end else if (count_r[c] == POWER_COUNT_W'(SLEEP_DELAY - 1)) begin
              state_r[c] <= CORE_ASLEEP;
              count_r[c] <= '0;
            end else begin
              count_r[c] <= count_r[c] + 1'b1;
            end
          end
          default: begin
            state_r[c] <= CORE_ASLEEP;
          end
        endcase
      end
    end

    assign o_core_awake[c]  = (state_r[c] == CORE_AWAKE);
    assign o_core_waking[c] = (state_r[c] == CORE_WAKING);

    // Force the enables on in reset so the synchronous reset reaches every flop
    assign o_core_clk_en[c] = !i_rst_n || (state_r[c] != CORE_ASLEEP);
    assign o_core_mem_en[c] = !i_rst_n || (state_r[c] != CORE_ASLEEP);
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CORES_P; c++) begin : g_check
    a_enables_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |-> o_core_clk_en[c] && o_core_mem_en[c])
    else $error("%m: core %0d enables low in reset", c);

    a_busy_core_awake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_core_busy[c] && o_core_awake[c] |=> o_core_awake[c])
    else $error("%m: core %0d went to sleep while busy", c);

    a_asleep_gated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && state_r[c] == CORE_ASLEEP |-> !o_core_clk_en[c] && !o_core_mem_en[c])
    else $error("%m: core %0d asleep with enables high", c);

    a_wake_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c] == CORE_WAKING |-> ##[1:WAKE_CYCLES] o_core_awake[c])
    else $error("%m: core %0d did not finish waking", c);
  end
`endif

endmodule
