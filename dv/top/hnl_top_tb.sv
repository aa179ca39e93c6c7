// Top-level testbench

`include "hnl_tb_check.svh"

module hnl_top_tb
  import hnl_pkg::*;
#(
    parameter int CORES = NUM_CORES
);

  localparam int DRAIN_CYCLES = 500;
  localparam longint unsigned WATCHDOG_DEFAULT = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = WATCHDOG_DEFAULT;
  int errors = 0;
  int observed_fd = 0;
  string case_dir;
  string case_name;
  string observed_path;

  // Clock of 425 MHz, period rounded to 2.352 ns
  always #1.176 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    hnl_tb_call_pkg::cycle = cycle;
  end

  always @(negedge clk) hnl_tb_call_pkg::edge_cycle = cycle;

  `include "hnl_top_tb_nets.svh"

  hnl_scpcc_top #(
      .NUM_CORES_P(CORES)
  ) u_dut (
      `include "hnl_top_tb_connect.svh"
  );

  hnl_axis_source u_source (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_tvalid(llr_tvalid),
      .i_tready(llr_tready),
      .o_tdata(llr_tdata),
      .o_tkeep(llr_tkeep),
      .o_tlast(llr_tlast),
      .o_tdest(llr_tdest),
      .o_tuser(llr_tuser),
      .i_request(llr_request)
  );

  hnl_tb_axil_master u_axil (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_awaddr(axil_awaddr),
      .o_awprot(axil_awprot),
      .o_awvalid(axil_awvalid),
      .i_awready(axil_awready),
      .o_wdata(axil_wdata),
      .o_wstrb(axil_wstrb),
      .o_wvalid(axil_wvalid),
      .i_wready(axil_wready),
      .i_bresp(axil_bresp),
      .i_bvalid(axil_bvalid),
      .o_bready(axil_bready),
      .o_araddr(axil_araddr),
      .o_arprot(axil_arprot),
      .o_arvalid(axil_arvalid),
      .i_arready(axil_arready),
      .i_rdata(axil_rdata),
      .i_rresp(axil_rresp),
      .i_rvalid(axil_rvalid),
      .o_rready(axil_rready)
  );

  hnl_axi_mem_bfm u_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_awid(axi_awid),
      .i_awaddr(axi_awaddr),
      .i_awlen(axi_awlen),
      .i_awsize(axi_awsize),
      .i_awburst(axi_awburst),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_wdata(axi_wdata),
      .i_wstrb(axi_wstrb),
      .i_wlast(axi_wlast),
      .i_wvalid(axi_wvalid),
      .o_wready(axi_wready),
      .o_bid(axi_bid),
      .o_bresp(axi_bresp),
      .o_bvalid(axi_bvalid),
      .i_bready(axi_bready),
      .i_arid(axi_arid),
      .i_araddr(axi_araddr),
      .i_arlen(axi_arlen),
      .i_arsize(axi_arsize),
      .i_arburst(axi_arburst),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .o_rid(axi_rid),
      .o_rdata(axi_rdata),
      .o_rresp(axi_rresp),
      .o_rlast(axi_rlast),
      .o_rvalid(axi_rvalid),
      .i_rready(axi_rready)
  );

  hnl_irq_monitor #(
      .LINES(NUM_QUEUES)
  ) u_irq (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_irq(irq)
  );

  // Per-call checks in every core. A netlist keeps no core or engine to bind them
  // into, so a netlist run leaves them out.
`ifndef HNL_TB_NETLIST
  bind hnl_core hnl_tb_slot_tracker u_slot_tracker (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_dispatch_valid(i_dispatch_valid),
      .i_dispatch_job(i_dispatch_job),
      .i_slot_free(o_slot_free),
      .i_slot_stop(i_slot_stop),
      .i_slot_stop_next(i_slot_stop_next),
      .i_done_valid(o_done_valid),
      .i_done(o_done),
      .i_done_ready(i_done_ready),
      .i_load_done_valid(i_load_done_valid),
      .i_load_done_slot(i_load_done_slot),
      .i_load_done_error(i_load_done_error),
      .i_out_resp_valid(i_out_resp_valid),
      .i_out_resp(i_out_resp)
  );

  // Steps of each job change, for the turnover breakdown
  bind hnl_core_slot hnl_tb_slot_probe #(
      .SLOT(SLOT)
  ) u_slot_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_setup_tag(ld_job_r.tag),
      .i_copy_grant(o_copy_req_valid && i_copy_req_ready),
      .i_copy_head(i_copy_head_valid),
      .i_copy_last(i_copy_perm_valid && i_copy_perm.last),
      .i_checked(o_ctx_valid),
      .i_context(load_start),
      .i_clear_done(i_clear_done),
      .i_load_taken(o_load_valid && i_load_ready),
      .i_first_loaded(loaded != '0),
      .i_promote(promote),
      .i_call_grant(i_call_grant),
      .i_block_taken(handoff),
      .i_window_end(window_finished || window_stopped),
      .i_retire(retire),
      .i_done_valid(o_done_valid)
  );

  bind hnl_engine hnl_tb_call_monitor u_call_monitor (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_call_valid(i_call_valid),
      .i_call_ready(o_call_ready),
      .i_call(i_call),
      .i_out_valid(o_out_valid),
      .i_out(o_out)
  );
