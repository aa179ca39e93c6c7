// Stream packet buffer and drain

module hnl_stream_buffer
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int REC_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Receiver
    output logic                                       o_free_next,
    input  logic                                       i_alloc_valid,
    input  logic             [   STREAM_CHANNEL_W-1:0] i_alloc_channel,
    input  logic             [           JOB_ID_W-1:0] i_alloc_job,
    input  logic             [     STREAM_BYTES_W-1:0] i_alloc_bytes,
    input  logic             [              REC_W-1:0] i_alloc_rec,
    input  logic                                       i_write_valid,
    input  logic             [STREAM_WORD_INDEX_W-1:0] i_write_word,
    input  logic             [      STREAM_WORD_W-1:0] i_write_data,
    input  logic                                       i_resolve_valid,
    input  hnl_stream_load_e                           i_resolve_status,

    // Loads of stored packets, oldest first
    output logic                                   o_offer_valid,
    input  logic                                   i_offer_take,
    output logic             [STREAM_PACKET_W-1:0] o_offer_packet,
    input  logic                                   i_admit_valid,
    input  logic             [STREAM_PACKET_W-1:0] i_admit_packet,
    output hnl_stream_load_e                       o_offer_status,
    output logic             [       JOB_ID_W-1:0] o_offer_job,
    output logic             [ STREAM_BYTES_W-1:0] o_offer_bytes,
    output logic             [          REC_W-1:0] o_offer_rec,
    output logic             [STREAM_CHANNELS-1:0] o_block,

    // Byte window
    output logic [STREAM_BEAT_BYTES-1:0][7:0] o_byte_window,
    output logic [   STREAM_COUNT_W-1:0]      o_byte_count,
    input  logic [   STREAM_COUNT_W-1:0]      i_byte_consume,
    output logic                              o_empty
);

  localparam int QUEUE_ENTRIES = 4;
  localparam int QUEUE_INDEX_W = $clog2(QUEUE_ENTRIES);
  localparam int WORD_COUNT_W = $clog2(STREAM_WORD_BYTES + 1);
  localparam int WORD_OFFSET_W = $clog2(STREAM_WORD_BYTES);
  localparam int OFFSET_SUM_W = WORD_OFFSET_W + 1;
  localparam int AHEAD_W = $clog2(3 * STREAM_WORD_BYTES + 1);

  hnl_stream_packet_e [     STREAM_PACKETS-1:0]                             state_r;
  hnl_stream_packet_e [     STREAM_PACKETS-1:0]                             state_nxt;
  hnl_stream_load_e   [     STREAM_PACKETS-1:0]                             status_r;
  logic               [     STREAM_PACKETS-1:0][ STREAM_CHANNEL_W-1:0]      channel_r;
  logic               [     STREAM_PACKETS-1:0][         JOB_ID_W-1:0]      job_r;
  logic               [     STREAM_PACKETS-1:0][   STREAM_BYTES_W-1:0]      bytes_r;
  logic               [     STREAM_PACKETS-1:0][            REC_W-1:0]      rec_r;
  logic               [     STREAM_PACKETS-1:0][  STREAM_BUFFER_W-1:0]      buffer_r;
  logic               [     STREAM_PACKETS-1:0][   STREAM_PACKETS-1:0]      older_r;
  logic               [     STREAM_PACKETS-1:0]                             read_done_r;
  logic               [     STREAM_PACKETS-1:0]                             ready;
  logic               [     STREAM_PACKETS-1:0]                             unread;
  logic               [     STREAM_PACKETS-1:0]                             draining;
  logic               [     STREAM_PACKETS-1:0]                             packet_free_next;
  logic               [     STREAM_BUFFERS-1:0]                             busy_r;
  logic               [     STREAM_BUFFERS-1:0]                             busy_nxt;
  logic               [    STREAM_PACKET_W-1:0]                             alloc_packet;
  logic               [    STREAM_BUFFER_W-1:0]                             alloc_buffer;
  logic               [    STREAM_PACKET_W-1:0]                             fill_packet_r;
  logic               [    STREAM_BUFFER_W-1:0]                             fill_buffer_r;
  logic               [    STREAM_PACKET_W-1:0]                             resolve_packet;
  logic               [    STREAM_BUFFER_W-1:0]                             resolve_buffer;
  logic               [    STREAM_PACKET_W-1:0]                             offer_packet;
  logic               [    STREAM_PACKET_W-1:0]                             read_packet;
  logic               [    STREAM_BUFFER_W-1:0]                             read_buffer;
  logic               [    STREAM_PACKET_W-1:0]                             drain_packet;

  logic                                                                     read_valid;
  logic                                                                     read_issue;
  logic               [STREAM_WORD_INDEX_W-1:0]                             read_word_r;
  logic               [STREAM_WORD_INDEX_W-1:0]                             read_last_word;
  logic               [     STREAM_BYTES_W-1:0]                             read_bytes_less;
  logic                                                                     read_last;
  logic                                                                     ram_en;
  logic               [  STREAM_RAM_ADDR_W-1:0]                             ram_addr;
  logic               [      STREAM_WORD_W-1:0]                             ram_rd_data;
  logic                                                                     capture_r;
  logic               [      QUEUE_ENTRIES-1:0]                             capture_at_r;
  logic               [       WORD_COUNT_W-1:0]                             capture_bytes_r;
  logic                                                                     capture_last_r;

  logic               [      QUEUE_ENTRIES-1:0][STREAM_WORD_BYTES-1:0][7:0] queue_data_r;
  logic               [      QUEUE_ENTRIES-1:0][     WORD_COUNT_W-1:0]      queue_bytes_r;
  logic               [      QUEUE_ENTRIES-1:0]                             queue_last_r;
  logic               [        QUEUE_INDEX_W:0]                             held_r;
  logic               [      WORD_OFFSET_W-1:0]                             offset_r;
  logic               [      QUEUE_ENTRIES-1:0][STREAM_WORD_BYTES-1:0][7:0] landed_data;
  logic               [      QUEUE_ENTRIES-1:0][     WORD_COUNT_W-1:0]      landed_bytes;
  logic               [      QUEUE_ENTRIES-1:0]                             landed_last;
  logic               [        QUEUE_INDEX_W:0]                             landed_held;
  logic               [            AHEAD_W-1:0]                             ahead;
  logic               [            AHEAD_W-1:0]                             left;
  logic               [      WORD_OFFSET_W-1:0]                             offset_nxt;
  logic               [        QUEUE_INDEX_W:0]                             held_nxt;
  logic               [     STREAM_COUNT_W-1:0]                             count_nxt;
  logic               [     STREAM_COUNT_W-1:0]                             count_r;
  logic               [  STREAM_BEAT_BYTES-1:0][                  7:0]      window_nxt;
  logic               [  STREAM_BEAT_BYTES-1:0][                  7:0]      window_r;
  logic               [         OFFSET_SUM_W:0]                             consumed;
  logic               [       WORD_COUNT_W-1:0]                             head_left;
  logic               [            AHEAD_W-1:0]                             ahead_left;
  logic               [  STREAM_WORD_BYTES-1:0][                  7:0]      shifted;
  logic                                                                     pop;
  logic                                                                     pop_last;
  logic               [2*STREAM_WORD_BYTES-1:0][                  7:0]      pair_nxt;

  // Pick the oldest packet among candidates
  function automatic logic [STREAM_PACKET_W-1:0] oldest(
      logic [STREAM_PACKETS-1:0] candidates, logic [STREAM_PACKETS-1:0][STREAM_PACKETS-1:0] older);
    logic beaten;
    oldest = '0;
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      beaten = 1'b0;
      for (int other = 0; other < STREAM_PACKETS; other++) begin
        beaten = beaten || (candidates[other] && older[other][packet]);
      end
      if (candidates[packet] && !beaten) begin
        oldest = STREAM_PACKET_W'(packet);
      end
    end
  endfunction

  // Classify the packets
  always_comb begin
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      ready[packet] = state_r[packet] == STREAM_PACKET_READY;
      draining[packet] = state_r[packet] == STREAM_PACKET_DRAIN;
      unread[packet] = draining[packet] && !read_done_r[packet];
    end
  end

  always_comb begin
    alloc_packet = '0;
    for (int packet = STREAM_PACKETS - 1; packet >= 0; packet--) begin
      if (state_r[packet] == STREAM_PACKET_FREE) begin
        alloc_packet = STREAM_PACKET_W'(packet);
      end
    end
  end

  assign alloc_buffer = busy_r[0];
  assign resolve_packet = i_alloc_valid ? alloc_packet : fill_packet_r;
  assign resolve_buffer = i_alloc_valid ? alloc_buffer : fill_buffer_r;
  assign offer_packet = oldest(ready, older_r);
  assign read_packet = oldest(unread, older_r);
  assign read_buffer = buffer_r[read_packet];
  assign drain_packet = oldest(draining, older_r);

  // Offer the oldest resolved packet
  assign o_offer_valid = |ready;
  assign o_offer_packet = offer_packet;
  assign o_offer_status = status_r[offer_packet];
  assign o_offer_job = job_r[offer_packet];
  assign o_offer_bytes = status_r[offer_packet] == STREAM_LOAD_DATA ? bytes_r[offer_packet] : '0;
  assign o_offer_rec = rec_r[offer_packet];

  // Hold back other loads of a channel with a packet not yet offered
  always_comb begin
    o_block = '0;
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      if (state_r[packet] == STREAM_PACKET_FILL || state_r[packet] == STREAM_PACKET_READY) begin
        o_block[channel_r[packet]] = 1'b1;
      end
    end
  end

  // Step the packet states
  always_comb begin
    state_nxt = state_r;
    if (i_alloc_valid) begin
      state_nxt[alloc_packet] = STREAM_PACKET_FILL;
    end
    if (i_resolve_valid) begin
      state_nxt[resolve_packet] = STREAM_PACKET_READY;
    end
    if (i_offer_take) begin
      state_nxt[offer_packet] = STREAM_PACKET_OFFERED;
    end
    if (i_admit_valid) begin
      state_nxt[i_admit_packet] = status_r[i_admit_packet] == STREAM_LOAD_DATA ?
          STREAM_PACKET_DRAIN : STREAM_PACKET_FREE;
    end
    if (pop_last) begin
      state_nxt[drain_packet] = STREAM_PACKET_FREE;
    end
  end

  // Free a buffer when its packet has no bytes to show, or when its last byte is consumed
  always_comb begin
    busy_nxt = busy_r;
    if (i_alloc_valid) begin
      busy_nxt[alloc_buffer] = 1'b1;
    end
    if (i_resolve_valid && i_resolve_status != STREAM_LOAD_DATA) begin
      busy_nxt[resolve_buffer] = 1'b0;
    end
    if (pop_last) begin
      busy_nxt[buffer_r[drain_packet]] = 1'b0;
    end
  end

  // Find room for the next packet from the transitions that free or take a record or buffer
  // only. A buffer freed by a packet resolved without bytes counts a cycle later, which keeps
  // the framing checks off the path to tready.
  always_comb begin
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      packet_free_next[packet] = (state_r[packet] == STREAM_PACKET_FREE &&
          !(i_alloc_valid && alloc_packet == STREAM_PACKET_W'(packet))) ||
          (i_admit_valid && i_admit_packet == STREAM_PACKET_W'(packet) &&
          status_r[packet] != STREAM_LOAD_DATA) ||
          (pop_last && drain_packet == STREAM_PACKET_W'(packet));
    end
  end

  assign o_free_next = |packet_free_next &&
      ((!busy_r[0] && !(i_alloc_valid && alloc_buffer == '0)) ||
      (!busy_r[1] && !(i_alloc_valid && alloc_buffer == 1'b1)) || pop_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {STREAM_PACKETS{STREAM_PACKET_FREE}};
      status_r <= {STREAM_PACKETS{STREAM_LOAD_DATA}};
      channel_r <= '0;
      buffer_r <= '0;
      older_r <= '0;
      read_done_r <= '0;
      busy_r <= '0;
      fill_packet_r <= '0;
      fill_buffer_r <= '0;
    end else begin
      state_r <= state_nxt;
      busy_r  <= busy_nxt;
      if (i_alloc_valid) begin
        channel_r[alloc_packet] <= i_alloc_channel;
        buffer_r[alloc_packet] <= alloc_buffer;
        fill_packet_r <= alloc_packet;
        fill_buffer_r <= alloc_buffer;
        for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
          older_r[packet][alloc_packet] <= state_r[packet] != STREAM_PACKET_FREE;
          older_r[alloc_packet][packet] <= 1'b0;
        end
      end
      if (i_resolve_valid) begin
        status_r[resolve_packet] <= i_resolve_status;
      end
      if (i_admit_valid) begin
        read_done_r[i_admit_packet] <= 1'b0;
      end
      if (read_issue && read_last) begin
        read_done_r[read_packet] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      job_r[alloc_packet]   <= i_alloc_job;
      bytes_r[alloc_packet] <= i_alloc_bytes;
      rec_r[alloc_packet]   <= i_alloc_rec;
    end
  end

  // Read the next word of the oldest packet still unread, after the port's writes
  assign read_valid = |unread;
  assign read_issue = read_valid && !i_write_valid && int'(held_r) + int'(capture_r) < QUEUE_ENTRIES;
  assign read_bytes_less = bytes_r[read_packet] - 1'b1;
  assign read_last_word = STREAM_WORD_INDEX_W'(read_bytes_less >> WORD_OFFSET_W);
  assign read_last = read_word_r == read_last_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_word_r <= '0;
    end else if (read_issue) begin
      read_word_r <= read_last ? '0 : read_word_r + 1'b1;
    end
  end

  assign ram_en   = i_write_valid || read_issue;
  assign ram_addr = i_write_valid ? {fill_buffer_r, i_write_word} : {read_buffer, read_word_r};

  hnl_ram_1rw #(
      .DEPTH(STREAM_RAM_DEPTH),
      .WIDTH(STREAM_WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_we     (i_write_valid),
      .i_addr   (ram_addr),
      .i_wr_data(i_write_data),
      .o_rd_data(ram_rd_data)
  );

  // Fill the first free queue entry a cycle after the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= 1'b0;
      capture_at_r <= '0;
    end else begin
      capture_r <= read_issue;
      for (int entry = 0; entry < QUEUE_ENTRIES; entry++) begin
        capture_at_r[entry] <= read_issue && int'(held_nxt) == entry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      capture_bytes_r <= read_last ?
          WORD_COUNT_W'(read_bytes_less[WORD_OFFSET_W-1:0]) + 1'b1 : WORD_COUNT_W'(STREAM_WORD_BYTES);
      capture_last_r <= read_last;
    end
  end

  always_comb begin
    for (int entry = 0; entry < QUEUE_ENTRIES; entry++) begin
      landed_data[entry]  = capture_at_r[entry] ? ram_rd_data : queue_data_r[entry];
      landed_bytes[entry] = capture_at_r[entry] ? capture_bytes_r : queue_bytes_r[entry];
      landed_last[entry]  = capture_at_r[entry] ? capture_last_r : queue_last_r[entry];
    end
  end

  assign landed_held = held_r + (QUEUE_INDEX_W + 1)'(capture_r);

  // Drop the head word once its bytes are consumed, and shift the queue down. The bytes
  // consumed arrive late, so they are compared and added against values held beforehand.
  assign consumed = (OFFSET_SUM_W + 1)'(offset_r) + (OFFSET_SUM_W + 1)'(i_byte_consume);
  assign head_left = WORD_COUNT_W'(queue_bytes_r[0] - WORD_COUNT_W'(offset_r));
  assign pop = held_r != '0 && WORD_COUNT_W'(i_byte_consume) >= head_left;
  assign pop_last = pop && queue_last_r[0];
  assign held_nxt = landed_held - (QUEUE_INDEX_W + 1)'(pop);
  assign offset_nxt = WORD_OFFSET_W'(pop ? consumed - (OFFSET_SUM_W + 1)'(queue_bytes_r[0]) : consumed);

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < QUEUE_ENTRIES; entry++) begin
      if (pop && entry < QUEUE_ENTRIES - 1) begin
        queue_data_r[entry]  <= landed_data[entry+1];
        queue_bytes_r[entry] <= landed_bytes[entry+1];
        queue_last_r[entry]  <= landed_last[entry+1];
      end else begin
        queue_data_r[entry]  <= landed_data[entry];
        queue_bytes_r[entry] <= landed_bytes[entry];
        queue_last_r[entry]  <= landed_last[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      offset_r <= '0;
    end else begin
      held_r   <= held_nxt;
      offset_r <= offset_nxt;
    end
  end

  // Count the bytes of the head packet held from the head word on
  always_comb begin
    ahead = '0;
    if (landed_held != '0) begin
      ahead = AHEAD_W'(landed_bytes[0]);
      if (!landed_last[0] && int'(landed_held) > 1) begin
        ahead = ahead + AHEAD_W'(landed_bytes[1]);
        if (!landed_last[1] && int'(landed_held) > 2) begin
          ahead = ahead + AHEAD_W'(landed_bytes[2]);
        end
      end
    end
  end

  // Start the next window at the bytes consumed, or at the next packet's first word
  assign ahead_left = ahead - AHEAD_W'(offset_r);
  assign left = ahead_left - AHEAD_W'(i_byte_consume);
  assign pair_nxt = {landed_data[1], landed_data[0]};

  always_comb begin
    for (int index = 0; index < STREAM_WORD_BYTES; index++) begin
      shifted[index] = pair_nxt[int'(offset_r)+index];
    end
  end

  always_comb begin
    if (pop_last) begin
      count_nxt = '0;
      if (int'(landed_held) > 1) begin
        count_nxt = int'(landed_bytes[1]) > STREAM_BEAT_BYTES ? STREAM_COUNT_W'(STREAM_BEAT_BYTES) :
            STREAM_COUNT_W'(landed_bytes[1]);
      end
    end else begin
      count_nxt = int'(left) > STREAM_BEAT_BYTES ? STREAM_COUNT_W'(STREAM_BEAT_BYTES) :
          STREAM_COUNT_W'(left);
    end
  end

  always_comb begin
    for (int lane = 0; lane < STREAM_BEAT_BYTES; lane++) begin
      window_nxt[lane] = 8'h00;
      if (lane < int'(count_nxt)) begin
        window_nxt[lane] = pop_last ? landed_data[1][lane] : shifted[int'(i_byte_consume)+lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      count_r  <= '0;
    end else begin
      window_r <= window_nxt;
      count_r  <= count_nxt;
    end
  end

  assign o_byte_window = window_r;
  assign o_byte_count  = count_r;

  always_comb begin
    o_empty = 1'b1;
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      if (state_r[packet] != STREAM_PACKET_FREE) begin
        o_empty = 1'b0;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(held_r) + int'(capture_r) <= QUEUE_ENTRIES)
  else $error("%m: queue holds %0d words and one in flight", held_r);

  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid |-> int'(read_word_r) < STREAM_WORDS_MAX)
  else $error("%m: read word %0d past the buffer", read_word_r);

  a_consume_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_byte_consume <= o_byte_count)
  else $error("%m: consumed %0d bytes with %0d shown", i_byte_consume, o_byte_count);

  // The window never reaches past the end of the head packet
  a_window_packet_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r != '0 && queue_last_r[0] |->
      int'(o_byte_count) + int'(offset_r) <= int'(queue_bytes_r[0]))
  else $error("%m: window crosses a packet end");

  a_window_when_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_byte_count != '0 |-> |draining)
  else $error("%m: bytes shown with no packet draining");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> state_r[alloc_packet] == STREAM_PACKET_FREE && !busy_r[alloc_buffer])
  else $error("%m: packet stored with no free record or buffer");

  a_resolve_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resolve_valid && !i_alloc_valid |-> state_r[fill_packet_r] == STREAM_PACKET_FILL)
  else $error("%m: load resolved for a packet that is not filling");

  a_write_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid && busy_r[fill_buffer_r] |-> buffer_r[fill_packet_r] == fill_buffer_r)
  else $error("%m: write to a buffer of another packet");

  a_admit_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_admit_valid |-> state_r[i_admit_packet] == STREAM_PACKET_OFFERED)
  else $error("%m: load admitted for a packet that was not offered");

  // Every busy buffer belongs to a packet with bytes still to show
  logic [STREAM_BUFFERS-1:0] owned;
  logic [STREAM_PACKETS-1:0] filling;

  always_comb begin
    owned = '0;
    for (int packet = 0; packet < STREAM_PACKETS; packet++) begin
      filling[packet] = state_r[packet] == STREAM_PACKET_FILL;
      if (state_r[packet] == STREAM_PACKET_FILL || state_r[packet] == STREAM_PACKET_DRAIN ||
          (state_r[packet] inside {STREAM_PACKET_READY, STREAM_PACKET_OFFERED} &&
           status_r[packet] == STREAM_LOAD_DATA)) begin
        owned[buffer_r[packet]] = 1'b1;
      end
    end
  end

  a_buffers_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r == owned)
  else $error("%m: buffers busy %b, held by packets %b", busy_r, owned);

  a_one_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(filling))
  else $error("%m: two packets filling");

  a_pop_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> |draining)
  else $error("%m: word consumed with no packet draining");
`endif

endmodule
