// One-core netlist under the top's name

module hnl_scpcc_top
  import hnl_pkg::*;
#(
    parameter int NUM_CORES_P = 1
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

    // Interrupts, one per queue
    output logic [NUM_QUEUES-1:0] o_irq
);

  hnl_scpcc_top_1core u_netlist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awprot (i_s_axil_awprot),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arprot (i_s_axil_arprot),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_m_axi_awid    (o_m_axi_awid),
      .o_m_axi_awaddr  (o_m_axi_awaddr),
      .o_m_axi_awlen   (o_m_axi_awlen),
      .o_m_axi_awsize  (o_m_axi_awsize),
      .o_m_axi_awburst (o_m_axi_awburst),
      .o_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .o_m_axi_wdata   (o_m_axi_wdata),
      .o_m_axi_wstrb   (o_m_axi_wstrb),
      .o_m_axi_wlast   (o_m_axi_wlast),
      .o_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .o_m_axi_bready  (o_m_axi_bready),
      .o_m_axi_arid    (o_m_axi_arid),
      .o_m_axi_araddr  (o_m_axi_araddr),
      .o_m_axi_arlen   (o_m_axi_arlen),
      .o_m_axi_arsize  (o_m_axi_arsize),
      .o_m_axi_arburst (o_m_axi_arburst),
      .o_m_axi_arvalid (o_m_axi_arvalid),
      .i_m_axi_arready (i_m_axi_arready),
      .i_m_axi_rid     (i_m_axi_rid),
      .i_m_axi_rdata   (i_m_axi_rdata),
      .i_m_axi_rresp   (i_m_axi_rresp),
      .i_m_axi_rlast   (i_m_axi_rlast),
      .i_m_axi_rvalid  (i_m_axi_rvalid),
      .o_m_axi_rready  (o_m_axi_rready),
      .o_irq           (o_irq)
  );

  // Assertions
  if (NUM_CORES_P != 1) begin : g_core_count_check
    $error("%m: the netlist holds one core, not %0d", NUM_CORES_P);
  end

endmodule
