// Stream input cover points

module hnl_stream_cover
  import hnl_pkg::*;
#(
    parameter int CHANNELS = 16,
    parameter int CHANNEL_W = 4,
    parameter int BYTES_W = 12
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_llr_tvalid,
    input logic                   o_llr_tready,
    input logic                   i_llr_tlast,
    input logic [  CHANNEL_W-1:0] i_llr_tdest,
    input logic                   i_llr_tuser,
    input logic [   CHANNELS-1:0] o_llr_request,
    input logic                   i_bind_valid,
    input logic [  CHANNEL_W-1:0] i_bind_channel,
    input logic [   JOB_ID_W-1:0] i_bind_job,
    input logic                   i_release_valid,
    input logic [   JOB_ID_W-1:0] i_release_job,
    input logic [CPL_ENTRIES-1:0] i_job_stop,
    input logic                   i_treq_valid,
    input logic                   o_treq_ready,
    input logic [  CHANNEL_W-1:0] i_treq_channel,
    input logic [    BYTES_W-1:0] i_treq_bytes,
    input logic                   i_treq_first,
    input logic [   CHANNELS-1:0] i_skip_any,
    input logic                   o_framing_error,
    input logic [            2:0] o_framing_kind
);

  localparam int POINTS = 10;

  // Point indices, also used by the testbench to report the counts
  localparam int BOTH_FULL = 0;
  localparam int FRAMING_SHORT = 1;
  localparam int FRAMING_LONG = 2;
  localparam int FRAMING_KEEP = 3;
  localparam int FRAMING_MARK = 4;
  localparam int FRAMING_OVERSIZE = 5;
  localparam int RESYNC_DROP = 6;
  localparam int UNREQUESTED_DROP = 7;
  localparam int WITHDRAWN_MID_PACKET = 8;
  localparam int SKIP_DROP = 9;

  logic beat;
  logic first;
  logic live_r;
  logic in_packet_r;
  logic answering_r;
  logic [CHANNEL_W-1:0] packet_channel_r;
  logic [CHANNELS-1:0] request_first_r;
  logic [JOB_ID_W-1:0] owner_r[CHANNELS];
  logic [JOB_ID_W-1:0] packet_owner;
  logic [POINTS-1:0] hit;
  int counts[POINTS];

  assign beat = i_llr_tvalid && o_llr_tready;
  assign first = beat && !in_packet_r;
  assign packet_owner = owner_r[packet_channel_r];

  // Follow packets, the first-request flag of each channel and each channel's job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      in_packet_r <= 1'b0;
      answering_r <= 1'b0;
      request_first_r <= '0;
    end else begin
      live_r <= 1'b1;
      if (beat) begin
        in_packet_r <= !i_llr_tlast;
        if (first) begin
          packet_channel_r <= i_llr_tdest;
          answering_r <= o_llr_request[i_llr_tdest]
              && !(request_first_r[i_llr_tdest] && (!i_llr_tuser || i_skip_any[i_llr_tdest]));
        end
      end
      if (beat && i_llr_tlast) answering_r <= 1'b0;
      if (i_treq_valid && o_treq_ready && i_treq_bytes != '0) request_first_r[i_treq_channel] <= i_treq_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bind_valid) owner_r[i_bind_channel] <= i_bind_job;
  end

  // A beat held back outside the first cycle after reset means both buffers are full
  assign hit[BOTH_FULL] = live_r && i_llr_tvalid && !o_llr_tready;
  assign hit[FRAMING_SHORT] = o_framing_error && o_framing_kind == 3'd0;
  assign hit[FRAMING_LONG] = o_framing_error && o_framing_kind == 3'd1;
  assign hit[FRAMING_KEEP] = o_framing_error && o_framing_kind == 3'd2;
  assign hit[FRAMING_MARK] = o_framing_error && o_framing_kind == 3'd3;
  assign hit[FRAMING_OVERSIZE] = o_framing_error && o_framing_kind == 3'd4;
  assign hit[RESYNC_DROP] = first && o_llr_request[i_llr_tdest] && request_first_r[i_llr_tdest] && !i_llr_tuser;
  assign hit[UNREQUESTED_DROP] = first && !o_llr_request[i_llr_tdest];
  assign hit[SKIP_DROP] = first && o_llr_request[i_llr_tdest] && request_first_r[i_llr_tdest] && i_llr_tuser
      && i_skip_any[i_llr_tdest];
  assign hit[WITHDRAWN_MID_PACKET] = answering_r && !(beat && i_llr_tlast)
      && (i_job_stop[packet_owner] || (i_release_valid && i_release_job == packet_owner));

  initial begin
    for (int point = 0; point < POINTS; point++) counts[point] = 0;
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int point = 0; point < POINTS; point++) begin
        if (hit[point] === 1'b1) counts[point]++;
      end
    end
  end

  function automatic string point_name(int point);
    case (point)
      BOTH_FULL: return "c_both_buffers_full";
      FRAMING_SHORT: return "c_framing_short";
      FRAMING_LONG: return "c_framing_long";
      FRAMING_KEEP: return "c_framing_keep";
      FRAMING_MARK: return "c_framing_mark";
      FRAMING_OVERSIZE: return "c_framing_oversize";
      RESYNC_DROP: return "c_resync_drop";
      UNREQUESTED_DROP: return "c_unrequested_drop";
      SKIP_DROP: return "c_skip_drop";
      default: return "c_withdrawn_mid_packet";
    endcase
  endfunction

  c_both_buffers_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[BOTH_FULL]);
  c_framing_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[FRAMING_SHORT]);
  c_framing_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[FRAMING_LONG]);
  c_framing_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[FRAMING_KEEP]);
  c_framing_mark :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[FRAMING_MARK]);
  c_framing_oversize :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[FRAMING_OVERSIZE]);
  c_resync_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[RESYNC_DROP]);
  c_unrequested_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[UNREQUESTED_DROP]);
  c_withdrawn_mid_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[WITHDRAWN_MID_PACKET]);
  c_skip_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[SKIP_DROP]);

endmodule
