// AXI4-Lite master model

module hnl_tb_axil_master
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

  // An access, and what a checked access expects back
  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic check;
    logic [1:0] want_resp;
    logic [31:0] want_data;
    logic [31:0] mask;
  } access_t;

  // Percent of cycles with the response ready held low, the largest delay
  // between address and data, and a flag that ends every access in flight
  // (set by a test that resets the design)
  int unsigned stall_percent = 0;
  int unsigned max_channel_delay = 2;
  bit abandon = 1'b0;
  int unsigned errors = 0;

  // Cycles without a handshake or response before an access fails
  localparam int RESPONSE_TIMEOUT = 10000;

  // Requests wait in order; each caller holds a ticket
  access_t write_pending[$];
  access_t read_pending[$];
  int unsigned write_ticket = 0;
  int unsigned write_served = 0;
  int unsigned read_ticket = 0;
  int unsigned read_served = 0;
  logic [1:0] write_result[int unsigned];
  logic [1:0] read_result[int unsigned];
  logic [31:0] read_data[int unsigned];

  initial begin
    o_awaddr  = '0;
    o_awprot  = '0;
    o_awvalid = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_araddr  = '0;
    o_arprot  = '0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  end

  function automatic bit stall();
    return ($urandom_range(99) < stall_percent);
  endfunction

  // Drop every request, for a reset
  task automatic quiet();
    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_bready  <= 1'b0;
    o_arvalid <= 1'b0;
    o_rready  <= 1'b0;
  endtask

  typedef enum int {
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_AR
  } channel_e;

  function automatic bit taken(channel_e channel);
    case (channel)
      CHANNEL_AW: return o_awvalid && i_awready;
      CHANNEL_W: return o_wvalid && i_wready;
      default: return o_arvalid && i_arready;
    endcase
  endfunction

  // Wait for the handshake of a valid the caller has raised
  task automatic wait_handshake(channel_e channel, logic [AXIL_ADDR_W-1:0] addr);
    int waited;
    waited = 0;
    do begin
      @(posedge i_clk);
      if (++waited > RESPONSE_TIMEOUT) begin
        errors++;
        $error("%s of 0x%04h not accepted in %0d cycles", channel.name(), addr, RESPONSE_TIMEOUT);
        break;
      end
    end while (!taken(channel) && !abandon);
  endtask

  // Write channel: address and data go out in a random order
  initial begin
    access_t access;
    logic [1:0] resp;
    int unsigned aw_delay;
    int unsigned w_delay;
    forever begin
      @(posedge i_clk);
      if (write_pending.size() == 0) continue;
      access = write_pending.pop_front();
      aw_delay = $urandom_range(max_channel_delay);
      w_delay = $urandom_range(max_channel_delay);
      resp = 2'bxx;
      if (aw_delay == 0) begin
        o_awaddr  <= access.addr;
        o_awvalid <= 1'b1;
      end
      if (w_delay == 0) begin
        o_wdata  <= access.data;
        o_wstrb  <= access.strb;
        o_wvalid <= 1'b1;
      end
      fork
        begin
          if (aw_delay != 0) begin
            repeat (aw_delay - 1) @(posedge i_clk);
            o_awaddr  <= access.addr;
            o_awvalid <= 1'b1;
          end
          wait_handshake(CHANNEL_AW, access.addr);
          o_awvalid <= 1'b0;
        end
        begin
          if (w_delay != 0) begin
            repeat (w_delay - 1) @(posedge i_clk);
            o_wdata  <= access.data;
            o_wstrb  <= access.strb;
            o_wvalid <= 1'b1;
          end
          wait_handshake(CHANNEL_W, access.addr);
          o_wvalid <= 1'b0;
        end
      join
      for (int waited = 0; ; waited++) begin
        o_bready <= !stall();
        @(posedge i_clk);
        if (abandon) break;
        if (waited > RESPONSE_TIMEOUT) begin
          errors++;
          $error("no write response to 0x%04h in %0d cycles", access.addr, RESPONSE_TIMEOUT);
          break;
        end
        if (i_bvalid && o_bready) begin
          resp = i_bresp;
          break;
        end
      end
      o_bready <= 1'b0;
      if (access.check && resp !== access.want_resp) begin
        errors++;
        $error("write 0x%04h = 0x%08h: response %0d, expected %0d", access.addr, access.data, resp,
               access.want_resp);
      end
      write_result[write_served] = resp;
      write_served++;
    end
  end

  // Read channel
  initial begin
    access_t access;
    forever begin
      @(posedge i_clk);
      if (read_pending.size() == 0) continue;
      access = read_pending.pop_front();
      read_result[read_served] = 2'bxx;
      read_data[read_served] = 'x;
      o_araddr  <= access.addr;
      o_arvalid <= 1'b1;
      wait_handshake(CHANNEL_AR, access.addr);
      o_arvalid <= 1'b0;
      for (int waited = 0; ; waited++) begin
        o_rready <= !stall();
        @(posedge i_clk);
        if (abandon) break;
        if (waited > RESPONSE_TIMEOUT) begin
          errors++;
          $error("no read data from 0x%04h in %0d cycles", access.addr, RESPONSE_TIMEOUT);
          break;
        end
        if (i_rvalid && o_rready) begin
          read_result[read_served] = i_rresp;
          read_data[read_served]   = i_rdata;
          break;
        end
      end
      o_rready <= 1'b0;
      if (access.check && (read_result[read_served] !== access.want_resp
                           || (read_data[read_served] & access.mask)
                           !== (access.want_data & access.mask))) begin
        errors++;
        $error("read 0x%04h: 0x%08h response %0d, expected 0x%08h (mask 0x%08h) response %0d",
               access.addr, read_data[read_served], read_result[read_served], access.want_data,
               access.mask, access.want_resp);
      end
      read_served++;
    end
  end

  // Drop waiting requests, for a reset
  task automatic flush();
    while (write_pending.size() != 0) begin
      void'(write_pending.pop_front());
      write_result[write_served] = 2'bxx;
      write_served++;
    end
    while (read_pending.size() != 0) begin
      void'(read_pending.pop_front());
      read_result[read_served] = 2'bxx;
      read_data[read_served]   = 'x;
      read_served++;
    end
  endtask

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    int unsigned ticket;
    ticket = write_ticket++;
    write_pending.push_back('{addr: addr, data: data, strb: strb, check: 1'b0, want_resp: '0,
                            want_data: '0, mask: '0});
    while (write_served <= ticket) @(posedge i_clk);
    resp = write_result[ticket];
    write_result.delete(ticket);
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned ticket;
    ticket = read_ticket++;
    read_pending.push_back('{addr: addr, data: '0, strb: '0, check: 1'b0, want_resp: '0,
                           want_data: '0, mask: '0});
    while (read_served <= ticket) @(posedge i_clk);
    resp = read_result[ticket];
    data = read_data[ticket];
    read_result.delete(ticket);
    read_data.delete(ticket);
  endtask

  // Drive a write and a read in the current cycle, for the first cycle after a reset
  task automatic access_now(input logic [AXIL_ADDR_W-1:0] waddr, input logic [31:0] wdata,
                            input logic [AXIL_ADDR_W-1:0] raddr, output logic [1:0] bresp,
                            output logic [31:0] rdata, output logic [1:0] rresp);
    o_awaddr  <= waddr;
    o_awvalid <= 1'b1;
    o_wdata   <= wdata;
    o_wstrb   <= 4'hF;
    o_wvalid  <= 1'b1;
    o_araddr  <= raddr;
    o_arvalid <= 1'b1;
    o_bready  <= 1'b1;
    o_rready  <= 1'b1;
    fork
      begin
        do @(posedge i_clk); while (!i_awready);
        o_awvalid <= 1'b0;
      end
      begin
        do @(posedge i_clk); while (!i_wready);
        o_wvalid <= 1'b0;
      end
      begin
        do @(posedge i_clk); while (!i_arready);
        o_arvalid <= 1'b0;
      end
      begin
        do @(posedge i_clk); while (!i_bvalid);
        bresp = i_bresp;
        o_bready <= 1'b0;
      end
      begin
        do @(posedge i_clk); while (!i_rvalid);
        rdata = i_rdata;
        rresp = i_rresp;
        o_rready <= 1'b0;
      end
    join
  endtask

  // Drive one access in the current cycle, for the first cycle after a reset, and
  // count the edges before its address is taken
  task automatic write_now(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                           output logic [1:0] resp, output int edges);
    o_awaddr  <= addr;
    o_awvalid <= 1'b1;
    o_wdata   <= data;
    o_wstrb   <= 4'hF;
    o_wvalid  <= 1'b1;
    o_bready  <= 1'b1;
    edges = 0;
    do begin
      @(posedge i_clk);
      edges++;
      if (o_wvalid && i_wready) o_wvalid <= 1'b0;
    end while (!i_awready && edges <= RESPONSE_TIMEOUT);
    o_awvalid <= 1'b0;
    if (!i_wready) begin
      do @(posedge i_clk); while (!i_wready);
    end
    o_wvalid <= 1'b0;
    do @(posedge i_clk); while (!i_bvalid);
    resp = i_bresp;
    o_bready <= 1'b0;
  endtask

  task automatic read_now(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output int edges);
    o_araddr  <= addr;
    o_arvalid <= 1'b1;
    o_rready  <= 1'b1;
    edges = 0;
    do begin
      @(posedge i_clk);
      edges++;
    end while (!i_arready && edges <= RESPONSE_TIMEOUT);
    o_arvalid <= 1'b0;
    do @(posedge i_clk); while (!i_rvalid);
    data = i_rdata;
    resp = i_rresp;
    o_rready <= 1'b0;
  endtask

  // Checked forms: the channel process compares and counts errors
  task automatic write_check(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                             input logic [1:0] want = AXI_RESP_OKAY, input logic [3:0] strb = 4'hF);
    int unsigned ticket;
    ticket = write_ticket++;
    write_pending.push_back('{addr: addr, data: data, strb: strb, check: 1'b1, want_resp: want,
                            want_data: '0, mask: '0});
    while (write_served <= ticket) @(posedge i_clk);
    write_result.delete(ticket);
  endtask

  task automatic read_check(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] want,
                            input logic [31:0] mask = 32'hFFFF_FFFF,
                            input logic [1:0] want_resp = AXI_RESP_OKAY);
    int unsigned ticket;
    ticket = read_ticket++;
    read_pending.push_back('{addr: addr, data: '0, strb: '0, check: 1'b1, want_resp: want_resp,
                           want_data: want, mask: mask});
    while (read_served <= ticket) @(posedge i_clk);
    read_result.delete(ticket);
    read_data.delete(ticket);
  endtask

  // Protocol checks: known handshakes, and no response without its request
  logic write_open;
  logic read_open;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (o_awvalid && i_awready) write_open <= 1'b1;
      if (i_bvalid && o_bready) write_open <= 1'b0;
      if (o_arvalid && i_arready) read_open <= 1'b1;
      if (i_rvalid && o_rready) read_open <= 1'b0;
      if ($isunknown({i_awready, i_wready, i_bvalid, i_arready, i_rvalid})) begin
        errors++;
        $error("unknown ready or valid from the register port");
      end
      if (i_bvalid && !write_open && !(o_awvalid && i_awready)) begin
        errors++;
        $error("write response without a write");
      end
      if (i_rvalid && !read_open && !(o_arvalid && i_arready)) begin
        errors++;
        $error("read data without a read");
      end
    end
  end

endmodule
