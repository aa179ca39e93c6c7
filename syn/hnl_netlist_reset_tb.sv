// Netlist reset from unknown state

`timescale 1ns / 1ps

module hnl_netlist_reset_tb
  import hnl_pkg::*;
;

  localparam real CLOCK_PERIOD = 2.353;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 200;

  logic clk;
  logic rst_n;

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

  logic [NUM_QUEUES-1:0] irq;

  logic [NUM_QUEUES+9:0] control;
  int cycle;
  int errors;

  hnl_scpcc_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_s_axil_awaddr(axil_awaddr),
      .i_s_axil_awprot(axil_awprot),
      .i_s_axil_awvalid(axil_awvalid),
      .o_s_axil_awready(axil_awready),
      .i_s_axil_wdata(axil_wdata),
      .i_s_axil_wstrb(axil_wstrb),
      .i_s_axil_wvalid(axil_wvalid),
      .o_s_axil_wready(axil_wready),
      .o_s_axil_bresp(axil_bresp),
      .o_s_axil_bvalid(axil_bvalid),
      .i_s_axil_bready(axil_bready),
      .i_s_axil_araddr(axil_araddr),
      .i_s_axil_arprot(axil_arprot),
      .i_s_axil_arvalid(axil_arvalid),
      .o_s_axil_arready(axil_arready),
      .o_s_axil_rdata(axil_rdata),
      .o_s_axil_rresp(axil_rresp),
      .o_s_axil_rvalid(axil_rvalid),
      .i_s_axil_rready(axil_rready),
      .o_m_axi_awid(axi_awid),
      .o_m_axi_awaddr(axi_awaddr),
      .o_m_axi_awlen(axi_awlen),
      .o_m_axi_awsize(axi_awsize),
      .o_m_axi_awburst(axi_awburst),
      .o_m_axi_awvalid(axi_awvalid),
      .i_m_axi_awready(axi_awready),
      .o_m_axi_wdata(axi_wdata),
      .o_m_axi_wstrb(axi_wstrb),
      .o_m_axi_wlast(axi_wlast),
      .o_m_axi_wvalid(axi_wvalid),
      .i_m_axi_wready(axi_wready),
      .i_m_axi_bid(axi_bid),
      .i_m_axi_bresp(axi_bresp),
      .i_m_axi_bvalid(axi_bvalid),
      .o_m_axi_bready(axi_bready),
      .o_m_axi_arid(axi_arid),
      .o_m_axi_araddr(axi_araddr),
      .o_m_axi_arlen(axi_arlen),
      .o_m_axi_arsize(axi_arsize),
      .o_m_axi_arburst(axi_arburst),
      .o_m_axi_arvalid(axi_arvalid),
      .i_m_axi_arready(axi_arready),
      .i_m_axi_rid(axi_rid),
      .i_m_axi_rdata(axi_rdata),
      .i_m_axi_rresp(axi_rresp),
      .i_m_axi_rlast(axi_rlast),
      .i_m_axi_rvalid(axi_rvalid),
      .o_m_axi_rready(axi_rready),
      .o_irq(irq)
  );

  // Every valid, ready and interrupt output
  assign control = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    irq
  };

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Hold every input idle and known
  initial begin
    axil_awaddr = '0;
    axil_awprot = '0;
    axil_awvalid = 1'b0;
    axil_wdata = '0;
    axil_wstrb = '0;
    axil_wvalid = 1'b0;
    axil_bready = 1'b1;
    axil_araddr = '0;
    axil_arprot = '0;
    axil_arvalid = 1'b0;
    axil_rready = 1'b1;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_bid = '0;
    axi_bresp = '0;
    axi_bvalid = 1'b0;
    axi_arready = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    axi_rvalid = 1'b0;
  end

  // Apply reset, then check the control outputs on every edge
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    $display("netlist reset: reset held for %0d cycles from unknown state", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
    end
    #(CLOCK_PERIOD / 4);
    $display("netlist reset: control outputs at the end of reset %b", control);
    if ($isunknown(control)) begin
      $error("netlist reset: control output unknown at the end of reset: %b", control);
      errors++;
    end
    rst_n = 1'b1;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4);
      if ($isunknown(control)) begin
        $error("netlist reset: control output unknown %0d cycles after reset: %b", cycle + 1,
               control);
        errors++;
      end
    end
    $display("netlist reset: %0d idle cycles checked, %0d errors", IDLE_CYCLES, errors);
    if (errors == 0) begin
      $display("netlist reset: pass");
    end
    $finish;
  end

endmodule
