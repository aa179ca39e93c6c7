// Register port master on the testbench nets

  hnl_tb_axil_master u_axil (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_awaddr(awaddr),
      .o_awprot(awprot),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_wdata(wdata),
      .o_wstrb(wstrb),
      .o_wvalid(wvalid),
      .i_wready(wready),
      .i_bresp(bresp),
      .i_bvalid(bvalid),
      .o_bready(bready),
      .o_araddr(araddr),
      .o_arprot(arprot),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .i_rdata(rdata),
      .i_rresp(rresp),
      .i_rvalid(rvalid),
      .o_rready(rready)
  );
