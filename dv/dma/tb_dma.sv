// DMA unit testbench

`timescale 1ns / 1ps

`include "hnl_tb_check.svh"

module tb_dma;

  import hnl_pkg::*;
  import hnl_dma_pkg::*;

  localparam int CORES = NUM_CORES;
  localparam int WR_PORTS = NUM_WR_DIRECT + CORES;
  localparam int BUFFERS = 2;
  localparam longint READ_BASE = 64'h01_0000_0000;
  localparam longint READ_SPAN = 64'h0100_0000;
  localparam longint WRITE_BASE = 64'h02_0000_0000;
  localparam longint WINDOW_SPAN = 64'h0010_0000;
  localparam int BOUNDS_BYTES = 96 * 1024;
  localparam int UNBOUND_JOB = 31;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int DEEP_WRITE_BEATS = 64;
  localparam int FILL_CYCLES = 600;
  localparam int QUIET_CYCLES = 200;
  localparam int HOLD_CYCLES = 2000;
  localparam int SETTLE_CYCLES = 20;
  localparam int HELD_TIMEOUT_CYCLES = 5000;
  localparam int ENGINE_CLIENTS = NUM_WR_DIRECT + 1;

  typedef struct {
    longint addr;
    int bytes;
  } rd_req_t;

  typedef struct {
    longint addr;
    int bytes;
    int job;
    int buffer;
    int seed;
    bit oob;
    bit error;
  } wr_req_t;

  typedef struct {
    longint start;
    longint stop;
  } range_t;

  logic clk;
  logic rst_n;

  `include "hnl_tb_dma_nets.svh"

  // Write ports as the testbench sees them: three direct clients, then the cores
  logic wr_req_valid[WR_PORTS];
  logic wr_req_ready[WR_PORTS];
  hnl_dma_wreq_t wr_req[WR_PORTS];
  logic wr_data_valid[WR_PORTS];
  logic wr_data_ready[WR_PORTS];
  hnl_dma_wdata_t wr_data[WR_PORTS];
  logic wr_resp_valid[WR_PORTS];
  hnl_dma_wresp_t wr_resp[WR_PORTS];

  // DUT side of the write ports
  logic direct_req_valid[NUM_WR_DIRECT];
  logic direct_req_ready[NUM_WR_DIRECT];
  hnl_dma_wreq_t direct_req[NUM_WR_DIRECT];
  logic direct_data_valid[NUM_WR_DIRECT];
  logic direct_data_ready[NUM_WR_DIRECT];
  hnl_dma_wdata_t direct_data[NUM_WR_DIRECT];
  logic direct_resp_valid[NUM_WR_DIRECT];
  hnl_dma_wresp_t direct_resp[NUM_WR_DIRECT];

  // Testbench state
  rd_req_t rd_todo[NUM_RD_CLIENTS][$];
  rd_req_t rd_sent[NUM_RD_CLIENTS][$];
  int rd_beat[NUM_RD_CLIENTS];
  wr_req_t wr_todo[WR_PORTS][$];
  wr_req_t wr_data_todo[WR_PORTS][$];
  wr_req_t wr_wait[WR_PORTS][$];
  int wr_beat[WR_PORTS];
  longint cursor[WR_PORTS][BUFFERS];
  longint bound_base[WR_PORTS][BUFFERS];
  range_t checked[$];
  byte unsigned expect_mem[longint];
  int ready_percent;
  int valid_percent;
  `include "hnl_tb_phase.svh"
  int reads_checked;
  int writes_checked;
  int seed_counter;
  int data_beats[WR_PORTS];
  longint last_beat_cycle[WR_PORTS];
  longint cycle;
  bit track_backlog;
  int backlog[ENGINE_CLIENTS];
  int max_backlog[ENGINE_CLIENTS];

  always #5 clk = ~clk;

  // Count the write beats that each port hands over
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int port = 0; port < WR_PORTS; port++) begin
      if (wr_data_valid[port] && wr_data_ready[port]) begin
        data_beats[port] <= data_beats[port] + 1;
        last_beat_cycle[port] <= cycle;
      end
    end
  end

  // Bus responses that each write client has taken and not yet answered. This holds
  // only while every accepted request is a single burst, as in the held response phase.
  always @(posedge clk) begin
    if (track_backlog) begin
      for (int client = 0; client < ENGINE_CLIENTS; client++) begin
        int change;
        change = 0;
        if (bvalid && bready && (int'(bid) == int'(WR_CLIENT_CPL) + client)) change++;
        for (int port = 0; port < WR_PORTS; port++) begin
          if (engine_client(port) == client && wr_resp_valid[port] && !wr_resp[port].out_of_bounds) change--;
        end
        backlog[client] += change;
        if (backlog[client] > max_backlog[client]) max_backlog[client] = backlog[client];
      end
    end
  end

  // Map the testbench write ports onto the DUT
  for (genvar port = 0; port < NUM_WR_DIRECT; port++) begin : g_direct
    assign direct_req_valid[port] = wr_req_valid[port];
    assign wr_req_ready[port] = direct_req_ready[port];
    assign direct_req[port] = wr_req[port];
    assign direct_data_valid[port] = wr_data_valid[port];
    assign wr_data_ready[port] = direct_data_ready[port];
    assign direct_data[port] = wr_data[port];
    assign wr_resp_valid[port] = direct_resp_valid[port];
    assign wr_resp[port] = direct_resp[port];
  end

  for (genvar core = 0; core < CORES; core++) begin : g_core
    assign blk_req_valid[core] = wr_req_valid[NUM_WR_DIRECT+core];
    assign wr_req_ready[NUM_WR_DIRECT+core] = blk_req_ready[core];
    assign blk_req[core] = wr_req[NUM_WR_DIRECT+core];
    assign blk_data_valid[core] = wr_data_valid[NUM_WR_DIRECT+core];
    assign wr_data_ready[NUM_WR_DIRECT+core] = blk_data_ready[core];
    assign blk_data[core] = wr_data[NUM_WR_DIRECT+core];
    assign wr_resp_valid[NUM_WR_DIRECT+core] = blk_resp_valid[core];
    assign wr_resp[NUM_WR_DIRECT+core] = blk_resp[core];
  end

  hnl_dma #(
      .NUM_CORES_P(CORES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wr_req_valid(direct_req_valid),
      .o_wr_req_ready(direct_req_ready),
      .i_wr_req(direct_req),
      .i_wr_data_valid(direct_data_valid),
      .o_wr_data_ready(direct_data_ready),
      .i_wr_data(direct_data),
      .o_wr_resp_valid(direct_resp_valid),
      .o_wr_resp(direct_resp),
      `include "hnl_tb_dma_connect.svh"
  );

  `include "hnl_tb_axi_mem.svh"

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic byte unsigned data_byte(int seed, int index);
    int mixed;
    mixed = seed * 37 + index * 11 + (index >> 5) * 3;
    return byte'(mixed ^ (seed >> 3));
  endfunction

  function automatic int buffer_job(int port);
    return port;
  endfunction

  function automatic int engine_client(int port);
    return (port < NUM_WR_DIRECT) ? port : NUM_WR_DIRECT;
  endfunction

  function automatic hnl_wbuf_e buffer_kind(int port, int buffer);
    if (buffer == 1) return WBUF_STATUS;
    if (port == 0) return WBUF_CPL_RING;
    if (port == 1) return WBUF_HARQ;
    return WBUF_OUTPUT;
  endfunction

  function automatic longint window(int port, int buffer);
    return WRITE_BASE + longint'(port * BUFFERS + buffer) * WINDOW_SPAN;
  endfunction

  function automatic bit in_error_block(longint addr);
    return u_mem.block_resp(addr) != 2'b00;
  endfunction

  function automatic bit range_has_error(longint addr, int bytes);
    for (longint block = addr >> 9; block <= (addr + bytes - 1) >> 9; block++) begin
      if (u_mem.block_resp(block << 9) != 2'b00) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic byte unsigned expected_byte(longint addr);
    if (expect_mem.exists(addr)) return expect_mem[addr];
    return u_mem.pattern(addr);
  endfunction

  // Queue a read of one client
  function automatic void add_read(int client, longint addr, int bytes);
    rd_req_t req;
    req.addr = addr;
    req.bytes = bytes;
    rd_todo[client].push_back(req);
  endfunction

  // Queue a write and record what memory must hold afterwards
  function automatic void add_write(int port, int buffer, longint addr, int bytes, int job, bit oob);
    wr_req_t req;
    seed_counter++;
    req.addr = addr;
    req.bytes = bytes;
    req.job = job;
    req.buffer = buffer;
    req.seed = seed_counter;
    req.oob = oob;
    req.error = oob || range_has_error(addr, bytes);
    if (!oob) begin
      for (int index = 0; index < bytes; index++) begin
        if (!in_error_block(addr + index)) begin
          expect_mem[addr+index] = data_byte(req.seed, index);
        end
      end
    end
    wr_todo[port].push_back(req);
    wr_data_todo[port].push_back(req);
  endfunction

  // Write the next in-bounds request of a buffer
  function automatic void add_bounded_write(int port, int buffer, int bytes, int gap);
    longint addr;
    addr = cursor[port][buffer] + gap;
    if (addr + bytes > bound_base[port][buffer] + BOUNDS_BYTES - 256) begin
      fail($sformatf("port %0d buffer %0d ran out of room", port, buffer));
      return;
    end
    cursor[port][buffer] = addr + bytes;
    add_write(port, buffer, addr, bytes, buffer_job(port), 1'b0);
  endfunction

  // Mark the span written since the buffer's last check as checked
  function automatic void close_ranges(longint from[WR_PORTS][BUFFERS]);
    range_t span;
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (cursor[port][buffer] > from[port][buffer]) begin
          span.start = from[port][buffer] - 64;
          span.stop = cursor[port][buffer] + 64;
          checked.push_back(span);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Client processes
  // ---------------------------------------------------------------------------

  task automatic read_client(int client);
    rd_req_t current;
    bit taken;
    taken = 1'b0;
    forever begin
      if (taken) begin
        rd_req_valid[client] = 1'b0;
        taken = 1'b0;
      end
      if (!rd_req_valid[client] && (rd_todo[client].size() > 0)) begin
        current = rd_todo[client].pop_front();
        rd_req_valid[client] = 1'b1;
        rd_req[client].addr = AXI_ADDR_W'(current.addr);
        rd_req[client].bytes = XFER_LEN_W'(current.bytes);
        rd_req[client].job_id = JOB_ID_W'(client);
      end
      rd_data_ready[client] = (int'($urandom_range(99)) < ready_percent);
      #4;
      if (rd_req_valid[client] && rd_req_ready[client]) begin
        rd_sent[client].push_back(current);
        taken = 1'b1;
      end
      if (rd_data_valid[client] && rd_data_ready[client]) begin
        check_read_beat(client, rd_data[client]);
      end
      @(negedge clk);
    end
  endtask

  function automatic void check_read_beat(int client, hnl_dma_rdata_t beat);
    rd_req_t req;
    int beats;
    int count;
    bit error;
    longint first;
    if (rd_sent[client].size() == 0) begin
      fail($sformatf("read client %0d: beat with no request", client));
      return;
    end
    req = rd_sent[client][0];
    beats = (req.bytes + 31) / 32;
    first = req.addr + rd_beat[client] * 32;
    count = (rd_beat[client] == beats - 1) ? req.bytes - rd_beat[client] * 32 : 32;
    error = 1'b0;
    for (int lane = 0; lane < count; lane++) begin
      if (in_error_block(first + lane)) error = 1'b1;
    end
    if (`HNL_DIFFERS(beat.bytes, count)) begin
      fail($sformatf("read client %0d at 0x%0h: %0d bytes, expected %0d", client, first, beat.bytes, count));
    end
    if (`HNL_DIFFERS(beat.last, (rd_beat[client] == beats - 1))) begin
      fail($sformatf("read client %0d at 0x%0h: last %0b", client, first, beat.last));
    end
    if (`HNL_DIFFERS(beat.error, error)) begin
      fail($sformatf("read client %0d at 0x%0h: error %0b, expected %0b", client, first, beat.error, error));
    end
    for (int lane = 0; lane < count; lane++) begin
      if (`HNL_DIFFERS(beat.data[lane*8+:8], u_mem.read_byte(first + lane))) begin
        fail($sformatf("read client %0d byte 0x%0h: 0x%02h, expected 0x%02h", client, first + lane,
                       beat.data[lane*8+:8], u_mem.read_byte(first + lane)));
        break;
      end
    end
    rd_beat[client]++;
    if (rd_beat[client] == beats) begin
      void'(rd_sent[client].pop_front());
      rd_beat[client] = 0;
      reads_checked++;
    end
  endfunction

  task automatic write_requests(int port);
    wr_req_t current;
    bit taken;
    taken = 1'b0;
    forever begin
      if (taken) begin
        wr_req_valid[port] = 1'b0;
        taken = 1'b0;
      end
      if (!wr_req_valid[port] && (wr_todo[port].size() > 0)
          && (int'($urandom_range(99)) < valid_percent)) begin
        current = wr_todo[port].pop_front();
        wr_req_valid[port] = 1'b1;
        wr_req[port].addr = AXI_ADDR_W'(current.addr);
        wr_req[port].bytes = XFER_LEN_W'(current.bytes);
        wr_req[port].job_id = JOB_ID_W'(current.job);
        wr_req[port].buffer = buffer_kind(port, current.buffer);
      end
      #4;
      if (wr_req_valid[port] && wr_req_ready[port]) begin
        wr_wait[port].push_back(current);
        taken = 1'b1;
      end
      if (wr_resp_valid[port]) begin
        check_write_response(port, wr_resp[port]);
      end
      @(negedge clk);
    end
  endtask

  task automatic write_data(int port);
    wr_req_t current;
    int beats;
    bit active;
    bit taken;
    active = 1'b0;
    taken = 1'b0;
    forever begin
      if (taken) begin
        wr_data_valid[port] = 1'b0;
        taken = 1'b0;
      end
      if (!active && (wr_data_todo[port].size() > 0)) begin
        current = wr_data_todo[port].pop_front();
        beats = (current.bytes + 31) / 32;
        wr_beat[port] = 0;
        active = 1'b1;
      end
      if (active && !wr_data_valid[port] && (int'($urandom_range(99)) < valid_percent)) begin
        wr_data_valid[port] = 1'b1;
        for (int lane = 0; lane < 32; lane++) begin
          wr_data[port].data[lane*8+:8] = (wr_beat[port] * 32 + lane < current.bytes)
              ? data_byte(current.seed, wr_beat[port] * 32 + lane) : 8'hEE;
        end
        wr_data[port].last = (wr_beat[port] == beats - 1);
      end
      #4;
      if (wr_data_valid[port] && wr_data_ready[port]) begin
        wr_beat[port]++;
        if (wr_beat[port] == beats) active = 1'b0;
        taken = 1'b1;
      end
      @(negedge clk);
    end
  endtask

  function automatic void check_write_response(int port, hnl_dma_wresp_t resp);
    wr_req_t req;
    if (wr_wait[port].size() == 0) begin
      fail($sformatf("write port %0d: response with no request", port));
      return;
    end
    req = wr_wait[port].pop_front();
    if (`HNL_DIFFERS(resp.out_of_bounds, req.oob) || `HNL_DIFFERS(resp.error, req.error)) begin
      fail($sformatf("write port %0d at 0x%0h, %0d bytes: response error %0b oob %0b, expected %0b %0b",
                     port, req.addr, req.bytes, resp.error, resp.out_of_bounds, req.error, req.oob));
    end
    writes_checked++;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic clear_ports();
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      rd_req_valid[client] = 1'b0;
      rd_req[client] = '0;
      rd_data_ready[client] = 1'b0;
      rd_todo[client].delete();
      rd_sent[client].delete();
      rd_beat[client] = 0;
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      wr_req_valid[port] = 1'b0;
      wr_req[port] = '0;
      wr_data_valid[port] = 1'b0;
      wr_data[port] = '0;
      wr_todo[port].delete();
      wr_data_todo[port].delete();
      wr_wait[port].delete();
      wr_beat[port] = 0;
    end
    bounds_wr_valid = 1'b0;
    bounds_wr_job = '0;
    bounds_wr_buf = WBUF_OUTPUT;
    bounds_wr = '0;
  endtask

  // Nothing is accepted or offered while the DMA is in reset
  function automatic void check_quiet();
    logic busy;
    busy = arvalid || awvalid || wvalid;
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      busy |= rd_req_ready[client] || rd_data_valid[client];
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      busy |= wr_req_ready[port] || wr_data_ready[port] || wr_resp_valid[port];
    end
    if (busy !== 1'b0) fail("a port is active or unknown during reset");
  endfunction

  task automatic write_bounds();
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        bounds_wr_valid = 1'b1;
        bounds_wr_job = JOB_ID_W'(buffer_job(port));
        bounds_wr_buf = buffer_kind(port, buffer);
        bounds_wr.base = AXI_ADDR_W'(bound_base[port][buffer]);
        bounds_wr.bytes = 32'(BOUNDS_BYTES);
        @(negedge clk);
      end
    end
    bounds_wr_valid = 1'b0;
  endtask

  function automatic bit traffic_done();
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      if (rd_todo[client].size() != 0 || rd_sent[client].size() != 0 || rd_req_valid[client]) return 1'b0;
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      if (wr_todo[port].size() != 0 || wr_data_todo[port].size() != 0 || wr_wait[port].size() != 0
          || wr_req_valid[port] || wr_data_valid[port]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_done(string name);
    wait_done_within(name, TIMEOUT_CYCLES);
  endtask

  task automatic wait_done_within(string name, int limit);
    int cycles;
    cycles = 0;
    while (!(traffic_done() && dma_idle) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= limit) begin
      fail($sformatf("%s: traffic did not finish in %0d cycles", name, limit));
      report_unanswered(name);
    end
    @(negedge clk);
  endtask

  // List the requests still waiting for their answer
  function automatic void report_unanswered(string name);
    for (int port = 0; port < WR_PORTS; port++) begin
      foreach (wr_wait[port][index]) begin
        fail($sformatf("%s: write port %0d at 0x%0h, %0d bytes, never answered (expected error %0b oob %0b)", name,
                       port, wr_wait[port][index].addr, wr_wait[port][index].bytes, wr_wait[port][index].error,
                       wr_wait[port][index].oob));
      end
    end
  endfunction

  task automatic check_memory(string name);
    int mismatches;
    mismatches = 0;
    foreach (checked[index]) begin
      for (longint addr = checked[index].start; addr < checked[index].stop; addr++) begin
        if (u_mem.read_byte(addr) !== expected_byte(addr)) begin
          mismatches++;
          if (mismatches <= 8) begin
            fail($sformatf("%s: memory 0x%0h holds 0x%02h, expected 0x%02h", name, addr,
                           u_mem.read_byte(addr), expected_byte(addr)));
          end
        end
      end
    end
    checked.delete();
    if (mismatches > 8) fail($sformatf("%s: %0d memory bytes differ", name, mismatches));
  endtask

  task automatic finish_phase(string name);
    check_bus_faults(name);
    close_phase(name, $sformatf("reads %0d, writes %0d, max outstanding %0d reads %0d writes", reads_checked,
                                writes_checked, u_mem.max_reads_seen, u_mem.max_writes_seen));
    reads_checked = 0;
    writes_checked = 0;
    u_mem.max_reads_seen = 0;
    u_mem.max_writes_seen = 0;
  endtask

  task automatic configure(int latency_min, int latency_max, int stall, int ready, int valid);
    u_mem.latency_min = latency_min;
    u_mem.latency_max = latency_max;
    u_mem.stall_percent = stall;
    ready_percent = ready;
    valid_percent = valid;
  endtask

  // Reads of edge-case sizes and alignments on every client
  task automatic queue_directed_reads();
    int sizes[] = '{1, 2, 31, 32, 33, 63, 64, 65, 511, 512, 513, 1000, 4096, 4100};
    int offsets[] = '{0, 1, 17, 31};
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      longint base;
      base = READ_BASE + client * READ_SPAN;
      foreach (sizes[size_index]) begin
        add_read(client, base + offsets[size_index % 4] + size_index * 8192, sizes[size_index]);
      end
      add_read(client, base + 4096 * 40 - 5, 10);
      add_read(client, base + 4096 * 41 - 33, 66);
      add_read(client, base + 4096 * 42 - 1, 3000);
    end
  endtask

  // Writes of edge-case sizes on every port, plus refused requests
  task automatic queue_directed_writes();
    int sizes[] = '{1, 2, 31, 32, 33, 64, 65, 500, 512, 1025};
    for (int port = 0; port < WR_PORTS; port++) begin
      foreach (sizes[size_index]) begin
        add_bounded_write(port, size_index % 2, sizes[size_index], size_index * 7 % 32);
      end
      add_bounded_write(port, 0, 100, int'(4096 - (cursor[port][0] % 4096)) - 50);
    end
    add_write(2, 0, bound_base[2][0] - 4, 40, buffer_job(2), 1'b1);
    add_write(3, 0, bound_base[3][0] + BOUNDS_BYTES - 10, 20, buffer_job(3), 1'b1);
    add_write(4, 0, cursor[4][0] + 40, 64, UNBOUND_JOB, 1'b1);
    add_write(5, 0, bound_base[5][0] + BOUNDS_BYTES - 33, 33, buffer_job(5), 1'b0);
    add_write(6, 1, bound_base[6][1] + BOUNDS_BYTES - 32, 33, buffer_job(6), 1'b1);
    checked.push_back('{bound_base[5][0] + BOUNDS_BYTES - 64, bound_base[5][0] + BOUNDS_BYTES + 64});
    checked.push_back('{bound_base[6][1] + BOUNDS_BYTES - 64, bound_base[6][1] + BOUNDS_BYTES + 64});
    add_bounded_write(4, 0, 70, 200);
  endtask

  // Random traffic on every client at once
  task automatic queue_random(int reads_per_client, int writes_per_port, int max_bytes, bit refused);
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      for (int index = 0; index < reads_per_client; index++) begin
        longint addr;
        addr = READ_BASE + client * READ_SPAN + longint'($urandom_range(READ_SPAN - 8192));
        add_read(client, addr, 1 + int'($urandom_range(max_bytes - 1)));
      end
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int index = 0; index < writes_per_port; index++) begin
        int buffer;
        buffer = int'($urandom_range(BUFFERS - 1));
        if (refused && ($urandom_range(9) == 0)) begin
          if ($urandom_range(1) == 0) begin
            add_write(port, buffer, bound_base[port][buffer] - 1 - $urandom_range(40), 10 + $urandom_range(80),
                      buffer_job(port), 1'b1);
          end else begin
            add_write(port, buffer, cursor[port][buffer] + 8, 1 + $urandom_range(100), UNBOUND_JOB, 1'b1);
          end
        end else begin
          add_bounded_write(port, buffer, 1 + int'($urandom_range(max_bytes / 2 - 1)), int'($urandom_range(64)));
        end
      end
    end
  endtask

  // Error blocks, 512 bytes each, in the read area and in every write buffer
  task automatic set_errors();
    u_mem.clear_errors();
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      for (int block = 0; block < 200; block++) begin
        u_mem.set_block_error(READ_BASE + client * READ_SPAN + longint'($urandom_range(READ_SPAN - 1)),
                              ($urandom_range(1) == 0) ? 2'b10 : 2'b11);
      end
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        u_mem.set_block_error(cursor[port][buffer] + 600 + longint'($urandom_range(2000)), 2'b10);
        u_mem.set_block_error(cursor[port][buffer] + 3000 + longint'($urandom_range(2000)), 2'b11);
      end
    end
  endtask

  task automatic start_clients();
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      automatic int index = client;
      fork
        read_client(index);
      join_none
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      automatic int index = port;
      fork
        write_requests(index);
        write_data(index);
      join_none
    end
  endtask

  task automatic snapshot(output longint from[WR_PORTS][BUFFERS]);
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        from[port][buffer] = cursor[port][buffer];
      end
    end
  endtask

  task automatic skip_ahead(int bytes);
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        cursor[port][buffer] += bytes;
      end
    end
  endtask

  // Move a buffer's cursor to the next beat, or to the next error block
  function automatic int beat_gap(int port, int buffer);
    return int'((32 - cursor[port][buffer] % 32) % 32);
  endfunction

  function automatic void skip_to_block(int port, int buffer);
    cursor[port][buffer] = ((cursor[port][buffer] >> 9) + 1) << 9;
  endfunction

  // One client's train: write A, whose response the memory holds back, then refused
  // requests, then one-beat writes that queue behind A on the bus
  function automatic void queue_held_train(int port, int refused, int held, int after, bit errors);
    add_bounded_write(port, 0, 32, beat_gap(port, 0));
    u_mem.hold_write[cursor[port][0] - 32] = 1'b1;

    for (int index = 0; index < refused; index++) begin
      case (index % 3)
        0: add_write(port, 0, bound_base[port][0] - 64 - 32 * index, 8 + index, buffer_job(port), 1'b1);
        1: add_write(port, 0, bound_base[port][0] + BOUNDS_BYTES - 4, 8 + index, buffer_job(port), 1'b1);
        default: add_write(port, 0, cursor[port][0] + 40, 8 + index, UNBOUND_JOB, 1'b1);
      endcase
    end

    for (int index = 0; index < held + after; index++) begin
      if (errors && (index % 3 == 1)) begin
        skip_to_block(port, 0);
        u_mem.set_block_error(cursor[port][0], (index % 2 == 0) ? 2'b10 : 2'b11);
        add_bounded_write(port, 0, 8 + index, 0);
        skip_to_block(port, 0);
      end else begin
        add_bounded_write(port, 0, 8 + index, beat_gap(port, 0));
      end
    end
  endfunction

  function automatic int held_waiting(int ports[$]);
    bit counted[ENGINE_CLIENTS];
    int total;
    total = 0;
    foreach (ports[index]) begin
      int client;
      client = engine_client(ports[index]);
      if (!counted[client]) total += u_mem.responses_waiting(AXI_ID_W'(int'(WR_CLIENT_CPL) + client));
      counted[client] = 1'b1;
    end
    return total;
  endfunction

  // Hold back each train's first response until the rest waits in the memory, then
  // release them all and check every answer. deep asks for more than AXI_MAX_WRITES
  // bus responses to wait in a client at once.
  task automatic run_held(string name, int ports[$], int refused, int held, int after, bit errors, bit deep);
    longint from[WR_PORTS][BUFFERS];
    int expected;
    int cycles;
    $display("phase %s", name);

    // Start from reset when an earlier phase left requests unanswered, so that its
    // hang does not spill into this phase
    if (!(traffic_done() && dma_idle)) begin
      $display("%s: traffic of an earlier phase is left, resetting the DMA", name);
      disable fork;
      @(negedge clk);
      clear_ports();
      u_mem.hold_write.delete();
      apply_reset(5);
      write_bounds();
      start_clients();
    end
    configure(1, 1, 0, 100, 100);
    u_mem.clear_errors();
    snapshot(from);
    for (int client = 0; client < ENGINE_CLIENTS; client++) begin
      backlog[client] = 0;
      max_backlog[client] = 0;
    end
    track_backlog = 1'b1;

    // Queue the trains
    expected = 0;
    foreach (ports[index]) begin
      queue_held_train(ports[index], refused, held, after, errors);
      expected += 1 + held;
    end
    if (expected > AXI_MAX_WRITES) expected = AXI_MAX_WRITES;
    foreach (ports[index]) begin
      int refused_count;
      int error_count;
      refused_count = 0;
      error_count = 0;
      foreach (wr_todo[ports[index]][request]) begin
        if (wr_todo[ports[index]][request].oob) refused_count++;
        else if (wr_todo[ports[index]][request].error) error_count++;
      end
      $display("%s: port %0d queues %0d requests, %0d refused and %0d with a bus error", name, ports[index],
               wr_todo[ports[index]].size(), refused_count, error_count);
    end

    // Wait for the held responses to line up, then let them go
    cycles = 0;
    while (held_waiting(ports) < expected && cycles < HOLD_CYCLES) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= HOLD_CYCLES) begin
      fail($sformatf("%s: %0d of %0d responses waiting in the memory after %0d cycles", name, held_waiting(ports),
                     expected, HOLD_CYCLES));
    end
    repeat (SETTLE_CYCLES) @(negedge clk);
    $display("%s: releasing %0d held responses", name, held_waiting(ports));
    u_mem.hold_write.delete();

    wait_done_within(name, HELD_TIMEOUT_CYCLES);
    track_backlog = 1'b0;
    close_ranges(from);
    check_memory(name);
    u_mem.clear_errors();
    foreach (ports[index]) begin
      int client;
      client = engine_client(ports[index]);
      $display("%s: client %0d held up to %0d bus responses", name, client, max_backlog[client]);
      if (deep && max_backlog[client] <= AXI_MAX_WRITES) begin
        fail($sformatf("%s: client %0d held up to %0d bus responses, expected more than %0d", name, client,
                       max_backlog[client], AXI_MAX_WRITES));
      end
    end
    finish_phase(name);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    longint from[WR_PORTS][BUFFERS];
    int taken_before[WR_PORTS];
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dma: seed %0d", seed);
    clk = 1'b0;
    cycle = 0;
    track_backlog = 1'b0;
    for (int port = 0; port < WR_PORTS; port++) begin
      data_beats[port] = 0;
      last_beat_cycle[port] = 0;
    end
    failures = 0;
    phase_failures = 0;
    seed_counter = seed * 1000;
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        bound_base[port][buffer] = window(port, buffer) + 256 + 3 + port;
        cursor[port][buffer] = bound_base[port][buffer];
      end
    end
    clear_ports();
    configure(1, 1, 0, 100, 100);
    apply_reset(5);
    write_bounds();
    start_clients();

    // Directed sizes with a quiet bus
    $display("phase directed");
    snapshot(from);
    queue_directed_reads();
    queue_directed_writes();
    wait_done("directed");
    close_ranges(from);
    check_memory("directed");
    finish_phase("directed");

    // Random traffic, long latency, stalls and error responses
    $display("phase random");
    configure(1, 200, 30, 70, 70);
    set_errors();
    snapshot(from);
    queue_random(40, 14, 2000, 1'b1);
    wait_done("random");
    close_ranges(from);
    check_memory("random");
    u_mem.clear_errors();
    finish_phase("random");

    // Enough traffic to reach both outstanding limits
    $display("phase outstanding");
    configure(200, 200, 0, 100, 100);
    snapshot(from);
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      for (int index = 0; index < 6; index++) begin
        add_read(client, READ_BASE + client * READ_SPAN + index * 8192 + 7, 4096);
      end
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int index = 0; index < 3; index++) begin
        add_bounded_write(port, 0, 1024, 0);
      end
    end
    wait_done("outstanding");
    close_ranges(from);
    check_memory("outstanding");
    if (u_mem.max_reads_seen != AXI_MAX_READS) begin
      fail($sformatf("outstanding: at most %0d reads seen, expected %0d", u_mem.max_reads_seen, AXI_MAX_READS));
    end
    if (u_mem.max_writes_seen != AXI_MAX_WRITES) begin
      fail($sformatf("outstanding: at most %0d writes seen, expected %0d", u_mem.max_writes_seen,
                     AXI_MAX_WRITES));
    end
    finish_phase("outstanding");

    // Reset in the middle of traffic, then traffic from the first cycle after it
    $display("phase reset");
    configure(1, 120, 30, 70, 70);
    queue_random(30, 10, 2000, 1'b0);
    repeat (300 + $urandom_range(1500)) @(posedge clk);
    disable fork;
    @(negedge clk);
    clear_ports();
    expect_mem.delete();
    apply_reset(3 + $urandom_range(5));

    // Requests from the first cycle after reset; the bounds table is empty again
    skip_ahead(8192);
    snapshot(from);
    for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
      add_read(client, READ_BASE + client * READ_SPAN + 100, 40);
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      add_write(port, 0, cursor[port][0] + 16, 40, buffer_job(port), 1'b1);
    end
    configure(1, 120, 30, 100, 100);
    start_clients();
    wait_done("reset refused");
    write_bounds();
    configure(1, 120, 30, 70, 70);
    for (int port = 0; port < WR_PORTS; port++) begin
      add_bounded_write(port, 0, 40, 80);
    end
    queue_random(20, 8, 1500, 1'b1);
    wait_done("reset");
    close_ranges(from);
    check_memory("reset");
    finish_phase("reset");

    // Fill the HARQ and encoder output write buffers while the bus stalls, with runs
    // that start and end inside a beat, then drain them
    $display("phase full buffers");
    configure(1, 1, 100, 100, 100);
    snapshot(from);
    for (int port = WR_DIRECT_FE_HARQ; port <= WR_DIRECT_ENC_OUTPUT; port++) begin
      taken_before[port] = data_beats[port];
      add_bounded_write(port, 0, 3001, 13);
      add_bounded_write(port, 0, 45, 7);
      add_bounded_write(port, 0, 2, 29);
    end
    repeat (FILL_CYCLES) @(negedge clk);
    for (int port = WR_DIRECT_FE_HARQ; port <= WR_DIRECT_ENC_OUTPUT; port++) begin
      int taken;
      taken = data_beats[port] - taken_before[port];
      $display("full buffers: port %0d took %0d beats while the bus stalled", port, taken);
      if (taken < DEEP_WRITE_BEATS) begin
        fail($sformatf("full buffers: port %0d took %0d beats while the bus stalled, expected at least %0d", port,
                       taken, DEEP_WRITE_BEATS));
      end
      if (cycle - last_beat_cycle[port] < QUIET_CYCLES) begin
        fail($sformatf("full buffers: port %0d took a beat %0d cycles ago with the bus stalled", port,
                       cycle - last_beat_cycle[port]));
      end
    end
    configure(1, 60, 30, 100, 100);
    wait_done("full buffers");
    close_ranges(from);
    check_memory("full buffers");
    finish_phase("full buffers");

    // Bus responses that wait behind refused requests, one client and then several
    run_held("held response", '{WR_DIRECT_CPL}, 8, 7, 2, 1'b0, 1'b1);
    run_held("held response, more refused", '{WR_DIRECT_FE_HARQ}, 9, 6, 6, 1'b0, 1'b1);
    run_held("held response, bus errors", '{WR_DIRECT_ENC_OUTPUT}, 8, 7, 4, 1'b1, 1'b1);

    // The core write mux admits at most WR_MUX_DEPTH requests, so the extra writes of
    // this train reach the client too late to pile up more than the held responses
    run_held("held response, core port", '{NUM_WR_DIRECT + 2}, 8, 7, 2, 1'b1, 1'b0);
    run_held("held response, all clients", '{0, 1, 2, NUM_WR_DIRECT}, 5, 1, 3, 1'b1, 1'b0);

    finish_test("tb_dma");
  end

endmodule
