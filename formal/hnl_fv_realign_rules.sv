// Write realigner rules

// The realigner's own proof assumes the descriptors a write client sends and
// asserts the output rules. The write client's proof cuts the realigner out,
// so it asserts the descriptors and assumes the output rules instead.
`ifdef HNL_FV_REALIGN_CUT
`define HNL_FV_GIVEN assert
`define HNL_FV_RULE assume
`else
`define HNL_FV_GIVEN assume
`define HNL_FV_RULE assert
`endif

module hnl_fv_realign_rules
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
  import hnl_realign_rules_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Realigner ports
    input logic                   i_meta_valid,
    input logic                   i_meta_ready,
    input hnl_realign_meta_t      i_meta,
    input logic                   i_out_valid,
    input logic                   i_out_ready,
    input logic                   i_out_first,
    input logic                   i_out_last,
    input logic [ LANE_IDX_W-1:0] i_out_head,
    input logic [BEAT_BYTE_W-1:0] i_out_tail,
    input logic                   i_idle,

    // Follow the descriptor taken in this cycle
    input  logic                    i_pick,
    output logic [      OWED_W-1:0] o_owed,
    output logic                    o_armed,
    output hnl_realign_meta_t       o_meta,
    output logic [      OWED_W-1:0] o_ahead,
    output logic [     INDEX_W-1:0] o_index,
    output logic [     INDEX_W-1:0] o_beats
);

  logic take;
  logic fire;
  logic [OWED_W-1:0] owed_r;
  logic armed_r;
  hnl_realign_meta_t meta_r;
  logic [OWED_W-1:0] ahead_r;
  logic [INDEX_W-1:0] index_r;
  logic [INDEX_W-1:0] beats;

  assign take = i_meta_valid && i_meta_ready;
  assign fire = i_out_valid && i_out_ready;
  assign beats = out_beats(meta_r);

  // Count the bus beats owed for the descriptors taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + (take ? OWED_W'(out_beats(i_meta)) : '0) - OWED_W'(fire);
    end
  end

  // Count the beats ahead of the followed descriptor, then its own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      ahead_r <= '0;
      index_r <= '0;
    end else if (i_pick && take) begin
      armed_r <= 1'b1;
      ahead_r <= owed_r - OWED_W'(fire);
      index_r <= '0;
    end else if (fire) begin
      if (ahead_r != '0) begin
        ahead_r <= ahead_r - 1'b1;
      end else if (index_r < beats) begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick && take) begin
      meta_r <= i_meta;
    end
  end

  assign o_owed  = owed_r;
  assign o_armed = armed_r;
  assign o_meta  = meta_r;
  assign o_ahead = ahead_r;
  assign o_index = index_r;
  assign o_beats = beats;

  // Descriptors come from checked write requests
  a_realign_meta :
  `HNL_FV_GIVEN property (@(posedge i_clk) !i_rst_n || !i_meta_valid || meta_legal(i_meta));

  // Every bus beat of a followed descriptor strobes exactly the request's
  // bytes in that beat: from the first byte in its first beat, up to the end
  // in its last, and every byte of a beat between
  p_realign_strobes :
  `HNL_FV_RULE property (@(posedge i_clk) !i_rst_n
      || !(armed_r && ahead_r == '0 && index_r < beats && i_out_valid)
      || out_strobes(i_out_first, i_out_last, i_out_head, i_out_tail)
         == range_strobes(meta_r, index_r));

  // A beat comes out only while one is owed, and none is owed when idle
  p_realign_owed :
  `HNL_FV_RULE property (@(posedge i_clk) !i_rst_n || !i_out_valid || owed_r != '0);
  p_realign_idle :
  `HNL_FV_RULE property (@(posedge i_clk) !i_rst_n || !i_idle || owed_r == '0);

endmodule
