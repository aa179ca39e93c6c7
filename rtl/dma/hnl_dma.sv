// AXI4 DMA master

module hnl_dma
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
#(
    parameter int NUM_CORES_P = NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read clients, indexed by hnl_rd_client_e
    input  logic           i_rd_req_valid [NUM_RD_CLIENTS],
    output logic           o_rd_req_ready [NUM_RD_CLIENTS],
    input  hnl_dma_req_t   i_rd_req       [NUM_RD_CLIENTS],
    output logic           o_rd_data_valid[NUM_RD_CLIENTS],
    input  logic           i_rd_data_ready[NUM_RD_CLIENTS],
    output hnl_dma_rdata_t o_rd_data      [NUM_RD_CLIENTS],

    // Write clients, indexed by WR_DIRECT_CPL, WR_DIRECT_FE_HARQ and WR_DIRECT_ENC_OUTPUT
    input  logic           i_wr_req_valid [NUM_WR_DIRECT],
    output logic           o_wr_req_ready [NUM_WR_DIRECT],
    input  hnl_dma_wreq_t  i_wr_req       [NUM_WR_DIRECT],
    input  logic           i_wr_data_valid[NUM_WR_DIRECT],
    output logic           o_wr_data_ready[NUM_WR_DIRECT],
    input  hnl_dma_wdata_t i_wr_data      [NUM_WR_DIRECT],
    output logic           o_wr_resp_valid[NUM_WR_DIRECT],
    output hnl_dma_wresp_t o_wr_resp      [NUM_WR_DIRECT],

    // Block output, one write port per core
    input  logic           i_blk_req_valid [NUM_CORES_P],
    output logic           o_blk_req_ready [NUM_CORES_P],
    input  hnl_dma_wreq_t  i_blk_req       [NUM_CORES_P],
    input  logic           i_blk_data_valid[NUM_CORES_P],
    output logic           o_blk_data_ready[NUM_CORES_P],
    input  hnl_dma_wdata_t i_blk_data      [NUM_CORES_P],
    output logic           o_blk_resp_valid[NUM_CORES_P],
    output hnl_dma_wresp_t o_blk_resp      [NUM_CORES_P],

    // Bounds table writes from the job manager
    input logic                       i_bounds_wr_valid,
    input logic        [JOB_ID_W-1:0] i_bounds_wr_job,
    input hnl_wbuf_e                  i_bounds_wr_buf,
    input hnl_bounds_t                i_bounds_wr,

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

    output logic o_idle
);

  logic enable_r;
  logic rd_idle;
  logic wr_idle;

  // Engine client ports, block output last
  logic wr_req_valid[NUM_WR_ENGINE];
  logic wr_req_ready[NUM_WR_ENGINE];
  hnl_dma_wreq_t wr_req[NUM_WR_ENGINE];
  logic wr_data_valid[NUM_WR_ENGINE];
  logic wr_data_ready[NUM_WR_ENGINE];
  hnl_dma_wdata_t wr_data[NUM_WR_ENGINE];
  logic wr_resp_valid[NUM_WR_ENGINE];
  hnl_dma_wresp_t wr_resp[NUM_WR_ENGINE];

  // Direct write ports follow the order of the write client ids
  if ((int'(WR_CLIENT_CPL) + WR_DIRECT_CPL != int'(WR_CLIENT_CPL))
      || (int'(WR_CLIENT_CPL) + WR_DIRECT_FE_HARQ != int'(WR_CLIENT_FE_HARQ))
      || (int'(WR_CLIENT_CPL) + WR_DIRECT_ENC_OUTPUT != int'(WR_CLIENT_ENC_OUTPUT))
      || (int'(WR_CLIENT_CPL) + WR_BLOCK_OUTPUT != int'(WR_CLIENT_BLOCK_OUTPUT))) begin : g_bad_order
    $error("write port order disagrees with the write client ids");
  end

  // Accept nothing until the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= 1'b1;
    end
  end

  hnl_dma_rd u_rd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable_r),
      .i_req_valid(i_rd_req_valid),
      .o_req_ready(o_rd_req_ready),
      .i_req(i_rd_req),
      .o_data_valid(o_rd_data_valid),
      .i_data_ready(i_rd_data_ready),
      .o_data(o_rd_data),
      .o_arid(o_m_axi_arid),
      .o_araddr(o_m_axi_araddr),
      .o_arlen(o_m_axi_arlen),
      .o_arsize(o_m_axi_arsize),
      .o_arburst(o_m_axi_arburst),
      .o_arvalid(o_m_axi_arvalid),
      .i_arready(i_m_axi_arready),
      .i_rid(i_m_axi_rid),
      .i_rdata(i_m_axi_rdata),
      .i_rresp(i_m_axi_rresp),
      .i_rlast(i_m_axi_rlast),
      .i_rvalid(i_m_axi_rvalid),
      .o_rready(o_m_axi_rready),
      .o_idle(rd_idle)
  );

  // Connect the direct write clients
  for (genvar client = 0; client < NUM_WR_DIRECT; client++) begin : g_direct
    assign wr_req_valid[client] = i_wr_req_valid[client];
    assign o_wr_req_ready[client] = wr_req_ready[client];
    assign wr_req[client] = i_wr_req[client];
    assign wr_data_valid[client] = i_wr_data_valid[client];
    assign o_wr_data_ready[client] = wr_data_ready[client];
    assign wr_data[client] = i_wr_data[client];
    assign o_wr_resp_valid[client] = wr_resp_valid[client];
    assign o_wr_resp[client] = wr_resp[client];
  end

  hnl_dma_wr_mux #(
      .N(NUM_CORES_P)
  ) u_block_mux (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable_r),
      .i_req_valid(i_blk_req_valid),
      .o_req_ready(o_blk_req_ready),
      .i_req(i_blk_req),
      .i_data_valid(i_blk_data_valid),
      .o_data_ready(o_blk_data_ready),
      .i_data(i_blk_data),
      .o_resp_valid(o_blk_resp_valid),
      .o_resp(o_blk_resp),
      .o_req_valid(wr_req_valid[WR_BLOCK_OUTPUT]),
      .i_req_ready(wr_req_ready[WR_BLOCK_OUTPUT]),
      .o_req(wr_req[WR_BLOCK_OUTPUT]),
      .o_data_valid(wr_data_valid[WR_BLOCK_OUTPUT]),
      .i_data_ready(wr_data_ready[WR_BLOCK_OUTPUT]),
      .o_data(wr_data[WR_BLOCK_OUTPUT]),
      .i_resp_valid(wr_resp_valid[WR_BLOCK_OUTPUT]),
      .i_resp(wr_resp[WR_BLOCK_OUTPUT])
  );

  hnl_dma_wr u_wr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable_r),
      .i_req_valid(wr_req_valid),
      .o_req_ready(wr_req_ready),
      .i_req(wr_req),
      .i_data_valid(wr_data_valid),
      .o_data_ready(wr_data_ready),
      .i_data(wr_data),
      .o_resp_valid(wr_resp_valid),
      .o_resp(wr_resp),
      .i_bounds_wr_valid(i_bounds_wr_valid),
      .i_bounds_wr_job(i_bounds_wr_job),
      .i_bounds_wr_buf(i_bounds_wr_buf),
      .i_bounds_wr(i_bounds_wr),
      .o_awid(o_m_axi_awid),
      .o_awaddr(o_m_axi_awaddr),
      .o_awlen(o_m_axi_awlen),
      .o_awsize(o_m_axi_awsize),
      .o_awburst(o_m_axi_awburst),
      .o_awvalid(o_m_axi_awvalid),
      .i_awready(i_m_axi_awready),
      .o_wdata(o_m_axi_wdata),
      .o_wstrb(o_m_axi_wstrb),
      .o_wlast(o_m_axi_wlast),
      .o_wvalid(o_m_axi_wvalid),
      .i_wready(i_m_axi_wready),
      .i_bid(i_m_axi_bid),
      .i_bresp(i_m_axi_bresp),
      .i_bvalid(i_m_axi_bvalid),
      .o_bready(o_m_axi_bready),
      .o_idle(wr_idle)
  );

  assign o_idle = rd_idle && wr_idle;

  // Assertions
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !(o_m_axi_arvalid || o_m_axi_awvalid || o_m_axi_wvalid))
  else $error("%m: bus valid during reset");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_axi_arvalid && !i_m_axi_arready) |=> (o_m_axi_arvalid
          && $stable(
      {o_m_axi_arid, o_m_axi_araddr, o_m_axi_arlen}
  )))
  else $error("%m: read address changed before it was taken");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_axi_awvalid && !i_m_axi_awready) |=> (o_m_axi_awvalid
          && $stable(
      {o_m_axi_awid, o_m_axi_awaddr, o_m_axi_awlen}
  )))
  else $error("%m: write address changed before it was taken");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_axi_wvalid && !i_m_axi_wready) |=> (o_m_axi_wvalid
          && $stable(
      {o_m_axi_wdata, o_m_axi_wstrb, o_m_axi_wlast}
  )))
  else $error("%m: write beat changed before it was taken");

  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_arvalid |-> ((int'(o_m_axi_araddr[11:0]) + (int'(o_m_axi_arlen) + 1) * BEAT_BYTES) <= PAGE_BYTES))
  else $error("%m: read burst crosses 4 KB");

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_awvalid |-> ((int'(o_m_axi_awaddr[11:0]) + (int'(o_m_axi_awlen) + 1) * BEAT_BYTES) <= PAGE_BYTES))
  else $error("%m: write burst crosses 4 KB");

  a_ar_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_arvalid |-> (o_m_axi_arlen < AXI_LEN_W'(AXI_MAX_BEATS)))
  else $error("%m: read burst longer than 16 beats");

  a_aw_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_awvalid |-> (o_m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS)))
  else $error("%m: write burst longer than 16 beats");

  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_axi_arvalid |-> (o_m_axi_araddr[BEAT_LSB-1:0] == '0))
      and (o_m_axi_awvalid |-> (o_m_axi_awaddr[BEAT_LSB-1:0] == '0)))
  else $error("%m: burst address not beat aligned");

endmodule
