// Stream input proof harness

module hnl_fv_stream
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int FAIR_CYCLES = 0,
    parameter int FAIR_BEATS  = 2
) (
    input logic i_clk,

    // AXI4-Stream source
    input logic                        i_llr_tvalid,
    input logic [   STREAM_BEAT_W-1:0] i_llr_tdata,
    input logic [   STREAM_KEEP_W-1:0] i_llr_tkeep,
    input logic                        i_llr_tlast,
    input logic [STREAM_CHANNEL_W-1:0] i_llr_tdest,
    input logic                        i_llr_tuser,

    // Job manager
    input logic                        i_bind_valid,
    input logic [STREAM_CHANNEL_W-1:0] i_bind_channel,
    input logic [        JOB_ID_W-1:0] i_bind_job,
    input logic                        i_release_valid,
    input logic [        JOB_ID_W-1:0] i_release_job,
    input logic [     CPL_ENTRIES-1:0] i_job_stop,
    input logic                        i_skip_valid,
    input logic [STREAM_CHANNEL_W-1:0] i_skip_channel,

    // Front end, whose record bit marks the followed request
    input logic                        i_treq_valid,
    input logic [STREAM_CHANNEL_W-1:0] i_treq_channel,
    input logic [        JOB_ID_W-1:0] i_treq_job,
    input logic [  STREAM_BYTES_W-1:0] i_treq_bytes,
    input logic                        i_treq_first,
    input logic                        i_treq_last,
    input logic                        i_treq_rec,
    input logic                        i_load_ready,
    input logic [  STREAM_COUNT_W-1:0] i_byte_consume
);

`ifdef HNL_FV_STREAM_BIND
  localparam bit CHECK_BIND = 1'b1;
`else
  localparam bit CHECK_BIND = 1'b0;
`endif
`ifdef HNL_FV_STREAM_REQUEST
  localparam bit CHECK_REQUEST = 1'b1;
`else
  localparam bit CHECK_REQUEST = 1'b0;
`endif
`ifdef HNL_FV_STREAM_ADMIT
  localparam bit CHECK_ADMIT = 1'b1;
`else
  localparam bit CHECK_ADMIT = 1'b0;
`endif
`ifdef HNL_FV_STREAM_PROGRESS
  localparam bit CHECK_PROGRESS = 1'b1;
`elsif HNL_FV_STREAM_COVER
  localparam bit CHECK_PROGRESS = 1'b1;
`else
  localparam bit CHECK_PROGRESS = 1'b0;
`endif
`ifdef HNL_FV_STREAM_FAIR
  localparam bit FAIR = 1'b1;
