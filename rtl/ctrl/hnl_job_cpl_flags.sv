// Completion written flags

module hnl_job_cpl_flags
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Record answered OKAY at its position
    input logic                  i_set_valid,
    input logic [   QUEUE_W-1:0] i_set_queue,
    input logic [RING_IDX_W-1:0] i_set_pos,

    input  logic [NUM_QUEUES-1:0]                 i_clear,
    input  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] i_head,
    output logic [NUM_QUEUES-1:0]                 o_step
);

  logic [NUM_QUEUES-1:0][CPL_FLAGS-1:0] written_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [CPL_FLAG_W-1:0] head_slot;
    logic [CPL_FLAG_W-1:0] set_slot;
    logic set_here;

    assign head_slot = i_head[q][CPL_FLAG_W-1:0];
    assign set_slot  = i_set_pos[CPL_FLAG_W-1:0];
    assign set_here  = i_set_valid && (i_set_queue == QUEUE_W'(q));
    assign o_step[q] = written_r[q][head_slot];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        written_r[q] <= '0;
      end else if (i_clear[q]) begin
        written_r[q] <= '0;
      end else begin
        if (set_here) begin
          written_r[q][set_slot] <= 1'b1;
        end

        // Pass the head's record and free its flag for the position 128 on
        if (o_step[q]) begin
          written_r[q][head_slot] <= 1'b0;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic unused_pos;
  assign unused_pos = ^i_set_pos[RING_IDX_W-1:CPL_FLAG_W];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    a_set_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_queue[q].set_here |-> !written_r[q][g_queue[q].set_slot])
    else $error("%m: queue %0d written flag of position %0d set twice", q, i_set_pos);

    a_set_not_at_head_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_queue[q].set_here && o_step[q] |-> g_queue[q].set_slot != g_queue[q].head_slot)
    else $error("%m: queue %0d record answered at a position the head passes", q);

    a_no_set_while_clearing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear[q] |-> !g_queue[q].set_here && written_r[q][g_queue[q].head_slot] == 1'b0)
    else $error("%m: queue %0d flags cleared with a record at its head", q);
  end
`endif

endmodule
