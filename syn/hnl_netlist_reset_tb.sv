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

  `include "hnl_top_tb_nets.svh"

  logic [NUM_QUEUES+hnl_stream_pkg::STREAM_CHANNELS+10:0] control;
  int cycle;
  int errors;

  hnl_scpcc_top u_dut (
      `include "hnl_top_tb_connect.svh"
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
    llr_tready,
    llr_request,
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
    llr_tvalid = 1'b0;
    llr_tdata = '0;
    llr_tkeep = '0;
    llr_tlast = 1'b0;
    llr_tdest = '0;
    llr_tuser = 1'b0;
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
