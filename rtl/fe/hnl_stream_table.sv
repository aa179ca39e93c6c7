// Stream channel table

module hnl_stream_table
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int REC_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Binding
    input  logic                        i_bind_valid,
    input  logic [STREAM_CHANNEL_W-1:0] i_bind_channel,
    input  logic [        JOB_ID_W-1:0] i_bind_job,
    output logic [ STREAM_CHANNELS-1:0] o_bound,
    input  logic                        i_release_valid,
    input  logic [        JOB_ID_W-1:0] i_release_job,
    input  logic [     CPL_ENTRIES-1:0] i_job_stop,
    input  logic                        i_skip_valid,
    input  logic [STREAM_CHANNEL_W-1:0] i_skip_channel,

    // Load requests
    input  logic                        i_treq_valid,
    output logic                        o_treq_ready,
    input  logic [STREAM_CHANNEL_W-1:0] i_treq_channel,
    input  logic [        JOB_ID_W-1:0] i_treq_job,
    input  logic [  STREAM_BYTES_W-1:0] i_treq_bytes,
    input  logic                        i_treq_first,
    input  logic                        i_treq_last,
    input  logic [           REC_W-1:0] i_treq_rec,
    output logic [ STREAM_CHANNELS-1:0] o_request,
    output logic [ STREAM_CHANNELS-1:0] o_pending,

    // Packet starts
    output logic              [ STREAM_CHANNELS-1:0] o_requested,
    output logic              [ STREAM_CHANNELS-1:0] o_first,
    output logic              [ STREAM_CHANNELS-1:0] o_skip,
    input  logic                                     i_start_valid,
    input  logic              [STREAM_CHANNEL_W-1:0] i_start_channel,
    input  hnl_stream_start_e                        i_start_kind,
    input  logic                                     i_start_mark,
    output logic              [        JOB_ID_W-1:0] o_start_job,
    output logic              [  STREAM_BYTES_W-1:0] o_start_bytes,
    output logic              [           REC_W-1:0] o_start_rec,
    input  logic              [ STREAM_CHANNELS-1:0] i_hold,

    // Dropped packets
    input  logic                                              i_drop_valid,
    input  logic [STREAM_CHANNEL_W-1:0]                       i_drop_channel,
    output logic [ STREAM_CHANNELS-1:0][STREAM_DROPPED_W-1:0] o_dropped,

    // Loads without a packet
    input  logic             [STREAM_CHANNELS-1:0] i_slot_block,
    output logic                                   o_slot_valid,
    input  logic                                   i_slot_take,
    output hnl_stream_load_e                       o_slot_status,
    output logic             [       JOB_ID_W-1:0] o_slot_job,
    output logic             [          REC_W-1:0] o_slot_rec
);

  logic             [ STREAM_CHANNELS-1:0]                       bound_r;
  logic             [ STREAM_CHANNELS-1:0]                       bound_nxt;
  logic             [ STREAM_CHANNELS-1:0][        JOB_ID_W-1:0] bound_job_r;
  logic             [ STREAM_CHANNELS-1:0]                       closing_r;
  logic             [ STREAM_CHANNELS-1:0]                       closing_nxt;
  logic             [ STREAM_CHANNELS-1:0]                       request_r;
  logic             [ STREAM_CHANNELS-1:0]                       request_nxt;
  logic             [ STREAM_CHANNELS-1:0]                       resolved_r;
  logic             [ STREAM_CHANNELS-1:0]                       resolved_nxt;
  hnl_stream_load_e [ STREAM_CHANNELS-1:0]                       status_r;
  hnl_stream_load_e [ STREAM_CHANNELS-1:0]                       status_nxt;
  logic             [ STREAM_CHANNELS-1:0][        JOB_ID_W-1:0] job_r;
  logic             [ STREAM_CHANNELS-1:0][  STREAM_BYTES_W-1:0] bytes_r;
  logic             [ STREAM_CHANNELS-1:0]                       first_r;
  logic             [ STREAM_CHANNELS-1:0][           REC_W-1:0] rec_r;
  logic             [ STREAM_CHANNELS-1:0][STREAM_DROPPED_W-1:0] dropped_r;
  logic             [ STREAM_CHANNELS-1:0]                       withdraw;
  logic             [ STREAM_CHANNELS-1:0]                       offer;
  logic                                                          accept;
  logic                                                          accept_stopped;
  logic                                                          drop_valid_r;
  logic             [STREAM_CHANNEL_W-1:0]                       drop_channel_r;
  logic             [STREAM_CHANNEL_W-1:0]                       slot_channel;

  // Chains to skip
  logic             [ STREAM_CHANNELS-1:0]                       owing_r;
  logic             [ STREAM_CHANNELS-1:0]                       owing_nxt;
  logic             [ STREAM_CHANNELS-1:0][   STREAM_SKIP_W-1:0] skip_r;
  logic             [ STREAM_CHANNELS-1:0][   STREAM_SKIP_W-1:0] skip_nxt;
  logic             [ STREAM_CHANNELS-1:0][   STREAM_SKIP_W-1:0] held_r;
  logic             [ STREAM_CHANNELS-1:0][   STREAM_SKIP_W-1:0] held_nxt;
  logic             [ STREAM_CHANNELS-1:0]                       skip_any_r;
  logic             [ STREAM_CHANNELS-1:0]                       bound_ending;
  logic             [ STREAM_CHANNELS-1:0]                       chain_start;
  logic             [ STREAM_CHANNELS-1:0]                       mark_drop;

  function automatic logic [STREAM_SKIP_W-1:0] saturate(logic [STREAM_SKIP_W+1:0] count);
    if (count > (STREAM_SKIP_W + 2)'(STREAM_SKIP_MAX)) begin
      return STREAM_SKIP_W'(STREAM_SKIP_MAX);
    end
    return count[STREAM_SKIP_W-1:0];
  endfunction

  // Take a request of the bound job into a free slot
  assign o_treq_ready = bound_r[i_treq_channel] && bound_job_r[i_treq_channel] == i_treq_job &&
      !request_r[i_treq_channel] && !resolved_r[i_treq_channel];
  assign accept = i_treq_valid && o_treq_ready;

  // A request of a job that is already stopping is withdrawn before it rises
  assign accept_stopped = i_job_stop[i_treq_job] || (i_release_valid && i_release_job == i_treq_job);

  always_ff @(posedge i_clk) begin
    if (accept) begin
      job_r[i_treq_channel]   <= i_treq_job;
      bytes_r[i_treq_channel] <= i_treq_bytes;
      first_r[i_treq_channel] <= i_treq_first;
      rec_r[i_treq_channel]   <= i_treq_rec;
    end
  end

  // Withdraw the requests of stopping and ended jobs
  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      withdraw[channel] = request_r[channel] &&
          (i_job_stop[job_r[channel]] || (i_release_valid && i_release_job == job_r[channel]));
    end
  end

  assign o_requested = request_r & ~withdraw;
  assign o_first = first_r;

  // Hand the slot fields to the receiver at a packet start
  assign o_start_job = job_r[i_start_channel];
  assign o_start_bytes = bytes_r[i_start_channel];
  assign o_start_rec = rec_r[i_start_channel];

  // Pick the lowest channel whose resolved slot has no earlier packet waiting
  assign offer = resolved_r & ~i_slot_block;

  always_comb begin
    slot_channel = '0;
    for (int channel = STREAM_CHANNELS - 1; channel >= 0; channel--) begin
      if (offer[channel]) begin
        slot_channel = STREAM_CHANNEL_W'(channel);
      end
    end
  end

  assign o_slot_valid = |offer;
  assign o_slot_status = status_r[slot_channel];
  assign o_slot_job = job_r[slot_channel];
  assign o_slot_rec = rec_r[slot_channel];

  // Step each slot and binding
  always_comb begin
    request_nxt  = request_r;
    resolved_nxt = resolved_r;
    status_nxt   = status_r;
    closing_nxt  = closing_r;
    bound_nxt    = bound_r;

    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (withdraw[channel]) begin
        request_nxt[channel]  = 1'b0;
        resolved_nxt[channel] = 1'b1;
        status_nxt[channel]   = STREAM_LOAD_WITHDRAWN;
        closing_nxt[channel]  = 1'b0;
      end
    end

    if (i_start_valid && i_start_kind == STREAM_START_STORE) begin
      request_nxt[i_start_channel] = 1'b0;
    end
    if (i_start_valid && i_start_kind == STREAM_START_MARK) begin
      request_nxt[i_start_channel]  = 1'b0;
      resolved_nxt[i_start_channel] = 1'b1;
      status_nxt[i_start_channel]   = STREAM_LOAD_FRAMING;
    end

    if (accept) begin
      closing_nxt[i_treq_channel] = i_treq_last;
      if (i_treq_bytes == '0) begin
        resolved_nxt[i_treq_channel] = 1'b1;
        status_nxt[i_treq_channel]   = STREAM_LOAD_EMPTY;
      end else if (accept_stopped) begin
        resolved_nxt[i_treq_channel] = 1'b1;
        status_nxt[i_treq_channel]   = STREAM_LOAD_WITHDRAWN;
        closing_nxt[i_treq_channel]  = 1'b0;
      end else begin
        request_nxt[i_treq_channel] = 1'b1;
      end
    end

    if (i_slot_take) begin
      resolved_nxt[slot_channel] = 1'b0;
    end

    // Free a channel once its last request has no packet left to take
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (closing_nxt[channel] && !request_nxt[channel] && !i_hold[channel]) begin
        bound_nxt[channel]   = 1'b0;
        closing_nxt[channel] = 1'b0;
      end
      if (i_release_valid && bound_job_r[channel] == i_release_job) begin
        bound_nxt[channel]   = 1'b0;
        closing_nxt[channel] = 1'b0;
      end
    end

    if (i_bind_valid) begin
      bound_nxt[i_bind_channel]   = 1'b1;
      closing_nxt[i_bind_channel] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r    <= '0;
      closing_r  <= '0;
      request_r  <= '0;
      resolved_r <= '0;
      status_r   <= {STREAM_CHANNELS{STREAM_LOAD_DATA}};
    end else begin
      bound_r    <= bound_nxt;
      closing_r  <= closing_nxt;
      request_r  <= request_nxt;
      resolved_r <= resolved_nxt;
      status_r   <= status_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_job_r <= '0;
    end else if (i_bind_valid) begin
      bound_job_r[i_bind_channel] <= i_bind_job;
    end
  end

  assign o_bound   = bound_r;
  assign o_request = request_r;
  assign o_pending = request_r;

  // Find each channel's job end, chain start and dropped mark
  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      bound_ending[channel] = bound_r[channel] && (i_job_stop[bound_job_r[channel]] ||
          (i_release_valid && i_release_job == bound_job_r[channel]));
      chain_start[channel] = i_start_valid && i_start_kind == STREAM_START_STORE &&
          i_start_channel == STREAM_CHANNEL_W'(channel) && first_r[channel];
      mark_drop[channel] = i_start_valid && i_start_mark && i_start_channel == STREAM_CHANNEL_W'(channel) &&
          (i_start_kind == STREAM_START_UNREQUESTED || i_start_kind == STREAM_START_RESYNC);
    end
  end

  // Count the chains to skip. The sums that do not depend on the port are formed first, so
  // that a first beat only picks among them.
  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      logic                     report;
      logic                     keep;
      logic [STREAM_SKIP_W+1:0] started_sum;
      logic [STREAM_SKIP_W+1:0] other_sum;
      logic [STREAM_SKIP_W+1:0] other_less;
      logic [  STREAM_SKIP_W:0] held_sum;

      report = i_skip_valid && i_skip_channel == STREAM_CHANNEL_W'(channel);
      keep = owing_r[channel] && !bound_ending[channel];
      started_sum = (STREAM_SKIP_W + 2)'(skip_r[channel]) + (STREAM_SKIP_W + 2)'(held_r[channel]) +
          (STREAM_SKIP_W + 2)'(report);
      other_sum = keep ? (STREAM_SKIP_W + 2)'(skip_r[channel]) :
          started_sum + (STREAM_SKIP_W + 2)'(owing_r[channel]);
      other_less = (other_sum == '0) ? '0 : other_sum - 1'b1;
      held_sum = (STREAM_SKIP_W + 1)'(held_r[channel]) + (STREAM_SKIP_W + 1)'(report);

      if (chain_start[channel]) begin
        skip_nxt[channel] = saturate(started_sum);
      end else if (mark_drop[channel]) begin
        skip_nxt[channel] = saturate(other_less);
      end else begin
        skip_nxt[channel] = saturate(other_sum);
      end

      held_nxt[channel] = (keep && !chain_start[channel]) ?
          saturate((STREAM_SKIP_W + 2)'(held_sum)) : '0;
      owing_nxt[channel] = keep && !chain_start[channel];
      if (i_bind_valid && i_bind_channel == STREAM_CHANNEL_W'(channel)) begin
        owing_nxt[channel] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owing_r    <= '0;
      skip_r     <= '0;
      held_r     <= '0;
      skip_any_r <= '0;
    end else begin
      owing_r <= owing_nxt;
      skip_r  <= skip_nxt;
      held_r  <= held_nxt;
      for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
        skip_any_r[channel] <= skip_nxt[channel] != '0;
      end
    end
  end

  assign o_skip = skip_any_r;

  // Count dropped packets a cycle late, each channel with its own adder, to keep them off the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r   <= 1'b0;
      drop_channel_r <= '0;
    end else begin
      drop_valid_r   <= i_drop_valid;
      drop_channel_r <= i_drop_channel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
    end else begin
      for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
        if (drop_valid_r && drop_channel_r == STREAM_CHANNEL_W'(channel)) begin
          dropped_r[channel] <= dropped_r[channel] + 1'b1;
        end
      end
    end
  end

  assign o_dropped = dropped_r;

  // Assertions
`ifndef SYNTHESIS
  a_bind_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bind_valid |-> !bound_r[i_bind_channel])
  else $error("%m: channel %0d bound while bound", i_bind_channel);

  a_request_bound_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_treq_valid |-> (bound_r[i_treq_channel] && bound_job_r[i_treq_channel] == i_treq_job) ||
      (i_bind_valid && i_bind_channel == i_treq_channel && i_bind_job == i_treq_job))
  else
    $error(
        "%m: job %0d asked on channel %0d, which is not bound to it", i_treq_job, i_treq_channel
    );

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_treq_valid && !o_treq_ready |=> i_treq_valid && $stable(
      {i_treq_channel, i_treq_job, i_treq_bytes, i_treq_first, i_treq_last, i_treq_rec}
  ))
  else $error("%m: load request dropped or changed before it was taken");

  a_first_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_treq_valid && i_treq_first |-> i_treq_bytes != '0)
  else $error("%m: first request of job %0d without bytes", i_treq_job);

  a_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_treq_valid |-> int'(i_treq_bytes) <= STREAM_BYTES_MAX)
  else $error("%m: request of %0d bytes", i_treq_bytes);

  a_slot_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (request_r & resolved_r) == '0)
  else $error("%m: slot both requested and resolved");

  a_start_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && i_start_kind != STREAM_START_UNREQUESTED |-> o_requested[i_start_channel])
  else $error("%m: packet taken on channel %0d, which has no request", i_start_channel);

  // A packet answers only the job bound to its channel
  a_start_bound_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && i_start_kind == STREAM_START_STORE |->
      bound_r[i_start_channel] && bound_job_r[i_start_channel] == job_r[i_start_channel])
  else $error("%m: packet of channel %0d taken for a job it is not bound to", i_start_channel);

  // A marked packet is never a chain start while the channel has chains to skip
  a_skip_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && i_start_kind == STREAM_START_STORE && first_r[i_start_channel] |->
      !skip_any_r[i_start_channel])
  else $error("%m: chain start taken on channel %0d with chains to skip", i_start_channel);

  a_bind_not_owing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bind_valid |-> !owing_r[i_bind_channel])
  else $error("%m: channel %0d bound while its last job owes a chain start", i_bind_channel);

  for (genvar channel = 0; channel < STREAM_CHANNELS; channel++) begin : g_checks
    a_owing_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owing_r[channel] |-> bound_r[channel])
    else $error("%m: channel %0d owes a chain start while free", channel);

    a_held_owing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[channel] != '0 |-> owing_r[channel])
    else $error("%m: channel %0d holds chains with no job before them", channel);

    a_skip_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_any_r[channel] == (skip_r[channel] != '0))
    else $error("%m: skip flag of channel %0d disagrees with its count", channel);

    // The withdrawal makes a first beat in the stop cycle unrequested, so a chain start and
    // the end of its job never meet
    a_start_not_ending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain_start[channel] |-> owing_r[channel] && !bound_ending[channel])
    else $error("%m: chain start of channel %0d in the cycle its job ends", channel);

    a_request_fall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        request_r[channel] && !request_nxt[channel] |->
        withdraw[channel] || (i_start_valid && i_start_channel == channel))
    else $error("%m: request of channel %0d fell without a packet or a stop", channel);

    a_request_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        request_r[channel] |-> bound_r[channel] || withdraw[channel])
    else $error("%m: request of channel %0d outlived its binding", channel);

    for (genvar other = channel + 1; other < STREAM_CHANNELS; other++) begin : g_pairs
      a_job_one_channel :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          bound_r[channel] && bound_r[other] |-> bound_job_r[channel] != bound_job_r[other])
      else
        $error("%m: job %0d bound to channels %0d and %0d", bound_job_r[channel], channel, other);
    end
  end
`endif

endmodule
