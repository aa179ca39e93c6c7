// Input front end

module hnl_front_end
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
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
    input  hnl_load_req_t i_load_req      [NUM_CORES_P],

    // Store writes
    output logic           o_sys_wr_valid[NUM_CORES_P],
    output hnl_sys_write_t o_sys_wr      [NUM_CORES_P],
    output logic           o_par_wr_valid[NUM_CORES_P],
    input  logic           i_par_wr_ready[NUM_CORES_P],
    output hnl_par_write_t o_par_wr      [NUM_CORES_P],

    // Load done
    output logic o_load_done_valid[NUM_CORES_P],
    output logic o_load_done_slot [NUM_CORES_P],
    output logic o_load_done_error[NUM_CORES_P],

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

  logic enable_r;

  // Contexts
  logic ctx_busy;
  logic ctx_rd_en;
  logic [SLOT_ID_W-1:0] ctx_rd_slot;
  hnl_fe_slot_t ctx_rd_data;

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
      .o_rd_data(ctx_rd_data)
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
      .i_load(i_load_req),
      .o_ctx_rd_en(ctx_rd_en),
      .o_ctx_rd_slot(ctx_rd_slot),
      .i_ctx_rd_data(ctx_rd_data),
      .o_in_req_valid(o_in_req_valid),
      .i_in_req_ready(i_in_req_ready),
      .o_in_req(o_in_req),
      .o_harq_rd_req_valid(o_harq_rd_req_valid),
      .i_harq_rd_req_ready(i_harq_rd_req_ready),
      .o_harq_rd_req(o_harq_rd_req),
      .o_harq_wr_req_valid(o_harq_wr_req_valid),
      .i_harq_wr_req_ready(i_harq_wr_req_ready),
      .o_harq_wr_req(o_harq_wr_req),
      .o_rec_valid(rec_valid),
      .i_rec_ready(rec_ready),
      .o_rec(rec)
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
      .i_rec_valid(!rec_empty),
      .o_rec_ready(rec_pop_ready),
      .i_rec(rec_head),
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
      && rec_empty && groups_idle && datapath_idle && packer_idle && done_idle;

  // Assertions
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
