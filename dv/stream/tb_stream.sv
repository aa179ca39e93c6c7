// Stream input unit testbench

`timescale 1ns / 1ps

`include "hnl_tb_check.svh"

// Wait at falling edges for a condition of a phase, and fail after WAIT_CYCLES
`define STREAM_WAIT(CONDITION, WHAT) \
  begin \
    int waited; \
    waited = 0; \
    while (!(CONDITION) && waited < WAIT_CYCLES) begin \
      @(negedge clk); \
      waited++; \
    end \
    if (waited >= WAIT_CYCLES) report($sformatf("%s: %s not seen in %0d cycles", phase_name, WHAT, WAIT_CYCLES)); \
  end

module tb_stream;

  import hnl_pkg::*;
  import hnl_stream_pkg::*;

  localparam int REC_W = 64;
  localparam int CHANNELS = STREAM_CHANNELS;
  localparam int CHANNEL_W = STREAM_CHANNEL_W;
  localparam int BYTES_W = STREAM_BYTES_W;
  localparam int BYTES_MAX = STREAM_BYTES_MAX;
  localparam int BEATS_MAX = STREAM_BEATS_MAX;
  localparam int BUFFERS = STREAM_BUFFERS;
  localparam int JOBS = CPL_ENTRIES;
  localparam int TIMEOUT_CYCLES = 100000;
  localparam int WAIT_CYCLES = 20000;
  localparam int MAX_PRINTS = 12;
  localparam int UNLIMITED = -1;

  // Chains a channel can count to skip
  localparam int SKIP_MAX = 255;

  // The specification fixes the bind latency but not the latency of a free
  // channel or buffer, so each may lag its cause by up to this many cycles
  localparam int FREE_GRACE = 2;

  // Load status and framing kinds as the port codes them
  localparam int STATUS_OPEN = -1;
  localparam int STATUS_DATA = 0;
  localparam int STATUS_EMPTY = 1;
  localparam int STATUS_FRAMING = 2;
  localparam int STATUS_WITHDRAWN = 3;
  localparam int KIND_SHORT = 0;
  localparam int KIND_LONG = 1;
  localparam int KIND_KEEP = 2;
  localparam int KIND_MARK = 3;
  localparam int KIND_OVERSIZE = 4;

  // Packet in reception, as the model classes it
  localparam int RX_ANSWER = 0;
  localparam int RX_DROP = 1;
  localparam int RX_FRAMING = 2;
  localparam int RX_CUT = 3;

  // Expected o_bound bit; EITHER where the specification allows both values
  localparam int BIND_FREE = 0;
  localparam int BIND_BOUND = 1;
  localparam int BIND_EITHER = 2;

  // Faults that the source can put on a packet
  localparam int KEEP_GOOD = 0;
  localparam int KEEP_MIDDLE = 1;
  localparam int KEEP_HOLE = 2;
  localparam int KEEP_ZERO = 3;

  typedef struct {
    int job;
    int channel;
    int t;
    int bytes;
    bit first;
    bit last;
    bit last_with_bytes;
    logic [REC_W-1:0] rec;
  } request_t;

  typedef struct {
    request_t request;
    int status;
  } load_t;

  typedef struct {
    int channel;
    int job;
  } bind_t;

  logic clk;
  logic rst_n;

  // Stream port
  logic llr_tvalid;
  logic llr_tready;
  logic [127:0] llr_tdata;
  logic [15:0] llr_tkeep;
  logic llr_tlast;
  logic [CHANNEL_W-1:0] llr_tdest;
  logic llr_tuser;
  logic [CHANNELS-1:0] llr_request;

  // Job manager side
  logic bind_valid;
  logic [CHANNEL_W-1:0] bind_channel;
  logic [JOB_ID_W-1:0] bind_job;
  logic [CHANNELS-1:0] bound;
  logic release_valid;
  logic [JOB_ID_W-1:0] release_job;
  logic [JOBS-1:0] job_stop;
  logic skip_valid;
  logic [CHANNEL_W-1:0] skip_channel;

  // Front end side
  logic treq_valid;
  logic treq_ready;
  logic [CHANNEL_W-1:0] treq_channel;
  logic [JOB_ID_W-1:0] treq_job;
  logic [BYTES_W-1:0] treq_bytes;
  logic treq_first;
  logic treq_last;
  logic [REC_W-1:0] treq_rec;
  logic [CHANNELS-1:0] pending;
  logic load_valid;
  logic load_ready;
  logic [1:0] load_status;
  logic [REC_W-1:0] load_rec;
  logic [JOB_ID_W-1:0] load_job;
  logic [BYTES_W-1:0] load_bytes;
  logic [15:0][7:0] byte_window;
  logic [4:0] byte_count;
  logic [4:0] byte_consume;
  logic framing_error;
  logic [2:0] framing_kind;
  logic [CHANNELS-1:0][31:0] dropped;
  logic idle;

  // Plans: the byte counts of each job's transmissions, queued per channel
  int plan_bytes[int][$];
  int channel_plans[CHANNELS][$];
  int next_plan;

  // Job manager and front-end state
  bind_t bind_todo[$];
  int release_todo[$];
  int skip_todo[$];
  request_t fe_todo[CHANNELS][$];
  request_t treq_current;
  bit treq_taken;
  bit fe_hold[CHANNELS];
  bit fe_cautious[CHANNELS];
  bit job_busy[JOBS];
  bit job_stopping[JOBS];
  bit job_cut[JOBS];
  bit job_release_now[JOBS];
  bit job_released[JOBS];
  int job_planned[JOBS];
  int job_issued[JOBS];
  int job_taken[JOBS];
  int job_channel[JOBS];
  bit job_last_taken[JOBS];
  bit job_bytes_done[JOBS];
  bit job_unsure[JOBS];
  int request_percent;
  int load_percent;
  int consume_percent;
  bit consume_full;
  int release_delay_max;

  // Model
  longint cycle;
  bit reset_last;
  load_t loads[int];
  int channel_loads[CHANNELS][$];
  byte unsigned load_data[int][$];
  int next_load;
  int data_order[$];
  int consumed;
  bit request_open[CHANNELS];
  int request_load[CHANNELS];
  int bind_state[CHANNELS];
  int bind_grace[CHANNELS];
  int bound_job[CHANNELS];
  bit rx_active;
  int rx_kind;
  int rx_channel;
  int rx_load;
  request_t rx_request;
  int rx_bytes;
  int rx_beats;
  int rx_fault;
  bit rx_hold;
  int buffers_held;
  int buffers_marked;
  longint free_cycles[$];
  longint busy_since;
  int dropped_expected[CHANNELS];
  int skip_count[CHANNELS];
  int held_count[CHANNELS];
  int owing_job[CHANNELS];
  int mark_drop_channel;
  int framing_expected[$];
  int framing_seen[$];

  // Phase figures
  bit trace;
  logic [CHANNELS-1:0] pending_last;
  logic [CHANNELS-1:0] request_last;
  string phase_name;
  int prints;
  int beats_taken;
  int valid_cycles;
  int stall_cycles;
  int stall_free_cycles;
  int packets_answered;
  int packets_dropped;
  int packets_skipped;
  int loads_checked;
  int bytes_checked;
  int drain_cycles;
  int pending_differs;
  int drain_bytes;
  longint first_beat_cycle;
  longint last_beat_cycle;
  `include "hnl_tb_phase.svh"

  always #5 clk = ~clk;

  hnl_stream_in #(
      .REC_W(REC_W)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_llr_tvalid(llr_tvalid),
      .o_llr_tready(llr_tready),
      .i_llr_tdata(llr_tdata),
      .i_llr_tkeep(llr_tkeep),
      .i_llr_tlast(llr_tlast),
      .i_llr_tdest(llr_tdest),
      .i_llr_tuser(llr_tuser),
      .o_llr_request(llr_request),
      .i_bind_valid(bind_valid),
      .i_bind_channel(bind_channel),
      .i_bind_job(bind_job),
      .o_bound(bound),
      .i_release_valid(release_valid),
      .i_release_job(release_job),
      .i_job_stop(job_stop),
      .i_skip_valid(skip_valid),
      .i_skip_channel(skip_channel),
      .i_treq_valid(treq_valid),
      .o_treq_ready(treq_ready),
      .i_treq_channel(treq_channel),
      .i_treq_job(treq_job),
      .i_treq_bytes(treq_bytes),
      .i_treq_first(treq_first),
      .i_treq_last(treq_last),
      .i_treq_rec(treq_rec),
      .o_pending(pending),
      .o_load_valid(load_valid),
      .i_load_ready(load_ready),
      .o_load_status(load_status),
      .o_load_rec(load_rec),
      .o_load_job(load_job),
      .o_load_bytes(load_bytes),
      .o_byte_window(byte_window),
      .o_byte_count(byte_count),
      .i_byte_consume(byte_consume),
      .o_framing_error(framing_error),
      .o_framing_kind(framing_kind),
      .o_dropped(dropped),
      .o_idle(idle)
  );

  hnl_tb_stream_source u_source (
      .i_clk(clk),
      .o_tvalid(llr_tvalid),
      .i_tready(llr_tready),
      .o_tdata(llr_tdata),
      .o_tkeep(llr_tkeep),
      .o_tlast(llr_tlast),
      .o_tdest(llr_tdest),
      .o_tuser(llr_tuser),
      .i_request(llr_request)
  );

  hnl_stream_port_checks #(
      .CHANNELS (CHANNELS),
      .CHANNEL_W(CHANNEL_W),
      .BYTES_W  (BYTES_W)
  ) u_port_checks (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_llr_tvalid(llr_tvalid),
      .o_llr_tready(llr_tready),
      .i_llr_tdata(llr_tdata),
      .i_llr_tkeep(llr_tkeep),
      .i_llr_tlast(llr_tlast),
      .i_llr_tdest(llr_tdest),
      .i_llr_tuser(llr_tuser),
      .o_llr_request(llr_request),
      .i_bind_valid(bind_valid),
      .i_bind_channel(bind_channel),
      .i_bind_job(bind_job),
      .i_release_valid(release_valid),
      .i_release_job(release_job),
      .i_job_stop(job_stop),
      .i_treq_valid(treq_valid),
      .o_treq_ready(treq_ready),
      .i_treq_channel(treq_channel),
      .i_treq_bytes(treq_bytes)
  );

  // Channels that the model says still have chains to skip, for the cover points
  logic [CHANNELS-1:0] skip_any;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) skip_any[channel] = skip_count[channel] != 0;
  end

  hnl_stream_cover #(
      .CHANNELS (CHANNELS),
      .CHANNEL_W(CHANNEL_W),
      .BYTES_W  (BYTES_W)
  ) u_cover (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_llr_tvalid(llr_tvalid),
      .o_llr_tready(llr_tready),
      .i_llr_tlast(llr_tlast),
      .i_llr_tdest(llr_tdest),
      .i_llr_tuser(llr_tuser),
      .o_llr_request(llr_request),
      .i_bind_valid(bind_valid),
      .i_bind_channel(bind_channel),
      .i_bind_job(bind_job),
      .i_release_valid(release_valid),
      .i_release_job(release_job),
      .i_job_stop(job_stop),
      .i_treq_valid(treq_valid),
      .o_treq_ready(treq_ready),
      .i_treq_channel(treq_channel),
      .i_treq_bytes(treq_bytes),
      .i_treq_first(treq_first),
      .i_skip_any(skip_any),
      .o_framing_error(framing_error),
      .o_framing_kind(framing_kind)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  function automatic void report(string message);
    prints++;
    if (prints <= MAX_PRINTS) begin
      fail(message);
    end else begin
      failures++;
      phase_failures++;
    end
  endfunction

  function automatic void reset_model();
    loads.delete();
    load_data.delete();
    data_order.delete();
    consumed = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_loads[channel].delete();
      request_open[channel] = 1'b0;
      request_load[channel] = 0;
      bind_state[channel] = BIND_FREE;
      bind_grace[channel] = 0;
      bound_job[channel] = -1;
      dropped_expected[channel] = 0;
      skip_count[channel] = 0;
      held_count[channel] = 0;
      owing_job[channel] = -1;
    end
    mark_drop_channel = -1;
    rx_active = 1'b0;
    rx_hold = 1'b0;
    buffers_held = 0;
    buffers_marked = 0;
    free_cycles.delete();
    framing_expected.delete();
    framing_seen.delete();
    busy_since = -1;
  endfunction

  function automatic bit model_busy();
    return rx_active || buffers_held != 0;
  endfunction

  // Buffers held, or freed too recently for the port to have seen it
  function automatic int buffers_taken();
    while (free_cycles.size() > 0 && cycle - free_cycles[0] >= longint'(FREE_GRACE)) void'(free_cycles.pop_front());
    return buffers_held + free_cycles.size();
  endfunction

  function automatic void free_buffer();
    buffers_held--;
    free_cycles.push_back(cycle);
  endfunction

  function automatic void unbind(int channel, int grace);
    bind_state[channel] = BIND_EITHER;
    bind_grace[channel] = grace;
  endfunction

  // Free the channel once the job's last request is taken and its last packet with bytes is in
  function automatic void check_job_done(int job);
    int channel;
    channel = job_channel[job];
    if (channel < 0 || bind_state[channel] == BIND_FREE || bound_job[channel] != job) return;
    if (job_unsure[job]) begin
      unbind(channel, UNLIMITED);
    end else if (job_last_taken[job] && job_bytes_done[job] && bind_state[channel] == BIND_BOUND) begin
      unbind(channel, FREE_GRACE);
    end
  endfunction

  function automatic void resolve(int id, int status);
    loads[id].status = status;
  endfunction

  function automatic void add_skips(int channel, int chains);
    skip_count[channel] = (skip_count[channel] + chains > SKIP_MAX) ? SKIP_MAX : skip_count[channel] + chains;
  endfunction

  // The bound job's chain start has begun or the job has ended, so the chains held behind it come next
  function automatic void end_owing(int channel, bit ended);
    if (owing_job[channel] < 0) return;
    if (trace) $display("trace %0d: channel %0d job %0d %s its chain start", cycle, channel, owing_job[channel],
                        ended ? "ended before" : "began");
    add_skips(channel, held_count[channel] + int'(ended));
    held_count[channel] = 0;
    owing_job[channel] = -1;
  endfunction

  // A stream job completed without dispatch leaves its chain after that of a bound job that owes its chain start
  function automatic void take_skip(int channel);
    if (owing_job[channel] >= 0) begin
      held_count[channel] = (held_count[channel] == SKIP_MAX) ? SKIP_MAX : held_count[channel] + 1;
    end else begin
      add_skips(channel, 1);
    end
  endfunction

  // Withdraw the job's outstanding request and cut its packet in reception
  function automatic void withdraw(int job);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (request_open[channel] && loads[request_load[channel]].request.job == job) begin
        request_open[channel] = 1'b0;
        resolve(request_load[channel], STATUS_WITHDRAWN);
      end
    end
    if (rx_active && rx_kind == RX_ANSWER && rx_request.job == job) begin
      rx_kind = RX_CUT;
      dropped_expected[rx_channel]++;
      resolve(rx_load, STATUS_WITHDRAWN);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (owing_job[channel] == job) end_owing(channel, 1'b1);
    end
  endfunction

  function automatic int keep_bytes(logic [15:0] keep, logic last);
    if (!last) return (keep == 16'hFFFF) ? 16 : -1;
    for (int count = 1; count <= 16; count++) begin
      if (keep == 16'((32'd1 << count) - 1)) return count;
    end
    return -1;
  endfunction

  function automatic void end_framing();
    int kind;
    kind = rx_fault;
    if (kind == KIND_LONG && rx_bytes > BYTES_MAX) kind = KIND_OVERSIZE;
    framing_expected.push_back(kind);
    if (rx_request.last_with_bytes) begin
      job_unsure[rx_request.job] = 1'b1;
      check_job_done(rx_request.job);
    end
  endfunction

  function automatic void start_packet();
    int channel;
    channel = int'(llr_tdest);
    rx_active = 1'b1;
    rx_channel = channel;
    rx_bytes = 0;
    rx_beats = 0;
    rx_fault = -1;
    rx_hold = 1'b0;
    if (!request_open[channel]) begin
      rx_kind = RX_DROP;
      dropped_expected[channel]++;
      packets_dropped++;
      if (llr_tuser) mark_drop_channel = channel;
    end else if (loads[request_load[channel]].request.first && !llr_tuser) begin
      rx_kind = RX_DROP;
      dropped_expected[channel]++;
      packets_dropped++;
    end else if (loads[request_load[channel]].request.first && skip_count[channel] != 0) begin
      rx_kind = RX_DROP;
      dropped_expected[channel]++;
      packets_dropped++;
      packets_skipped++;
      mark_drop_channel = channel;
    end else begin
      rx_load = request_load[channel];
      rx_request = loads[rx_load].request;
      request_open[channel] = 1'b0;
      packets_answered++;
      if (rx_request.first && owing_job[channel] == rx_request.job) end_owing(channel, 1'b0);

      // A marked packet is known bad at its first beat, so it may be dropped without a buffer
      if (!rx_request.first && llr_tuser) begin
        rx_kind = RX_FRAMING;
        rx_fault = KIND_MARK;
        resolve(rx_load, STATUS_FRAMING);
        buffers_marked++;
      end else begin
        rx_kind = RX_ANSWER;
        if (buffers_held - buffers_marked >= BUFFERS) begin
          report($sformatf("first beat of channel %0d taken with both buffers full", channel));
        end
        rx_hold = 1'b1;
      end
      buffers_held++;
    end
  endfunction

  function automatic void take_beat();
    int count;
    if (!rx_active) begin
      start_packet();
      if (trace) $display("trace %0d: first beat of channel %0d, class %0d, load %0d", cycle, rx_channel, rx_kind, rx_load);
    end else if (int'(llr_tdest) != rx_channel) begin
      report($sformatf("source changed TDEST within a packet of channel %0d", rx_channel));
    end
    rx_beats++;
    beats_taken++;
    if (first_beat_cycle < 0) first_beat_cycle = cycle;
    last_beat_cycle = cycle;

    // Count and keep the bytes of an answering packet
    count = keep_bytes(llr_tkeep, llr_tlast);
    if (rx_kind == RX_ANSWER && count < 0) begin
      rx_kind = RX_FRAMING;
      rx_fault = KIND_KEEP;
      resolve(rx_load, STATUS_FRAMING);
    end
    rx_bytes += (count < 0) ? $countones(llr_tkeep) : count;
    if (rx_kind == RX_ANSWER) begin
      for (int lane = 0; lane < count; lane++) load_data[rx_load].push_back(llr_tdata[8*lane+:8]);
      if (rx_bytes > rx_request.bytes) begin
        rx_kind = RX_FRAMING;
        rx_fault = KIND_LONG;
        resolve(rx_load, STATUS_FRAMING);
      end
    end
    if (!llr_tlast) return;
    if (trace) $display("trace %0d: last beat of channel %0d, %0d bytes, class %0d", cycle, rx_channel, rx_bytes, rx_kind);

    // End of the packet
    case (rx_kind)
      RX_ANSWER: begin
        if (rx_bytes < rx_request.bytes) begin
          rx_fault = KIND_SHORT;
          resolve(rx_load, STATUS_FRAMING);
          end_framing();
          free_buffer();
        end else begin
          resolve(rx_load, STATUS_DATA);
          if (rx_request.last_with_bytes) begin
            job_bytes_done[rx_request.job] = 1'b1;
            check_job_done(rx_request.job);
          end
        end
      end
      RX_FRAMING: begin
        if (rx_fault == KIND_MARK) buffers_marked--;
        end_framing();
        free_buffer();
      end
      RX_CUT: begin
        free_buffer();

        // The cut packet's TLAST was taken, which may end the binding of its job's last transmission
        if (rx_request.last_with_bytes) begin
          job_unsure[rx_request.job] = 1'b1;
          check_job_done(rx_request.job);
        end
      end
      default: ;
    endcase
    rx_active = 1'b0;
  endfunction

  function automatic void take_request();
    int channel;
    int id;
    load_t load;
    channel = int'(treq_channel);
    if (`HNL_DIFFERS(treq_rec, treq_current.rec)) begin
      report("load request taken that the front end did not present");
      return;
    end
    if (request_open[channel]) report($sformatf("load request taken on channel %0d with one outstanding", channel));
    if (bind_state[channel] == BIND_FREE || bound_job[channel] != treq_current.job) begin
      report($sformatf("load request of job %0d taken on channel %0d, not bound to it", treq_current.job, channel));
    end
    id = next_load;
    next_load++;
    if (trace) begin
      $display("trace %0d: load request %0d of job %0d on channel %0d, t %0d, %0d bytes", cycle, id,
               treq_current.job, channel, treq_current.t, treq_current.bytes);
    end
    load.request = treq_current;
    load.status = STATUS_OPEN;
    loads[id] = load;
    channel_loads[channel].push_back(id);
    job_issued[treq_current.job]++;
    if (treq_current.bytes == 0) begin
      resolve(id, STATUS_EMPTY);
    end else begin
      request_open[channel] = 1'b1;
      request_load[channel] = id;
    end
    if (treq_current.last) begin
      job_last_taken[treq_current.job] = 1'b1;
      check_job_done(treq_current.job);
    end
    treq_taken = 1'b1;
  endfunction

  function automatic void take_release(int job);
    withdraw(job);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (bind_state[channel] != BIND_FREE && bound_job[channel] == job) unbind(channel, FREE_GRACE);
    end
    job_released[job] = 1'b1;
  endfunction

  function automatic void take_bind(int channel, int job);
    if (bind_state[channel] == BIND_BOUND) report($sformatf("testbench bound channel %0d while it is bound", channel));
    bind_state[channel] = BIND_BOUND;
    bound_job[channel] = job;
    job_channel[job] = channel;
    owing_job[channel] = job;
  endfunction

  function automatic void take_load();
    int job;
    int channel;
    int id;
    load_t expected;
    int expected_bytes;
    job = int'(load_job);
    if ($isunknown(load_job) || job_channel[job] < 0) begin
      report($sformatf("load of unknown job %0d", job));
      return;
    end
    channel = job_channel[job];
    if (channel_loads[channel].size() == 0) begin
      report($sformatf("load of job %0d on channel %0d with none expected", job, channel));
      return;
    end
    id = channel_loads[channel][0];
    expected = loads[id];
    if (expected.request.job != job) begin
      report($sformatf("load of job %0d, expected job %0d first on channel %0d", job, expected.request.job, channel));
      return;
    end
    if (expected.status == STATUS_OPEN) begin
      report($sformatf("load of job %0d t %0d offered before its packet ended (status %0d)", job, expected.request.t,
                       load_status));
      return;
    end
    expected_bytes = (expected.status == STATUS_DATA) ? expected.request.bytes : 0;
    if (`HNL_DIFFERS(int'(load_status), expected.status) || `HNL_DIFFERS(load_rec, expected.request.rec)
        || `HNL_DIFFERS(int'(load_bytes), expected_bytes)) begin
      report($sformatf("load of job %0d t %0d: status %0d rec 0x%0h bytes %0d, expected %0d 0x%0h %0d", job,
                       expected.request.t, load_status, load_rec, load_bytes, expected.status, expected.request.rec,
                       expected_bytes));
    end
    if (trace) $display("trace %0d: load %0d taken, status %0d", cycle, id, load_status);
    void'(channel_loads[channel].pop_front());
    job_taken[job]++;
    loads_checked++;
    if (expected.status == STATUS_DATA) begin
      data_order.push_back(id);
    end else begin
      loads.delete(id);
      load_data.delete(id);
    end

    // A framing error marks the job, so its loader stops
    if (expected.status == STATUS_FRAMING) begin
      job_cut[job] = 1'b1;
      drop_requests(job);
    end
  endfunction

  function automatic void take_bytes();
    int id;
    int amount;
    int mismatches;
    amount = int'(byte_consume);
    if (amount > int'(byte_count) || data_order.size() == 0) begin
      report($sformatf("testbench consumed %0d bytes of %0d", amount, byte_count));
      return;
    end
    id = data_order[0];
    mismatches = 0;
    for (int index = 0; index < amount; index++) begin
      if (`HNL_DIFFERS(byte_window[index], load_data[id][consumed+index])) begin
        if (mismatches == 0) begin
          report($sformatf("job %0d t %0d byte %0d: 0x%02h, expected 0x%02h", loads[id].request.job,
                           loads[id].request.t, consumed + index, byte_window[index], load_data[id][consumed+index]));
        end
        mismatches++;
      end
    end
    bytes_checked += amount;
    consumed += amount;
    if (consumed == loads[id].request.bytes) begin
      void'(data_order.pop_front());
      loads.delete(id);
      load_data.delete(id);
      consumed = 0;
      free_buffer();
    end
  endfunction

  // Compare the outputs of this cycle with the model
  function automatic void compare_outputs(bit after_reset);
    logic [CHANNELS-1:0] expected;
    for (int channel = 0; channel < CHANNELS; channel++) expected[channel] = request_open[channel];
    if (`HNL_DIFFERS(llr_request, expected)) report($sformatf("o_llr_request 0x%04h, expected 0x%04h", llr_request,
                                                             expected));
    if (`HNL_DIFFERS(pending, expected)) begin
      if (pending_differs == 0) report($sformatf("o_pending 0x%04h, expected 0x%04h", pending, expected));
      pending_differs++;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if ((bind_state[channel] == BIND_BOUND && bound[channel] !== 1'b1)
          || (bind_state[channel] == BIND_FREE && bound[channel] !== 1'b0)) begin
        report($sformatf("o_bound[%0d] %b, expected %0d", channel, bound[channel], bind_state[channel]));
      end
    end
    if (data_order.size() > 0 && int'(byte_count) > loads[data_order[0]].request.bytes - consumed) begin
      report($sformatf("byte window holds %0d bytes with %0d left in its load", byte_count,
                       loads[data_order[0]].request.bytes - consumed));
    end
    if (byte_count > 5'd16) report($sformatf("o_byte_count %0d", byte_count));
    if (busy_since >= 0 && cycle - busy_since >= 2 && idle !== 1'b0) report("o_idle high with a packet in the unit");

    // The port takes a beat whenever a buffer is free or its packet has started
    if (llr_tvalid) valid_cycles++;
    if (llr_tvalid && !llr_tready) begin
      stall_cycles++;
      if (!after_reset && (rx_active || buffers_taken() < BUFFERS)) begin
        stall_free_cycles++;
        report($sformatf("port stalled with %0d buffers held and %0d freed in the last %0d cycles, packet %s",
                         buffers_held, free_cycles.size(), FREE_GRACE, rx_active ? "in reception" : "not started"));
      end
    end
  endfunction

  function automatic void check_after_reset();
    if (llr_tready !== 1'b0 || llr_request !== '0) report("port ready or request high in the first cycle after reset");
    if (bound !== '0 || pending !== '0 || load_valid !== 1'b0 || byte_count !== '0 || idle !== 1'b1) begin
      report($sformatf("first cycle after reset: bound 0x%04h pending 0x%04h load %b bytes %0d idle %b", bound,
                       pending, load_valid, byte_count, idle));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (dropped[channel] !== '0) report($sformatf("dropped counter %0d is %0d after reset", channel,
                                                   dropped[channel]));
    end
  endfunction

  function automatic void observe();
    bit after_reset;
    if (trace && (pending !== pending_last || llr_request !== request_last)) begin
      $display("trace %0d: request 0x%04h, pending 0x%04h", cycle, llr_request, pending);
    end
    pending_last = pending;
    request_last = llr_request;
    after_reset = reset_last;
    reset_last = 1'b0;
    if (after_reset) check_after_reset();
    compare_outputs(after_reset);

    // Events of this cycle, each against the state the cycle started with
    if (data_order.size() > 0) begin
      drain_cycles++;
      drain_bytes += int'(byte_consume);
    end
    if (load_valid === 1'b1 && load_ready) take_load();
    if (byte_consume != '0) take_bytes();
    if (llr_tvalid && llr_tready === 1'b1) take_beat();
    if (treq_valid && treq_ready === 1'b1) take_request();
    if (release_valid) take_release(int'(release_job));
    for (int job = 0; job < JOBS; job++) begin
      if (job_stop[job]) withdraw(job);
    end
    if (skip_valid) take_skip(int'(skip_channel));
    if (bind_valid) take_bind(int'(bind_channel), int'(bind_job));
    if (framing_error === 1'b1) framing_seen.push_back(int'(framing_kind));

    // A dropped marked packet takes a chain off the count after the additions of its cycle
    if (mark_drop_channel >= 0) begin
      if (skip_count[mark_drop_channel] != 0) skip_count[mark_drop_channel]--;
      mark_drop_channel = -1;
    end

    // Count down the channels whose free state may lag
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (bind_state[channel] == BIND_EITHER && bind_grace[channel] > 0) begin
        bind_grace[channel]--;
        if (bind_grace[channel] == 0) bind_state[channel] = BIND_FREE;
      end
    end
    if (!model_busy()) busy_since = -1;
    else if (busy_since < 0) busy_since = cycle;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n !== 1'b1) begin
      reset_model();
      reset_last = 1'b1;
    end else begin
      observe();
    end
  end

  // ---------------------------------------------------------------------------
  // Job manager and front end
  // ---------------------------------------------------------------------------

  function automatic void drop_requests(int job);
    int channel;
    channel = job_channel[job];
    if (channel < 0) return;
    for (int index = fe_todo[channel].size() - 1; index >= 0; index--) begin
      if (fe_todo[channel][index].job == job) fe_todo[channel].delete(index);
    end
  endfunction

  function automatic int take_job_id();
    int start;
    start = $urandom_range(JOBS - 1);
    for (int step = 0; step < JOBS; step++) begin
      int job;
      job = (start + step) % JOBS;
      if (!job_busy[job]) return job;
    end
    return -1;
  endfunction

  // A job ended early is released at once; its withdrawn load follows the release
  function automatic bit job_finished(int job);
    if (fe_has_requests(job)) return 1'b0;
    if (job_release_now[job]) return 1'b1;
    if (job_taken[job] != job_issued[job]) return 1'b0;
    return job_cut[job] || job_issued[job] == job_planned[job];
  endfunction

  function automatic bit fe_has_requests(int job);
    int channel;
    channel = job_channel[job];
    for (int index = 0; index < fe_todo[channel].size(); index++) begin
      if (fe_todo[channel][index].job == job) return 1'b1;
    end
    return treq_valid && treq_current.job == job;
  endfunction

  // Bind each planned job of a channel as soon as the channel is free
  task automatic run_channel(int channel);
    forever begin
      int plan;
      int job;
      int count;
      int last_with_bytes;
      @(negedge clk);
      if (channel_plans[channel].size() == 0 || bound[channel] !== 1'b0 || bind_state[channel] == BIND_BOUND) continue;
      job = take_job_id();
      if (job < 0) continue;
      plan = channel_plans[channel].pop_front();
      job_busy[job] = 1'b1;
      job_stopping[job] = 1'b0;
      job_cut[job] = 1'b0;
      job_release_now[job] = 1'b0;
      job_released[job] = 1'b0;
      job_issued[job] = 0;
      job_taken[job] = 0;
      job_last_taken[job] = 1'b0;
      job_bytes_done[job] = 1'b0;
      job_unsure[job] = 1'b0;
      count = plan_bytes[plan].size();
      job_planned[job] = count;
      bind_todo.push_back('{channel, job});
      while (!(bind_state[channel] == BIND_BOUND && bound_job[channel] == job)) @(negedge clk);

      // Queue the job's transmissions for its loader
      last_with_bytes = -1;
      for (int t = 0; t < count; t++) begin
        if (plan_bytes[plan][t] != 0) last_with_bytes = t;
      end
      for (int t = 0; t < count; t++) begin
        request_t request;
        request.job = job;
        request.channel = channel;
        request.t = t;
        request.bytes = plan_bytes[plan][t];
        request.first = (t == 0);
        request.last = (t == count - 1);
        request.last_with_bytes = (t == last_with_bytes);
        request.rec = {16'(channel), 16'(job), 32'($urandom)};
        fe_todo[channel].push_back(request);
      end
      plan_bytes.delete(plan);
      fork
        automatic int own_job = job;
        run_job(own_job);
      join_none
    end
  endtask

  // End a job once its loads are in, then free its id
  task automatic run_job(int job);
    while (!job_finished(job)) @(negedge clk);
    repeat ($urandom_range(release_delay_max)) @(negedge clk);
    release_todo.push_back(job);
    while (!job_released[job]) @(negedge clk);
    while (job_taken[job] != job_issued[job]) @(negedge clk);
    job_busy[job] = 1'b0;
  endtask

  task automatic drive_binds();
    forever begin
      @(negedge clk);
      bind_valid = 1'b0;
      release_valid = 1'b0;
      skip_valid = 1'b0;
      if (skip_todo.size() > 0) begin
        skip_valid = 1'b1;
        skip_channel = CHANNEL_W'(skip_todo.pop_front());
      end
      if (bind_todo.size() > 0) begin
        bind_t item;
        item = bind_todo.pop_front();
        bind_valid = 1'b1;
        bind_channel = CHANNEL_W'(item.channel);
        bind_job = JOB_ID_W'(item.job);
      end
      if (release_todo.size() > 0) begin
        int job;
        job = release_todo.pop_front();
        release_valid = 1'b1;
        release_job = JOB_ID_W'(job);
        job_stop[job] = 1'b0;
      end
    end
  endtask

  // The loader: one request at a time, on a channel with none outstanding
  task automatic drive_requests();
    forever begin
      @(negedge clk);
      if (treq_taken) begin
        treq_valid = 1'b0;
        treq_taken = 1'b0;
      end
      if (!treq_valid && int'($urandom_range(99)) < request_percent) begin
        int start;
        start = $urandom_range(CHANNELS - 1);
        for (int step = 0; step < CHANNELS; step++) begin
          int channel;
          request_t request;
          channel = (start + step) % CHANNELS;
          if (fe_todo[channel].size() == 0 || fe_hold[channel] || pending[channel] !== 1'b0) continue;
          request = fe_todo[channel][0];
          if (job_stopping[request.job] || job_cut[request.job] || job_release_now[request.job]) continue;
          if (bind_state[channel] == BIND_FREE || bound_job[channel] != request.job) continue;
          if (fe_cautious[channel] && job_taken[request.job] != job_issued[request.job]) continue;
          void'(fe_todo[channel].pop_front());
          treq_current = request;
          treq_valid = 1'b1;
          treq_channel = CHANNEL_W'(channel);
          treq_job = JOB_ID_W'(request.job);
          treq_bytes = BYTES_W'(request.bytes);
          treq_first = request.first;
          treq_last = request.last;
          treq_rec = request.rec;
          break;
        end
      end
    end
  endtask

  // Take loads and consume the byte window at the set rates
  task automatic drive_consumer();
    forever begin
      @(negedge clk);
      load_ready = (int'($urandom_range(99)) < load_percent);
      byte_consume = '0;
      if (data_order.size() > 0 && byte_count !== '0 && !$isunknown(byte_count)
          && int'($urandom_range(99)) < consume_percent) begin
        int amount;
        amount = loads[data_order[0]].request.bytes - consumed;
        if (amount > int'(byte_count)) amount = int'(byte_count);
        if (!consume_full) amount = $urandom_range(amount, 1);
        byte_consume = 5'(amount);
      end
    end
  endtask

  task automatic start_agents();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      automatic int index = channel;
      fork
        run_channel(index);
      join_none
    end
    fork
      drive_binds();
      drive_requests();
      drive_consumer();
    join_none
  endtask

  // Stop a job at a cycle when its loader is not presenting a request
  task automatic stop_job(int job);
    job_stopping[job] = 1'b1;
    @(negedge clk);
    `STREAM_WAIT(!(treq_valid && treq_current.job == job), "end of the load request")
    job_stop[job] = 1'b1;
    job_cut[job] = 1'b1;
    drop_requests(job);
  endtask

  // End a job early, as after an abort that needs no stop level
  task automatic release_job_now(int job);
    job_release_now[job] = 1'b1;
    @(negedge clk);
    `STREAM_WAIT(!(treq_valid && treq_current.job == job), "end of the load request")
    drop_requests(job);
  endtask

  // ---------------------------------------------------------------------------
  // Plans and settings
  // ---------------------------------------------------------------------------

  // Queue a job on a channel and the packets of its chain at the source
  function automatic void plan_chain(int channel, int bytes[$]);
    foreach (bytes[t]) begin
      plan_bytes[next_plan].push_back(bytes[t]);
      if (bytes[t] != 0) void'(u_source.add_packet(channel, bytes[t], t == 0, KEEP_GOOD, 1'b0));
    end
    channel_plans[channel].push_back(next_plan);
    next_plan++;
  endfunction

  // Queue a job whose transmission t is answered by a faulty packet
  function automatic void plan_faulty_chain(int channel, int bytes[$], int fault_t, int sent_bytes, bit mark,
                                            int keep_fault);
    foreach (bytes[t]) begin
      plan_bytes[next_plan].push_back(bytes[t]);
      if (t == fault_t) void'(u_source.add_packet(channel, sent_bytes, mark, keep_fault, 1'b0));
      else void'(u_source.add_packet(channel, bytes[t], t == 0, KEEP_GOOD, 1'b0));
    end
    channel_plans[channel].push_back(next_plan);
    next_plan++;
  endfunction

  // Queue the chain of a job that the job manager completes without dispatch, and report it
  task automatic plan_unrun_chain(int channel, int bytes[$]);
    foreach (bytes[t]) begin
      if (bytes[t] != 0) void'(u_source.add_packet(channel, bytes[t], t == 0, KEEP_GOOD, 1'b0));
    end
    skip_todo.push_back(channel);
    `STREAM_WAIT(skip_todo.size() == 0, $sformatf("report of a job on channel %0d", channel))
  endtask

  function automatic void random_chain(int channel, int transmissions, int bytes_min, int bytes_max);
    int bytes[$];
    for (int t = 0; t < transmissions; t++) bytes.push_back($urandom_range(bytes_max, bytes_min));
    plan_chain(channel, bytes);
  endfunction

  task automatic configure(int gap, int delay, int requests, int loads_taken, int consume, bit full_rate);
    u_source.gap_percent = gap;
    u_source.delay_max = delay;
    request_percent = requests;
    load_percent = loads_taken;
    consume_percent = consume;
    consume_full = full_rate;
  endtask

  task automatic clear_ports();
    bind_valid = 1'b0;
    bind_channel = '0;
    bind_job = '0;
    release_valid = 1'b0;
    release_job = '0;
    job_stop = '0;
    skip_valid = 1'b0;
    skip_channel = '0;
    treq_valid = 1'b0;
    treq_channel = '0;
    treq_job = '0;
    treq_bytes = '0;
    treq_first = 1'b0;
    treq_last = 1'b0;
    treq_rec = '0;
    treq_taken = 1'b0;
    load_ready = 1'b0;
    byte_consume = '0;
  endtask

  function automatic void clear_plans();
    plan_bytes.delete();
    bind_todo.delete();
    release_todo.delete();
    skip_todo.delete();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_plans[channel].delete();
      fe_todo[channel].delete();
      fe_hold[channel] = 1'b0;
      fe_cautious[channel] = 1'b0;
    end
    for (int job = 0; job < JOBS; job++) begin
      job_busy[job] = 1'b0;
      job_stopping[job] = 1'b0;
      job_cut[job] = 1'b0;
      job_release_now[job] = 1'b0;
      job_released[job] = 1'b0;
      job_channel[job] = -1;
      job_planned[job] = 0;
      job_issued[job] = 0;
      job_taken[job] = 0;
      job_last_taken[job] = 1'b0;
      job_bytes_done[job] = 1'b0;
      job_unsure[job] = 1'b0;
    end
  endfunction

  // No transfer is accepted or requested during reset
  function automatic void check_quiet();
    if (llr_tready !== 1'b0 || llr_request !== '0) report("port ready or request high during reset");
  endfunction

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------

  function automatic bit all_done();
    if (bind_todo.size() != 0 || release_todo.size() != 0 || skip_todo.size() != 0 || treq_valid) return 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (channel_plans[channel].size() != 0 || fe_todo[channel].size() != 0 || channel_loads[channel].size() != 0)
        return 1'b0;
    end
    for (int job = 0; job < JOBS; job++) begin
      if (job_busy[job]) return 1'b0;
    end
    return data_order.size() == 0 && !rx_active && u_source.idle() && u_source.waiting() == 0;
  endfunction

  function automatic void start_phase(string name);
    $display("phase %s", name);
    phase_name = name;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      fe_hold[channel] = 1'b0;
      fe_cautious[channel] = 1'b0;
      u_source.allow[channel] = UNLIMITED;
    end
    drain_cycles = 0;
    drain_bytes = 0;
    pending_differs = 0;
    prints = 0;
    beats_taken = 0;
    valid_cycles = 0;
    stall_cycles = 0;
    stall_free_cycles = 0;
    packets_answered = 0;
    packets_dropped = 0;
    packets_skipped = 0;
    loads_checked = 0;
    bytes_checked = 0;
    first_beat_cycle = -1;
    last_beat_cycle = -1;
  endfunction

  task automatic wait_all_done(string name, int limit);
    int cycles;
    cycles = 0;
    while (!all_done() && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= limit) begin
      report($sformatf("%s: traffic did not finish in %0d cycles", name, limit));
      report_state(name);
    end
  endtask

  function automatic void report_state(string name);
    $display("%s: rx %b kind %0d channel %0d, buffers held %0d, data loads %0d, source busy %b waiting %0d",
             name, rx_active, rx_kind, rx_channel, buffers_held, data_order.size(), u_source.busy, u_source.waiting());
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (channel_loads[channel].size() != 0 || fe_todo[channel].size() != 0 || channel_plans[channel].size() != 0
          || request_open[channel] || bind_state[channel] != BIND_FREE) begin
        $display("%s: channel %0d: loads waiting %0d (first status %0d), requests queued %0d, jobs queued %0d,",
                 name, channel, channel_loads[channel].size(),
                 (channel_loads[channel].size() > 0) ? loads[channel_loads[channel][0]].status : 9,
                 fe_todo[channel].size(), channel_plans[channel].size());
        $display("%s:   request %b (seen %b), bind state %0d job %0d (seen %b), source queue %0d", name,
                 request_open[channel], llr_request[channel], bind_state[channel], bound_job[channel],
                 bound[channel], u_source.answers[channel].size());
      end
    end
  endfunction

  // Check the counters and end state once the traffic is done
  task automatic check_end(string name);
    repeat (FREE_GRACE + 3) @(negedge clk);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (`HNL_DIFFERS(dropped[channel], 32'(dropped_expected[channel]))) begin
        report($sformatf("%s: dropped counter %0d is %0d, expected %0d", name, channel, dropped[channel],
                         dropped_expected[channel]));
      end
    end
    if (framing_seen.size() != framing_expected.size()) begin
      report($sformatf("%s: %0d framing errors, expected %0d", name, framing_seen.size(), framing_expected.size()));
    end
    foreach (framing_expected[index]) begin
      if (index < framing_seen.size() && framing_seen[index] != framing_expected[index]) begin
        report($sformatf("%s: framing error %0d of kind %0d, expected %0d", name, index, framing_seen[index],
                         framing_expected[index]));
      end
    end
    framing_seen.delete();
    framing_expected.delete();
    if (idle !== 1'b1) report($sformatf("%s: o_idle %b at the end", name, idle));
    if (bound !== '0 || llr_request !== '0) report($sformatf("%s: bound 0x%04h request 0x%04h at the end", name, bound,
                                                            llr_request));
  endtask

  function automatic void close(string name);
    if (pending_differs > 1) report($sformatf("%s: o_pending differed from the request bits in %0d cycles", name,
                                              pending_differs));
    close_phase(name, $sformatf("%0d loads, %0d bytes, %0d packets answered, %0d dropped", loads_checked,
                                bytes_checked, packets_answered, packets_dropped));
  endfunction

  // Reset the unit and the testbench after a hang, so the next phase starts clean
  task automatic recover(string name);
    $display("%s: resetting after a hang", name);
    disable fork;
    @(negedge clk);
    clear_ports();
    clear_plans();
    u_source.forget();
    u_source.gap_percent = 0;
    apply_reset(5);
    repeat (300) @(negedge clk);
    start_agents();
  endtask

  task automatic end_phase(string name, int limit);
    wait_all_done(name, limit);
    check_end(name);
    close(name);
    if (!all_done()) recover(name);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  // Three to five chains a channel, back to back, on every channel
  task automatic phase_all_channels();
    start_phase("all channels");
    configure(20, 20, 60, 70, 70, 1'b0);
    release_delay_max = 30;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      repeat ($urandom_range(5, 3)) random_chain(channel, $urandom_range(5, 1), 1, 700);
    end
    end_phase("all channels", TIMEOUT_CYCLES);
  endtask

  // The largest packet of the largest profile, 200 beats, twice in one chain
  task automatic phase_largest();
    start_phase("largest packet");
    configure(10, 5, 100, 100, 80, 1'b0);
    plan_chain(2, '{BYTES_MAX, BYTES_MAX, 1200});
    plan_chain(9, '{BYTES_MAX, 16});
    end_phase("largest packet", TIMEOUT_CYCLES);
  endtask

  // Chains whose tail transmissions carry no bytes
  task automatic phase_zero_bytes();
    start_phase("zero-byte transmissions");
    configure(20, 10, 50, 60, 70, 1'b0);
    plan_chain(0, '{300, 280, 0, 0});
    plan_chain(0, '{64, 0});
    plan_chain(1, '{1, 0, 0, 0});
    plan_chain(1, '{500, 17, 33});
    plan_chain(3, '{33, 47, 0});
    for (int channel = 4; channel < 8; channel++) begin
      int bytes[$];
      bytes = '{$urandom_range(400, 1), $urandom_range(400, 1)};
      repeat ($urandom_range(3, 1)) bytes.push_back(0);
      plan_chain(channel, bytes);
    end
    end_phase("zero-byte transmissions", TIMEOUT_CYCLES);
  endtask

  // Rests of earlier chains ahead of a chain start are dropped, and the request stays
  task automatic phase_resync();
    start_phase("resynchronization");
    configure(10, 10, 80, 80, 80, 1'b0);
    void'(u_source.add_packet(5, 200, 1'b0, KEEP_GOOD, 1'b0));
    void'(u_source.add_packet(5, 16, 1'b0, KEEP_GOOD, 1'b0));
    void'(u_source.add_packet(5, 3198, 1'b0, KEEP_GOOD, 1'b0));
    plan_chain(5, '{100, 120, 140});
    void'(u_source.add_packet(6, 1, 1'b0, KEEP_GOOD, 1'b0));
    plan_chain(6, '{48, 16});
    plan_chain(6, '{40});
    end_phase("resynchronization", TIMEOUT_CYCLES);
  endtask

  // Packets nobody asked for, on a free channel and on a bound one without a request
  task automatic phase_unrequested();
    int dropped_before;
    start_phase("unrequested packets");
    configure(10, 0, 100, 100, 100, 1'b0);
    void'(u_source.add_packet(9, 40, 1'b1, KEEP_GOOD, 1'b1));
    void'(u_source.add_packet(9, 700, 1'b0, KEEP_GOOD, 1'b1));
    void'(u_source.add_packet(12, 16, 1'b1, KEEP_MIDDLE, 1'b1));
    wait_all_done("unrequested packets, free channels", 5000);

    fe_hold[10] = 1'b1;
    plan_chain(10, '{90, 91});
    `STREAM_WAIT(bind_state[10] == BIND_BOUND, "bind of channel 10")
    dropped_before = dropped_expected[10];
    void'(u_source.add_packet(10, 333, 1'b1, KEEP_GOOD, 1'b1));
    void'(u_source.add_packet(10, 5, 1'b0, KEEP_GOOD, 1'b1));
    `STREAM_WAIT(dropped_expected[10] == dropped_before + 2 && !rx_active, "two drops on channel 10")
    fe_hold[10] = 1'b0;
    end_phase("unrequested packets", TIMEOUT_CYCLES);
  endtask

  // Each framing error kind, then a new chain on the channel that first drops the rest of the old one
  task automatic phase_framing();
    start_phase("framing errors");
    configure(15, 5, 80, 80, 80, 1'b0);
    for (int channel = 0; channel < 8; channel++) fe_cautious[channel] = 1'b1;
    plan_faulty_chain(0, '{300, 200, 100}, 1, 195, 1'b0, KEEP_GOOD);
    plan_faulty_chain(1, '{300, 200, 100}, 1, 207, 1'b0, KEEP_GOOD);
    plan_faulty_chain(2, '{300, 200, 100}, 1, 200, 1'b0, KEEP_MIDDLE);
    plan_faulty_chain(3, '{300, 197, 100}, 1, 197, 1'b0, KEEP_HOLE);
    plan_faulty_chain(4, '{300, 200, 100}, 1, 200, 1'b0, KEEP_ZERO);
    plan_faulty_chain(5, '{300, 200, 100}, 1, 200, 1'b1, KEEP_GOOD);
    plan_faulty_chain(6, '{300, 3000, 100}, 1, 3250, 1'b0, KEEP_GOOD);
    plan_faulty_chain(7, '{300, 200}, 0, 250, 1'b1, KEEP_GOOD);
    for (int channel = 0; channel < 8; channel++) plan_chain(channel, '{64, 80});
    end_phase("framing errors", TIMEOUT_CYCLES);

    // A framing packet frees its buffer at its end, not when its load is taken
    start_phase("framing buffer");
    configure(0, 0, 100, 0, 100, 1'b0);
    u_source.allow[8] = 0;
    plan_chain(9, '{400});
    plan_faulty_chain(10, '{300}, 0, 290, 1'b1, KEEP_GOOD);
    `STREAM_WAIT(packets_answered == 2 && !rx_active && loads.size() == 2, "two packets in")
    plan_chain(8, '{160});
    `STREAM_WAIT(request_open[8], "request on channel 8")
    u_source.allow[8] = UNLIMITED;
    repeat (100) @(negedge clk);
    if (packets_answered != 3 || rx_active) report("framing buffer: packet not taken with a buffer free");
    load_percent = 100;
    end_phase("framing buffer", TIMEOUT_CYCLES);

    // A packet cut by a job stop frees its buffer at its end as well
    start_phase("cut packet buffer");
    configure(30, 0, 100, 0, 100, 1'b0);
    u_source.allow[8] = 0;
    plan_chain(9, '{400});
    `STREAM_WAIT(packets_answered == 1 && !rx_active, "packet of channel 9")
    plan_chain(11, '{2000});
    `STREAM_WAIT(rx_active && rx_channel == 11 && rx_kind == RX_ANSWER && rx_beats >= 10, "10 beats on channel 11")
    stop_job(bound_job[11]);
    `STREAM_WAIT(!rx_active, "end of the cut packet")
    plan_chain(8, '{160});
    `STREAM_WAIT(request_open[8], "request on channel 8")
    u_source.allow[8] = UNLIMITED;
    repeat (100) @(negedge clk);
    if (packets_answered != 3 || rx_active) report("cut packet buffer: packet not taken with a buffer free");
    load_percent = 100;
    end_phase("cut packet buffer", TIMEOUT_CYCLES);
  endtask

  // Job stops before a packet, in mid-packet and after a complete packet
  task automatic phase_withdrawal();
    int job;
    start_phase("withdrawal");
    configure(0, 0, 100, 100, 100, 1'b0);

    // Before the packet: the packet sent later is dropped as unrequested
    u_source.allow[3] = 0;
    plan_chain(3, '{150, 60});
    `STREAM_WAIT(request_open[3], "request on channel 3")
    job = bound_job[3];
    repeat (5) @(negedge clk);
    stop_job(job);
    `STREAM_WAIT(channel_loads[3].size() == 0 && job_released[job], "end of the job on channel 3")
    u_source.push_unasked(3);
    u_source.forget_channel(3);
    u_source.allow[3] = UNLIMITED;
    wait_all_done("withdrawal before the packet", 5000);

    // Mid-packet: the rest of the packet is taken and counted as dropped
    u_source.gap_percent = 50;
    plan_chain(4, '{2000, 100});
    `STREAM_WAIT(rx_active && rx_channel == 4 && rx_kind == RX_ANSWER && rx_beats >= 20, "20 beats on channel 4")
    job = bound_job[4];
    stop_job(job);
    `STREAM_WAIT(channel_loads[4].size() == 0 && job_released[job] && !rx_active, "end of the job on channel 4")
    u_source.forget_channel(4);
    wait_all_done("withdrawal mid-packet", 5000);

    // After a complete packet that is not yet taken: it loads as data
    u_source.gap_percent = 0;
    load_percent = 0;
    u_source.allow[5] = 1;
    plan_chain(5, '{500, 70, 80});
    `STREAM_WAIT(request_open[5] && loads[request_load[5]].request.t == 1 && channel_loads[5].size() == 2
                 && loads[channel_loads[5][0]].status == STATUS_DATA, "complete packet on channel 5")
    job = bound_job[5];
    stop_job(job);
    load_percent = 100;
    `STREAM_WAIT(channel_loads[5].size() == 0 && job_released[job], "end of the job on channel 5")
    u_source.forget_channel(5);
    u_source.allow[5] = UNLIMITED;
    plan_chain(5, '{32});
    end_phase("withdrawal", TIMEOUT_CYCLES);
  endtask

  // A job ends in mid-chain; the next chain on the channel drops the old chain's rest
  task automatic phase_release_mid_chain();
    int job;
    start_phase("release in mid-chain");
    configure(10, 5, 100, 100, 100, 1'b0);
    u_source.allow[7] = 3;
    plan_chain(7, '{100, 110, 120, 130, 140, 150});
    `STREAM_WAIT(request_open[7] && loads[request_load[7]].request.t == 3, "request for t = 3 on channel 7")
    job = bound_job[7];
    repeat (10) @(negedge clk);
    release_job_now(job);
    plan_chain(7, '{60, 70, 80});
    `STREAM_WAIT(job_released[job], "release of the job on channel 7")
    u_source.allow[7] = UNLIMITED;
    end_phase("release in mid-chain", TIMEOUT_CYCLES);
  endtask

  // End the job bound to a channel before it asks for anything, as after PROFILE_EMPTY
  task automatic end_unasked(int channel);
    int job;
    fe_hold[channel] = 1'b1;
    `STREAM_WAIT(bind_state[channel] == BIND_BOUND, $sformatf("bind of channel %0d", channel))
    job = bound_job[channel];
    release_job_now(job);
    `STREAM_WAIT(job_released[job], $sformatf("release of the job on channel %0d", channel))
  endtask

  // Jobs that end before their chain start leave whole chains, marked packets included,
  // which the channel skips before the next job's chain
  task automatic phase_chain_skip();
    int job;
    start_phase("chain skip");
    configure(10, 5, 100, 100, 100, 1'b0);

    // Stopped in the cycle of its marked first beat: the packet is dropped either way, and
    // the chain counts once
    u_source.allow[10] = 0;
    plan_chain(10, '{100, 50});
    plan_chain(10, '{80});
    `STREAM_WAIT(request_open[10], "first request on channel 10")
    job = bound_job[10];
    job_stopping[job] = 1'b1;

    // Let the source go and look for its beat just after each falling edge, once the
    // source has stepped, whatever the order of the processes at the edge
    @(negedge clk);
    #1;
    u_source.allow[10] = UNLIMITED;
    for (int waited = 0; waited <= WAIT_CYCLES; waited++) begin
      @(negedge clk);
      #1;
      if (llr_tvalid === 1'b1 && llr_tdest == 4'd10 && !rx_active) break;
      if (waited == WAIT_CYCLES) report("chain skip: no first beat on channel 10");
    end
    job_stop[job] = 1'b1;
    job_cut[job] = 1'b1;
    drop_requests(job);
    @(posedge clk);
    $display("chain skip: job stopped in the cycle of its first beat, which was %s", llr_tready ? "taken" : "held");
    if (!llr_tready) report("chain skip: first beat on channel 10 not taken in the stop cycle");
    wait_all_done("chain skip, stop at the first beat", 20000);

    // Released with no request: the next job takes the chain after
    u_source.allow[1] = 0;
    plan_chain(1, '{120, 90, 60});
    plan_chain(1, '{100, 70});
    end_unasked(1);
    fe_hold[1] = 1'b0;
    u_source.allow[1] = UNLIMITED;

    // Stopped with its first request open: the source sends the packet afterwards,
    // unrequested on one channel and for the next job's first request on the other
    u_source.allow[2] = 0;
    u_source.allow[3] = 0;
    plan_chain(2, '{150, 60});
    plan_chain(2, '{80, 30});
    plan_chain(3, '{140, 50, 40});
    plan_chain(3, '{90});
    `STREAM_WAIT(request_open[2] && request_open[3], "first requests on channels 2 and 3")
    job = bound_job[2];
    fe_hold[2] = 1'b1;
    stop_job(job);
    stop_job(bound_job[3]);
    `STREAM_WAIT(job_released[job], "release of the job on channel 2")
    u_source.push_unasked(2);
    `STREAM_WAIT(u_source.idle(), "unrequested packet on channel 2")
    fe_hold[2] = 1'b0;
    u_source.allow[2] = UNLIMITED;
    u_source.allow[3] = UNLIMITED;

    // Completed without dispatch on a free channel
    plan_unrun_chain(4, '{110, 20});
    plan_chain(4, '{64, 48});

    // Completed without dispatch while the bound job waits for its chain start: the bound
    // job takes its own chain, and the next job skips the other one
    u_source.allow[5] = 0;
    plan_chain(5, '{130, 40});
    `STREAM_WAIT(request_open[5], "first request on channel 5")
    plan_unrun_chain(5, '{70, 50});
    plan_chain(5, '{96});
    repeat (10) @(negedge clk);
    u_source.allow[5] = UNLIMITED;

    // The same, but the bound job is stopped before its chain start, so both chains go
    u_source.allow[6] = 0;
    plan_chain(6, '{130, 40});
    `STREAM_WAIT(request_open[6], "first request on channel 6")
    plan_unrun_chain(6, '{70, 50});
    plan_chain(6, '{112, 16});
    repeat (10) @(negedge clk);
    stop_job(bound_job[6]);
    u_source.allow[6] = UNLIMITED;

    // Two one-beat chains skipped back to back
    u_source.gap_percent = 0;
    u_source.delay_max = 0;
    plan_chain(7, '{16});
    plan_chain(7, '{16});
    plan_chain(7, '{16, 33});
    end_unasked(7);
    end_unasked(7);
    fe_hold[7] = 1'b0;

    // A chain start cut in mid-packet adds nothing
    plan_chain(8, '{2000, 100});
    plan_chain(8, '{64, 80});
    `STREAM_WAIT(rx_active && rx_channel == 8 && rx_kind == RX_ANSWER && rx_beats >= 10, "10 beats on channel 8")
    stop_job(bound_job[8]);
    wait_all_done("chain skip", TIMEOUT_CYCLES);
    $display("chain skip: %0d marked packets skipped", packets_skipped);
    if (packets_skipped != 8) report($sformatf("chain skip: %0d marked packets skipped, expected 8", packets_skipped));
    check_end("chain skip");
    close("chain skip");
    if (!all_done()) recover("chain skip");

    // The count holds 255 chains
    start_phase("chain skip limit");
    configure(0, 0, 100, 100, 100, 1'b0);
    u_source.allow[9] = 0;
    for (int chain = 0; chain < SKIP_MAX; chain++) plan_unrun_chain(9, '{16});
    plan_chain(9, '{16, 40});
    u_source.allow[9] = UNLIMITED;
    wait_all_done("chain skip limit", TIMEOUT_CYCLES);
    if (packets_skipped != SKIP_MAX) begin
      report($sformatf("chain skip limit: %0d marked packets skipped, expected %0d", packets_skipped, SKIP_MAX));
    end
    check_end("chain skip limit");
    close("chain skip limit");
    if (!all_done()) recover("chain skip limit");
  endtask

  // Both buffers hold a complete packet while the consumer waits; the port stalls
  task automatic phase_full_buffers();
    int taken_before;
    int answered_before;
    start_phase("full buffers");
    configure(0, 0, 100, 100, 0, 1'b0);
    plan_chain(11, '{BYTES_MAX});
    plan_chain(12, '{2500});
    plan_chain(13, '{1000});
    `STREAM_WAIT(packets_answered >= 2 && !rx_active && u_source.busy, "two packets in and a third offered")
    repeat (50) @(negedge clk);
    taken_before = beats_taken;
    answered_before = packets_answered;
    $display("full buffers: %0d packets answered, the port now stalls", answered_before);
    repeat (300) @(negedge clk);
    if (beats_taken != taken_before) begin
      report($sformatf("full buffers: %0d beats taken with both buffers full", beats_taken - taken_before));
    end
    if (llr_tvalid !== 1'b1 || llr_tready !== 1'b0) begin
      report($sformatf("full buffers: tvalid %b tready %b while the buffers are full", llr_tvalid, llr_tready));
    end
    consume_percent = 100;
    end_phase("full buffers", TIMEOUT_CYCLES);
  endtask

  // Beats taken per cycle with the consumer at full rate
  task automatic run_throughput(string name, int gap);
    real rate;
    real taken_share;
    start_phase(name);
    configure(gap, 0, 100, 100, 100, 1'b1);
    release_delay_max = 5;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      repeat (2) random_chain(channel, 4, 200, 1600);
    end
    wait_all_done(name, TIMEOUT_CYCLES);
    rate = real'(beats_taken) / real'(last_beat_cycle - first_beat_cycle + 1);
    taken_share = real'(beats_taken) / real'(valid_cycles);
    $display("%s: %0d beats in %0d cycles, %.3f beats a cycle, %.3f of offered beats taken at once", name,
             beats_taken, last_beat_cycle - first_beat_cycle + 1, rate, taken_share);
    $display("%s: %0d stalled cycles, %0d of them with a buffer free", name, stall_cycles, stall_free_cycles);
    $display("%s: %0d bytes drained in %0d cycles with a data load taken, %.2f bytes a cycle", name, drain_bytes,
             drain_cycles, real'(drain_bytes) / real'(drain_cycles));
    check_end(name);
    close(name);
    if (!all_done()) recover(name);
  endtask

  // Reset in mid-packet and mid-chain; the source goes on with its packet
  task automatic phase_reset();
    int channel;
    start_phase("reset");
    configure(20, 5, 80, 80, 80, 1'b0);
    for (int index = 0; index < 8; index++) random_chain(index, 4, 100, 900);

    // A chain to skip on channel 12, which the reset forgets
    skip_todo.push_back(12);
    repeat (300 + $urandom_range(500)) @(negedge clk);
    `STREAM_WAIT(u_source.busy && u_source.beat_index >= 2
                 && u_source.beats[u_source.current.id].size() - u_source.beat_index >= 3, "a packet in mid-flight")
    channel = u_source.current.channel;
    $display("reset: cut a packet of channel %0d at beat %0d of %0d", channel, u_source.beat_index,
             u_source.beats[u_source.current.id].size());

    // The source keeps its beat offered through reset and into the first cycle after
    disable fork;
    clear_ports();
    clear_plans();
    u_source.forget();
    u_source.gap_percent = 0;
    apply_reset(4);
    if (llr_tvalid !== 1'b1) report("reset: no beat offered in the first cycle after reset");
    @(negedge clk);
    start_agents();
    `STREAM_WAIT(!rx_active && u_source.idle(), "end of the cut packet")
    if (dropped_expected[channel] != 1) report($sformatf("reset: %0d packets dropped", dropped_expected[channel]));

    // New chains after the reset
    configure(20, 5, 80, 80, 80, 1'b0);
    for (int index = 0; index < 4; index++) random_chain(index, 3, 20, 400);
    random_chain(channel, 2, 50, 60);
    plan_chain(12, '{48, 20});
    end_phase("reset", TIMEOUT_CYCLES);
  endtask

  function automatic void report_cover();
    int missed;
    missed = 0;
    for (int point = 0; point < $size(u_cover.counts); point++) begin
      $display("cover %s: %0d", u_cover.point_name(point), u_cover.counts[point]);
      if (u_cover.counts[point] == 0) missed++;
    end
    if (missed != 0) fail($sformatf("%0d cover points never hit", missed));
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_stream: seed %0d", seed);
    clk = 1'b0;
    cycle = 0;
    reset_last = 1'b0;
    failures = 0;
    phase_failures = 0;
    next_plan = 0;
    next_load = 0;
    release_delay_max = 20;
    clear_ports();
    clear_plans();
    reset_model();
    configure(0, 0, 100, 100, 100, 1'b0);
    apply_reset(5);
    start_agents();

    phase_all_channels();
    phase_largest();
    phase_zero_bytes();
    phase_resync();
    phase_unrequested();
    phase_framing();
    phase_withdrawal();
    phase_release_mid_chain();
    phase_chain_skip();
    phase_full_buffers();
    run_throughput("throughput, 30 % gaps", 30);
    run_throughput("throughput, no gaps", 0);
    phase_reset();

    report_cover();
    finish_test("tb_stream");
  end

endmodule
