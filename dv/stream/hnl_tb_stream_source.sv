// AXI4-Stream LLR source

module hnl_tb_stream_source (
    input  logic         i_clk,
    output logic         o_tvalid,
    input  logic         i_tready,
    output logic [127:0] o_tdata,
    output logic [ 15:0] o_tkeep,
    output logic         o_tlast,
    output logic [  3:0] o_tdest,
    output logic         o_tuser,
    input  logic [ 15:0] i_request
);

  localparam int CHANNELS = 16;
  localparam int BEAT_BYTES = 16;
  localparam int UNLIMITED = -1;

  // Faults of TKEEP that a packet can carry
  localparam int KEEP_GOOD = 0;
  localparam int KEEP_MIDDLE = 1;
  localparam int KEEP_HOLE = 2;
  localparam int KEEP_ZERO = 3;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0] keep;
    logic last;
  } beat_t;

  typedef struct {
    int id;
    int channel;
    bit mark;
    int bytes;
  } packet_t;

  // Settings
  int gap_percent = 0;
  int delay_max = 0;
  int allow[CHANNELS];

  // Packets waiting for a request of their channel, and packets sent without one
  packet_t answers[CHANNELS][$];
  packet_t unsolicited[$];
  beat_t beats[int][$];
  int next_id = 0;

  // Packet on the port
  bit busy = 1'b0;
  packet_t current;
  int beat_index;
  bit taken = 1'b0;
  int packets_sent = 0;

  // Request view
  int cycle = 0;
  int open_since[CHANNELS];
  int delay[CHANNELS];
  bit was_open[CHANNELS];

  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tkeep = '0;
    o_tlast = 1'b0;
    o_tdest = '0;
    o_tuser = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      allow[channel] = UNLIMITED;
      open_since[channel] = 0;
      delay[channel] = 0;
      was_open[channel] = 1'b0;
    end
    forever begin
      @(negedge i_clk);
      step();
    end
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    taken <= o_tvalid && i_tready;
  end

  // Build the beats of a packet of the given byte count
  function automatic int add_packet(int channel, int bytes, bit mark, int keep_fault, bit send_unasked);
    packet_t packet;
    int count;
    packet.id = next_id;
    packet.channel = channel;
    packet.mark = mark;
    packet.bytes = bytes;
    next_id++;
    count = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int index = 0; index < count; index++) begin
      beat_t beat;
      int valid;
      valid = (index == count - 1) ? bytes - BEAT_BYTES * index : BEAT_BYTES;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        beat.data[8*lane+:8] = 8'($urandom);
      end
      beat.keep = 16'((32'd1 << valid) - 1);
      beat.last = (index == count - 1);
      beats[packet.id].push_back(beat);
    end

    // Break TKEEP where asked: a middle beat without byte 0, a last beat with a
    // hole below its top byte, or a last beat with no byte at all
    case (keep_fault)
      KEEP_MIDDLE: beats[packet.id][0].keep = 16'hFFFE;
      KEEP_HOLE: begin
        int valid;
        valid = bytes - BEAT_BYTES * (count - 1);
        beats[packet.id][count-1].keep = 16'(((32'd1 << (valid + 1)) - 1) & ~(32'd1 << (valid - 1)));
      end
      KEEP_ZERO: beats[packet.id][count-1].keep = 16'h0000;
      default: ;
    endcase

    if (send_unasked) unsolicited.push_back(packet);
    else answers[channel].push_back(packet);
    return packet.id;
  endfunction

  // Drop every packet not yet started, keeping the one on the port
  function automatic void forget();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      forget_channel(channel);
      allow[channel] = UNLIMITED;
    end
    unsolicited.delete();
  endfunction

  function automatic void forget_channel(int channel);
    for (int index = 0; index < answers[channel].size(); index++) beats.delete(answers[channel][index].id);
    answers[channel].delete();
  endfunction

  // Send the next packet of a channel without waiting for its request
  function automatic void push_unasked(int channel);
    if (answers[channel].size() > 0) unsolicited.push_back(answers[channel].pop_front());
  endfunction

  function automatic bit idle();
    return !busy && !o_tvalid && unsolicited.size() == 0;
  endfunction

  function automatic int waiting();
    int total;
    total = unsolicited.size();
    for (int channel = 0; channel < CHANNELS; channel++) total += answers[channel].size();
    return total;
  endfunction

  function automatic void drive_beat();
    beat_t beat;
    beat = beats[current.id][beat_index];
    o_tvalid = 1'b1;
    o_tdata = beat.data;
    o_tkeep = beat.keep;
    o_tlast = beat.last;
    o_tdest = 4'(current.channel);
    o_tuser = (beat_index == 0) ? current.mark : 1'($urandom);
  endfunction

  // Pick a requested channel whose answer delay has run out
  function automatic bit pick_answer();
    int start;
    start = $urandom_range(CHANNELS - 1);
    for (int step_index = 0; step_index < CHANNELS; step_index++) begin
      int channel;
      channel = (start + step_index) % CHANNELS;
      if (i_request[channel] === 1'b1 && allow[channel] != 0 && answers[channel].size() > 0
          && cycle - open_since[channel] >= delay[channel]) begin
        current = answers[channel].pop_front();
        if (allow[channel] > 0) allow[channel]--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void step();
    // Move past a beat taken at the last edge
    if (taken) begin
      o_tvalid = 1'b0;
      beat_index++;
      if (beat_index == beats[current.id].size()) begin
        beats.delete(current.id);
        busy = 1'b0;
        packets_sent++;
      end
    end

    // Start the answer delay when a request rises
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (i_request[channel] === 1'b1 && !was_open[channel]) begin
        open_since[channel] = cycle;
        delay[channel] = $urandom_range(delay_max);
      end
      was_open[channel] = (i_request[channel] === 1'b1);
    end

    // Start the next packet
    if (!busy) begin
      if (unsolicited.size() > 0) begin
        current = unsolicited.pop_front();
        busy = 1'b1;
      end else begin
        busy = pick_answer();
      end
      beat_index = 0;
    end

    // Offer a beat unless this cycle is a gap; an offered beat is held until taken
    if (busy && !o_tvalid && (int'($urandom_range(99)) >= gap_percent)) drive_beat();
  endfunction

endmodule
