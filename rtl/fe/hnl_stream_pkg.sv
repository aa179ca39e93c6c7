// Stream input definitions

package hnl_stream_pkg;

  // Port and packet limits
  localparam int STREAM_CHANNELS = 16;
  localparam int STREAM_CHANNEL_W = 4;
  localparam int STREAM_BYTES_MAX = 3198;
  localparam int STREAM_BYTES_W = 12;
  localparam int STREAM_BEATS_MAX = 200;
  localparam int STREAM_BUFFERS = 2;

  // Beats, buffer words and the byte window
  localparam int STREAM_BEAT_BYTES = 16;
  localparam int STREAM_BEAT_W = STREAM_BEAT_BYTES * 8;
  localparam int STREAM_KEEP_W = STREAM_BEAT_BYTES;
  localparam int STREAM_BEAT_INDEX_W = $clog2(STREAM_BEATS_MAX + 1);
  localparam int STREAM_WORD_BEATS = 2;
  localparam int STREAM_WORD_BYTES = STREAM_BEAT_BYTES * STREAM_WORD_BEATS;
  localparam int STREAM_WORD_W = STREAM_WORD_BYTES * 8;
  localparam int STREAM_WORDS_MAX = STREAM_BEATS_MAX / STREAM_WORD_BEATS;
  localparam int STREAM_WORD_INDEX_W = $clog2(STREAM_WORDS_MAX);
  localparam int STREAM_BUFFER_W = $clog2(STREAM_BUFFERS);
  localparam int STREAM_RAM_DEPTH = STREAM_BUFFERS << STREAM_WORD_INDEX_W;
  localparam int STREAM_RAM_ADDR_W = $clog2(STREAM_RAM_DEPTH);
  localparam int STREAM_COUNT_W = $clog2(STREAM_BEAT_BYTES + 1);
  localparam int STREAM_DROPPED_W = 32;

  // Chains a channel can count to skip, the interface's limit of 255
  localparam int STREAM_SKIP_W = 8;
  localparam int STREAM_SKIP_MAX = (1 << STREAM_SKIP_W) - 1;

  // Outcome of one load request
  typedef enum logic [1:0] {
    STREAM_LOAD_DATA = 2'd0,
    STREAM_LOAD_EMPTY = 2'd1,
    STREAM_LOAD_FRAMING = 2'd2,
    STREAM_LOAD_WITHDRAWN = 2'd3
  } hnl_stream_load_e;

  // Framing error kinds
  typedef enum logic [2:0] {
    STREAM_FRAMING_SHORT = 3'd0,
    STREAM_FRAMING_LONG = 3'd1,
    STREAM_FRAMING_KEEP = 3'd2,
    STREAM_FRAMING_MARK = 3'd3,
    STREAM_FRAMING_OVERSIZE = 3'd4
  } hnl_stream_framing_e;

  // How the first beat of a packet is taken
  typedef enum logic [1:0] {
    STREAM_START_STORE = 2'd0,
    STREAM_START_UNREQUESTED = 2'd1,
    STREAM_START_RESYNC = 2'd2,
    STREAM_START_MARK = 2'd3
  } hnl_stream_start_e;

  // Records of packets in the buffers, more than the buffers so that a packet without
  // bytes to show can wait for its load to be taken without holding a buffer
  localparam int STREAM_PACKETS = 4;
  localparam int STREAM_PACKET_W = $clog2(STREAM_PACKETS);

  typedef enum logic [2:0] {
    STREAM_PACKET_FREE = 3'd0,
    STREAM_PACKET_FILL = 3'd1,
    STREAM_PACKET_READY = 3'd2,
    STREAM_PACKET_OFFERED = 3'd3,
    STREAM_PACKET_DRAIN = 3'd4
  } hnl_stream_packet_e;

endpackage
