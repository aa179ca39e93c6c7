// AXI4 memory slave model

module hnl_axi_mem_bfm
  import hnl_pkg::*;
#(
    parameter int MAX_READS = AXI_MAX_READS,
    parameter int MAX_WRITES = AXI_MAX_WRITES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready
);

  localparam longint unsigned PAGE_BYTES = 4096;
  localparam longint unsigned BEAT = longint'(BEAT_BYTES);
  localparam int LATENCY_MAX = 200;

  typedef longint unsigned addr_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    logic [1:0] resp;
  } range_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    int len;
    longint unsigned accepted;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  typedef struct {
    burst_t burst;
    logic [1:0] resp;
    addr_t lowest;
    addr_t highest;
  } bresp_t;

  // Memory and settings
  byte unsigned mem[addr_t];
  range_t read_errors[$];
  range_t write_errors[$];
  range_t allowed_writes[$];
  range_t response_holds[$];
  int latency_min = 1;
  int latency_max = 1;
  int stall_pct = 0;
  int write_delay[int];
  bit reorder = 1'b0;
  longint unsigned wready_hold_until = 0;
  int log_fd = 0;

  // Statistics and results
  longint unsigned cycle = 0;
  int errors = 0;
  int reads_outstanding = 0;
  int writes_outstanding = 0;
  int reads_outstanding_peak = 0;
  int writes_outstanding_peak = 0;
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_beats = 0;
  longint unsigned bytes_written = 0;
  longint unsigned wready_holds = 0;
  longint unsigned wready_held_cycles = 0;

  // Channel state
  burst_t rd_pending[$];
  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  bresp_t b_pending[$];
  int w_group_beats = 0;
  int w_groups_complete = 0;
  bit rd_active = 1'b0;
  burst_t rd_current;
  int rd_beat = 0;
  logic [1:0] rd_error_resp;
  bit b_active = 1'b0;
  bresp_t b_current;

  initial begin
    o_awready = 1'b0;
    o_wready = 1'b0;
    o_arready = 1'b0;
    o_rvalid = 1'b0;
    o_rlast = 1'b0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = '0;
    o_bvalid = 1'b0;
    o_bid = '0;
    o_bresp = '0;
  end

  // Settings and memory access for the harness

  function automatic void set_latency(int minimum, int maximum);
    if (minimum < 1 || maximum < minimum || maximum > LATENCY_MAX) begin
      $error("mem: latency %0d..%0d outside 1..%0d", minimum, maximum, LATENCY_MAX);
      errors++;
      return;
    end
    latency_min = minimum;
    latency_max = maximum;
  endfunction

  function automatic void set_stall(int pct);
    stall_pct = pct;
  endfunction

  function automatic void set_reorder(bit enable);
    reorder = enable;
  endfunction

  // Answer the writes of one ID this many cycles later than the latency gives
  function automatic void set_write_delay(int id, int cycles);
    write_delay[id] = cycles;
  endfunction

  // Hold WREADY low until the given number of cycles from now, or longer if already held
  function automatic void hold_wready(int cycles);
    if (cycle + longint'(cycles) > wready_hold_until) wready_hold_until = cycle + longint'(cycles);
    wready_holds++;
  endfunction

  function automatic void set_log(int fd);
    log_fd = fd;
  endfunction

  function automatic void add_read_error(addr_t lo, addr_t hi, logic [1:0] resp);
    read_errors.push_back('{lo: lo, hi: hi, resp: resp});
  endfunction

  function automatic void add_write_error(addr_t lo, addr_t hi, logic [1:0] resp);
    write_errors.push_back('{lo: lo, hi: hi, resp: resp});
  endfunction

  function automatic void clear_errors();
    read_errors.delete();
    write_errors.delete();
  endfunction

  function automatic bit response_held(bresp_t entry);
    foreach (response_holds[i]) begin
      if (entry.lowest < response_holds[i].hi && response_holds[i].lo <= entry.highest) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Keep back the write responses of bursts that touch lo..hi until released
  function automatic void hold_responses(addr_t lo, addr_t hi);
    response_holds.push_back('{lo: lo, hi: hi, resp: AXI_RESP_OKAY});
  endfunction

  function automatic int release_responses();
    int held;
    held = 0;
    foreach (b_pending[i]) if (response_held(b_pending[i])) held++;
    response_holds.delete();
    return held;
  endfunction

  function automatic void allow_writes(addr_t lo, addr_t hi);
    allowed_writes.push_back('{lo: lo, hi: hi, resp: AXI_RESP_OKAY});
  endfunction

  function automatic void clear_allowed();
    allowed_writes.delete();
  endfunction

  function automatic void write_byte(addr_t addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned read_byte(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  // Helpers

  function automatic bit stall();
    return ($urandom_range(99) < stall_pct);
  endfunction

  function automatic int latency();
    return int'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic logic [1:0] range_resp(ref range_t ranges[$], input addr_t lo, input addr_t hi);
    foreach (ranges[i]) begin
      if (lo < ranges[i].hi && ranges[i].lo < hi) return ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic bit write_allowed(addr_t addr);
    foreach (allowed_writes[i]) begin
      if (addr >= allowed_writes[i].lo && addr < allowed_writes[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic addr_t beat_addr(addr_t start, int beat);
    return (start & ~(BEAT - 1)) + addr_t'(beat) * BEAT;
  endfunction

  function automatic void check_burst(string kind, addr_t addr, int len, logic [2:0] size,
                                      logic [1:0] burst);
    addr_t last_byte;
    last_byte = beat_addr(addr, len) + BEAT - 1;
    if (len + 1 > AXI_MAX_BEATS) begin
      $error("mem: %s burst at %h has %0d beats", kind, addr, len + 1);
      errors++;
    end
    if (size != AXI_SIZE_32B || burst != AXI_BURST_INCR) begin
      $error("mem: %s burst at %h has size %0d burst %0d", kind, addr, size, burst);
      errors++;
    end
    if ((addr / PAGE_BYTES) != (last_byte / PAGE_BYTES)) begin
      $error("mem: %s burst at %h with %0d beats crosses a 4 KB boundary", kind, addr, len + 1);
      errors++;
    end
  endfunction

  // Pick the next due burst; with reordering any burst whose ID has no older one may go
  function automatic int pick_due(ref burst_t list[$]);
    int candidates[$];
    bit blocked;
    foreach (list[i]) begin
      if (list[i].due > cycle) continue;
      blocked = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (list[j].id == list[i].id) blocked = 1'b1;
      end
      if (blocked) continue;
      if (!reorder) return (i == 0) ? 0 : -1;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // A held response never falls due, and still blocks the later ones of its ID
  function automatic int pick_b_due();
    burst_t list[$];
    burst_t burst;
    foreach (b_pending[i]) begin
      burst = b_pending[i].burst;
      if (response_held(b_pending[i])) burst.due = '1;
      list.push_back(burst);
    end
    return pick_due(list);
  endfunction

  // Apply one complete write burst and queue its response
  function automatic void complete_write(burst_t burst, longint unsigned wlast_cycle);
    wbeat_t beats[$];
    logic [1:0] resp;
    addr_t first_beat;
    addr_t byte_addr;
    addr_t lowest;
    addr_t highest;
    bit any_strobe;
    int outside;
    addr_t first_outside;
    int unknown;
    addr_t first_unknown;
    bresp_t entry;

    do begin
      beats.push_back(w_queue.pop_front());
    end while (!beats[$].last && beats.size() < AXI_MAX_BEATS && w_queue.size() > 0);
    w_groups_complete--;
    if (beats.size() != burst.len + 1) begin
      $error("mem: write burst at %h has %0d beats, its data %0d", burst.addr, burst.len + 1,
             beats.size());
      errors++;
    end
    first_beat = beat_addr(burst.addr, 0);
    any_strobe = 1'b0;
    outside = 0;
    first_outside = 0;
    unknown = 0;
    first_unknown = 0;
    lowest = '1;
    highest = 0;

    // Check strobes against the start address and the allowed ranges
    foreach (beats[i]) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (!beats[i].strb[b]) continue;
        byte_addr = first_beat + addr_t'(i) * BEAT + addr_t'(b);

        // Count unknown bytes here, since the memory keeps two states
        if ($isunknown(beats[i].data[8*b+:8])) begin
          if (unknown == 0) first_unknown = byte_addr;
          unknown++;
        end
        if (byte_addr < burst.addr) begin
          $error("mem: strobe below the start address %h of a write burst", burst.addr);
          errors++;
        end
        if (!write_allowed(byte_addr)) begin
          if (outside == 0) first_outside = byte_addr;
          outside++;
        end
        any_strobe = 1'b1;
        if (byte_addr < lowest) lowest = byte_addr;
        if (byte_addr > highest) highest = byte_addr;
      end
    end

    if (unknown > 0) begin
      $error("mem: %0d bytes from %h written with unknown bits (burst at %h)", unknown,
             first_unknown, burst.addr);
      errors++;
    end
    if (outside > 0) begin
      $error("mem: %0d bytes from %h written outside every allowed range (burst at %h)", outside,
             first_outside, burst.addr);
      errors++;
    end

    // Drop the whole burst on an injected error
    resp = any_strobe ? range_resp(write_errors, lowest, highest + 1) : AXI_RESP_OKAY;
    if (resp == AXI_RESP_OKAY) begin
      foreach (beats[i]) begin
        for (int b = 0; b < BEAT_BYTES; b++) begin
          byte_addr = first_beat + addr_t'(i) * BEAT + addr_t'(b);
          if (beats[i].strb[b] && byte_addr >= burst.addr && write_allowed(byte_addr)) begin
            mem[byte_addr] = beats[i].data[8*b+:8];
            bytes_written++;
          end
        end
      end
    end

    entry.burst = burst;
    entry.burst.due = ((wlast_cycle > burst.accepted) ? wlast_cycle : burst.accepted) +
        longint'(latency()) + (write_delay.exists(int'(burst.id)) ? write_delay[int'(burst.id)] : 0);
    entry.resp = resp;
    entry.lowest = any_strobe ? lowest : burst.addr;
    entry.highest = any_strobe ? highest : burst.addr;
    b_pending.push_back(entry);
  endfunction

  function automatic void reset_state();
    rd_pending.delete();
    aw_queue.delete();
    w_queue.delete();
    b_pending.delete();
    w_group_beats = 0;
    w_groups_complete = 0;
    rd_active = 1'b0;
    b_active = 1'b0;
    reads_outstanding = 0;
    writes_outstanding = 0;
  endfunction

  // Channel process
  always @(posedge i_clk) begin
    burst_t burst;
    wbeat_t beat;
    int pick;
    addr_t raddr;
    logic [AXI_DATA_W-1:0] rdata;

    cycle++;
    if (!i_rst_n) begin
      reset_state();
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_bvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
    end else begin

      // Retire a read beat
      if (o_rvalid && i_rready) begin
        read_beats++;
        if (o_rresp != AXI_RESP_OKAY) rd_error_resp = o_rresp;
        if (o_rlast) begin
          rd_active = 1'b0;
          reads_outstanding--;
          if (log_fd != 0)
            $fdisplay(log_fd, "R %0d %0d %h %0d %0d", cycle, rd_current.id, rd_current.addr,
                      rd_current.len + 1, rd_error_resp);
        end else begin
          rd_beat++;
        end
      end

      // Retire a write response
      if (o_bvalid && i_bready) begin
        b_active = 1'b0;
        writes_outstanding--;
        if (log_fd != 0)
          $fdisplay(log_fd, "B %0d %0d %h %0d %0d %h %h", cycle, b_current.burst.id,
                    b_current.burst.addr, b_current.burst.len + 1, b_current.resp, b_current.lowest,
                    b_current.highest);
      end

      // Accept a read address
      if (i_arvalid && o_arready) begin
        burst.id = i_arid;
        burst.addr = addr_t'(i_araddr);
        burst.len = int'(i_arlen);
        burst.accepted = cycle;
        burst.due = cycle + longint'(latency());
        check_burst("read", burst.addr, burst.len, i_arsize, i_arburst);
        rd_pending.push_back(burst);
        read_bursts++;
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_peak) reads_outstanding_peak = reads_outstanding;
        if (reads_outstanding > MAX_READS) begin
          $error("mem: %0d reads outstanding, limit %0d", reads_outstanding, MAX_READS);
          errors++;
        end
        if (log_fd != 0)
          $fdisplay(log_fd, "AR %0d %0d %h %0d", cycle, burst.id, burst.addr, burst.len + 1);
      end

      // Accept a write address
      if (i_awvalid && o_awready) begin
        burst.id = i_awid;
        burst.addr = addr_t'(i_awaddr);
        burst.len = int'(i_awlen);
        burst.accepted = cycle;
        burst.due = 0;
        check_burst("write", burst.addr, burst.len, i_awsize, i_awburst);
        aw_queue.push_back(burst);
        write_bursts++;
        writes_outstanding++;
        if (writes_outstanding > writes_outstanding_peak)
          writes_outstanding_peak = writes_outstanding;
        if (writes_outstanding > MAX_WRITES) begin
          $error("mem: %0d writes outstanding, limit %0d", writes_outstanding, MAX_WRITES);
          errors++;
        end
        if (log_fd != 0)
          $fdisplay(log_fd, "AW %0d %0d %h %0d", cycle, burst.id, burst.addr, burst.len + 1);
      end

      // Accept a write beat
      if (i_wvalid && o_wready) begin
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        w_queue.push_back(beat);
        write_beats++;
        w_group_beats++;
        if (i_wlast) begin
          w_group_beats = 0;
          w_groups_complete++;
        end else if (w_group_beats >= AXI_MAX_BEATS) begin
          $error("mem: %0d write beats without WLAST", w_group_beats);
          errors++;
          w_group_beats = 0;
          w_groups_complete++;
        end
      end

      // Match write bursts with their data in issue order
      while (aw_queue.size() > 0 && w_groups_complete > 0) begin
        burst = aw_queue.pop_front();
        complete_write(burst, cycle);
      end

      // Present the next read beat
      if (!rd_active) begin
        pick = pick_due(rd_pending);
        if (pick >= 0) begin
          rd_current = rd_pending[pick];
          rd_pending.delete(pick);
          rd_active = 1'b1;
          rd_beat = 0;
          rd_error_resp = AXI_RESP_OKAY;
        end
      end
      if (rd_active && !(o_rvalid && !i_rready) && !stall()) begin
        raddr = beat_addr(rd_current.addr, rd_beat);
        for (int b = 0; b < BEAT_BYTES; b++) rdata[8*b+:8] = read_byte(raddr + addr_t'(b));
        o_rdata <= rdata;
        o_rid <= rd_current.id;
        o_rlast <= (rd_beat == rd_current.len);
        o_rresp <= range_resp(read_errors, (rd_beat == 0) ? rd_current.addr : raddr,
                              raddr + BEAT);
        o_rvalid <= 1'b1;
      end else if (!(o_rvalid && !i_rready)) begin
        o_rvalid <= 1'b0;
        o_rlast <= 1'b0;
      end

      // Present the next write response
      if (!b_active) begin
        pick = pick_b_due();
        if (pick >= 0) begin
          b_current = b_pending[pick];
          b_pending.delete(pick);
          b_active = 1'b1;
        end
      end
      if (b_active && !(o_bvalid && !i_bready) && !stall()) begin
        o_bid <= b_current.burst.id;
        o_bresp <= b_current.resp;
        o_bvalid <= 1'b1;
      end else if (!(o_bvalid && !i_bready)) begin
        o_bvalid <= 1'b0;
      end

      // Stall the address and data channels at random, and hold write data on request
      o_arready <= !stall();
      o_awready <= !stall();
      if (cycle < wready_hold_until) begin
        o_wready <= 1'b0;
        wready_held_cycles++;
      end else begin
        o_wready <= !stall();
      end
    end
  end

  // Protocol checks on the master's outputs
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if ($isunknown({i_arvalid, i_awvalid, i_wvalid, i_rready, i_bready})) begin
        $error("mem: unknown valid or ready from the master");
        errors++;
      end
      if (i_arvalid && $isunknown({i_arid, i_araddr, i_arlen, i_arsize, i_arburst})) begin
        $error("mem: unknown read address fields");
        errors++;
      end
      if (i_awvalid && $isunknown({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst})) begin
        $error("mem: unknown write address fields");
        errors++;
      end
      if (i_wvalid && $isunknown({i_wstrb, i_wlast})) begin
        $error("mem: unknown write strobes");
        errors++;
      end
    end
  end

  // Master holds its requests stable until accepted
  logic ar_held;
  logic aw_held;
  logic w_held;
  logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W+5-1:0] ar_fields;
  logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W+5-1:0] aw_fields;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_fields;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held <= 1'b0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
    end else begin
      if (ar_held && (!i_arvalid || ar_fields !== {i_arid, i_araddr, i_arlen, i_arsize, i_arburst})) begin
        $error("mem: read address changed or dropped before ARREADY");
        errors++;
      end
      if (aw_held && (!i_awvalid || aw_fields !== {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst})) begin
        $error("mem: write address changed or dropped before AWREADY");
        errors++;
      end
      if (w_held && (!i_wvalid || w_fields !== {i_wdata, i_wstrb, i_wlast})) begin
        $error("mem: write data changed or dropped before WREADY");
        errors++;
      end
      ar_held <= i_arvalid && !o_arready;
      aw_held <= i_awvalid && !o_awready;
      w_held <= i_wvalid && !o_wready;
      ar_fields <= {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};
      aw_fields <= {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
      w_fields <= {i_wdata, i_wstrb, i_wlast};
    end
  end

endmodule
