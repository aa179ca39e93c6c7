// Nets of the subsystem's ports in a testbench

  // Register port
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic [2:0] axil_awprot;
  logic axil_awvalid;
  logic axil_awready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic [2:0] axil_arprot;
  logic axil_arvalid;
  logic axil_arready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;

  // Memory port
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  // Stream port
  logic llr_tvalid;
  logic llr_tready;
  logic [hnl_stream_pkg::STREAM_BEAT_W-1:0] llr_tdata;
  logic [hnl_stream_pkg::STREAM_KEEP_W-1:0] llr_tkeep;
  logic llr_tlast;
  logic [hnl_stream_pkg::STREAM_CHANNEL_W-1:0] llr_tdest;
  logic llr_tuser;
  logic [hnl_stream_pkg::STREAM_CHANNELS-1:0] llr_request;

  logic [NUM_QUEUES-1:0] irq;
