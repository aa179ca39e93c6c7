// Descriptor fetch cover points

module hnl_fetch_cover
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic                                           i_enable,
    input hnl_queue_view_t [ NUM_QUEUES-1:0]              i_view,
    input logic            [ NUM_QUEUES-1:0][PENDING_W-1:0] i_held_cnt,
    input logic                                           any_free,
    input logic            [ NUM_QUEUES-1:0]              entry_room,
    input logic            [ NUM_QUEUES-1:0]              eligible,
    input logic            [ NUM_QUEUES-1:0]              high,
    input logic            [ NUM_QUEUES-1:0]              grant,
    input logic                                           grant_valid
);

  logic [NUM_QUEUES-1:0] waiting;
  logic [NUM_QUEUES-1:0] cpl_ring_full;
  logic [NUM_QUEUES-1:0] held_full;
  logic [NUM_QUEUES-1:0] reserve_held;
  logic [NUM_QUEUES-1:0] flags_full;

  // Queues with posted descriptors that are held back
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      waiting[q] = i_enable && i_view[q].enabled && !i_view[q].aborting && !i_view[q].halted
          && (i_view[q].fetch_ptr != i_view[q].desc_tail);
      cpl_ring_full[q] = waiting[q] && (RING_ROOM_W'(i_view[q].cpl_alloc - i_view[q].cpl_tail)
                                        > RING_ROOM_W'(i_view[q].cpl_mask));
      flags_full[q] = waiting[q] && (RING_ROOM_W'(i_view[q].cpl_alloc - i_view[q].cpl_head)
                                     >= RING_ROOM_W'(CPL_FLAGS));
      held_full[q] = waiting[q] && (i_held_cnt[q] >= PENDING_W'(CPL_QUEUE_CAP));
      reserve_held[q] = waiting[q] && any_free && !entry_room[q]
          && (i_held_cnt[q] < PENDING_W'(CPL_QUEUE_CAP));
    end
  end

  c_fetch_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid && (grant & high) != '0);

  c_fetch_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid && (grant & ~high) != '0);

  c_fetch_high_over_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid && (grant & high) != '0 && (eligible & ~high) != '0);

  c_fetch_round_robin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid && ($countones(eligible & high) > 1
                      || ((eligible & high) == '0 && $countones(eligible) > 1)));

  c_fetch_cpl_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cpl_ring_full != '0);

  c_fetch_flag_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flags_full != '0);

  c_fetch_queue_cap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_full != '0);

  // A free entry is left for another queue's reserve
  c_fetch_reserve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reserve_held != '0);

  c_fetch_entries_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) waiting != '0 && !any_free);

endmodule

bind hnl_job_fetch hnl_fetch_cover u_fetch_cover (.*);
