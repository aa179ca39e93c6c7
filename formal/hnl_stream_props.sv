// Stream input port properties

module hnl_stream_props
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int REC_W = 64,
    parameter int FAIR_CYCLES = 2,
    parameter int FAIR_BEATS = STREAM_BEATS_MAX,
    parameter int PROGRESS_BOUND = (FAIR_CYCLES + 1) * (FAIR_CYCLES + 1) * (FAIR_BEATS - 1) +
        (FAIR_CYCLES + 1) + (FAIR_CYCLES + 3) * ((FAIR_CYCLES + 1) * (2 * FAIR_BEATS + 1) + 2),
    parameter bit PROGRESS_ALL = 1'b1,
    parameter bit CHECK_BIND = 1'b1,
    parameter bit CHECK_REQUEST = 1'b1,
    parameter bit CHECK_ADMIT = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream port and requests
    input logic                        i_llr_tvalid,
    input logic                        o_llr_tready,
    input logic                        i_llr_tlast,
    input logic [STREAM_CHANNEL_W-1:0] i_llr_tdest,
    input logic                        i_llr_tuser,
    input logic [ STREAM_CHANNELS-1:0] o_llr_request,

    // Channel binding
    input logic                        i_bind_valid,
    input logic [STREAM_CHANNEL_W-1:0] i_bind_channel,
    input logic [        JOB_ID_W-1:0] i_bind_job,
    input logic [ STREAM_CHANNELS-1:0] o_bound,
    input logic                        i_release_valid,
    input logic [        JOB_ID_W-1:0] i_release_job,
    input logic [     CPL_ENTRIES-1:0] i_job_stop,
    input logic                        i_skip_valid,
    input logic [STREAM_CHANNEL_W-1:0] i_skip_channel,

    // Load requests
    input logic                        i_treq_valid,
    input logic                        o_treq_ready,
    input logic [STREAM_CHANNEL_W-1:0] i_treq_channel,
    input logic [        JOB_ID_W-1:0] i_treq_job,
    input logic [  STREAM_BYTES_W-1:0] i_treq_bytes,
    input logic                        i_treq_first,
    input logic [           REC_W-1:0] i_treq_rec,

    // Admitted loads and the byte window
    input logic                                o_load_valid,
    input logic                                i_load_ready,
    input hnl_stream_load_e                    o_load_status,
    input logic             [     REC_W-1:0]   o_load_rec,
    input logic             [  JOB_ID_W-1:0]   o_load_job,
    input logic             [STREAM_COUNT_W-1:0] o_byte_count,
    input logic             [STREAM_COUNT_W-1:0] i_byte_consume,

    // Pick the request to follow and the channel whose progress is counted
    input logic                        i_follow_pick,
    input logic [STREAM_CHANNEL_W-1:0] i_progress_channel,

    // Fairness of the environment in this cycle
    output logic o_fair
);

  localparam int PROGRESS_SLOTS = PROGRESS_ALL ? STREAM_CHANNELS : 1;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 2);
  localparam int FAIR_W = $clog2(FAIR_CYCLES + 2);
  localparam int BEATS_W = $clog2(FAIR_BEATS + 1);

  logic                                              beat;
  logic                                              start;
  logic                                              in_packet_r;
  logic                                              accept;
  logic                                              load_take;
  logic [STREAM_CHANNELS-1:0][         JOB_ID_W-1:0] bind_job_r;
  logic [STREAM_CHANNELS-1:0][         JOB_ID_W-1:0] request_job_r;
  logic [STREAM_CHANNELS-1:0]                        request_first_r;
  logic [STREAM_CHANNELS-1:0]                        stopping;

  logic                                              bind_valid_r;
  logic [STREAM_CHANNEL_W-1:0]                       bind_channel_r;
  logic                                              release_valid_r;
  logic [        JOB_ID_W-1:0]                       release_job_r;
  logic [STREAM_CHANNELS-1:0]                        bound_r;
  logic [STREAM_CHANNELS-1:0]                        request_r;
  logic                                              start_r;
  logic [STREAM_CHANNEL_W-1:0]                       start_channel_r;
  logic [STREAM_CHANNELS-1:0]                        stopping_r;
  logic                                              accept_r;
  logic [STREAM_CHANNEL_W-1:0]                       accept_channel_r;
  logic                                              accept_bytes_r;
  logic                                              skip_start_r;

  assign beat = i_llr_tvalid && o_llr_tready;
  assign start = beat && !in_packet_r;
  assign accept = i_treq_valid && o_treq_ready;
  assign load_take = o_load_valid && i_load_ready;

  // Follow packet boundaries on the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
    end else if (beat) begin
      in_packet_r <= !i_llr_tlast;
    end
  end

  // Keep the job of each channel's last bind and of its last request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bind_job_r      <= '0;
      request_job_r   <= '0;
      request_first_r <= '0;
    end else begin
      if (i_bind_valid) begin
        bind_job_r[i_bind_channel] <= i_bind_job;
      end
      if (accept) begin
        request_job_r[i_treq_channel]   <= i_treq_job;
        request_first_r[i_treq_channel] <= i_treq_first;
      end
    end
  end

  // Find the channels whose requesting job stops or ends
  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      stopping[channel] = i_job_stop[request_job_r[channel]] ||
          (i_release_valid && i_release_job == request_job_r[channel]);
    end
  end

  // Count the chains each channel must skip: the bound job adds its own chain when it stops
  // or ends before its first request is answered, a reported job adds one behind the bound
  // job's chain while that has not started, and a dropped marked packet takes one off
  logic [STREAM_CHANNELS-1:0]                    owing_r;
  logic [STREAM_CHANNELS-1:0]                    owing_nxt;
  logic [STREAM_CHANNELS-1:0][STREAM_SKIP_W-1:0] skip_r;
  logic [STREAM_CHANNELS-1:0][STREAM_SKIP_W-1:0] skip_nxt;
  logic [STREAM_CHANNELS-1:0][STREAM_SKIP_W-1:0] held_r;
  logic [STREAM_CHANNELS-1:0][STREAM_SKIP_W-1:0] held_nxt;
  logic [STREAM_CHANNELS-1:0]                    skipping;
  logic                                          answers;
  logic                                          skip_start;

  function automatic logic [STREAM_SKIP_W-1:0] skip_limit(int count);
    return (count > STREAM_SKIP_MAX) ? STREAM_SKIP_W'(STREAM_SKIP_MAX) : STREAM_SKIP_W'(count);
  endfunction

  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      skipping[channel] = skip_r[channel] != '0;
    end
  end

  // A first beat answers its channel's request unless the request is withdrawn in its cycle
  // or the packet resynchronizes the channel
  assign answers = o_llr_request[i_llr_tdest] && !stopping[i_llr_tdest] &&
      !(request_first_r[i_llr_tdest] && (!i_llr_tuser || skipping[i_llr_tdest]));
  assign skip_start = start && i_llr_tuser && o_llr_request[i_llr_tdest] && request_first_r[i_llr_tdest] &&
      skipping[i_llr_tdest] && !stopping[i_llr_tdest];

  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      logic ending;
      logic began;
      logic report;
      logic dropped;
      int   count;
      ending = o_bound[channel] && (i_job_stop[bind_job_r[channel]] ||
          (i_release_valid && i_release_job == bind_job_r[channel]));
      began = start && answers && i_llr_tdest == STREAM_CHANNEL_W'(channel) && request_first_r[channel];
      report = i_skip_valid && i_skip_channel == STREAM_CHANNEL_W'(channel);
      dropped = start && i_llr_tuser && !answers && i_llr_tdest == STREAM_CHANNEL_W'(channel);
      count = int'(skip_r[channel]);
      owing_nxt[channel] = owing_r[channel] && !ending && !began;
      held_nxt[channel] = '0;
      if (owing_nxt[channel]) begin
        held_nxt[channel] = skip_limit(int'(held_r[channel]) + int'(report));
      end else begin
        count += int'(held_r[channel]) + int'(report) + int'(owing_r[channel] && ending && !began);
      end
      if (dropped && count != 0) begin
        count--;
      end
      skip_nxt[channel] = skip_limit(count);
      if (i_bind_valid && i_bind_channel == STREAM_CHANNEL_W'(channel)) begin
        owing_nxt[channel] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owing_r <= '0;
      skip_r  <= '0;
      held_r  <= '0;
    end else begin
      owing_r <= owing_nxt;
      skip_r  <= skip_nxt;
      held_r  <= held_nxt;
    end
  end

  // Remember the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bind_valid_r    <= 1'b0;
      release_valid_r <= 1'b0;
      bound_r         <= '0;
      request_r       <= '0;
      start_r         <= 1'b0;
      accept_r        <= 1'b0;
      skip_start_r    <= 1'b0;
    end else begin
      bind_valid_r    <= i_bind_valid;
      release_valid_r <= i_release_valid;
      bound_r         <= o_bound;
      request_r       <= o_llr_request;
      start_r         <= start;
      accept_r        <= accept;
      skip_start_r    <= skip_start;
    end
  end

  always_ff @(posedge i_clk) begin
    bind_channel_r   <= i_bind_channel;
    release_job_r    <= i_release_job;
    start_channel_r  <= i_llr_tdest;
    stopping_r       <= stopping;
    accept_channel_r <= i_treq_channel;
    accept_bytes_r   <= i_treq_bytes != '0;
  end

  function automatic logic bound_by_bind();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (o_bound[channel] && !bound_r[channel] &&
          !(bind_valid_r && bind_channel_r == STREAM_CHANNEL_W'(channel))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic released_free();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (o_bound[channel] && release_valid_r && bind_job_r[channel] == release_job_r &&
          !(bind_valid_r && bind_channel_r == STREAM_CHANNEL_W'(channel))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic one_channel_a_job();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      for (int other = channel + 1; other < STREAM_CHANNELS; other++) begin
        if (o_bound[channel] && o_bound[other] && bind_job_r[channel] == bind_job_r[other]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic request_fell_for_cause();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (request_r[channel] && !o_llr_request[channel] && !stopping_r[channel] &&
          !(start_r && start_channel_r == STREAM_CHANNEL_W'(channel))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic request_rose_for_cause();
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      if (!request_r[channel] && o_llr_request[channel] &&
          !(accept_r && accept_bytes_r && accept_channel_r == STREAM_CHANNEL_W'(channel))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Binding
  if (CHECK_BIND) begin : g_bind
    // A channel becomes bound only in the cycle after a bind of it
    p_bind_rise :
    assert property (@(posedge i_clk) !i_rst_n || bound_by_bind())
    else $error("%m: channel bound without a bind");

    // A bind shows in the next cycle
    p_bind_shown :
    assert property (@(posedge i_clk) !i_rst_n || !bind_valid_r || o_bound[bind_channel_r])
    else $error("%m: bind of channel %0d not shown", bind_channel_r);

    // A released job leaves its channel free in the next cycle
    p_release_frees :
    assert property (@(posedge i_clk) !i_rst_n || released_free())
    else $error("%m: channel still bound after its job %0d was released", release_job_r);

    // No job is bound to two channels
    p_job_one_channel :
    assert property (@(posedge i_clk) !i_rst_n || one_channel_a_job())
    else $error("%m: one job bound to two channels");

    // A load request is taken only from the job of the channel's last bind, while it is bound
    p_request_bound_job :
    assert property (@(posedge i_clk) !i_rst_n || !accept ||
        (o_bound[i_treq_channel] && bind_job_r[i_treq_channel] == i_treq_job))
    else
      $error("%m: job %0d asked on channel %0d, which is not bound to it", i_treq_job, i_treq_channel);
  end

  // Requests
  if (CHECK_REQUEST) begin : g_request
    // A request falls only after a packet of its channel starts or its job stops or ends
    p_request_fall :
    assert property (@(posedge i_clk) !i_rst_n || request_fell_for_cause())
    else $error("%m: request fell with no packet start and no stop");

    // A request rises only after a load request with bytes is taken on its channel
    p_request_rise :
    assert property (@(posedge i_clk) !i_rst_n || request_rose_for_cause())
    else $error("%m: request rose with no load request");

    // A marked packet that meets a first request while the channel has chains to skip is
    // dropped, and the request stays
    p_skip_kept :
    assert property (@(posedge i_clk) !i_rst_n || !skip_start_r || o_llr_request[start_channel_r])
    else $error("%m: marked packet of channel %0d taken with chains to skip", start_channel_r);

    // A channel holds one request at a time
    p_request_one :
    assert property (@(posedge i_clk) !i_rst_n || !accept || !o_llr_request[i_treq_channel])
    else $error("%m: second request taken on channel %0d", i_treq_channel);
  end

  // Follow one load request to its load
  logic                        follow_r;
  logic [STREAM_CHANNEL_W-1:0] follow_channel_r;
  logic [        JOB_ID_W-1:0] follow_job_r;
  logic                        follow_first_r;
  logic [           REC_W-1:0] follow_rec_r;
  logic                        follow_started_r;
  logic                        follow_start_bound_r;
  logic [        JOB_ID_W-1:0] follow_start_job_r;
  logic                        follow_pick;
  logic                        follow_start;
  logic                        follow_load;

  assign follow_pick = accept && i_follow_pick && !follow_r;
  assign follow_start = follow_r && !follow_started_r && start && i_llr_tdest == follow_channel_r &&
      o_llr_request[follow_channel_r] && i_llr_tuser == follow_first_r &&
      !stopping[follow_channel_r] && !(follow_first_r && skipping[follow_channel_r]);
  assign follow_load = follow_r && load_take && o_load_rec == follow_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_r         <= 1'b0;
      follow_started_r <= 1'b0;
    end else if (follow_pick) begin
      follow_r         <= 1'b1;
      follow_started_r <= 1'b0;
    end else if (follow_load) begin
      follow_r <= 1'b0;
    end else if (follow_start) begin
      follow_started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (follow_pick) begin
      follow_channel_r <= i_treq_channel;
      follow_job_r     <= i_treq_job;
      follow_first_r   <= i_treq_first;
      follow_rec_r     <= i_treq_rec;
    end
    if (follow_start) begin
      follow_start_bound_r <= o_bound[follow_channel_r];
      follow_start_job_r   <= bind_job_r[follow_channel_r];
    end
  end

  // Admission
  if (CHECK_ADMIT) begin : g_admit
    // The followed load carries its own job
    p_admit_job :
    assert property (@(posedge i_clk) !i_rst_n || !follow_load || o_load_job == follow_job_r)
    else $error("%m: load of job %0d returned for job %0d", follow_job_r, o_load_job);

    // A followed load with bytes had a packet of its channel start while the channel was bound
    // to the load's job
    p_admit_bound :
    assert property (@(posedge i_clk) !i_rst_n || !follow_load || o_load_status != STREAM_LOAD_DATA ||
        (follow_started_r && follow_start_bound_r && follow_start_job_r == o_load_job))
    else $error("%m: load with bytes for job %0d without a packet of its bound channel", o_load_job);
  end

  // Fairness of the source and the consumer
  logic               gap_fair;
  logic               length_fair;
  logic               load_fair;
  logic               byte_fair;
  logic [ FAIR_W-1:0] gap_r;
  logic [BEATS_W-1:0] beats_r;
  logic [ FAIR_W-1:0] load_wait_r;
  logic [ FAIR_W-1:0] byte_wait_r;
  logic [PROGRESS_SLOTS-1:0] slot_fair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r       <= '0;
      beats_r     <= '0;
      load_wait_r <= '0;
      byte_wait_r <= '0;
    end else begin
      gap_r <= in_packet_r && !i_llr_tvalid && !gap_r[FAIR_W-1] ? gap_r + 1'b1 : '0;
      if (beat) begin
        beats_r <= i_llr_tlast || beats_r == BEATS_W'(FAIR_BEATS) ? '0 : beats_r + 1'b1;
      end
      load_wait_r <= o_load_valid && !i_load_ready && !load_wait_r[FAIR_W-1] ? load_wait_r + 1'b1 : '0;
      byte_wait_r <= o_byte_count != '0 && i_byte_consume != o_byte_count && !byte_wait_r[FAIR_W-1] ?
          byte_wait_r + 1'b1 : '0;
    end
  end

  // A fair source sends the next beat of a packet within FAIR_CYCLES cycles and ends every
  // packet by its beat FAIR_BEATS, and a fair consumer takes a load and the whole byte window
  // within FAIR_CYCLES cycles
  assign gap_fair = int'(gap_r) <= FAIR_CYCLES;
  assign length_fair = !(beat && !i_llr_tlast && int'(beats_r) >= FAIR_BEATS - 1);
  assign load_fair = int'(load_wait_r) <= FAIR_CYCLES;
  assign byte_fair = int'(byte_wait_r) <= FAIR_CYCLES;
  assign o_fair = gap_fair && length_fair && load_fair && byte_fair && &slot_fair;

  int waits_checked[PROGRESS_SLOTS];
  int waits_longest[PROGRESS_SLOTS];

  // Progress of each followed channel
  for (genvar slot = 0; slot < PROGRESS_SLOTS; slot++) begin : g_progress
    logic [STREAM_CHANNEL_W-1:0] channel;
    logic                        offer;
    logic [          FAIR_W-1:0] idle_r;
    logic [          WAIT_W-1:0] wait_r;
    logic                        excused_r;

    assign channel = PROGRESS_ALL ? STREAM_CHANNEL_W'(slot) : i_progress_channel;

    // The source offers the first beat of a packet that answers the request
    assign offer = i_llr_tvalid && !in_packet_r && i_llr_tdest == channel &&
        i_llr_tuser == request_first_r[channel] && !(request_first_r[channel] && skipping[channel]);

    // Count the cycles in which the port could take the answer but the source did not offer it
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !o_llr_request[channel]) begin
        idle_r <= '0;
      end else if (!in_packet_r && o_llr_tready && !offer && !idle_r[FAIR_W-1]) begin
        idle_r <= idle_r + 1'b1;
      end
    end

    assign slot_fair[slot] = int'(idle_r) <= FAIR_CYCLES;

    // Count the cycles of a request, and excuse one that met an unfair environment
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !o_llr_request[channel]) begin
        wait_r    <= '0;
        excused_r <= 1'b0;
      end else begin
        if (int'(wait_r) <= PROGRESS_BOUND) begin
          wait_r <= wait_r + 1'b1;
        end
        if (!o_fair) begin
          excused_r <= 1'b1;
        end
      end
    end

    // Keep figures for the report at the end of a simulation
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waits_checked[slot] <= 0;
        waits_longest[slot] <= 0;
      end else if (o_llr_request[channel] && !excused_r) begin
        if (int'(wait_r) > waits_longest[slot]) begin
          waits_longest[slot] <= int'(wait_r);
        end
      end else if (!o_llr_request[channel] && wait_r != '0 && !excused_r) begin
        waits_checked[slot] <= waits_checked[slot] + 1;
      end
    end

    if (CHECK_PROGRESS) begin : g_check
      // A request with a fair environment is answered or withdrawn within PROGRESS_BOUND cycles
      p_progress :
      assert property (@(posedge i_clk) !i_rst_n || excused_r || int'(wait_r) <= PROGRESS_BOUND)
      else $error("%m: request of channel %0d high for %0d cycles", channel, wait_r);
    end
  end

  // Report what the checks followed
  int followed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      followed <= 0;
    end else if (follow_load) begin
      followed <= followed + 1;
    end
  end

  function automatic int waits_total();
    waits_total = 0;
    for (int slot = 0; slot < PROGRESS_SLOTS; slot++) begin
      waits_total += waits_checked[slot];
    end
  endfunction

  function automatic int waits_max();
    waits_max = 0;
    for (int slot = 0; slot < PROGRESS_SLOTS; slot++) begin
      waits_max = waits_longest[slot] > waits_max ? waits_longest[slot] : waits_max;
    end
  endfunction

  final
    $display("%m: %0d followed loads, %0d fair request waits, longest %0d cycles (bound %0d)",
             followed, waits_total(), waits_max(), PROGRESS_BOUND);

endmodule
