// Stream packet receiver

module hnl_stream_rx
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream port
    input  logic                        i_llr_tvalid,
    output logic                        o_llr_tready,
    input  logic [   STREAM_BEAT_W-1:0] i_llr_tdata,
    input  logic [   STREAM_KEEP_W-1:0] i_llr_tkeep,
    input  logic                        i_llr_tlast,
    input  logic [STREAM_CHANNEL_W-1:0] i_llr_tdest,
    input  logic                        i_llr_tuser,

    // Job stops
    input logic [CPL_ENTRIES-1:0] i_job_stop,
    input logic                   i_release_valid,
    input logic [   JOB_ID_W-1:0] i_release_job,

    // Channel table
    input  logic              [ STREAM_CHANNELS-1:0] i_request,
    input  logic              [ STREAM_CHANNELS-1:0] i_requested,
    input  logic              [ STREAM_CHANNELS-1:0] i_first,
    input  logic              [ STREAM_CHANNELS-1:0] i_skip,
    output logic                                     o_start_valid,
    output logic              [STREAM_CHANNEL_W-1:0] o_start_channel,
    output hnl_stream_start_e                        o_start_kind,
    output logic                                     o_start_mark,
    input  logic              [        JOB_ID_W-1:0] i_start_job,
    input  logic              [  STREAM_BYTES_W-1:0] i_start_bytes,
    output logic              [ STREAM_CHANNELS-1:0] o_hold,
    output logic                                     o_drop_valid,
    output logic              [STREAM_CHANNEL_W-1:0] o_drop_channel,

    // Packet buffers
    input  logic                                       i_free_next,
    output logic                                       o_alloc_valid,
    output logic                                       o_write_valid,
    output logic             [STREAM_WORD_INDEX_W-1:0] o_write_word,
    output logic             [      STREAM_WORD_W-1:0] o_write_data,
    output logic                                       o_resolve_valid,
    output hnl_stream_load_e                           o_resolve_status,

    // Framing errors and state
    output logic                o_framing_error,
    output hnl_stream_framing_e o_framing_kind,
    output logic                o_busy
);

  localparam logic [STREAM_KEEP_W-1:0] KEEP_FULL = '1;

  logic                                          tready_r;
  logic                                          started_r;
  logic                                          drop_start;
  logic                [    STREAM_CHANNELS-1:0] drop_marked;
  logic                [    STREAM_CHANNELS-1:0] drop_unmarked;
  logic                                          accept;
  logic                                          start;
  hnl_stream_start_e                             start_kind;
  logic                                          mid_r;
  logic                                          mid_nxt;
  logic                                          store_r;
  logic                                          store_nxt;
  logic                                          answer_r;
  logic                                          answer_nxt;
  logic                [   STREAM_CHANNEL_W-1:0] channel_r;
  logic                [   STREAM_CHANNEL_W-1:0] channel_nxt;
  logic                [           JOB_ID_W-1:0] job_r;
  logic                [STREAM_BEAT_INDEX_W-1:0] beat_r;
  logic                [STREAM_BEAT_INDEX_W-1:0] beat_index;
  logic                [STREAM_BEAT_INDEX_W-1:0] last_index_r;
  logic                [STREAM_BEAT_INDEX_W-1:0] last_index;
  logic                [STREAM_BEAT_INDEX_W-1:0] start_last_index;
  logic                [      STREAM_KEEP_W-1:0] last_keep_r;
  logic                [      STREAM_KEEP_W-1:0] last_keep;
  logic                [      STREAM_KEEP_W-1:0] start_last_keep;
  logic                [     STREAM_BYTES_W-1:0] start_bytes_less;
  logic                                          keep_error_r;
  logic                                          keep_error;
  logic                                          keep_contiguous;
  logic                                          oversize;
  logic                                          storing;
  logic                                          cut;
  logic                                          stopping_r;
  logic                                          long_packet;
  logic                                          short_packet;
  logic                                          framing;
  hnl_stream_framing_e                           framing_kind;
  logic                [      STREAM_BEAT_W-1:0] low_r;
  logic                                          write_valid_r;
  logic                [STREAM_WORD_INDEX_W-1:0] write_word_r;
  logic                [      STREAM_WORD_W-1:0] write_data_r;
  logic                                          framing_error_r;
  hnl_stream_framing_e                           framing_kind_r;

  // Take the first beat of a packet that will be dropped even when no buffer is free, so that
  // a dropped packet never stalls the port. This makes tready follow tdest and tuser at a
  // packet start. Only registered bits are read here, and a request withdrawn in the same
  // cycle leaves the beat waiting a cycle.
  assign drop_marked = ~i_request | ~i_first | i_skip;
  assign drop_unmarked = ~i_request | i_first;
  assign drop_start = started_r && !mid_r &&
      (i_llr_tuser ? drop_marked[i_llr_tdest] : drop_unmarked[i_llr_tdest]);
  assign o_llr_tready = tready_r || drop_start;
  assign accept = i_llr_tvalid && o_llr_tready;
  assign start = accept && !mid_r;

  // Classify a first beat against the channel's request
  always_comb begin
    if (!i_requested[i_llr_tdest]) begin
      start_kind = STREAM_START_UNREQUESTED;
    end else if (i_first[i_llr_tdest] && (!i_llr_tuser || i_skip[i_llr_tdest])) begin
      start_kind = STREAM_START_RESYNC;
    end else if (!i_first[i_llr_tdest] && i_llr_tuser) begin
      start_kind = STREAM_START_MARK;
    end else begin
      start_kind = STREAM_START_STORE;
    end
  end

  assign o_start_valid = start;
  assign o_start_channel = i_llr_tdest;
  assign o_start_kind = start_kind;
  assign o_start_mark = i_llr_tuser;
  assign o_alloc_valid = start && start_kind == STREAM_START_STORE;

  // Derive the last beat index and its keep from the request's byte count
  assign start_bytes_less = i_start_bytes - 1'b1;
  assign start_last_index = STREAM_BEAT_INDEX_W'(start_bytes_less >> 4);

  always_comb begin
    for (int lane = 0; lane < STREAM_KEEP_W; lane++) begin
      start_last_keep[lane] = lane <= int'(start_bytes_less[3:0]);
    end
  end

  assign beat_index = mid_r ? beat_r : '0;
  assign last_index = mid_r ? last_index_r : start_last_index;
  assign last_keep  = mid_r ? last_keep_r : start_last_keep;

  // Stop filling a cycle after the packet's job stops or ends. The register keeps the job
  // stop inputs off the buffer states and tready, and the table already refuses a packet
  // start for a job that is stopping.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopping_r <= 1'b0;
    end else begin
      stopping_r <= mid_r && store_r &&
          (i_job_stop[job_r] || (i_release_valid && i_release_job == job_r));
    end
  end

  assign cut = mid_r && store_r && stopping_r;
  assign storing = mid_r ? store_r && !cut : o_alloc_valid;

  // Check the framing of every stored beat
  assign keep_contiguous = i_llr_tkeep[0] && ((i_llr_tkeep & (i_llr_tkeep + 1'b1)) == '0);
  assign keep_error = keep_error_r || (i_llr_tlast ? !keep_contiguous : i_llr_tkeep != KEEP_FULL);
  assign oversize = int'(beat_index) >= STREAM_BEATS_MAX;

  always_comb begin
    long_packet  = 1'b0;
    short_packet = 1'b0;
    if (beat_index > last_index) begin
      long_packet = 1'b1;
    end else if (beat_index < last_index) begin
      short_packet = 1'b1;
    end else if ((i_llr_tkeep & ~last_keep) != '0) begin
      long_packet = 1'b1;
    end else if (i_llr_tkeep != last_keep) begin
      short_packet = 1'b1;
    end
  end

  always_comb begin
    framing = 1'b1;
    framing_kind = STREAM_FRAMING_SHORT;
    if (keep_error) begin
      framing_kind = STREAM_FRAMING_KEEP;
    end else if (oversize) begin
      framing_kind = STREAM_FRAMING_OVERSIZE;
    end else if (long_packet) begin
      framing_kind = STREAM_FRAMING_LONG;
    end else if (!short_packet) begin
      framing = 1'b0;
    end
  end

  // Resolve the buffer's load at the last beat or at a cut
  assign o_resolve_valid = cut || (accept && storing && i_llr_tlast);
  assign o_resolve_status = cut ? STREAM_LOAD_WITHDRAWN :
      framing ? STREAM_LOAD_FRAMING : STREAM_LOAD_DATA;

  // Count unrequested, resynchronization and cut packets as dropped
  assign o_drop_valid = cut ||
      (start && (start_kind == STREAM_START_UNREQUESTED || start_kind == STREAM_START_RESYNC));
  assign o_drop_channel = cut ? channel_r : i_llr_tdest;

  // Track the packet in reception
  always_comb begin
    mid_nxt = mid_r;
    store_nxt = store_r && !cut;
    answer_nxt = answer_r;
    channel_nxt = channel_r;
    if (start) begin
      store_nxt   = start_kind == STREAM_START_STORE;
      answer_nxt  = start_kind == STREAM_START_STORE || start_kind == STREAM_START_MARK;
      channel_nxt = i_llr_tdest;
    end
    if (accept) begin
      mid_nxt = !i_llr_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_r <= 1'b0;
      store_r <= 1'b0;
      answer_r <= 1'b0;
      channel_r <= '0;
      job_r <= '0;
      beat_r <= '0;
      last_index_r <= '0;
      last_keep_r <= '0;
      keep_error_r <= 1'b0;
    end else begin
      mid_r <= mid_nxt;
      store_r <= store_nxt && mid_nxt;
      answer_r <= answer_nxt && mid_nxt;
      channel_r <= channel_nxt;
      if (start) begin
        job_r <= i_start_job;
        last_index_r <= start_last_index;
        last_keep_r <= start_last_keep;
      end
      if (accept) begin
        beat_r <= oversize ? beat_index : beat_index + 1'b1;
        keep_error_r <= keep_error && !i_llr_tlast;
      end
    end
  end

  // Hold a channel bound until the packet answering it is taken whole
  always_comb begin
    for (int channel = 0; channel < STREAM_CHANNELS; channel++) begin
      o_hold[channel] = mid_nxt && answer_nxt && channel_nxt == STREAM_CHANNEL_W'(channel);
    end
  end

  // Take a beat whenever a packet is open or a buffer is free for the next one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r  <= 1'b0;
      started_r <= 1'b0;
    end else begin
      tready_r  <= mid_nxt || i_free_next;
      started_r <= 1'b1;
    end
  end

  // Pair beats into buffer words. The data registers load on any valid beat, because a beat
  // that waits stays stable and the enable then stays off the classification of tdest.
  always_ff @(posedge i_clk) begin
    if (i_llr_tvalid && !beat_index[0]) begin
      low_r <= i_llr_tdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= accept && storing && !oversize && (beat_index[0] || i_llr_tlast);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_llr_tvalid && (beat_index[0] || i_llr_tlast)) begin
      write_word_r <= STREAM_WORD_INDEX_W'(beat_index >> 1);
      write_data_r <= beat_index[0] ? {i_llr_tdata, low_r} : {{STREAM_BEAT_W{1'b0}}, i_llr_tdata};
    end
  end

  assign o_write_valid = write_valid_r;
  assign o_write_word  = write_word_r;
  assign o_write_data  = write_data_r;

  // Pulse once for each framing error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      framing_error_r <= 1'b0;
      framing_kind_r  <= STREAM_FRAMING_SHORT;
    end else begin
      framing_error_r <= 1'b0;
      if (start && start_kind == STREAM_START_MARK) begin
        framing_error_r <= 1'b1;
        framing_kind_r  <= STREAM_FRAMING_MARK;
      end else if (accept && storing && i_llr_tlast && framing) begin
        framing_error_r <= 1'b1;
        framing_kind_r  <= framing_kind;
      end
    end
  end

  assign o_framing_error = framing_error_r;
  assign o_framing_kind = framing_kind_r;
  assign o_busy = mid_r;

  // Assertions
`ifndef SYNTHESIS
  // Source rules of AXI4-Stream that the receiver relies on
  a_source_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_tvalid && !o_llr_tready |=> i_llr_tvalid)
  else $error("%m: source dropped tvalid before the beat was taken");

  a_source_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_tvalid && !o_llr_tready |=> $stable(
      {i_llr_tdata, i_llr_tkeep, i_llr_tlast, i_llr_tdest, i_llr_tuser}
  ))
  else $error("%m: source changed a beat before it was taken");

  a_source_dest_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && mid_r |-> i_llr_tdest == channel_r)
  else $error("%m: tdest changed within a packet");

  a_source_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_llr_tvalid
  ) && (!i_llr_tvalid || !$isunknown(
      {i_llr_tlast, i_llr_tdest, i_llr_tkeep}
  )))
  else $error("%m: stream control is X");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_llr_tready)
  else $error("%m: tready high in the cycle after reset");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> tready_r)
  else $error("%m: packet stored with no free buffer");

  a_drop_start_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && !tready_r |-> start_kind != STREAM_START_STORE)
  else $error("%m: first beat taken for storing with no free buffer");

  a_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(beat_r) <= STREAM_BEATS_MAX)
  else $error("%m: beat index %0d past the buffer", beat_r);

  a_store_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (store_r || answer_r) |-> mid_r)
  else $error("%m: packet state outside a packet");

  a_skip_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && i_llr_tuser && i_requested[i_llr_tdest] && i_first[i_llr_tdest] && i_skip[i_llr_tdest] |->
      start_kind == STREAM_START_RESYNC)
  else $error("%m: marked packet of channel %0d taken with chains to skip", i_llr_tdest);

  a_write_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write_valid |-> int'(o_write_word) < STREAM_WORDS_MAX)
  else $error("%m: write past the buffer");
`endif

endmodule
