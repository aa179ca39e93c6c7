// Memory model on the AXI4 nets

  hnl_axi_mem #(
      .ID_W(AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .MAX_READS(AXI_MAX_READS),
      .MAX_WRITES(AXI_MAX_WRITES)
  ) u_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_awid(awid),
      .i_awaddr(awaddr),
      .i_awlen(awlen),
      .i_awsize(awsize),
      .i_awburst(awburst),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata(wdata),
      .i_wstrb(wstrb),
      .i_wlast(wlast),
      .i_wvalid(wvalid),
      .o_wready(wready),
      .o_bid(bid),
      .o_bresp(bresp),
      .o_bvalid(bvalid),
      .i_bready(bready),
      .i_arid(arid),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .i_arsize(arsize),
      .i_arburst(arburst),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid(rid),
      .o_rdata(rdata),
      .o_rresp(rresp),
      .o_rlast(rlast),
      .o_rvalid(rvalid),
      .i_rready(rready)
  );

  // Fail the phase on any protocol fault that the memory saw
  function automatic void check_bus_faults(string name);
    if (u_mem.errors != 0) begin
      fail($sformatf("%s: %0d protocol faults seen by the memory", name, u_mem.errors));
      u_mem.errors = 0;
    end
  endfunction
