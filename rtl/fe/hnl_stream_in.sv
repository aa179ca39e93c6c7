// Stream input unit

module hnl_stream_in
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int REC_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream port and requests
    input  logic                        i_llr_tvalid,
    output logic                        o_llr_tready,
    input  logic [   STREAM_BEAT_W-1:0] i_llr_tdata,
    input  logic [   STREAM_KEEP_W-1:0] i_llr_tkeep,
    input  logic                        i_llr_tlast,
    input  logic [STREAM_CHANNEL_W-1:0] i_llr_tdest,
    input  logic                        i_llr_tuser,
    output logic [ STREAM_CHANNELS-1:0] o_llr_request,

    // Channel binding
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
    output logic [ STREAM_CHANNELS-1:0] o_pending,

    // Admitted loads
    output logic                                  o_load_valid,
    input  logic                                  i_load_ready,
    output hnl_stream_load_e                      o_load_status,
    output logic             [         REC_W-1:0] o_load_rec,
    output logic             [      JOB_ID_W-1:0] o_load_job,
    output logic             [STREAM_BYTES_W-1:0] o_load_bytes,

    // Byte window
    output logic [STREAM_BEAT_BYTES-1:0][7:0] o_byte_window,
    output logic [   STREAM_COUNT_W-1:0]      o_byte_count,
    input  logic [   STREAM_COUNT_W-1:0]      i_byte_consume,

    // Status
    output logic                                                            o_framing_error,
    output hnl_stream_framing_e                                             o_framing_kind,
    output logic                [STREAM_CHANNELS-1:0][STREAM_DROPPED_W-1:0] o_dropped,
    output logic                                                            o_idle
);

  logic                                        start_valid;
  logic              [   STREAM_CHANNEL_W-1:0] start_channel;
  hnl_stream_start_e                           start_kind;
  logic              [           JOB_ID_W-1:0] start_job;
  logic              [     STREAM_BYTES_W-1:0] start_bytes;
  logic              [              REC_W-1:0] start_rec;
  logic              [    STREAM_CHANNELS-1:0] requested;
  logic              [    STREAM_CHANNELS-1:0] first;
  logic              [    STREAM_CHANNELS-1:0] skip;
  logic                                        start_mark;
  logic              [    STREAM_CHANNELS-1:0] hold;
  logic                                        drop_valid;
  logic              [   STREAM_CHANNEL_W-1:0] drop_channel;
  logic                                        free_next;
  logic                                        alloc_valid;
  logic                                        write_valid;
  logic              [STREAM_WORD_INDEX_W-1:0] write_word;
  logic              [      STREAM_WORD_W-1:0] write_data;
  logic                                        resolve_valid;
  hnl_stream_load_e                            resolve_status;
  logic                                        rx_busy;
  logic                                        buffers_empty;

  logic                                        offer_valid;
  logic                                        offer_take;
  hnl_stream_load_e                            offer_status;
  logic              [           JOB_ID_W-1:0] offer_job;
  logic              [     STREAM_BYTES_W-1:0] offer_bytes;
  logic              [              REC_W-1:0] offer_rec;
  logic              [    STREAM_CHANNELS-1:0] slot_block;
  logic                                        slot_valid;
  logic                                        slot_take;
  hnl_stream_load_e                            slot_status;
  logic              [           JOB_ID_W-1:0] slot_job;
  logic              [              REC_W-1:0] slot_rec;

  logic                                        load_valid_r;
  hnl_stream_load_e                            load_status_r;
  logic              [              REC_W-1:0] load_rec_r;
  logic              [           JOB_ID_W-1:0] load_job_r;
  logic              [     STREAM_BYTES_W-1:0] load_bytes_r;
  logic                                        load_free;
  logic                                        load_stored_r;
  logic              [    STREAM_PACKET_W-1:0] load_packet_r;
  logic              [    STREAM_PACKET_W-1:0] offer_packet;
  logic                                        admit_valid;

  hnl_stream_table #(
      .REC_W(REC_W)
  ) u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bind_valid   (i_bind_valid),
      .i_bind_channel (i_bind_channel),
      .i_bind_job     (i_bind_job),
      .o_bound        (o_bound),
      .i_release_valid(i_release_valid),
      .i_release_job  (i_release_job),
      .i_job_stop     (i_job_stop),
      .i_skip_valid   (i_skip_valid),
      .i_skip_channel (i_skip_channel),
      .i_treq_valid   (i_treq_valid),
      .o_treq_ready   (o_treq_ready),
      .i_treq_channel (i_treq_channel),
      .i_treq_job     (i_treq_job),
      .i_treq_bytes   (i_treq_bytes),
      .i_treq_first   (i_treq_first),
      .i_treq_last    (i_treq_last),
      .i_treq_rec     (i_treq_rec),
      .o_request      (o_llr_request),
      .o_pending      (o_pending),
      .o_requested    (requested),
      .o_first        (first),
      .o_skip         (skip),
      .i_start_valid  (start_valid),
      .i_start_channel(start_channel),
      .i_start_kind   (start_kind),
      .i_start_mark   (start_mark),
      .o_start_job    (start_job),
      .o_start_bytes  (start_bytes),
      .o_start_rec    (start_rec),
      .i_hold         (hold),
      .i_drop_valid   (drop_valid),
      .i_drop_channel (drop_channel),
      .o_dropped      (o_dropped),
      .i_slot_block   (slot_block),
      .o_slot_valid   (slot_valid),
      .i_slot_take    (slot_take),
      .o_slot_status  (slot_status),
      .o_slot_job     (slot_job),
      .o_slot_rec     (slot_rec)
  );

  hnl_stream_rx u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_llr_tvalid    (i_llr_tvalid),
      .o_llr_tready    (o_llr_tready),
      .i_llr_tdata     (i_llr_tdata),
      .i_llr_tkeep     (i_llr_tkeep),
      .i_llr_tlast     (i_llr_tlast),
      .i_llr_tdest     (i_llr_tdest),
      .i_llr_tuser     (i_llr_tuser),
      .i_job_stop      (i_job_stop),
      .i_release_valid (i_release_valid),
      .i_release_job   (i_release_job),
      .i_request       (o_llr_request),
      .i_requested     (requested),
      .i_first         (first),
      .i_skip          (skip),
      .o_start_valid   (start_valid),
      .o_start_channel (start_channel),
      .o_start_kind    (start_kind),
      .o_start_mark    (start_mark),
      .i_start_job     (start_job),
      .i_start_bytes   (start_bytes),
      .o_hold          (hold),
      .o_drop_valid    (drop_valid),
      .o_drop_channel  (drop_channel),
      .i_free_next     (free_next),
      .o_alloc_valid   (alloc_valid),
      .o_write_valid   (write_valid),
      .o_write_word    (write_word),
      .o_write_data    (write_data),
      .o_resolve_valid (resolve_valid),
      .o_resolve_status(resolve_status),
      .o_framing_error (o_framing_error),
      .o_framing_kind  (o_framing_kind),
      .o_busy          (rx_busy)
  );

  hnl_stream_buffer #(
      .REC_W(REC_W)
  ) u_buffer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_free_next     (free_next),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_channel (start_channel),
      .i_alloc_job     (start_job),
      .i_alloc_bytes   (start_bytes),
      .i_alloc_rec     (start_rec),
      .i_write_valid   (write_valid),
      .i_write_word    (write_word),
      .i_write_data    (write_data),
      .i_resolve_valid (resolve_valid),
      .i_resolve_status(resolve_status),
      .o_offer_valid   (offer_valid),
      .i_offer_take    (offer_take),
      .o_offer_packet  (offer_packet),
      .i_admit_valid   (admit_valid),
      .i_admit_packet  (load_packet_r),
      .o_offer_status  (offer_status),
      .o_offer_job     (offer_job),
      .o_offer_bytes   (offer_bytes),
      .o_offer_rec     (offer_rec),
      .o_block         (slot_block),
      .o_byte_window   (o_byte_window),
      .o_byte_count    (o_byte_count),
      .i_byte_consume  (i_byte_consume),
      .o_empty         (buffers_empty)
  );

  // Register the next load, stored packets ahead of loads without bytes
  assign load_free  = !load_valid_r || i_load_ready;
  assign offer_take = load_free && offer_valid;
  assign slot_take  = load_free && !offer_valid && slot_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r  <= 1'b0;
      load_stored_r <= 1'b0;
      load_packet_r <= '0;
    end else if (load_free) begin
      load_valid_r  <= offer_valid || slot_valid;
      load_stored_r <= offer_valid;
      load_packet_r <= offer_packet;
    end
  end

  // Start the drain of a stored packet only once the front end has taken its load
  assign admit_valid = load_valid_r && i_load_ready && load_stored_r;

  always_ff @(posedge i_clk) begin
    if (offer_take) begin
      load_status_r <= offer_status;
      load_rec_r    <= offer_rec;
      load_job_r    <= offer_job;
      load_bytes_r  <= offer_bytes;
    end else if (slot_take) begin
      load_status_r <= slot_status;
      load_rec_r    <= slot_rec;
      load_job_r    <= slot_job;
      load_bytes_r  <= '0;
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load_status = load_status_r;
  assign o_load_rec = load_rec_r;
  assign o_load_job = load_job_r;
  assign o_load_bytes = load_bytes_r;

  assign o_idle = buffers_empty && !rx_busy;

  // Assertions
`ifndef SYNTHESIS
  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      {o_load_status, o_load_rec, o_load_job, o_load_bytes}
  ))
  else $error("%m: load changed before it was taken");

  a_load_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid |-> (o_load_status == STREAM_LOAD_DATA) == (o_load_bytes != '0))
  else $error("%m: load of status %0d carries %0d bytes", o_load_status, o_load_bytes);

  a_outputs_low_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_llr_tready && o_llr_request == '0 && !o_load_valid)
  else $error("%m: port active in the cycle after reset");

  a_framing_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_framing_error |-> o_framing_kind inside {STREAM_FRAMING_SHORT, STREAM_FRAMING_LONG,
      STREAM_FRAMING_KEEP, STREAM_FRAMING_MARK, STREAM_FRAMING_OVERSIZE})
  else $error("%m: framing kind %0d", o_framing_kind);
`endif

endmodule
