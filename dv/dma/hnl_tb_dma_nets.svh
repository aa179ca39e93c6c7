// DMA nets shared by the unit testbenches

  // Read clients
  logic rd_req_valid[NUM_RD_CLIENTS];
  logic rd_req_ready[NUM_RD_CLIENTS];
  hnl_dma_req_t rd_req[NUM_RD_CLIENTS];
  logic rd_data_valid[NUM_RD_CLIENTS];
  logic rd_data_ready[NUM_RD_CLIENTS];
  hnl_dma_rdata_t rd_data[NUM_RD_CLIENTS];

  // Block writers of the cores
  logic blk_req_valid[CORES];
  logic blk_req_ready[CORES];
  hnl_dma_wreq_t blk_req[CORES];
  logic blk_data_valid[CORES];
  logic blk_data_ready[CORES];
  hnl_dma_wdata_t blk_data[CORES];
  logic blk_resp_valid[CORES];
  hnl_dma_wresp_t blk_resp[CORES];

  // Bounds table writes
  logic bounds_wr_valid;
  logic [JOB_ID_W-1:0] bounds_wr_job;
  hnl_wbuf_e bounds_wr_buf;
  hnl_bounds_t bounds_wr;

  // AXI4
  `include "hnl_tb_axi_nets.svh"
  logic dma_idle;
