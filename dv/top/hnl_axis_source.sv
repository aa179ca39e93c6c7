// AXI4-Stream LLR source

module hnl_axis_source #(
    parameter int CHANNELS = 16,
    parameter int CHANNEL_W = 4,
    parameter int BEAT_W = 128,
    parameter int KEEP_W = 16
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    output logic                 o_tvalid,
    input  logic                 i_tready,
    output logic [   BEAT_W-1:0] o_tdata,
    output logic [   KEEP_W-1:0] o_tkeep,
    output logic                 o_tlast,
    output logic [CHANNEL_W-1:0] o_tdest,
    output logic                 o_tuser,
    input  logic [ CHANNELS-1:0] i_request
);

  // Packet flags of the case files
  localparam int FLAG_UNREQUESTED = 1;
  localparam int FLAG_AFTER_RESET = 2;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
  } beat_t;

  typedef struct {
    int channel;
    bit user;
    int first;
    int beats;
    int flags;
    int pause;
  } packet_t;

  // Settings
  int gap_percent = 0;
  int delay_max = 0;
  int errors = 0;

  // Packets of each channel waiting for its requests, and packets sent without one
  beat_t pool[$];
  packet_t queued[CHANNELS][$];
  packet_t pushed[$];
  packet_t after_reset[$];

  // Packet on the port
  bit active = 1'b0;
  packet_t current;
  int beat_index = 0;
  bit presented = 1'b0;
  bit paused = 1'b0;
  bit resumed = 1'b0;
  bit taken = 1'b0;

  // Request view
  int high_for[CHANNELS];
  int delay[CHANNELS];
  int hold[CHANNELS];
  bit held[CHANNELS];

  // Marked packets that start chains owed to jobs that ended before their chain start.
  // The channel drops such a mark, so its request need not fall.
  int owed[CHANNELS];
  bit mark_owed = 1'b0;
  int push_wait = 0;
  logic rst_seen = 1'b0;

  // Counts
  int sent[CHANNELS];
  int sent_total = 0;
  int beats_total = 0;
  int first_beats_held = 0;

  initial begin
    for (int c = 0; c < CHANNELS; c++) begin
      high_for[c] = 0;
      delay[c] = 0;
      hold[c] = 0;
      held[c] = 1'b0;
      owed[c] = 0;
      sent[c] = 0;
    end
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tkeep = '0;
    o_tlast = 1'b0;
    o_tdest = '0;
    o_tuser = 1'b0;
  end

  function automatic void fail(string message);
    $error("stream source: %s", message);
    errors++;
  endfunction

  // Read a packet file: P channel user beats flags pause, then a B keep last data line per beat
  task automatic load(string path);
    int fd;
    string line;
    string kind;
    packet_t packet;
    beat_t beat;
    int channel;
    int user;
    int count;
    int packets;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    packets = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "P") begin
        void'($sscanf(line, "%s %h %h %h %h %h", kind, channel, user, count, packet.flags, packet.pause));
        packet.channel = channel;
        packet.user = user[0];
        packet.beats = count;
        packet.first = pool.size();
        for (int b = 0; b < count; b++) begin
          if ($fgets(line, fd) <= 0 || line[0] != "B") begin
            fail({"short packet in ", path});
            $fclose(fd);
            return;
          end
          void'($sscanf(line, "%s %h %h %h", kind, beat.keep, beat.last, beat.data));
          pool.push_back(beat);
        end
        if ((packet.flags & FLAG_AFTER_RESET) != 0 && packet.pause == 0) after_reset.push_back(packet);
        else if ((packet.flags & FLAG_UNREQUESTED) != 0) pushed.push_back(packet);
        else queued[packet.channel].push_back(packet);
        packets++;
      end else begin
        fail({"bad line in ", path, ": ", line});
      end
    end
    $fclose(fd);
    $display("stream source: %0d packets from %s", packets, path);
  endtask

  function automatic int pending();
    int count;
    count = pushed.size() + after_reset.size();
    for (int c = 0; c < CHANNELS; c++) count += queued[c].size();
    return count;
  endfunction

  function automatic bit idle();
    return !active && pending() == 0;
  endfunction

  function automatic void resume();
    if (!paused) fail("resume without a paused packet");
    resumed = 1'b1;
  endfunction

  // Wait for a condition of the source, failing after timeout cycles
  task automatic wait_for(int what, int channel, int count, longint unsigned timeout, string text);
    longint unsigned waited;
    waited = 0;
    forever begin
      case (what)
        0: if (idle()) return;
        1: if (paused) return;
        default: if (sent[channel] >= count) return;
      endcase
      if (waited > timeout) begin
        fail($sformatf("%s not reached in %0d cycles (%0d packets left, %0d sent)", text, timeout, pending(),
                       sent_total));
        return;
      end
      @(posedge i_clk);
      waited++;
    end
  endtask

  // Hold back the next packet of a channel until its request has been high for the given cycles
  function automatic void hold_back(int channel, int cycles);
    hold[channel] = cycles;
    held[channel] = 1'b1;
    $display("stream source: next packet of channel %0d held until its request has been high %0d cycles",
             channel, cycles);
  endfunction

  function automatic void check_held(int channel);
    if (!held[channel]) fail($sformatf("the held packet of channel %0d has already been sent", channel));
    else $display("stream source: channel %0d still held, request high for %0d cycles", channel, high_for[channel]);
  endfunction

  // Script lines: STREAM LOAD file, GAP percent, DELAY cycles, IDLE timeout, PAUSED timeout,
  // RESUME, SENT channel count timeout, HOLD channel cycles, HELD channel, OWED channel count
  task automatic script(string command, string folder, string file, longint unsigned a[3]);
    case (command)
      "LOAD": load({folder, "/", file});
      "GAP": gap_percent = int'(a[0]);
      "DELAY": delay_max = int'(a[0]);
      "IDLE": wait_for(0, 0, 0, a[0], "an idle source");
      "PAUSED": wait_for(1, 0, 0, a[0], "a paused packet");
      "RESUME": resume();
      "SENT": wait_for(2, int'(a[0]), int'(a[1]), a[2], $sformatf("packet %0d of channel %0d", a[1], a[0]));
      "HOLD": hold_back(int'(a[0]), int'(a[1]));
      "HELD": check_held(int'(a[0]));
      "OWED": owed[int'(a[0])] = int'(a[1]);
      default: fail({"unknown stream command ", command});
    endcase
  endtask

  // Present a beat of the current packet
  function automatic void present();
    beat_t beat;
    beat = pool[current.first+beat_index];
    o_tvalid = 1'b1;
    o_tdata = beat.data;
    o_tkeep = beat.keep;
    o_tlast = beat.last;
    o_tdest = CHANNEL_W'(current.channel);
    o_tuser = current.user;
    presented = 1'b1;
  endfunction

  function automatic void start(packet_t packet);
    if (held[packet.channel]) begin
      $display("stream source: held packet of channel %0d sent after its request was high %0d cycles",
               packet.channel, high_for[packet.channel]);
      held[packet.channel] = 1'b0;
    end
    mark_owed = packet.user && owed[packet.channel] > 0;
    if (mark_owed) begin
      owed[packet.channel]--;
      $display("stream source: marked packet of channel %0d sent as the start of an owed chain", packet.channel);
    end
    current = packet;
    active = 1'b1;
    beat_index = 0;
    paused = 1'b0;
    resumed = 1'b0;
    high_for[packet.channel] = 0;
    delay[packet.channel] = (delay_max > 0) ? int'($urandom_range(delay_max)) : 0;
    present();
  endfunction

  // Take the handshake at the edge
  always @(posedge i_clk) begin
    taken = o_tvalid && i_tready;
  end

  // Decide the next beat half a cycle later, once the request bits of this cycle are out
  always @(negedge i_clk) begin
    int candidates[$];
    int pick;
    bit reset_ended;

    candidates.delete();
    reset_ended = i_rst_n && !rst_seen;
    rst_seen = i_rst_n;

    // Advance past a taken beat
    if (taken) begin
      taken = 1'b0;
      presented = 1'b0;
      o_tvalid = 1'b0;
      beats_total++;
      if (beat_index + 1 == current.beats) begin
        active = 1'b0;
        sent[current.channel]++;
        sent_total++;
      end else begin
        beat_index++;
      end
    end

    // Follow how long each request has been high
    for (int c = 0; c < CHANNELS; c++) begin
      if (i_request[c] === 1'b1) high_for[c]++;
      else begin
        high_for[c] = 0;
        delay[c] = (delay_max > 0) ? int'($urandom_range(delay_max)) : 0;
      end
    end
    if (push_wait > 0) push_wait--;

    if (active && !presented) begin
      // Next beat of the packet, after a pause or a random gap. A packet paused for a reset
      // goes on in the first cycle after it.
      if (paused && reset_ended && (current.flags & FLAG_AFTER_RESET) != 0) begin
        resumed = 1'b1;
        paused = 1'b0;
        present();
      end else if (current.pause != 0 && beat_index == current.pause && !resumed) paused = 1'b1;
      else if (gap_percent == 0 || $urandom_range(99) >= gap_percent) begin
        paused = 1'b0;
        present();
      end
    end else if (!active) begin
      // Pick the next packet: one kept for the end of a reset, unrequested ones, or requested ones
      if (reset_ended && after_reset.size() != 0) begin
        start(after_reset.pop_front());
      end else if (gap_percent == 0 || $urandom_range(99) >= gap_percent) begin
        for (int c = 0; c < CHANNELS; c++) begin
          if (queued[c].size() != 0 && i_request[c] === 1'b1 && high_for[c] > delay[c] &&
              (!held[c] || high_for[c] > hold[c]))
            candidates.push_back(c);
        end
        if (pushed.size() != 0 && push_wait == 0) candidates.push_back(CHANNELS);
        if (candidates.size() != 0) begin
          pick = candidates[$urandom_range(candidates.size() - 1)];
          if (pick == CHANNELS) begin
            start(pushed.pop_front());
            push_wait = (delay_max > 0) ? int'($urandom_range(delay_max)) : 0;
          end else begin
            start(queued[pick].pop_front());
          end
        end
      end
    end
  end

  // Port checks
  logic in_packet_r;
  logic first_marked_r;
  logic [CHANNEL_W-1:0] first_dest_r;
  logic first_beat;

  assign first_beat = o_tvalid && i_tready && !in_packet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      first_marked_r <= 1'b0;
    end else begin
      if (o_tvalid && i_tready) in_packet_r <= !o_tlast;
      first_marked_r <= first_beat && o_tuser && i_request[o_tdest] && !mark_owed;
      if (first_beat) first_dest_r <= o_tdest;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && o_tvalid && !i_tready && !in_packet_r) first_beats_held++;
  end

  a_stream_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) |-> !i_tready && i_request == '0)
  else fail("tready or a request high in reset or in the first cycle after it");

  a_stream_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable({o_tdata, o_tkeep, o_tlast, o_tdest, o_tuser}))
  else fail("a beat changed or was withdrawn before it was taken");

  a_stream_ready_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_packet_r |-> i_tready)
  else fail("tready low inside a packet");

  a_stream_request_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_marked_r |-> !i_request[first_dest_r])
  else fail("the request stayed high after a marked packet answered it");

  c_stream_both_buffers_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && o_tvalid && !i_tready && !in_packet_r);

  c_stream_unrequested_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_beat && !i_request[o_tdest]);

  c_stream_resync_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      first_beat && !o_tuser && i_request[o_tdest] ##1 i_request[first_dest_r]);

endmodule
