// Heinola-SCPCC subsystem

module hnl_scpcc_top
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
  import hnl_dma_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int NUM_CORES_P = NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite register port
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [            3:0] i_s_axil_wstrb,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    output logic [            1:0] o_s_axil_bresp,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,

    // AXI4 memory master
    output logic [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [           1:0] i_m_axi_bresp,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,
    output logic [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [           2:0] o_m_axi_arsize,
    output logic [           1:0] o_m_axi_arburst,
    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [           1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,

    // AXI4-Stream LLR input and request lines
    input  logic                        i_llr_tvalid,
    output logic                        o_llr_tready,
    input  logic [   STREAM_BEAT_W-1:0] i_llr_tdata,
    input  logic [   STREAM_KEEP_W-1:0] i_llr_tkeep,
    input  logic                        i_llr_tlast,
    input  logic [STREAM_CHANNEL_W-1:0] i_llr_tdest,
    input  logic                        i_llr_tuser,
    output logic [ STREAM_CHANNELS-1:0] o_llr_request,

    // Interrupts, one per queue
    output logic [NUM_QUEUES-1:0] o_irq
);

  // Decode slots, then the encoder as the last profile copy client
  localparam int CORE_SLOTS = NUM_CORES_P * NUM_SLOTS;
  localparam int COPY_CLIENTS = CORE_SLOTS + 1;
  localparam int ENC_COPY_CLIENT = CORE_SLOTS;
  localparam int RD_DESC = int'(RD_CLIENT_DESC);
  localparam int RD_FE_INPUT = int'(RD_CLIENT_FE_INPUT);
  localparam int RD_FE_HARQ = int'(RD_CLIENT_FE_HARQ);
  localparam int RD_ENC_INPUT = int'(RD_CLIENT_ENC_INPUT);

  // Handshake outputs before the reset gate
  logic                  axil_awready;
  logic                  axil_wready;
  logic                  axil_bvalid;
  logic                  axil_arready;
  logic                  axil_rvalid;
  logic                  axi_awvalid;
  logic                  axi_wvalid;
  logic                  axi_bready;
  logic                  axi_arvalid;
  logic                  axi_rready;
  logic [NUM_QUEUES-1:0] irq;

  // Register bus
  logic         prof_req_valid;
  logic         jm_req_valid;
  hnl_reg_req_t reg_req;
  hnl_reg_rsp_t prof_rsp;
  hnl_reg_rsp_t jm_rsp;
  logic         dispatch_enable;

  // Status
  logic                  jm_busy;
  logic                  jm_enc_busy;
  logic [CORE_SLOTS-1:0] slot_busy;

  // Profile copies
  logic           [COPY_CLIENTS-1:0] copy_req_valid;
  hnl_copy_req_t  [COPY_CLIENTS-1:0] copy_req;
  logic           [COPY_CLIENTS-1:0] copy_req_ready;
  logic           [COPY_CLIENTS-1:0] copy_head_valid;
  hnl_copy_head_t                    copy_head;
  logic           [COPY_CLIENTS-1:0] copy_perm_valid;
  hnl_copy_perm_t                    copy_perm;
  // The profile store answers PROFILE_VALID itself, and the idle flags serve unit testbenches.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [    NUM_PROFILES-1:0] profile_valid;
  logic                                  dma_idle;
  logic                                  fe_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Dispatch and completion
  logic            [CORE_SLOTS-1:0] slot_free;
  logic            [CORE_SLOTS-1:0] slot_retiring;
  logic            [CORE_SLOTS-1:0] dispatch_valid;
  hnl_job_t                         dispatch_job;
  logic            [CORE_SLOTS-1:0] done_valid;
  hnl_job_result_t [CORE_SLOTS-1:0] done_result;
  logic            [CORE_SLOTS-1:0] done_ready;
  hnl_stop_e       [CORE_SLOTS-1:0] slot_stop;
  hnl_stop_e       [CORE_SLOTS-1:0] slot_stop_next;
  logic                             enc_free;
  logic                             enc_dispatch_valid;
  logic                             enc_done_valid;
  hnl_job_result_t                  enc_done_result;
  logic                             enc_done_ready;
  hnl_stop_e                        enc_stop;

  // Power
  logic [NUM_CORES_P-1:0] core_busy;
  logic [NUM_CORES_P-1:0] core_wake;
  logic [NUM_CORES_P-1:0] core_awake;
  logic [NUM_CORES_P-1:0] core_waking;
  logic [NUM_CORES_P-1:0] core_clk_en;
  logic [NUM_CORES_P-1:0] core_mem_en;

  // Bounds table
  logic                bounds_wr_valid;
  logic [JOB_ID_W-1:0] bounds_wr_job;
  hnl_wbuf_e           bounds_wr_buf;
  hnl_bounds_t         bounds_wr;

  // DMA read clients
  logic           rd_req_valid [NUM_RD_CLIENTS];
  logic           rd_req_ready [NUM_RD_CLIENTS];
  hnl_dma_req_t   rd_req       [NUM_RD_CLIENTS];
  logic           rd_data_valid[NUM_RD_CLIENTS];
  logic           rd_data_ready[NUM_RD_CLIENTS];
  hnl_dma_rdata_t rd_data      [NUM_RD_CLIENTS];

  // DMA write clients
  logic           wr_req_valid [NUM_WR_DIRECT];
  logic           wr_req_ready [NUM_WR_DIRECT];
  hnl_dma_wreq_t  wr_req       [NUM_WR_DIRECT];
  logic           wr_data_valid[NUM_WR_DIRECT];
  logic           wr_data_ready[NUM_WR_DIRECT];
  hnl_dma_wdata_t wr_data      [NUM_WR_DIRECT];
  logic           wr_resp_valid[NUM_WR_DIRECT];
  hnl_dma_wresp_t wr_resp      [NUM_WR_DIRECT];

  // Block output, one port per core
  logic           blk_req_valid [NUM_CORES_P];
  logic           blk_req_ready [NUM_CORES_P];
  hnl_dma_wreq_t  blk_req       [NUM_CORES_P];
  logic           blk_data_valid[NUM_CORES_P];
  logic           blk_data_ready[NUM_CORES_P];
  hnl_dma_wdata_t blk_data      [NUM_CORES_P];
  logic           blk_resp_valid[NUM_CORES_P];
  hnl_dma_wresp_t blk_resp      [NUM_CORES_P];

  // Front end, one set of ports per core
  logic            fe_ctx_valid     [NUM_CORES_P];
  logic            fe_ctx_ready     [NUM_CORES_P];
  hnl_fe_context_t fe_ctx           [NUM_CORES_P];
  logic            [SLOT_ID_W-1:0] fe_ctx_slot[NUM_CORES_P];
  logic            load_req_valid   [NUM_CORES_P];
  logic            load_req_ready   [NUM_CORES_P];
  logic            load_req_wait    [NUM_CORES_P];
  hnl_load_req_t   load_req         [NUM_CORES_P];
  logic            sys_wr_valid     [NUM_CORES_P];
  hnl_sys_write_t  sys_wr           [NUM_CORES_P];
  logic            par_wr_valid     [NUM_CORES_P];
  logic            par_wr_ready     [NUM_CORES_P];
  hnl_par_write_t  par_wr           [NUM_CORES_P];
  logic            load_done_valid  [NUM_CORES_P];
  logic            load_done_slot   [NUM_CORES_P];
  logic            load_done_error  [NUM_CORES_P];
  logic            load_done_stream [NUM_CORES_P];

  // Stream port and channels
  logic                                              llr_tready;
  logic [ STREAM_CHANNELS-1:0]                       llr_request;
  logic                                              bind_valid;
  logic [STREAM_CHANNEL_W-1:0]                       bind_channel;
  logic [        JOB_ID_W-1:0]                       bind_job;
  logic [ STREAM_CHANNELS-1:0]                       stream_bound;
  logic                                              release_valid;
  logic [        JOB_ID_W-1:0]                       release_job;
  logic [     CPL_ENTRIES-1:0]                       jm_job_stop;
  logic                                              skip_valid;
  logic [STREAM_CHANNEL_W-1:0]                       skip_channel;
  logic [      CORE_SLOTS-1:0]                       slot_stream_stop;
  logic [      CORE_SLOTS-1:0][        JOB_ID_W-1:0] slot_stream_job;
  logic [     CPL_ENTRIES-1:0]                       job_stop;
  logic [ STREAM_CHANNELS-1:0][STREAM_DROPPED_W-1:0] stream_dropped;

  // Registers
  hnl_regs #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awprot (i_s_axil_awprot),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(axil_awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (axil_wready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .o_s_axil_bvalid (axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arprot (i_s_axil_arprot),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(axil_arready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_s_axil_rvalid (axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_prof_req_valid(prof_req_valid),
      .o_jm_req_valid  (jm_req_valid),
      .o_reg_req       (reg_req),
      .i_prof_rsp      (prof_rsp),
      .i_jm_rsp        (jm_rsp),
      .o_enable        (dispatch_enable),
      .i_busy          (jm_busy),
      .i_encoder_busy  (jm_enc_busy),
      .i_core_awake    (core_awake | core_waking),
      .i_irq           (irq),
      .i_slot_busy     (slot_busy),
      .i_stream_bound  (stream_bound),
      .i_stream_request(llr_request),
      .i_stream_dropped(stream_dropped)
  );

  // Profile store
  hnl_profile_store #(
      .NUM_CLIENTS(COPY_CLIENTS)
  ) u_profile_store (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (prof_req_valid),
      .i_req            (reg_req),
      .o_rsp            (prof_rsp),
      .i_copy_req_valid (copy_req_valid),
      .i_copy_req       (copy_req),
      .o_copy_req_ready (copy_req_ready),
      .o_copy_head_valid(copy_head_valid),
      .o_copy_head      (copy_head),
      .o_copy_perm_valid(copy_perm_valid),
      .o_copy_perm      (copy_perm),
      .o_profile_valid  (profile_valid)
  );

  // Job manager
  hnl_job_mgr #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_job_mgr (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req_valid         (jm_req_valid),
      .i_req               (reg_req),
      .o_rsp               (jm_rsp),
      .i_enable            (dispatch_enable),
      .o_desc_req_valid    (rd_req_valid[RD_DESC]),
      .o_desc_req          (rd_req[RD_DESC]),
      .i_desc_req_ready    (rd_req_ready[RD_DESC]),
      .i_desc_rdata_valid  (rd_data_valid[RD_DESC]),
      .i_desc_rdata        (rd_data[RD_DESC]),
      .o_desc_rdata_ready  (rd_data_ready[RD_DESC]),
      .o_cpl_wreq_valid    (wr_req_valid[WR_DIRECT_CPL]),
      .o_cpl_wreq          (wr_req[WR_DIRECT_CPL]),
      .i_cpl_wreq_ready    (wr_req_ready[WR_DIRECT_CPL]),
      .o_cpl_wdata_valid   (wr_data_valid[WR_DIRECT_CPL]),
      .o_cpl_wdata         (wr_data[WR_DIRECT_CPL]),
      .i_cpl_wdata_ready   (wr_data_ready[WR_DIRECT_CPL]),
      .i_cpl_wresp_valid   (wr_resp_valid[WR_DIRECT_CPL]),
      .i_cpl_wresp         (wr_resp[WR_DIRECT_CPL]),
      .o_bounds_wr_valid   (bounds_wr_valid),
      .o_bounds_wr_job     (bounds_wr_job),
      .o_bounds_wr_buf     (bounds_wr_buf),
      .o_bounds_wr         (bounds_wr),
      .i_slot_free         (slot_free),
      .i_slot_retiring     (slot_retiring),
      .o_dispatch_valid    (dispatch_valid),
      .o_dispatch_job      (dispatch_job),
      .i_done_valid        (done_valid),
      .i_done_result       (done_result),
      .o_done_ready        (done_ready),
      .o_slot_stop         (slot_stop),
      .o_slot_stop_next    (slot_stop_next),
      .i_enc_free          (enc_free),
      .o_enc_dispatch_valid(enc_dispatch_valid),
      .i_enc_done_valid    (enc_done_valid),
      .i_enc_done_result   (enc_done_result),
      .o_enc_done_ready    (enc_done_ready),
      .o_enc_stop          (enc_stop),
      .o_bind_valid        (bind_valid),
      .o_bind_channel      (bind_channel),
      .o_bind_job          (bind_job),
      .i_bound             (stream_bound),
      .o_release_valid     (release_valid),
      .o_release_job       (release_job),
      .o_job_stop          (jm_job_stop),
      .o_skip_valid        (skip_valid),
      .o_skip_channel      (skip_channel),
      .i_core_awake        (core_awake),
      .i_core_waking       (core_waking),
      .o_wake              (core_wake),
      .o_irq               (irq),
      .o_busy              (jm_busy),
      .o_enc_busy          (jm_enc_busy),
      .o_slot_busy         (slot_busy)
  );

  // Power controller
  hnl_power_ctrl #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_power_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_core_busy  (core_busy),
      .i_wake       (core_wake),
      .o_core_awake (core_awake),
      .o_core_waking(core_waking),
      .o_core_clk_en(core_clk_en),
      .o_core_mem_en(core_mem_en)
  );

  // DMA
  hnl_dma #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_dma (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_req_valid   (rd_req_valid),
      .o_rd_req_ready   (rd_req_ready),
      .i_rd_req         (rd_req),
      .o_rd_data_valid  (rd_data_valid),
      .i_rd_data_ready  (rd_data_ready),
      .o_rd_data        (rd_data),
      .i_wr_req_valid   (wr_req_valid),
      .o_wr_req_ready   (wr_req_ready),
      .i_wr_req         (wr_req),
      .i_wr_data_valid  (wr_data_valid),
      .o_wr_data_ready  (wr_data_ready),
      .i_wr_data        (wr_data),
      .o_wr_resp_valid  (wr_resp_valid),
      .o_wr_resp        (wr_resp),
      .i_blk_req_valid  (blk_req_valid),
      .o_blk_req_ready  (blk_req_ready),
      .i_blk_req        (blk_req),
      .i_blk_data_valid (blk_data_valid),
      .o_blk_data_ready (blk_data_ready),
      .i_blk_data       (blk_data),
      .o_blk_resp_valid (blk_resp_valid),
      .o_blk_resp       (blk_resp),
      .i_bounds_wr_valid(bounds_wr_valid),
      .i_bounds_wr_job  (bounds_wr_job),
      .i_bounds_wr_buf  (bounds_wr_buf),
      .i_bounds_wr      (bounds_wr),
      .o_m_axi_awid     (o_m_axi_awid),
      .o_m_axi_awaddr   (o_m_axi_awaddr),
      .o_m_axi_awlen    (o_m_axi_awlen),
      .o_m_axi_awsize   (o_m_axi_awsize),
      .o_m_axi_awburst  (o_m_axi_awburst),
      .o_m_axi_awvalid  (axi_awvalid),
      .i_m_axi_awready  (i_m_axi_awready),
      .o_m_axi_wdata    (o_m_axi_wdata),
      .o_m_axi_wstrb    (o_m_axi_wstrb),
      .o_m_axi_wlast    (o_m_axi_wlast),
      .o_m_axi_wvalid   (axi_wvalid),
      .i_m_axi_wready   (i_m_axi_wready),
      .i_m_axi_bid      (i_m_axi_bid),
      .i_m_axi_bresp    (i_m_axi_bresp),
      .i_m_axi_bvalid   (i_m_axi_bvalid),
      .o_m_axi_bready   (axi_bready),
      .o_m_axi_arid     (o_m_axi_arid),
      .o_m_axi_araddr   (o_m_axi_araddr),
      .o_m_axi_arlen    (o_m_axi_arlen),
      .o_m_axi_arsize   (o_m_axi_arsize),
      .o_m_axi_arburst  (o_m_axi_arburst),
      .o_m_axi_arvalid  (axi_arvalid),
      .i_m_axi_arready  (i_m_axi_arready),
      .i_m_axi_rid      (i_m_axi_rid),
      .i_m_axi_rdata    (i_m_axi_rdata),
      .i_m_axi_rresp    (i_m_axi_rresp),
      .i_m_axi_rlast    (i_m_axi_rlast),
      .i_m_axi_rvalid   (i_m_axi_rvalid),
      .o_m_axi_rready   (axi_rready),
      .o_idle           (dma_idle)
  );

  // Input front end
  hnl_front_end #(
      .NUM_CORES_P(NUM_CORES_P)
  ) u_front_end (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_fe_ctx_valid      (fe_ctx_valid),
      .o_fe_ctx_ready      (fe_ctx_ready),
      .i_fe_ctx            (fe_ctx),
      .i_fe_ctx_slot       (fe_ctx_slot),
      .i_load_req_valid    (load_req_valid),
      .o_load_req_ready    (load_req_ready),
      .o_load_req_wait     (load_req_wait),
      .i_load_req          (load_req),
      .o_sys_wr_valid      (sys_wr_valid),
      .o_sys_wr            (sys_wr),
      .o_par_wr_valid      (par_wr_valid),
      .i_par_wr_ready      (par_wr_ready),
      .o_par_wr            (par_wr),
      .o_load_done_valid   (load_done_valid),
      .o_load_done_slot    (load_done_slot),
      .o_load_done_error   (load_done_error),
      .o_load_done_stream  (load_done_stream),
      .i_llr_tvalid        (i_llr_tvalid),
      .o_llr_tready        (llr_tready),
      .i_llr_tdata         (i_llr_tdata),
      .i_llr_tkeep         (i_llr_tkeep),
      .i_llr_tlast         (i_llr_tlast),
      .i_llr_tdest         (i_llr_tdest),
      .i_llr_tuser         (i_llr_tuser),
      .o_llr_request       (llr_request),
      .i_bind_valid        (bind_valid),
      .i_bind_channel      (bind_channel),
      .i_bind_job          (bind_job),
      .o_bound             (stream_bound),
      .i_release_valid     (release_valid),
      .i_release_job       (release_job),
      .i_job_stop          (job_stop),
      .i_skip_valid        (skip_valid),
      .i_skip_channel      (skip_channel),
      .o_stream_dropped    (stream_dropped),
      .o_in_req_valid      (rd_req_valid[RD_FE_INPUT]),
      .i_in_req_ready      (rd_req_ready[RD_FE_INPUT]),
      .o_in_req            (rd_req[RD_FE_INPUT]),
      .i_in_data_valid     (rd_data_valid[RD_FE_INPUT]),
      .o_in_data_ready     (rd_data_ready[RD_FE_INPUT]),
      .i_in_data           (rd_data[RD_FE_INPUT]),
      .o_harq_rd_req_valid (rd_req_valid[RD_FE_HARQ]),
      .i_harq_rd_req_ready (rd_req_ready[RD_FE_HARQ]),
      .o_harq_rd_req       (rd_req[RD_FE_HARQ]),
      .i_harq_rd_data_valid(rd_data_valid[RD_FE_HARQ]),
      .o_harq_rd_data_ready(rd_data_ready[RD_FE_HARQ]),
      .i_harq_rd_data      (rd_data[RD_FE_HARQ]),
      .o_harq_wr_req_valid (wr_req_valid[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_req_ready (wr_req_ready[WR_DIRECT_FE_HARQ]),
      .o_harq_wr_req       (wr_req[WR_DIRECT_FE_HARQ]),
      .o_harq_wr_data_valid(wr_data_valid[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_data_ready(wr_data_ready[WR_DIRECT_FE_HARQ]),
      .o_harq_wr_data      (wr_data[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_resp_valid(wr_resp_valid[WR_DIRECT_FE_HARQ]),
      .i_harq_wr_resp      (wr_resp[WR_DIRECT_FE_HARQ]),
      .o_idle              (fe_idle)
  );

  // Encoder
  hnl_encoder u_encoder (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dispatch_valid (enc_dispatch_valid),
      .i_dispatch_job   (dispatch_job),
      .o_free           (enc_free),
      .i_stop           (enc_stop),
      .o_done_valid     (enc_done_valid),
      .i_done_ready     (enc_done_ready),
      .o_done_result    (enc_done_result),
      .o_copy_req_valid (copy_req_valid[ENC_COPY_CLIENT]),
      .o_copy_req       (copy_req[ENC_COPY_CLIENT]),
      .i_copy_req_ready (copy_req_ready[ENC_COPY_CLIENT]),
      .i_copy_head_valid(copy_head_valid[ENC_COPY_CLIENT]),
      .i_copy_head      (copy_head),
      .i_copy_perm_valid(copy_perm_valid[ENC_COPY_CLIENT]),
      .i_copy_perm      (copy_perm),
      .o_rd_req_valid   (rd_req_valid[RD_ENC_INPUT]),
      .o_rd_req         (rd_req[RD_ENC_INPUT]),
      .i_rd_req_ready   (rd_req_ready[RD_ENC_INPUT]),
      .i_rd_data_valid  (rd_data_valid[RD_ENC_INPUT]),
      .i_rd_data        (rd_data[RD_ENC_INPUT]),
      .o_rd_data_ready  (rd_data_ready[RD_ENC_INPUT]),
      .o_wr_req_valid   (wr_req_valid[WR_DIRECT_ENC_OUTPUT]),
      .o_wr_req         (wr_req[WR_DIRECT_ENC_OUTPUT]),
      .i_wr_req_ready   (wr_req_ready[WR_DIRECT_ENC_OUTPUT]),
      .o_wr_data_valid  (wr_data_valid[WR_DIRECT_ENC_OUTPUT]),
      .o_wr_data        (wr_data[WR_DIRECT_ENC_OUTPUT]),
      .i_wr_data_ready  (wr_data_ready[WR_DIRECT_ENC_OUTPUT]),
      .i_wr_resp_valid  (wr_resp_valid[WR_DIRECT_ENC_OUTPUT]),
      .i_wr_resp        (wr_resp[WR_DIRECT_ENC_OUTPUT])
  );

  // Decoder cores
  for (genvar core = 0; core < NUM_CORES_P; core++) begin : g_core
    localparam int FIRST = core * NUM_SLOTS;

    hnl_core #(
        .CORE_ID(core)
    ) u_core (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_clk_en         (core_clk_en[core]),
        .i_mem_en         (core_mem_en[core]),
        .o_busy           (core_busy[core]),
        .i_dispatch_valid (dispatch_valid[FIRST+:NUM_SLOTS]),
        .i_dispatch_job   (dispatch_job),
        .o_slot_free      (slot_free[FIRST+:NUM_SLOTS]),
        .o_slot_retiring  (slot_retiring[FIRST+:NUM_SLOTS]),
        .i_slot_stop      (slot_stop[FIRST+:NUM_SLOTS]),
        .i_slot_stop_next (slot_stop_next[FIRST+:NUM_SLOTS]),
        .o_done_valid     (done_valid[FIRST+:NUM_SLOTS]),
        .o_done           (done_result[FIRST+:NUM_SLOTS]),
        .i_done_ready     (done_ready[FIRST+:NUM_SLOTS]),
        .o_copy_req_valid (copy_req_valid[FIRST+:NUM_SLOTS]),
        .o_copy_req       (copy_req[FIRST+:NUM_SLOTS]),
        .i_copy_req_ready (copy_req_ready[FIRST+:NUM_SLOTS]),
        .i_copy_head_valid(copy_head_valid[FIRST+:NUM_SLOTS]),
        .i_copy_head      (copy_head),
        .i_copy_perm_valid(copy_perm_valid[FIRST+:NUM_SLOTS]),
        .i_copy_perm      (copy_perm),
        .o_fe_ctx_valid   (fe_ctx_valid[core]),
        .o_fe_ctx_slot_id (fe_ctx_slot[core]),
        .o_fe_ctx         (fe_ctx[core]),
        .i_fe_ctx_ready   (fe_ctx_ready[core]),
        .o_load_req_valid (load_req_valid[core]),
        .o_load_req       (load_req[core]),
        .i_load_req_ready (load_req_ready[core]),
        .i_load_req_wait  (load_req_wait[core]),
        .i_load_done_valid(load_done_valid[core]),
        .i_load_done_slot (load_done_slot[core]),
        .i_load_done_error(load_done_error[core]),
        .i_load_done_stream(load_done_stream[core]),
        .o_stream_stop    (slot_stream_stop[FIRST+:NUM_SLOTS]),
        .o_stream_job     (slot_stream_job[FIRST+:NUM_SLOTS]),
        .i_sys_wr_valid   (sys_wr_valid[core]),
        .i_sys_wr         (sys_wr[core]),
        .i_par_wr_valid   (par_wr_valid[core]),
        .i_par_wr         (par_wr[core]),
        .o_par_wr_ready   (par_wr_ready[core]),
        .o_out_req_valid  (blk_req_valid[core]),
        .o_out_req        (blk_req[core]),
        .i_out_req_ready  (blk_req_ready[core]),
        .o_out_data_valid (blk_data_valid[core]),
        .o_out_data       (blk_data[core]),
        .i_out_data_ready (blk_data_ready[core]),
        .i_out_resp_valid (blk_resp_valid[core]),
        .i_out_resp       (blk_resp[core])
    );
  end

  // Stop levels per job: aborts and dropped record positions from the job manager, bus
  // and framing errors from the slot that loads the job
  always_comb begin
    job_stop = jm_job_stop;
    for (int slot = 0; slot < CORE_SLOTS; slot++) begin
      if (slot_stream_stop[slot]) begin
        job_stop[slot_stream_job[slot]] = 1'b1;
      end
    end
  end

  // Hold every handshake and interrupt low while reset is asserted. The units reset
  // synchronously, so without this gate the first cycle of a reset would still show
  // their old outputs.
  assign o_s_axil_awready = axil_awready && i_rst_n;
  assign o_s_axil_wready = axil_wready && i_rst_n;
  assign o_s_axil_bvalid = axil_bvalid && i_rst_n;
  assign o_s_axil_arready = axil_arready && i_rst_n;
  assign o_s_axil_rvalid = axil_rvalid && i_rst_n;
  assign o_m_axi_awvalid = axi_awvalid && i_rst_n;
  assign o_m_axi_wvalid = axi_wvalid && i_rst_n;
  assign o_m_axi_bready = axi_bready && i_rst_n;
  assign o_m_axi_arvalid = axi_arvalid && i_rst_n;
  assign o_m_axi_rready = axi_rready && i_rst_n;
  assign o_irq = irq & {NUM_QUEUES{i_rst_n}};
  assign o_llr_tready = llr_tready && i_rst_n;
  assign o_llr_request = llr_request & {STREAM_CHANNELS{i_rst_n}};

  // Assertions
  if (NUM_CORES_P < 1 || NUM_CORES_P > (1 << SLOT_ID_W) / NUM_SLOTS) begin : g_bad_core_count
    $error("NUM_CORES_P of %0d is outside 1 to 8, the range of the slot ids", NUM_CORES_P);
  end

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_axil_awready && !o_s_axil_wready
      && !o_s_axil_arready && !o_s_axil_bvalid && !o_s_axil_rvalid && !o_m_axi_awvalid
      && !o_m_axi_wvalid && !o_m_axi_arvalid && !o_m_axi_bready && !o_m_axi_rready)
  else $error("%m: a ready or valid output is high during reset");

  a_one_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({dispatch_valid, enc_dispatch_valid}))
  else $error("%m: two units dispatched in one cycle");

  a_stream_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_llr_tready && o_llr_request == '0)
  else $error("%m: stream ready or request high during reset");

  a_dispatch_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dispatch_valid & ~slot_free) == '0)
  else $error("%m: dispatch to a busy slot");

endmodule