`endif

  // Hold write data off at every window start while a case asks for it
  int window_hold = 0;
  longint unsigned window_starts_seen = 0;

  always @(posedge clk) begin
    if (hnl_tb_call_pkg::window_starts != window_starts_seen) begin
      window_starts_seen = hnl_tb_call_pkg::window_starts;
      if (window_hold > 0) u_mem.hold_wready(window_hold);
    end
  end

  // Check quiet outputs at every edge that sees the reset, the first one included
  always @(posedge clk) begin
    if (!rst_n) begin
      if ({axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid} !== '0) begin
        $error("tb: register port ready or valid high in reset");
        errors++;
      end
      if ({axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready} !== '0) begin
        $error("tb: memory port ready or valid high in reset");
        errors++;
      end
      if (irq !== '0) begin
        $error("tb: interrupt high in reset");
        errors++;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $fatal(1, "tb: watchdog expired at cycle %0d in case %s", cycle, case_name);
    end
  end

  // Script helpers

  function automatic string rest_of(string line, int words);
    int position;
    int seen;
    position = 0;
    seen = 0;
    while (position < line.len() && seen < words) begin
      while (position < line.len() && line[position] == " ") position++;
      while (position < line.len() && line[position] != " ") position++;
      seen++;
    end
    while (position < line.len() && line[position] == " ") position++;
    return line.substr(position, line.len() - 1);
  endfunction

  // Count words; sscanf's return value differs between simulators at the end of a line
  function automatic int word_count(string line);
    int words;
    bit inside_word;
    words = 0;
    inside_word = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " ") inside_word = 1'b0;
      else if (!inside_word) begin
        inside_word = 1'b1;
        words++;
      end
    end
    return words;
  endfunction

  function automatic string strip(string line);
    int last;
    last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == "\015" || line[last] == " ")) last--;
    return (last < 0) ? "" : line.substr(0, last);
  endfunction

  task automatic fail(string message);
    $error("tb: %s", message);
    errors++;
  endtask

  // Load an image: lines of address, byte count and bytes (last byte first)
  task automatic load_image(string path);
    int fd;
    string line;
    longint unsigned addr;
    int count;
    logic [AXI_DATA_W-1:0] data;
    int lines;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    lines = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (word_count(strip(line)) != 3) begin
        fail({"bad image line in ", path});
        continue;
      end
      void'($sscanf(line, "%h %h %h", addr, count, data));
      for (int b = 0; b < count; b++) u_mem.write_byte(addr + longint'(b), data[8*b+:8]);
      lines++;
    end
    $fclose(fd);
    $display("tb: loaded %0d lines from %s", lines, path);
  endtask

  // Compare memory: lines of address, byte count, byte mask and bytes
  task automatic compare_image(string path);
    int fd;
    string line;
    longint unsigned addr;
    int count;
    logic [AXI_STRB_W-1:0] mask;
    logic [AXI_DATA_W-1:0] data;
    byte unsigned seen;
    int mismatches;
    int bytes;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    mismatches = 0;
    bytes = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (word_count(strip(line)) != 4) begin
        fail({"bad expected line in ", path});
        continue;
      end
      void'($sscanf(line, "%h %h %h %h", addr, count, mask, data));
      for (int b = 0; b < count; b++) begin
        if (!mask[b]) continue;
        seen = u_mem.read_byte(addr + longint'(b));
        bytes++;
        if (seen != data[8*b+:8]) begin
          if (mismatches < 20)
            $display("tb: memory %h holds %h, expected %h", addr + longint'(b), seen,
                     data[8*b+:8]);
          mismatches++;
        end
      end
    end
    $fclose(fd);
    if (mismatches > 0) fail($sformatf("%0d of %0d bytes differ from %s", mismatches, bytes, path));
    else $display("tb: %0d bytes match %s", bytes, path);
  endtask

  task automatic dump_memory(longint unsigned addr, int count, string tag);
    string text;
    text = "";
    for (int b = 0; b < count; b++) text = {text, $sformatf("%02h", u_mem.read_byte(addr + longint'(b)))};
    $fdisplay(observed_fd, "MEM %0d %s %h %0d %s", cycle, tag, addr, count, text);
  endtask

  // Register accesses with a response check
  task automatic reg_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                           logic [1:0] want);
    logic [1:0] resp;
    u_axil.write(addr, data, strb, resp);
    if (resp !== want) fail($sformatf("write %h to %h answered %b, expected %b", data, addr, resp, want));
  endtask

  task automatic reg_read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, input logic [1:0] want);
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp !== want) fail($sformatf("read of %h answered %b, expected %b", addr, resp, want));
  endtask

  // Register port pacing: the largest address to data delay, and ready stalls with any delay
  function automatic void set_axil_delay(int delay);
    u_axil.max_channel_delay = delay;
    u_axil.stall_percent = (delay > 0) ? 20 : 0;
  endfunction

  task automatic poll(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask,
                      longint unsigned timeout);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(addr, data, AXI_RESP_OKAY);
      if ((data & mask) == (value & mask)) return;
      if (cycle - start > timeout) begin
        fail($sformatf("poll of %h timed out after %0d cycles: %h, expected %h mask %h", addr,
                       timeout, data, value, mask));
        return;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  // Reset; mode 1 reads ID and mode 2 writes a register in the first cycle after it.
  // The access is driven with the reset release, so the first edge that sees the reset
  // high or the one after it must take its address.
  task automatic apply_reset(int cycles, int mode, logic [AXIL_ADDR_W-1:0] addr,
                             logic [31:0] value);
    logic [31:0] data;
    logic [1:0] resp;
    int edges;
    @(posedge clk);
    rst_n <= 1'b0;
    u_axil.abandon = 1'b1;
    u_axil.quiet();
    repeat (cycles) @(posedge clk);
    u_axil.flush();
    u_axil.abandon = 1'b0;
    rst_n <= 1'b1;
    if (mode == 1) begin
      u_axil.read_now(REG_ID, data, resp, edges);
      if (data !== ID_VALUE || resp !== AXI_RESP_OKAY)
        fail($sformatf("ID read in the first cycle after reset gave %h, response %b", data, resp));
      if (edges > 2) fail($sformatf("read issued at the reset release taken %0d cycles late", edges - 2));
    end else if (mode == 2) begin
      u_axil.write_now(addr, value, resp, edges);
      if (resp !== AXI_RESP_OKAY) fail($sformatf("write in the first cycle after reset answered %b", resp));
      if (edges > 2) fail($sformatf("write issued at the reset release taken %0d cycles late", edges - 2));
      reg_read(addr, data, AXI_RESP_OKAY);
      if (data !== value)
        fail($sformatf("register %h written in the first cycle after reset reads %h, wrote %h",
                       addr, data, value));
    end
  endtask

  // Script interpreter
  task automatic run_script(string path);
    int fd;
    string line;
    string command;
    longint unsigned a[6];
    int count;
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned start;
    int lines;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open script ", path});
      return;
    end
    lines = 0;
    while ($fgets(line, fd) > 0) begin
      line = strip(line);
      lines++;
      if (line.len() == 0 || line[0] == "#") continue;
      foreach (a[i]) a[i] = 0;
      void'($sscanf(line, "%s %h %h %h %h %h %h", command, a[0], a[1], a[2], a[3], a[4], a[5]));
      count = word_count(line);
      case (command)
        "ECHO": $display("tb: [%0d] %s", cycle, rest_of(line, 1));
        "WATCHDOG": watchdog_limit = cycle + a[0];
        "LATENCY": u_mem.set_latency(int'(a[0]), int'(a[1]));
        "STALL": u_mem.set_stall(int'(a[0]));
        "REORDER": u_mem.set_reorder(a[0] != 0);
        "WRITE_DELAY": u_mem.set_write_delay(int'(a[0]), int'(a[1]));
        "ENGINE_LOG": hnl_tb_call_pkg::engine_log = a[0] != 0;
        "AXIL_DELAY": set_axil_delay(int'(a[0]));
        "ALLOW": u_mem.allow_writes(a[0], a[1]);
        "CLEAR_ALLOW": u_mem.clear_allowed();
        "RDERR": u_mem.add_read_error(a[0], a[1], a[2][1:0]);
        "WRERR": u_mem.add_write_error(a[0], a[1], a[2][1:0]);
        "CLEAR_ERR": u_mem.clear_errors();
        "HOLD_RESP": u_mem.hold_responses(a[0], a[1]);
        "RELEASE_RESP": $display("tb: [%0d] %0d held write responses released", cycle, u_mem.release_responses());
        "LOAD": load_image({case_dir, "/", rest_of(line, 1)});
        "COMPARE": compare_image({case_dir, "/", rest_of(line, 1)});
        "W": reg_write(a[0][AXIL_ADDR_W-1:0], a[1][31:0], 4'hF, (count > 3) ? a[2][1:0] : AXI_RESP_OKAY);
        "WS": reg_write(a[0][AXIL_ADDR_W-1:0], a[1][31:0], a[2][3:0], (count > 4) ? a[3][1:0] : AXI_RESP_OKAY);
        "R": begin
          reg_read(a[0][AXIL_ADDR_W-1:0], data, (count > 4) ? a[3][1:0] : AXI_RESP_OKAY);
          if ((data & a[2][31:0]) !== (a[1][31:0] & a[2][31:0]))
            fail($sformatf("register %h reads %h, expected %h mask %h", a[0], data, a[1], a[2]));
        end
        "POLL": poll(a[0][AXIL_ADDR_W-1:0], a[1][31:0], a[2][31:0], a[3]);
        "WAIT": repeat (int'(a[0])) @(posedge clk);
        "WAIT_IRQ": begin
          start = cycle;
          while (u_irq.level(int'(a[0])) !== a[1][0] && cycle - start <= a[2]) @(posedge clk);
          if (`HNL_DIFFERS(u_irq.level(int'(a[0])), a[1][0]))
            fail($sformatf("interrupt %0d did not reach level %0d in %0d cycles", a[0], a[1], a[2]));
        end
        "IRQ_ALLOW": u_irq.allow(int'(a[0]), a[1] != 0);
        "IRQ_EXPECT": begin
          if (`HNL_DIFFERS(u_irq.level(int'(a[0])), a[1][0]))
            fail($sformatf("interrupt %0d is at %0d, expected %0d", a[0], u_irq.level(int'(a[0])), a[1]));
        end
        "IRQ_RISES": begin
          if (u_irq.rises[int'(a[0])] != int'(a[1]))
            fail($sformatf("interrupt %0d rose %0d times, expected %0d", a[0], u_irq.rises[int'(a[0])], a[1]));
        end
        "IRQ_CLEAR": u_irq.clear_counts();
        "DUMP_REG": begin
          u_axil.read(a[0][AXIL_ADDR_W-1:0], data, resp);
          $fdisplay(observed_fd, "REG %0d %s %h %h %0d", cycle, rest_of(line, 2), a[0], data, resp);
        end
        "DUMP_MEM": dump_memory(a[0], int'(a[1]), rest_of(line, 3));
        "MARK": $fdisplay(observed_fd, "MARK %0d %s", cycle, rest_of(line, 1));
        "WAIT_AR": begin
          start = cycle;
          while (!(axi_arvalid && axi_araddr >= a[0] && axi_araddr < a[1]) && cycle - start <= a[2])
            @(posedge clk);
          if ((axi_arvalid && axi_araddr >= a[0] && axi_araddr < a[1]) !== 1'b1)
            fail($sformatf("no read request to %h..%h in %0d cycles", a[0], a[1], a[2]));
        end
        "WAIT_AW": begin
          start = cycle;
          while (!(axi_awvalid && axi_awaddr >= a[0] && axi_awaddr < a[1]) && cycle - start <= a[2])
            @(posedge clk);
          if ((axi_awvalid && axi_awaddr >= a[0] && axi_awaddr < a[1]) !== 1'b1)
            fail($sformatf("no write request to %h..%h in %0d cycles", a[0], a[1], a[2]));
        end
        "WINDOW_HOLD": begin
          window_hold = int'(a[0]);
          hnl_tb_call_pkg::window_log = (a[0] != 0);
        end
        "WAIT_CALLS": begin
          start = cycle;
          while (hnl_tb_call_pkg::calls_of(a[0][31:0]) < int'(a[1]) && cycle - start <= a[2]) @(posedge clk);
          if (hnl_tb_call_pkg::calls_of(a[0][31:0]) < int'(a[1]))
            fail($sformatf("job %h did not end %0d calls in %0d cycles", a[0], a[1], a[2]));
        end
        "MIXED_SLOTS": begin
          if (hnl_tb_call_pkg::mixed_dispatches < int'(a[0]))
            fail($sformatf("%0d jobs started beside a job of another profile on one core, expected %0d or more",
                           hnl_tb_call_pkg::mixed_dispatches, a[0]));
        end
        "STREAM": begin
          string stream_command;
          longint unsigned stream_args[3];
          foreach (stream_args[i]) stream_args[i] = 0;
          void'($sscanf(line, "%s %s %h %h %h", command, stream_command, stream_args[0], stream_args[1],
                        stream_args[2]));
          u_source.script(stream_command, case_dir, rest_of(line, 2), stream_args);
        end
        "RESET": apply_reset(int'(a[0]), int'(a[1]), a[2][AXIL_ADDR_W-1:0], a[3][31:0]);
        "END": break;
        default: fail({"unknown script line: ", line});
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    int total;
    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "tb: +case_dir=DIR is required");
    if (!$value$plusargs("case=%s", case_name)) case_name = case_dir;
    if (!$value$plusargs("observed=%s", observed_path)) observed_path = {case_dir, "/observed.txt"};
    observed_fd = $fopen(observed_path, "w");
    if (observed_fd == 0) $fatal(1, "tb: cannot write %s", observed_path);
    u_mem.set_log(observed_fd);
    hnl_tb_call_pkg::log_fd = observed_fd;
    u_irq.set_log(observed_fd);
    $display("tb: case %s", case_name);

    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_script({case_dir, "/script.txt"});

    // Drain, then require a quiet memory port
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (u_mem.reads_outstanding != 0 || u_mem.writes_outstanding != 0)
      fail($sformatf("%0d reads and %0d writes still outstanding at the end", u_mem.reads_outstanding,
                     u_mem.writes_outstanding));

    $fdisplay(observed_fd, "END %0d", cycle);
    hnl_tb_call_pkg::log_fd = 0;
    $fclose(observed_fd);
    $display("tb: %0d read and %0d write bursts, peak outstanding %0d reads and %0d writes",
             u_mem.read_bursts, u_mem.write_bursts, u_mem.reads_outstanding_peak,
             u_mem.writes_outstanding_peak);
    if (u_mem.wready_holds != 0)
      $display("tb: write ready held at %0d window starts, low for %0d cycles in all", u_mem.wready_holds,
               u_mem.wready_held_cycles);
    if (!u_source.idle()) fail($sformatf("the stream source still holds %0d packets", u_source.pending()));
    $display("tb: stream source sent %0d packets in %0d beats, first beats held back %0d cycles",
             u_source.sent_total, u_source.beats_total, u_source.first_beats_held);
    total = errors + u_mem.errors + u_axil.errors + u_irq.errors + u_source.errors;
`ifdef HNL_TB_NETLIST
    $display("call monitor: off in a netlist run");
`else
    total += hnl_tb_call_pkg::finish();
`endif
    if (total != 0) $fatal(1, "tb: case %s failed with %0d errors at cycle %0d", case_name, total, cycle);
    $display("tb: case %s ended at cycle %0d with no testbench errors", case_name, cycle);
    $finish;
  end

endmodule
