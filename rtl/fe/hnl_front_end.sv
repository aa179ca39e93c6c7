// Input front end

module hnl_front_end
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int NUM_CORES_P = NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot contexts, one bus per core
    input  logic                            i_fe_ctx_valid[NUM_CORES_P],
    output logic                            o_fe_ctx_ready[NUM_CORES_P],
    input  hnl_fe_context_t                 i_fe_ctx      [NUM_CORES_P],
    input  logic            [SLOT_ID_W-1:0] i_fe_ctx_slot [NUM_CORES_P],

    // Load requests
    input  logic          i_load_req_valid[NUM_CORES_P],
    output logic          o_load_req_ready[NUM_CORES_P],
    output logic          o_load_req_wait [NUM_CORES_P],
    input  hnl_load_req_t i_load_req      [NUM_CORES_P],

    // Store writes
    output logic           o_sys_wr_valid[NUM_CORES_P],
    output hnl_sys_write_t o_sys_wr      [NUM_CORES_P],
    output logic           o_par_wr_valid[NUM_CORES_P],
    input  logic           i_par_wr_ready[NUM_CORES_P],
    output hnl_par_write_t o_par_wr      [NUM_CORES_P],

    // Load done
    output logic o_load_done_valid [NUM_CORES_P],
    output logic o_load_done_slot  [NUM_CORES_P],
    output logic o_load_done_error [NUM_CORES_P],
    output logic o_load_done_stream[NUM_CORES_P],

    // AXI4-Stream LLR port and requests
    input  logic                        i_llr_tvalid,
    output logic                        o_llr_tready,
    input  logic [   STREAM_BEAT_W-1:0] i_llr_tdata,
    input  logic [   STREAM_KEEP_W-1:0] i_llr_tkeep,
    input  logic                        i_llr_tlast,
    input  logic [STREAM_CHANNEL_W-1:0] i_llr_tdest,
    input  logic                        i_llr_tuser,
    output logic [ STREAM_CHANNELS-1:0] o_llr_request,

    // Stream channels of the job manager
    input  logic                        i_bind_valid,
    input  logic [STREAM_CHANNEL_W-1:0] i_bind_channel,
    input  logic [        JOB_ID_W-1:0] i_bind_job,
    output logic [ STREAM_CHANNELS-1:0] o_bound,
    input  logic                        i_release_valid,
    input  logic [        JOB_ID_W-1:0] i_release_job,
    input  logic [     CPL_ENTRIES-1:0] i_job_stop,
    input  logic                        i_skip_valid,
    input  logic [STREAM_CHANNEL_W-1:0] i_skip_channel,

    // Dropped packet counters
    output logic [STREAM_CHANNELS-1:0][STREAM_DROPPED_W-1:0] o_stream_dropped,

    // DMA read client: LLR input
    output logic           o_in_req_valid,
    input  logic           i_in_req_ready,
    output hnl_dma_req_t   o_in_req,
    input  logic           i_in_data_valid,
    output logic           o_in_data_ready,
    input  hnl_dma_rdata_t i_in_data,

    // DMA read client: HARQ input
    output logic           o_harq_rd_req_valid,
    input  logic           i_harq_rd_req_ready,
    output hnl_dma_req_t   o_harq_rd_req,
    input  logic           i_harq_rd_data_valid,
    output logic           o_harq_rd_data_ready,
    input  hnl_dma_rdata_t i_harq_rd_data,

    // DMA write client: HARQ output
    output logic           o_harq_wr_req_valid,
    input  logic           i_harq_wr_req_ready,
    output hnl_dma_wreq_t  o_harq_wr_req,
    output logic           o_harq_wr_data_valid,
    input  logic           i_harq_wr_data_ready,
    output hnl_dma_wdata_t o_harq_wr_data,
    input  logic           i_harq_wr_resp_valid,
    input  hnl_dma_wresp_t i_harq_wr_resp,

    output logic o_idle
);

  logic records_room;
  logic records_held;

  localparam int CORE_IDX_W = (NUM_CORES_P > 1) ? $clog2(NUM_CORES_P) : 1;
  localparam int REC_W = $bits(hnl_fe_load_t);
  localparam int STREAM_REC_W = $bits(hnl_fe_stream_rec_t);

  logic enable_r;

  // Contexts
  logic ctx_busy;
  logic ctx_rd_en;
  logic [SLOT_ID_W-1:0] ctx_rd_slot;
  hnl_fe_slot_t ctx_rd_data;

  logic [NUM_CORES_P*NUM_SLOTS-1:0] slot_stream;
  logic [NUM_CORES_P*NUM_SLOTS-1:0][CHANNEL_W-1:0] slot_channel;

  // Memory HARQ requests
  logic mem_rd_valid;
  logic mem_rd_ready;
  hnl_dma_req_t mem_rd_req;
  logic mem_wr_valid;
  logic mem_wr_ready;
  hnl_dma_wreq_t mem_wr_req;

  // Stream unit
  logic treq_valid;
  logic treq_ready;
  logic [CHANNEL_W-1:0] treq_channel;
  logic [JOB_ID_W-1:0] treq_job;
  logic [FE_BYTES_W-1:0] treq_bytes;
  logic treq_first;
  logic treq_last;
  hnl_fe_stream_rec_t treq_rec;
  logic [STREAM_CHANNELS-1:0] stream_pending;
  logic unit_load_valid;
  logic unit_load_ready;
  hnl_stream_load_e unit_load_status;
  logic [STREAM_REC_W-1:0] unit_load_rec;
  logic [JOB_ID_W-1:0] unit_load_job;
  logic [STREAM_BYTES_W-1:0] unit_load_bytes;
  hnl_fe_stream_rec_t unit_rec;
  logic [LANES-1:0][7:0] stream_window;
  logic [LANE_COUNT_W-1:0] stream_count;
  logic [LANE_COUNT_W-1:0] stream_consume;
  logic framing_error;
  hnl_stream_framing_e framing_kind;
  logic stream_idle;

  // Admission of stream loads
  logic admit_valid_r;
  hnl_fe_load_t admit_r;
  hnl_dma_req_t admit_rd_req_r;
  hnl_dma_wreq_t admit_wr_req_r;
  logic admit_rd_pending_r;
  logic admit_wr_pending_r;
  logic admit_rd_pending_nxt;
  logic admit_wr_pending_nxt;
  logic admit_push;
  logic admit_free;
  logic admit_bytes;
  hnl_fe_load_t admit_load;
  logic admit_rd_ready;
  logic admit_wr_ready;
  logic streams_room;
  logic streams_held;
  hnl_fe_load_t stream_head;
  logic stream_pop;

  // HARQ request ownership and issue order
  logic owner_memory_r;
  logic owner_stream_r;
  logic prefer_stream_r;
  logic memory_any;
  logic stream_any;
  logic use_stream;
  logic harq_rd_left;
  logic harq_wr_left;
  logic read_order_room;
  logic read_order_valid;
  logic read_order_stream;
  logic read_order_pop;
  logic write_order_room;
  logic write_order_valid;
  logic write_order_stream;
  logic write_order_pop;
  logic memory_waits;

  // Load records
  logic rec_valid;
  logic rec_ready;
  hnl_fe_load_t rec;
  logic rec_empty;
  logic rec_full;
  hnl_fe_load_t rec_head;
  logic rec_pop;
  logic rec_pop_ready;

  // Lane groups
  logic group_valid;
  logic group_ready;
  hnl_fe_group_t group;
  logic groups_idle;

  // Byte streams
  logic [LANES-1:0][7:0] in_window;
  logic [BEAT_BYTE_W-1:0] in_count;
  logic [LANE_COUNT_W-1:0] in_consume;
  logic in_error_valid;
  logic in_error;
  logic in_error_pop;
  logic [LANES-1:0][7:0] harq_window;
  logic [BEAT_BYTE_W-1:0] harq_count;
  logic [LANE_COUNT_W-1:0] harq_consume;
  logic harq_error_valid;
  logic harq_error;
  logic harq_error_pop;

  // HARQ output
  logic append_valid;
  logic append_ready;
  logic [LANES-1:0][7:0] append_bytes;
  logic [LANE_COUNT_W-1:0] append_count;
  logic append_end;
  logic packer_idle;

  // Store writes and completion
  logic sys_valid;
  logic [SLOT_ID_W-2:0] sys_core;
  hnl_sys_write_t sys;
  logic par_valid;
  logic par_ready;
  // A build with few cores reads only the low bits of the core number
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_ID_W-2:0] par_slot_core;
  /* verilator lint_on UNUSEDSIGNAL */
  hnl_par_write_t par;
  logic [CORE_IDX_W-1:0] par_core;
  logic done_valid;
  logic done_ready;
  hnl_fe_done_t done;
  logic datapath_idle;
  logic done_idle;

  // Accept nothing until the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= 1'b1;
    end
  end

  hnl_fe_context #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_context (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable_r),
      .i_ctx_valid(i_fe_ctx_valid),
      .o_ctx_ready(o_fe_ctx_ready),
      .i_ctx(i_fe_ctx),
      .i_ctx_slot(i_fe_ctx_slot),
      .o_busy(ctx_busy),
      .i_rd_en(ctx_rd_en),
      .i_rd_slot(ctx_rd_slot),
      .o_rd_data(ctx_rd_data),
      .o_slot_stream(slot_stream),
      .o_slot_channel(slot_channel)
  );

  hnl_fe_setup #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_setup (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable_r),
      .i_ctx_busy(ctx_busy),
      .i_load_valid(i_load_req_valid),
      .o_load_ready(o_load_req_ready),
      .o_load_wait(o_load_req_wait),
      .i_load(i_load_req),
      .o_ctx_rd_en(ctx_rd_en),
      .o_ctx_rd_slot(ctx_rd_slot),
      .i_ctx_rd_data(ctx_rd_data),
      .i_slot_stream(slot_stream),
      .i_slot_channel(slot_channel),
      .i_stream_pending(stream_pending),
      .o_in_req_valid(o_in_req_valid),
      .i_in_req_ready(i_in_req_ready),
      .o_in_req(o_in_req),
      .o_harq_rd_req_valid(mem_rd_valid),
      .i_harq_rd_req_ready(mem_rd_ready),
      .o_harq_rd_req(mem_rd_req),
      .o_harq_wr_req_valid(mem_wr_valid),
      .i_harq_wr_req_ready(mem_wr_ready),
      .o_harq_wr_req(mem_wr_req),
      .o_rec_valid(rec_valid),
      .i_rec_ready(rec_ready),
      .o_rec(rec),
      .o_treq_valid(treq_valid),
      .i_treq_ready(treq_ready),
      .o_treq_channel(treq_channel),
      .o_treq_job(treq_job),
      .o_treq_bytes(treq_bytes),
      .o_treq_first(treq_first),
      .o_treq_last(treq_last),
      .o_treq_rec(treq_rec)
  );

  hnl_stream_in #(
      .REC_W(STREAM_REC_W)
  ) u_stream (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_llr_tvalid(i_llr_tvalid),
      .o_llr_tready(o_llr_tready),
      .i_llr_tdata(i_llr_tdata),
      .i_llr_tkeep(i_llr_tkeep),
      .i_llr_tlast(i_llr_tlast),
      .i_llr_tdest(i_llr_tdest),
      .i_llr_tuser(i_llr_tuser),
      .o_llr_request(o_llr_request),
      .i_bind_valid(i_bind_valid),
      .i_bind_channel(i_bind_channel),
      .i_bind_job(i_bind_job),
      .o_bound(o_bound),
      .i_release_valid(i_release_valid),
      .i_release_job(i_release_job),
      .i_job_stop(i_job_stop),
      .i_skip_valid(i_skip_valid),
      .i_skip_channel(i_skip_channel),
      .i_treq_valid(treq_valid),
      .o_treq_ready(treq_ready),
      .i_treq_channel(treq_channel),
      .i_treq_job(treq_job),
      .i_treq_bytes(treq_bytes),
      .i_treq_first(treq_first),
      .i_treq_last(treq_last),
      .i_treq_rec(treq_rec),
      .o_pending(stream_pending),
      .o_load_valid(unit_load_valid),
      .i_load_ready(unit_load_ready),
      .o_load_status(unit_load_status),
      .o_load_rec(unit_load_rec),
      .o_load_job(unit_load_job),
      .o_load_bytes(unit_load_bytes),
      .o_byte_window(stream_window),
      .o_byte_count(stream_count),
      .i_byte_consume(stream_consume),
      .o_framing_error(framing_error),
      .o_framing_kind(framing_kind),
      .o_dropped(o_stream_dropped),
      .o_idle(stream_idle)
  );

  // Admit a stream load, and end one whose packet failed or was cut without writes or HARQ transfers
  assign unit_rec = hnl_fe_stream_rec_t'(unit_load_rec);
  assign admit_bytes = (unit_load_status == STREAM_LOAD_DATA) || (unit_load_status == STREAM_LOAD_EMPTY);

  always_comb begin
    admit_load = unit_rec.load;
    if (!admit_bytes) begin
      admit_load.skip = 1'b1;
      admit_load.stream_error = (unit_load_status == STREAM_LOAD_FRAMING);
      admit_load.has_input = 1'b0;
      admit_load.harq_combine = 1'b0;
      admit_load.harq_store = 1'b0;
    end
  end

  assign admit_rd_pending_nxt = admit_rd_pending_r && !admit_rd_ready;
  assign admit_wr_pending_nxt = admit_wr_pending_r && !admit_wr_ready;
  assign admit_push = admit_valid_r && !admit_rd_pending_nxt && !admit_wr_pending_nxt && streams_room;
  assign admit_free = !admit_valid_r || admit_push;
  assign unit_load_ready = enable_r && admit_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_r <= 1'b0;
      admit_rd_pending_r <= 1'b0;
      admit_wr_pending_r <= 1'b0;
    end else if (admit_free) begin
      admit_valid_r <= unit_load_valid && unit_load_ready;
      admit_rd_pending_r <= unit_load_valid && unit_load_ready && admit_load.harq_combine;
      admit_wr_pending_r <= unit_load_valid && unit_load_ready && admit_load.harq_store;
    end else begin
      admit_rd_pending_r <= admit_rd_pending_nxt;
      admit_wr_pending_r <= admit_wr_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unit_load_valid && unit_load_ready) begin
      admit_r <= admit_load;
      admit_rd_req_r.addr <= unit_rec.harq_rd_addr;
      admit_rd_req_r.bytes <= XFER_LEN_W'(unit_rec.load.harq_bytes);
      admit_rd_req_r.job_id <= unit_load_job;
      admit_wr_req_r.addr <= unit_rec.harq_wr_addr;
      admit_wr_req_r.bytes <= XFER_LEN_W'(unit_rec.load.harq_bytes);
      admit_wr_req_r.job_id <= unit_load_job;
      admit_wr_req_r.buffer <= WBUF_HARQ;
    end
  end

  // Queue admitted loads whose HARQ requests are issued
  hnl_sync_fifo #(
      .DEPTH(FE_STREAM_DEPTH),
      .WIDTH(REC_W)
  ) u_streams (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(admit_push),
      .o_ready(streams_room),
      .i_data (admit_r),
      .o_valid(streams_held),
      .i_ready(stream_pop),
      .o_data (stream_head)
  );

  // Give both HARQ request ports to one load until it has issued both, so that the
  // reads and the writes are issued in one order of loads. The groups stage relies on it.
  assign memory_any = mem_rd_valid || mem_wr_valid;
  assign stream_any = admit_rd_pending_r || admit_wr_pending_r;
  assign use_stream = owner_stream_r || (!owner_memory_r && stream_any && (!memory_any || prefer_stream_r));

  assign o_harq_rd_req_valid = use_stream ? admit_rd_pending_r : mem_rd_valid;
  assign o_harq_rd_req = use_stream ? admit_rd_req_r : mem_rd_req;
  assign o_harq_wr_req_valid = use_stream ? admit_wr_pending_r : mem_wr_valid;
  assign o_harq_wr_req = use_stream ? admit_wr_req_r : mem_wr_req;
  assign mem_rd_ready = !use_stream && i_harq_rd_req_ready;
  assign mem_wr_ready = !use_stream && i_harq_wr_req_ready;
  assign admit_rd_ready = use_stream && i_harq_rd_req_ready;
  assign admit_wr_ready = use_stream && i_harq_wr_req_ready;

  assign harq_rd_left = o_harq_rd_req_valid && !i_harq_rd_req_ready;
  assign harq_wr_left = o_harq_wr_req_valid && !i_harq_wr_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_memory_r  <= 1'b0;
      owner_stream_r  <= 1'b0;
      prefer_stream_r <= 1'b0;
    end else begin
      owner_memory_r <= !use_stream && (harq_rd_left || harq_wr_left);
      owner_stream_r <= use_stream && (harq_rd_left || harq_wr_left);
      if ((memory_any || stream_any) && !harq_rd_left && !harq_wr_left) begin
        prefer_stream_r <= !use_stream;
      end
    end
  end

  // Record which queue issued each HARQ read and write
  hnl_sync_fifo #(
      .DEPTH(FE_ORDER_DEPTH),
      .WIDTH(1)
  ) u_read_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_harq_rd_req_valid && i_harq_rd_req_ready),
      .o_ready(read_order_room),
      .i_data (use_stream),
      .o_valid(read_order_valid),
      .i_ready(read_order_pop),
      .o_data (read_order_stream)
  );

  hnl_sync_fifo #(
      .DEPTH(FE_ORDER_DEPTH),
      .WIDTH(1)
  ) u_write_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_harq_wr_req_valid && i_harq_wr_req_ready),
      .o_ready(write_order_room),
      .i_data (use_stream),
      .o_valid(write_order_valid),
      .i_ready(write_order_pop),
      .o_data (write_order_stream)
  );

  // Queue loads whose reads are issued
  assign rec_ready = !rec_full;

  hnl_sync_fifo #(
      .DEPTH(FE_LOAD_DEPTH),
      .WIDTH(REC_W)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rec_valid && rec_ready),
      .o_ready(records_room),
      .i_data (rec),
      .o_valid(records_held),
      .i_ready(rec_pop),
      .o_data (rec_head)
  );

  assign rec_full  = !records_room;
  assign rec_empty = !records_held;

  hnl_fe_groups u_groups (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_mem_valid(!rec_empty),
      .o_mem_ready(rec_pop_ready),
      .i_mem(rec_head),
      .i_stream_valid(streams_held),
      .o_stream_ready(stream_pop),
      .i_stream(stream_head),
      .i_read_order_valid(read_order_valid),
      .i_read_order_stream(read_order_stream),
      .o_read_order_pop(read_order_pop),
      .i_write_order_valid(write_order_valid),
      .i_write_order_stream(write_order_stream),
      .o_write_order_pop(write_order_pop),
      .i_in_count(in_count),
      .i_in_consume(in_consume),
      .i_harq_count(harq_count),
      .i_harq_consume(harq_consume),
      .o_mem_waits(memory_waits),
      .o_group_valid(group_valid),
      .i_group_ready(group_ready),
      .o_group(group),
      .o_idle(groups_idle)
  );

  assign rec_pop = !rec_empty && rec_pop_ready;

  hnl_fe_reader u_in_reader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable_r),
      .i_data_valid(i_in_data_valid),
      .o_data_ready(o_in_data_ready),
      .i_data(i_in_data),
      .o_window(in_window),
      .o_count(in_count),
      .i_consume(in_consume),
      .o_error_valid(in_error_valid),
      .o_error(in_error),
      .i_error_pop(in_error_pop)
  );

  hnl_fe_reader u_harq_reader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable_r),
      .i_data_valid(i_harq_rd_data_valid),
      .o_data_ready(o_harq_rd_data_ready),
      .i_data(i_harq_rd_data),
      .o_window(harq_window),
      .o_count(harq_count),
      .i_consume(harq_consume),
      .o_error_valid(harq_error_valid),
      .o_error(harq_error),
      .i_error_pop(harq_error_pop)
  );

  hnl_fe_datapath u_datapath (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_group_valid(group_valid),
      .o_group_ready(group_ready),
      .i_group(group),
      .i_in_window(in_window),
      .i_in_count(in_count),
      .o_in_consume(in_consume),
      .i_stream_window(stream_window),
      .i_stream_count(stream_count),
      .o_stream_consume(stream_consume),
      .i_harq_window(harq_window),
      .i_harq_count(harq_count),
      .o_harq_consume(harq_consume),
      .o_append_valid(append_valid),
      .i_append_ready(append_ready),
      .o_append_bytes(append_bytes),
      .o_append_count(append_count),
      .o_append_end(append_end),
      .o_sys_valid(sys_valid),
      .o_sys_core(sys_core),
      .o_sys(sys),
      .o_par_valid(par_valid),
      .i_par_ready(par_ready),
      .o_par_core(par_slot_core),
      .o_par(par),
      .o_done_valid(done_valid),
      .i_done_ready(done_ready),
      .o_done(done),
      .o_idle(datapath_idle)
  );

  hnl_fe_packer u_packer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_append_valid(append_valid),
      .o_append_ready(append_ready),
      .i_append_bytes(append_bytes),
      .i_append_count(append_count),
      .i_append_end(append_end),
      .o_data_valid(o_harq_wr_data_valid),
      .i_data_ready(i_harq_wr_data_ready),
      .o_data(o_harq_wr_data),
      .o_idle(packer_idle)
  );

  hnl_fe_done #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_done (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_done_valid(done_valid),
      .o_done_ready(done_ready),
      .i_done(done),
      .i_in_error_valid(in_error_valid),
      .i_in_error(in_error),
      .o_in_error_pop(in_error_pop),
      .i_harq_error_valid(harq_error_valid),
      .i_harq_error(harq_error),
      .o_harq_error_pop(harq_error_pop),
      .i_wr_resp_valid(i_harq_wr_resp_valid),
      .i_wr_resp(i_harq_wr_resp),
      .o_load_done_valid(o_load_done_valid),
      .o_load_done_slot(o_load_done_slot),
      .o_load_done_error(o_load_done_error),
      .o_load_done_stream(o_load_done_stream),
      .o_idle(done_idle)
  );

  // Route store writes to the core that owns the slot
  assign par_core  = CORE_IDX_W'(par_slot_core);
  assign par_ready = i_par_wr_ready[par_core];

  for (genvar core = 0; core < NUM_CORES_P; core++) begin : g_core
    assign o_sys_wr_valid[core] = sys_valid && (sys_core == (SLOT_ID_W - 1)'(core));
    assign o_sys_wr[core] = sys;
    assign o_par_wr_valid[core] = par_valid && (par_core == CORE_IDX_W'(core));
    assign o_par_wr[core] = par;
  end

  assign o_idle = !ctx_busy && !o_in_req_valid && !o_harq_rd_req_valid && !o_harq_wr_req_valid && !rec_valid
      && rec_empty && groups_idle && datapath_idle && packer_idle && done_idle && !treq_valid
      && !unit_load_valid && !admit_valid_r && !streams_held && stream_idle;

  // Cover points
  c_stream_beside_memory_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) unit_load_valid && unit_load_ready && memory_waits);

  c_buffers_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enable_r && i_llr_tvalid && !o_llr_tready);

  c_framing_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) framing_error);

  // Assertions
  a_read_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_harq_rd_req_valid && i_harq_rd_req_ready) |-> read_order_room)
  else $error("%m: HARQ read order queue overflow");

  a_write_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_harq_wr_req_valid && i_harq_wr_req_ready) |-> write_order_room)
  else $error("%m: HARQ write order queue overflow");

  a_harq_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(owner_memory_r && owner_stream_r))
  else $error("%m: both queues own the HARQ requests");

  a_admit_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unit_load_valid |-> ((unit_load_status == STREAM_LOAD_DATA) == (unit_load_bytes != '0))
      && ((unit_load_status != STREAM_LOAD_DATA) || (FE_BYTES_W'(unit_load_bytes) == unit_rec.load.in_bytes))
      && ((unit_load_status != STREAM_LOAD_EMPTY) || (unit_rec.load.in_bytes == '0)))
  else $error("%m: admitted load of %0d bytes for a request of %0d", unit_load_bytes, unit_rec.load.in_bytes);

  a_framing_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) framing_error |-> (framing_kind <= STREAM_FRAMING_OVERSIZE))
  else $error("%m: framing error of unknown kind %0d", framing_kind);

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !(o_in_req_valid || o_harq_rd_req_valid
      || o_harq_wr_req_valid || o_harq_wr_data_valid))
  else $error("%m: DMA request valid during reset");

  a_harq_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_harq_wr_data_valid && !i_harq_wr_data_ready) |=> (o_harq_wr_data_valid && $stable(
      o_harq_wr_data
  )))
  else $error("%m: HARQ write beat changed before it was taken");

endmodule
