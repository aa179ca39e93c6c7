// AXI4-Lite register master

module hnl_axil_master_bfm
  import hnl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic [AXIL_ADDR_W-1:0] o_awaddr,
    output logic [            2:0] o_awprot,
    output logic                   o_awvalid,
    input  logic                   i_awready,
    output logic [AXIL_DATA_W-1:0] o_wdata,
    output logic [            3:0] o_wstrb,
    output logic                   o_wvalid,
    input  logic                   i_wready,
    input  logic [            1:0] i_bresp,
    input  logic                   i_bvalid,
    output logic                   o_bready,
    output logic [AXIL_ADDR_W-1:0] o_araddr,
    output logic [            2:0] o_arprot,
    output logic                   o_arvalid,
    input  logic                   i_arready,
    input  logic [AXIL_DATA_W-1:0] i_rdata,
    input  logic [            1:0] i_rresp,
    input  logic                   i_rvalid,
    output logic                   o_rready
);

  localparam int RESPONSE_TIMEOUT = 10000;

  int delay_max = 0;
  longint unsigned cycle = 0;
  longint unsigned aw_accepted = 0;
  longint unsigned w_accepted = 0;
  longint unsigned ar_accepted = 0;
  longint unsigned reset_release = 0;
  logic in_reset = 1'b1;
  int errors = 0;
  longint unsigned writes = 0;
  longint unsigned reads = 0;

  initial begin
    o_awaddr = '0;
    o_awprot = '0;
    o_awvalid = 1'b0;
    o_wdata = '0;
    o_wstrb = '0;
    o_wvalid = 1'b0;
    o_bready = 1'b0;
    o_araddr = '0;
    o_arprot = '0;
    o_arvalid = 1'b0;
    o_rready = 1'b0;
  end

  function automatic void set_delay(int maximum);
    delay_max = maximum;
  endfunction

  task automatic idle_cycles(int count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic random_delay();
    if (delay_max > 0) idle_cycles($urandom_range(delay_max));
  endtask

  // Drop every request, as at reset
  function automatic void clear();
    o_awvalid = 1'b0;
    o_wvalid = 1'b0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_rready = 1'b0;
  endfunction

  // Write with strobes; returns the response
  task automatic write_strobe(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int aw_wait;
    int w_wait;
    int waited;

    aw_wait = (delay_max > 0) ? $urandom_range(delay_max) : 0;
    w_wait = (delay_max > 0) ? $urandom_range(delay_max) : 0;
    aw_done = 1'b0;
    w_done = 1'b0;
    waited = 0;

    // Address and data go out independently, each after its own delay
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_wait == 0) begin
        o_awaddr <= addr;
        o_awprot <= '0;
        o_awvalid <= 1'b1;
      end
      if (!w_done && w_wait == 0) begin
        o_wdata <= data;
        o_wstrb <= strb;
        o_wvalid <= 1'b1;
      end
      @(posedge i_clk);
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
        o_awvalid <= 1'b0;
      end
      if (o_wvalid && i_wready) begin
        w_done = 1'b1;
        o_wvalid <= 1'b0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (++waited > RESPONSE_TIMEOUT) begin
        $error("axil: write to %h not accepted", addr);
        errors++;
        clear();
        resp = 2'bxx;
        return;
      end
    end

    // Response
    random_delay();
    o_bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      if (++waited > RESPONSE_TIMEOUT) begin
        $error("axil: no write response from %h", addr);
        errors++;
        clear();
        resp = 2'bxx;
        return;
      end
    end while (!i_bvalid);
    resp = i_bresp;
    o_bready <= 1'b0;
    writes++;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int waited;

    random_delay();
    o_araddr <= addr;
    o_arprot <= '0;
    o_arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      if (++waited > RESPONSE_TIMEOUT) begin
        $error("axil: read of %h not accepted", addr);
        errors++;
        clear();
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end while (!i_arready);
    o_arvalid <= 1'b0;

    random_delay();
    o_rready <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      if (++waited > RESPONSE_TIMEOUT) begin
        $error("axil: no read data from %h", addr);
        errors++;
        clear();
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end while (!i_rvalid);
    data = i_rdata;
    resp = i_rresp;
    o_rready <= 1'b0;
    reads++;
  endtask

  // Register access with a response check
  task automatic write32(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                         input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    write_strobe(addr, data, 4'hF, resp);
    if (resp !== expect_resp) begin
      $error("axil: write %h to %h answered %b, expected %b", data, addr, resp, expect_resp);
      errors++;
    end
  endtask

  task automatic read32(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                        input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== expect_resp) begin
      $error("axil: read of %h answered %b, expected %b", addr, resp, expect_resp);
      errors++;
    end
  endtask

  // Response channels stay quiet unless a request is open
  logic write_open;
  logic read_open;

  always @(posedge i_clk) begin
    cycle++;
    if (i_rst_n && in_reset) reset_release = cycle;
    in_reset <= !i_rst_n;
    if (!i_rst_n) begin
      write_open <= 1'b0;
      read_open <= 1'b0;
    end else begin
      if (o_awvalid && i_awready) begin
        write_open <= 1'b1;
        aw_accepted = cycle;
      end
      if (o_wvalid && i_wready) w_accepted = cycle;
      if (o_arvalid && i_arready) ar_accepted = cycle;
      if (i_bvalid && o_bready) write_open <= 1'b0;
      if (o_arvalid && i_arready) read_open <= 1'b1;
      if (i_rvalid && o_rready) read_open <= 1'b0;
      if ($isunknown({i_awready, i_wready, i_bvalid, i_arready, i_rvalid})) begin
        $error("axil: unknown ready or valid from the slave");
        errors++;
      end
      if (i_bvalid && !write_open && !(o_awvalid && i_awready)) begin
        $error("axil: write response without a write");
        errors++;
      end
      if (i_rvalid && !read_open && !(o_arvalid && i_arready)) begin
        $error("axil: read data without a read");
        errors++;
      end
    end
  end

endmodule
