// Memory access counts of the job slots

module hnl_core_count
  import hnl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mem_en,

    // A dispatch starts the slot's count from zero
    input logic [NUM_SLOTS-1:0] i_start,

    // Call reads of the channel and extrinsic stores
    input logic i_sys_rd,
    input logic i_e1_rd,
    input logic i_e2_rd,
    input logic i_rd_slot,

    // Store writes: front end rows, extrinsics and clears
    input logic i_sys_wr,
    input logic i_sys_wr_slot,
    input logic i_e1_wr,
    input logic i_e1_wr_slot,
    input logic i_e2_wr,
    input logic i_e2_wr_slot,

    // Single-port parity store and permutation copies
    input logic                 i_par,
    input logic                 i_par_slot,
    input logic [NUM_SLOTS-1:0] i_perm,

    output logic [NUM_SLOTS-1:0][COUNT_W-1:0] o_accesses
);

  // Eight ports can count in one cycle
  localparam int INCREMENT_W = 4;

  logic [NUM_SLOTS-1:0][INCREMENT_W-1:0] increment;
  logic [NUM_SLOTS-1:0][INCREMENT_W-1:0] increment_r;
  logic [NUM_SLOTS-1:0][    COUNT_W-1:0] count_r;

  // Sum the enables of each slot
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic [7:0] port;
      port[0] = i_sys_rd && (i_rd_slot == 1'(slot));
      port[1] = i_e1_rd && (i_rd_slot == 1'(slot));
      port[2] = i_e2_rd && (i_rd_slot == 1'(slot));
      port[3] = i_sys_wr && (i_sys_wr_slot == 1'(slot));
      port[4] = i_e1_wr && (i_e1_wr_slot == 1'(slot));
      port[5] = i_e2_wr && (i_e2_wr_slot == 1'(slot));
      port[6] = i_par && (i_par_slot == 1'(slot));
      port[7] = i_perm[slot];
      increment[slot] = '0;
      if (i_mem_en) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          increment[slot] = increment[slot] + INCREMENT_W'(port[bit_index]);
        end
      end
    end
  end

  // Register the sums, then add them with saturation. A zero increment loads nothing, so
  // that synthesis can gate the counts of an idle slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      increment_r <= '0;
      count_r <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        logic [COUNT_W:0] sum;
        if ((increment[slot] != '0) || (increment_r[slot] != '0)) begin
          increment_r[slot] <= increment[slot];
        end
        sum = {1'b0, count_r[slot]} + (COUNT_W + 1)'(increment_r[slot]);
        if (i_start[slot]) begin
          count_r[slot] <= '0;
        end else if (increment_r[slot] != '0) begin
          count_r[slot] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
        end
      end
    end
  end

  assign o_accesses = count_r;

  // Assertions
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_check
    a_start_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_start[slot] |-> increment_r[slot] == '0 && increment[slot] == '0)
    else $error("%m: slot %0d dispatched while its memories are accessed", slot);
  end

  a_read_one_extrinsic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_e1_rd && i_e2_rd))
  else $error("%m: both extrinsic stores read in one cycle");

endmodule
