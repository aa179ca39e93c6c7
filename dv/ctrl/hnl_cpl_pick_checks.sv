// Record pick order checks

module hnl_cpl_pick_checks
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input hnl_entry_state_e [CPL_ENTRIES-1:0] i_ent_state,
    input logic [CPL_ENTRIES-1:0][QUEUE_W-1:0] i_ent_queue,
    input logic [CPL_ENTRIES-1:0][RING_IDX_W-1:0] i_ent_pos,
    input logic [QUEUE_W-1:0] last_queue_r,
    input logic pick_valid_r,
    input logic [JOB_ID_W-1:0] pick_entry_r
);

  logic model_valid;
  int model_entry;
  logic [1:0] valid_d;
  int entry_d[2];

  // Round robin after the last queue served, lowest position within a queue
  always_comb begin
    int best_rank;
    logic [POS_CMP_W-1:0] best_pos;
    model_valid = 1'b0;
    model_entry = 0;
    best_rank = NUM_QUEUES;
    best_pos = '0;
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (i_ent_state[e] == ENT_DONE) begin
        int rank;
        logic [POS_CMP_W-1:0] pos;
        rank = (int'(i_ent_queue[e]) - int'(last_queue_r) - 1 + 2 * NUM_QUEUES) % NUM_QUEUES;
        pos = i_ent_pos[e][POS_CMP_W-1:0];
        if (!model_valid || rank < best_rank || (rank == best_rank && pos_before(pos, best_pos))) begin
          model_valid = 1'b1;
          model_entry = e;
          best_rank = rank;
          best_pos = pos;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[0], model_valid};
      entry_d[1] <= entry_d[0];
      entry_d[0] <= model_entry;
    end
  end

  a_pick_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_d[1] |-> pick_valid_r && int'(pick_entry_r) == entry_d[1])
  else $error("%m: picked entry %0d, the order gives %0d", pick_entry_r, entry_d[1]);

endmodule

bind hnl_job_cpl_writer hnl_cpl_pick_checks u_pick_checks (.*);
