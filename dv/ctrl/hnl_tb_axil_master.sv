// AXI4-Lite master model

module hnl_tb_axil_master
  import hnl_pkg::*;
(
    input logic i_clk,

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
          do @(posedge i_clk); while (!(o_awvalid && i_awready) && !abandon);
          o_awvalid <= 1'b0;
        end
        begin
          if (w_delay != 0) begin
            repeat (w_delay - 1) @(posedge i_clk);
            o_wdata  <= access.data;
            o_wstrb  <= access.strb;
            o_wvalid <= 1'b1;
          end
          do @(posedge i_clk); while (!(o_wvalid && i_wready) && !abandon);
          o_wvalid <= 1'b0;
        end
      join
      forever begin
        o_bready <= !stall();
        @(posedge i_clk);
        if (abandon) break;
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
      do @(posedge i_clk); while (!(o_arvalid && i_arready) && !abandon);
      o_arvalid <= 1'b0;
      forever begin
        o_rready <= !stall();
        @(posedge i_clk);
        if (abandon) break;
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

endmodule
