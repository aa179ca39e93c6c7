// Stream port protocol checks

module hnl_stream_port_checks
  import hnl_pkg::*;
#(
    parameter int CHANNELS = 16,
    parameter int CHANNEL_W = 4,
    parameter int BYTES_W = 12
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_llr_tvalid,
    input logic                 o_llr_tready,
    input logic [        127:0] i_llr_tdata,
    input logic [         15:0] i_llr_tkeep,
    input logic                 i_llr_tlast,
    input logic [CHANNEL_W-1:0] i_llr_tdest,
    input logic                 i_llr_tuser,
    input logic [ CHANNELS-1:0] o_llr_request,
    input logic                 i_bind_valid,
    input logic [CHANNEL_W-1:0] i_bind_channel,
    input logic [ JOB_ID_W-1:0] i_bind_job,
    input logic                 i_release_valid,
    input logic [ JOB_ID_W-1:0] i_release_job,
    input logic [CPL_ENTRIES-1:0] i_job_stop,
    input logic                 i_treq_valid,
    input logic                 o_treq_ready,
    input logic [CHANNEL_W-1:0] i_treq_channel,
    input logic [  BYTES_W-1:0] i_treq_bytes
);

  logic beat;
  logic in_packet_r;
  logic [JOB_ID_W-1:0] owner_r[CHANNELS];
  logic [CHANNELS-1:0] first_beat;
  logic [CHANNELS-1:0] withdraw;
  logic [CHANNELS-1:0] asked;

  assign beat = i_llr_tvalid && o_llr_tready;

  // Track packet boundaries and the job bound to each channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
    end else if (beat) begin
      in_packet_r <= !i_llr_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bind_valid) owner_r[i_bind_channel] <= i_bind_job;
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    assign first_beat[channel] = beat && !in_packet_r && (i_llr_tdest == CHANNEL_W'(channel));
    assign withdraw[channel] = i_job_stop[owner_r[channel]]
        || (i_release_valid && i_release_job == owner_r[channel]);
    assign asked[channel] = i_treq_valid && o_treq_ready && (i_treq_channel == CHANNEL_W'(channel))
        && (i_treq_bytes != '0);
  end

  // Source side: a beat and its payload are held until taken
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_tvalid && !o_llr_tready |=> i_llr_tvalid);
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_tvalid && !o_llr_tready |=> $stable({i_llr_tdata, i_llr_tkeep, i_llr_tlast, i_llr_tdest, i_llr_tuser}));

  // Unit side: nothing taken or requested during reset and in the first cycle after
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_llr_tready && o_llr_request == '0);

  // A request bit rises only after a load request with bytes on its channel, and
  // falls only after a first beat on its channel or a withdrawal of its job
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_request
    a_request_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_llr_request[channel] && !asked[channel] |=> !o_llr_request[channel]);
    a_request_fall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_llr_request[channel] && !first_beat[channel] && !withdraw[channel] |=> o_llr_request[channel]);
  end

endmodule