`else
  localparam bit FAIR = CHECK_PROGRESS;
`endif

  // Entries of the packet buffer's byte queue
  localparam int QUEUE_ENTRIES = 4;

  logic rst_n;
  logic started_r = 1'b0;
  logic [STREAM_CHANNEL_W-1:0] progress_channel;

  // No reset and no initial value, so the solver picks the channel once
  always_ff @(posedge i_clk) progress_channel <= progress_channel;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  logic                                                            llr_tready;
  logic             [ STREAM_CHANNELS-1:0]                         llr_request;
  logic             [ STREAM_CHANNELS-1:0]                         bound;
  logic                                                            treq_ready;
  logic             [ STREAM_CHANNELS-1:0]                         pending;
  logic                                                            load_valid;
  hnl_stream_load_e                                                load_status;
  logic                                                            load_rec;
  logic             [        JOB_ID_W-1:0]                         load_job;
  logic             [  STREAM_BYTES_W-1:0]                         load_bytes;
  logic             [STREAM_BEAT_BYTES-1:0][                  7:0] byte_window;
  logic             [  STREAM_COUNT_W-1:0]                         byte_count;
  logic                                                            framing_error;
  hnl_stream_framing_e                                             framing_kind;
  logic             [ STREAM_CHANNELS-1:0][STREAM_DROPPED_W-1:0]   dropped;
  logic                                                            idle;
  logic                                                            fair;

  hnl_stream_in #(
      .REC_W(1)
  ) u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_llr_tvalid   (i_llr_tvalid),
      .o_llr_tready   (llr_tready),
      .i_llr_tdata    (i_llr_tdata),
      .i_llr_tkeep    (i_llr_tkeep),
      .i_llr_tlast    (i_llr_tlast),
      .i_llr_tdest    (i_llr_tdest),
      .i_llr_tuser    (i_llr_tuser),
      .o_llr_request  (llr_request),
      .i_bind_valid   (i_bind_valid),
      .i_bind_channel (i_bind_channel),
      .i_bind_job     (i_bind_job),
      .o_bound        (bound),
      .i_release_valid(i_release_valid),
      .i_release_job  (i_release_job),
      .i_job_stop     (i_job_stop),
      .i_skip_valid   (i_skip_valid),
      .i_skip_channel (i_skip_channel),
      .i_treq_valid   (i_treq_valid),
      .o_treq_ready   (treq_ready),
      .i_treq_channel (i_treq_channel),
      .i_treq_job     (i_treq_job),
      .i_treq_bytes   (i_treq_bytes),
      .i_treq_first   (i_treq_first),
      .i_treq_last    (i_treq_last),
      .i_treq_rec     (i_treq_rec),
      .o_pending      (pending),
      .o_load_valid   (load_valid),
      .i_load_ready   (i_load_ready),
      .o_load_status  (load_status),
      .o_load_rec     (load_rec),
      .o_load_job     (load_job),
      .o_load_bytes   (load_bytes),
      .o_byte_window  (byte_window),
      .o_byte_count   (byte_count),
      .i_byte_consume (i_byte_consume),
      .o_framing_error(framing_error),
      .o_framing_kind (framing_kind),
      .o_dropped      (dropped),
      .o_idle         (idle)
  );

  hnl_stream_props #(
      .REC_W         (1),
      .FAIR_CYCLES   (FAIR_CYCLES),
      .FAIR_BEATS    (FAIR_BEATS),
      .PROGRESS_ALL  (1'b0),
      .CHECK_BIND    (CHECK_BIND),
      .CHECK_REQUEST (CHECK_REQUEST),
      .CHECK_ADMIT   (CHECK_ADMIT),
      .CHECK_PROGRESS(CHECK_PROGRESS)
  ) u_props (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_llr_tvalid      (i_llr_tvalid),
      .o_llr_tready      (llr_tready),
      .i_llr_tlast       (i_llr_tlast),
      .i_llr_tdest       (i_llr_tdest),
      .i_llr_tuser       (i_llr_tuser),
      .o_llr_request     (llr_request),
      .i_bind_valid      (i_bind_valid),
      .i_bind_channel    (i_bind_channel),
      .i_bind_job        (i_bind_job),
      .o_bound           (bound),
      .i_release_valid   (i_release_valid),
      .i_release_job     (i_release_job),
      .i_job_stop        (i_job_stop),
      .i_skip_valid      (i_skip_valid),
      .i_skip_channel    (i_skip_channel),
      .i_treq_valid      (i_treq_valid),
      .o_treq_ready      (treq_ready),
      .i_treq_channel    (i_treq_channel),
      .i_treq_job        (i_treq_job),
      .i_treq_bytes      (i_treq_bytes),
      .i_treq_first      (i_treq_first),
      .i_treq_rec        (i_treq_rec),
      .o_load_valid      (load_valid),
      .i_load_ready      (i_load_ready),
      .o_load_status     (load_status),
      .o_load_rec        (load_rec),
      .o_load_job        (load_job),
      .o_byte_count      (byte_count),
      .i_byte_consume    (i_byte_consume),
      .i_follow_pick     (i_treq_rec),
      .i_progress_channel(progress_channel),
      .o_fair            (fair)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic                        tvalid_r;
  logic                        tready_r;
  logic [   STREAM_KEEP_W-1:0] tkeep_r;
  logic                        tlast_r;
  logic [STREAM_CHANNEL_W-1:0] tdest_r;
  logic                        tuser_r;
  logic [STREAM_CHANNEL_W-1:0] packet_channel_r;
  logic                        bind_valid_r;
  logic [STREAM_CHANNEL_W-1:0] bind_channel_r;
  logic [     CPL_ENTRIES-1:0] live_r;
  logic [ STREAM_CHANNELS-1:0] last_asked_r;
  logic [ STREAM_CHANNELS-1:0] asked_r;
  logic                        treq_valid_r;
  logic                        treq_ready_r;
  logic [STREAM_CHANNEL_W-1:0] treq_channel_r;
  logic [        JOB_ID_W-1:0] treq_job_r;
  logic [  STREAM_BYTES_W-1:0] treq_bytes_r;
  logic                        treq_first_r;
  logic                        treq_last_r;
  logic                        treq_rec_r;

  always_ff @(posedge i_clk) begin
    tvalid_r       <= i_llr_tvalid;
    tready_r       <= llr_tready;
    tkeep_r        <= i_llr_tkeep;
    tlast_r        <= i_llr_tlast;
    tdest_r        <= i_llr_tdest;
    tuser_r        <= i_llr_tuser;
    bind_valid_r   <= i_bind_valid;
    bind_channel_r <= i_bind_channel;
    treq_valid_r   <= i_treq_valid;
    treq_ready_r   <= treq_ready;
    treq_channel_r <= i_treq_channel;
    treq_job_r     <= i_treq_job;
    treq_bytes_r   <= i_treq_bytes;
    treq_first_r   <= i_treq_first;
    treq_last_r    <= i_treq_last;
    treq_rec_r     <= i_treq_rec;
    if (i_llr_tvalid && llr_tready && !u_props.in_packet_r) begin
      packet_channel_r <= i_llr_tdest;
    end
  end

  // Track live jobs and the channels whose job has asked for its last transmission
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      live_r       <= '0;
      last_asked_r <= '0;
      asked_r      <= '0;
    end else begin
      if (i_release_valid) begin
        live_r[i_release_job] <= 1'b0;
      end
      if (i_bind_valid) begin
        live_r[i_bind_job]           <= 1'b1;
        last_asked_r[i_bind_channel] <= 1'b0;
        asked_r[i_bind_channel]      <= 1'b0;
      end
      if (i_treq_valid && treq_ready && i_treq_last) begin
        last_asked_r[i_treq_channel] <= 1'b1;
      end
      if (i_treq_valid && treq_ready) begin
        asked_r[i_treq_channel] <= 1'b1;
      end
    end
  end

  // A beat waiting for tready stays offered and unchanged
  a_env_beat_held :
  assume property (@(posedge i_clk) !rst_n || !started_r || !(tvalid_r && !tready_r) ||
      (i_llr_tvalid && i_llr_tkeep == tkeep_r && i_llr_tlast == tlast_r && i_llr_tdest == tdest_r &&
       i_llr_tuser == tuser_r));

  // The beats of a packet keep its channel
  a_env_packet_channel :
  assume property (@(posedge i_clk) !rst_n || !u_props.in_packet_r || !i_llr_tvalid ||
      i_llr_tdest == packet_channel_r);

  // A job is dispatched to a free channel, once, and not in the cycle it ends
  a_env_bind_free :
  assume property (@(posedge i_clk) !rst_n || !i_bind_valid ||
      (!bound[i_bind_channel] && !(bind_valid_r && bind_channel_r == i_bind_channel)));

  a_env_bind_once :
  assume property (@(posedge i_clk) !rst_n || !i_bind_valid ||
      (!live_r[i_bind_job] && !(i_release_valid && i_release_job == i_bind_job)));

  // The loader asks only for the job bound to the channel, up to its last transmission
  a_env_request_bound :
  assume property (@(posedge i_clk) !rst_n || !i_treq_valid ||
      (bound[i_treq_channel] && u_props.bind_job_r[i_treq_channel] == i_treq_job &&
       !last_asked_r[i_treq_channel] && !(i_release_valid && i_release_job == i_treq_job)));

  // A load request waits unchanged until it is taken, unless its job ends
  a_env_request_held :
  assume property (@(posedge i_clk) !rst_n || !started_r || !(treq_valid_r && !treq_ready_r) ||
      !live_r[treq_job_r] ||
      (i_treq_valid && i_treq_channel == treq_channel_r && i_treq_job == treq_job_r &&
       i_treq_bytes == treq_bytes_r && i_treq_first == treq_first_r && i_treq_last == treq_last_r &&
       i_treq_rec == treq_rec_r));

  a_env_request_bytes :
  assume property (@(posedge i_clk) !rst_n || !i_treq_valid || int'(i_treq_bytes) <= STREAM_BYTES_MAX);

  // A job's first request asks for transmission 0, which always has bytes, and only its
  // first request does
  a_env_request_first :
  assume property (@(posedge i_clk) !rst_n || !i_treq_valid ||
      (i_treq_first == !asked_r[i_treq_channel] && (!i_treq_first || i_treq_bytes != '0)));

  // Only the followed request carries the record bit
  a_env_follow_once :
  assume property (@(posedge i_clk) !rst_n || !i_treq_valid || !i_treq_rec || !u_props.follow_r);

  // The consumer takes no more bytes than the window shows
  a_env_consume :
  assume property (@(posedge i_clk) !rst_n || i_byte_consume <= byte_count);

  // The progress proof and the cover run assume a fair source and consumer
  if (FAIR) begin : g_fair
    a_env_fair :
    assume property (@(posedge i_clk) !rst_n || fair);

    // The fair source sends at most FAIR_BEATS beats, so a larger request could only end in a
    // framing error
    a_env_fair_bytes :
    assume property (@(posedge i_clk) !rst_n || !i_treq_valid ||
        int'(i_treq_bytes) <= FAIR_BEATS * STREAM_BEAT_BYTES);
  end

`ifdef HNL_FV_STREAM_COVER
  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  logic resync;
  logic withdrawal;

  assign resync = u_props.start && llr_request[i_llr_tdest] && u_props.request_first_r[i_llr_tdest] &&
      !i_llr_tuser && !u_props.stopping[i_llr_tdest];

  function automatic logic request_withdrawn();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (u_props.request_r[channel] && !llr_request[channel] && u_props.stopping_r[channel] &&
          !(u_props.start_r && u_props.start_channel_r == STREAM_CHANNEL_W'(channel))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  assign withdrawal = request_withdrawn();

  // The followed request is admitted with its packet's bytes
  c_admitted :
  cover property (@(posedge i_clk) rst_n && u_props.follow_load && load_status == STREAM_LOAD_DATA);

  // An unmarked packet answers a first request and is dropped, with the request kept
  c_resync :
  cover property (@(posedge i_clk) rst_n && resync);

  // A stop withdraws a request, and the followed load returns withdrawn
  c_withdrawal :
  cover property (@(posedge i_clk) rst_n && withdrawal);

  c_withdrawn_load :
  cover property (@(posedge i_clk) rst_n && u_props.follow_load && load_status == STREAM_LOAD_WITHDRAWN);

  // A channel freed after its job's last transmission is bound to the next job
  c_rebound :
  cover property (@(posedge i_clk) rst_n && i_bind_valid && last_asked_r[i_bind_channel]);

  // A marked packet meets a first request while its channel has chains to skip
  c_skip_drop :
  cover property (@(posedge i_clk) rst_n && u_props.skip_start);

  // A job ended without dispatch is held behind the bound job's chain start
  c_skip_held :
  cover property (@(posedge i_clk) rst_n && i_skip_valid && u_props.owing_r[i_skip_channel] &&
      asked_r[i_skip_channel]);

  // The followed channel waits while the port is busy
  c_progress_wait :
  cover property (@(posedge i_clk) rst_n && int'(u_props.g_progress[0].wait_r) == 4);
`endif

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  function automatic logic bound_jobs_live();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (u_stream.u_table.bound_r[channel] &&
          !(u_stream.u_table.bound_job_r[channel] == u_props.bind_job_r[channel] &&
            live_r[u_props.bind_job_r[channel]])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic request_jobs_kept();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if ((u_stream.u_table.request_r[channel] || u_stream.u_table.resolved_r[channel]) &&
          !(u_stream.u_table.job_r[channel] == u_props.request_job_r[channel] &&
            u_stream.u_table.first_r[channel] == u_props.request_first_r[channel])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The followed request's record bit sits in exactly one place while it is followed: its
  // channel's slot, a packet record that fills or waits, or the load register
  function automatic logic follow_placed();
    int places;
    places = 0;
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if ((u_stream.u_table.request_r[channel] || u_stream.u_table.resolved_r[channel]) &&
          u_stream.u_table.rec_r[channel][0]) begin
        places++;
        if (!(u_props.follow_r && !u_props.follow_started_r &&
              u_props.follow_channel_r == STREAM_CHANNEL_W'(channel) &&
              u_stream.u_table.job_r[channel] == u_props.follow_job_r &&
              u_stream.u_table.first_r[channel] == u_props.follow_first_r)) begin
          return 1'b0;
        end
      end
    end
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      if (u_stream.u_buffer.state_r[packet] inside {STREAM_PACKET_FILL, STREAM_PACKET_READY} &&
          u_stream.u_buffer.rec_r[packet][0]) begin
        places++;
        if (!(u_props.follow_r && u_props.follow_started_r && u_props.follow_start_bound_r &&
              u_props.follow_start_job_r == u_props.follow_job_r &&
              u_stream.u_buffer.job_r[packet] == u_props.follow_job_r &&
              u_stream.u_buffer.channel_r[packet] == u_props.follow_channel_r)) begin
          return 1'b0;
        end
      end
    end
    if (u_stream.load_valid_r && u_stream.load_rec_r[0]) begin
      places++;
      if (!(u_props.follow_r && u_stream.load_job_r == u_props.follow_job_r &&
            (u_stream.load_status_r != STREAM_LOAD_DATA ||
             (u_props.follow_started_r && u_props.follow_start_bound_r &&
              u_props.follow_start_job_r == u_props.follow_job_r)))) begin
        return 1'b0;
      end
    end
    return places == int'(u_props.follow_r) && (!u_props.follow_r || u_props.follow_rec_r[0]);
  endfunction

  // A record fills exactly while the receiver stores a packet into it, and a record is
  // offered exactly while the load register holds it
  function automatic logic records_held();
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      if ((u_stream.u_buffer.state_r[packet] == STREAM_PACKET_FILL) !=
          (u_stream.u_rx.store_r && u_stream.u_buffer.fill_packet_r == STREAM_PACKET_W'(packet))) begin
        return 1'b0;
      end
      if ((u_stream.u_buffer.state_r[packet] == STREAM_PACKET_OFFERED) !=
          (u_stream.load_valid_r && u_stream.load_stored_r &&
           u_stream.load_packet_r == STREAM_PACKET_W'(packet))) begin
        return 1'b0;
      end
      if (u_stream.u_buffer.state_r[packet] > STREAM_PACKET_DRAIN) begin
        return 1'b0;
      end
    end
    if ((u_stream.u_rx.store_r && !u_stream.u_rx.answer_r) ||
        (u_stream.u_rx.answer_r && !u_stream.u_rx.mid_r)) begin
      return 1'b0;
    end
    return !u_stream.u_rx.store_r ||
        u_stream.u_buffer.channel_r[u_stream.u_buffer.fill_packet_r] == u_stream.u_rx.channel_r;
  endfunction

  // Every packet end in the byte queue or in flight from the RAM belongs to a draining record
  // whose reads are done, words after the last end belong to a draining record still read, a
  // word in flight lands at the end of the queue, and of two records the older is ahead and is
  // read first
  function automatic logic queue_draining();
    int ends;
    int done;
    logic trailing;
    ends = 0;
    done = 0;
    trailing = 1'b0;
    for (int entry = 0; entry < QUEUE_ENTRIES; entry++) begin
      if (entry < int'(u_stream.u_buffer.held_r)) begin
        ends += int'(u_stream.u_buffer.queue_last_r[entry]);
        trailing = !u_stream.u_buffer.queue_last_r[entry];
      end
    end
    for (int entry = 0; entry < QUEUE_ENTRIES; entry++) begin
      if (u_stream.u_buffer.capture_at_r[entry] !=
          (u_stream.u_buffer.capture_r && int'(u_stream.u_buffer.held_r) == entry)) begin
        return 1'b0;
      end
    end
    if (u_stream.u_buffer.capture_r) begin
      ends += int'(u_stream.u_buffer.capture_last_r);
      trailing = !u_stream.u_buffer.capture_last_r;
    end
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      done += int'(u_stream.u_buffer.draining[packet] && u_stream.u_buffer.read_done_r[packet]);
      if (u_stream.u_buffer.draining[packet] &&
          u_stream.u_buffer.status_r[packet] != STREAM_LOAD_DATA) begin
        return 1'b0;
      end
      if (u_stream.u_buffer.older_r[packet][packet]) begin
        return 1'b0;
      end
      for (int other = 0; other < STREAM_PACKETS; other++) begin
        for (int third = 0; third < STREAM_PACKETS; third++) begin
          if (u_stream.u_buffer.state_r[packet] != STREAM_PACKET_FREE &&
              u_stream.u_buffer.state_r[other] != STREAM_PACKET_FREE &&
              u_stream.u_buffer.state_r[third] != STREAM_PACKET_FREE &&
              u_stream.u_buffer.older_r[packet][other] && u_stream.u_buffer.older_r[other][third] &&
              !u_stream.u_buffer.older_r[packet][third]) begin
            return 1'b0;
          end
        end
        if (other != packet && u_stream.u_buffer.state_r[packet] != STREAM_PACKET_FREE &&
            u_stream.u_buffer.state_r[other] != STREAM_PACKET_FREE) begin
          if (u_stream.u_buffer.older_r[packet][other] == u_stream.u_buffer.older_r[other][packet]) begin
            return 1'b0;
          end
          if (u_stream.u_buffer.older_r[packet][other] &&
              u_stream.u_buffer.state_r[packet] < u_stream.u_buffer.state_r[other]) begin
            return 1'b0;
          end
          if (u_stream.u_buffer.older_r[packet][other] && u_stream.u_buffer.draining[packet] &&
              u_stream.u_buffer.draining[other] && u_stream.u_buffer.read_done_r[other] &&
              !u_stream.u_buffer.read_done_r[packet]) begin
            return 1'b0;
          end
        end
      end
    end
    if (!(|u_stream.u_buffer.unread) && u_stream.u_buffer.read_word_r != '0) begin
      return 1'b0;
    end
    return ends == done && (!trailing || |u_stream.u_buffer.unread) &&
        int'(u_stream.u_buffer.held_r) + int'(u_stream.u_buffer.capture_r) <= QUEUE_ENTRIES;
  endfunction

  // An open request belongs to the job bound to its channel, a slot resolved without a packet
  // carries no bytes, and no slot is both
  function automatic logic requests_bound();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (u_stream.u_table.request_r[channel] &&
          !(u_stream.u_table.bound_r[channel] &&
            u_stream.u_table.bound_job_r[channel] == u_stream.u_table.job_r[channel])) begin
        return 1'b0;
      end
      if (u_stream.u_table.resolved_r[channel] &&
          u_stream.u_table.status_r[channel] == STREAM_LOAD_DATA) begin
        return 1'b0;
      end
    end
    return (u_stream.u_table.request_r & u_stream.u_table.resolved_r) == '0;
  endfunction

  // The port model's chains to skip are the table's. A bound job that has not asked yet has
  // nothing open, and one that has asked and still owes its chain start waits for its
  // first packet.
  function automatic logic skips_agree();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (u_props.owing_r[channel] != u_stream.u_table.owing_r[channel] ||
          u_props.skip_r[channel] != u_stream.u_table.skip_r[channel] ||
          u_props.held_r[channel] != u_stream.u_table.held_r[channel] ||
          u_stream.u_table.skip_any_r[channel] != (u_stream.u_table.skip_r[channel] != '0) ||
          (u_stream.u_table.owing_r[channel] && !u_stream.u_table.bound_r[channel]) ||
          (u_stream.u_table.held_r[channel] != '0 && !u_stream.u_table.owing_r[channel])) begin
        return 1'b0;
      end
      if (u_stream.u_table.bound_r[channel] && !asked_r[channel] &&
          (u_stream.u_table.request_r[channel] || u_stream.u_table.closing_r[channel])) begin
        return 1'b0;
      end
      if (u_stream.u_table.owing_r[channel] && asked_r[channel] &&
          !(u_stream.u_table.request_r[channel] && u_stream.u_table.first_r[channel])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_inv_follow :
  assert property (@(posedge i_clk) !rst_n || follow_placed());

  a_inv_skips :
  assert property (@(posedge i_clk) !rst_n || skips_agree());

  a_inv_queue_draining :
  assert property (@(posedge i_clk) !rst_n || queue_draining());

  // Between packets, tready is high only while a record is free
  a_inv_ready_free :
  assert property (@(posedge i_clk) !rst_n || !u_stream.u_rx.tready_r || u_stream.u_rx.mid_r ||
      (u_stream.u_buffer.state_r[0] == STREAM_PACKET_FREE ||
       u_stream.u_buffer.state_r[1] == STREAM_PACKET_FREE ||
       u_stream.u_buffer.state_r[2] == STREAM_PACKET_FREE ||
       u_stream.u_buffer.state_r[3] == STREAM_PACKET_FREE));

  a_inv_records :
  assert property (@(posedge i_clk) !rst_n || records_held());

  a_inv_request_bound :
  assert property (@(posedge i_clk) !rst_n || requests_bound());

  // A bound channel holds the job of its last bind, which is live
  a_inv_bound_job :
  assert property (@(posedge i_clk) !rst_n || bound_jobs_live());

  // An open request or slot holds the job of the channel's last load request
  a_inv_request_job :
  assert property (@(posedge i_clk) !rst_n || request_jobs_kept());

  // The receiver and the harness agree on the packet in progress
  a_inv_packet :
  assert property (@(posedge i_clk) !rst_n || u_stream.u_rx.mid_r == u_props.in_packet_r);

endmodule
