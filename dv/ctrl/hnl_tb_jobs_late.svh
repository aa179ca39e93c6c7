// Late record responses and resets in a register write

  // ---------------------------------------------------------------------------
  // Enable after a failed record write
  // ---------------------------------------------------------------------------

  // Cycles after the last job of a queue has left by which an enable must be taken.
  // No bound is given for it, so this allows for the register path and the
  // registered entry counts.
  localparam int LATE_SETTLE = 8;
  localparam int LATE_NEW_JOBS = 6;

  // What the enable waits for, and the cycle at which the tracker saw each
  int late_queue = -1;
  int unsigned late_pos = 0;
  bit late_wait_response = 1'b0;
  bit late_wait_job = 1'b0;
  int unsigned late_job_tag = 0;
  longint late_response_at = -1;
  longint late_job_at = -1;

  function automatic bit response_pending(int q, int unsigned pos);
    foreach (response_queue[n]) begin
      if (int'(response_queue[n].queue_id) == q && response_queue[n].pos == 16'(pos)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void set_response_due(int q, int unsigned pos, longint due);
    foreach (response_queue[n]) begin
      if (int'(response_queue[n].queue_id) == q && response_queue[n].pos == 16'(pos)) begin
        response_queue[n].due = due;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (late_queue >= 0) begin
      if (late_wait_response && late_response_at < 0 && !response_pending(late_queue, late_pos)) begin
        late_response_at = cycle;
      end
      if (late_wait_job && late_job_at < 0 && result_of.exists(late_job_tag)) late_job_at = cycle;
    end
  end

  // Cycle at which the last awaited job left, or -1 while one is still in flight
  function automatic longint late_left();
    longint left;
    left = 0;
    if (late_wait_response) begin
      if (late_response_at < 0) return -1;
      if (late_response_at > left) left = late_response_at;
    end
    if (late_wait_job) begin
      if (late_job_at < 0) return -1;
      if (late_job_at > left) left = late_job_at;
    end
    return left;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] record_addr(int q, int unsigned pos);
    return q_cpl_base[q] + AXI_ADDR_W'(CPL_BYTES * (pos % (1 << q_cpl_size[q])));
  endfunction

  // Hold the response of the record at pos, which must be on the bus before the
  // failed response, until hold cycles after that failed response
  task automatic hold_response(input int q, input int unsigned pos, input int unsigned failed_before,
                               input int hold, input string what);
    longint start;
    start = cycle;
    while (!response_pending(q, pos)) begin
      @(posedge clk);
      if (q_failed[q] != failed_before || cycle - start > 20000) begin
        fail($sformatf("%s: record %0d not written before the failed response", what, pos));
        return;
      end
    end
    set_response_due(q, pos, cycle + 1000000);
    late_wait_response = 1'b1;
    while (q_failed[q] == failed_before) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: no failed record write", what));
        return;
      end
    end
    set_response_due(q, pos, q_fail_cycle[q] + hold);
    $display("  record %0d answered %0d cycles after the failed response at cycle %0d", pos, hold,
             q_fail_cycle[q]);
  endtask

  // Check that the record the head has just passed is the new job's record
  task automatic check_shown(input int q, input int unsigned pos, input int unsigned stale_tag,
                             input bit has_stale, input string what);
    logic [AXI_ADDR_W-1:0] addr;
    logic [255:0] record;
    int unsigned index;
    logic [31:0] tag;
    logic [15:0] ring_index;
    addr = record_addr(q, pos);
    index = (pos + q_pos_offset[q]) & 16'hFFFF;
    for (int b = 0; b < cpl_bytes; b++) begin
      record[8*b+:8] = memory.exists(addr + AXI_ADDR_W'(b)) ? memory[addr+AXI_ADDR_W'(b)] : 8'hxx;
    end
    tag = record[CPL_TAG*8+:32];
    ring_index = record[CPL_STATUS*8+CPL_STATUS_RING_IDX_LSB+:16];
    if (!descs.exists(key(q, index))) begin
      fail($sformatf("%s: position %0d shown, which no posted descriptor takes", what, pos));
      return;
    end
    if (has_stale && tag === stale_tag) begin
      fail($sformatf("%s: position %0d shows the stale record of tag 0x%0h", what, pos, tag));
    end else if (tag !== descs[key(q, index)].tag || ring_index !== 16'(index)) begin
      fail($sformatf("%s: position %0d shows tag 0x%0h descriptor %0d, expected 0x%0h and %0d",
                     what, pos, tag, ring_index, descs[key(q, index)].tag, index));
    end
    if (!ok_at.exists(key(q, pos))) begin
      fail($sformatf("%s: position %0d shown before its record write was answered", what, pos));
    end
  endtask

  // Follow the head from first over count positions, one check per position shown
  task automatic follow_head(input int q, input int unsigned first, input int unsigned count,
                             input int unsigned stale_tag, input bit has_stale,
                             input string what);
    int unsigned last;
    int unsigned shown;
    int unsigned left;
    logic [31:0] head;
    longint start;
    last = first;
    left = count;
    start = cycle;
    while (left != 0) begin
      read_q(q, Q_CPL_HEAD, head);
      shown = (head - last) & 16'hFFFF;
      if (shown > left) begin
        fail($sformatf("%s: head %0d, expected between %0d and %0d", what, head, last,
                       (last + left) & 16'hFFFF));
        return;
      end
      for (int n = 0; n < int'(shown); n++) begin
        check_shown(q, (last + n) & 16'hFFFF, stale_tag, has_stale, what);
      end
      last = head;
      left -= shown;
      if (cycle - start > 20000) begin
        fail($sformatf("%s: head stopped at %0d with %0d records to go", what, head, left));
        return;
      end
    end
  endtask

  // A record write fails at p = head + 1. With late set, the record at p + 1 is
  // written before that failure and answered hold cycles after it. With running
  // set, a long job above p is still running at the halt. Software retries the
  // enable from the halt on, then runs new jobs from p.
  task automatic late_round(input int q, input bit late, input int hold, input bit running);
    string what;
    logic [AXI_ADDR_W-1:0] bad_addr;
    logic [31:0] start_head;
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned p;
    int unsigned base;
    int unsigned posted;
    int unsigned dropped;
    int unsigned failed_before;
    int unsigned stale_tag;
    int unsigned long_tag;
    int unsigned refused;
    int unsigned latency_min;
    int unsigned latency_max;
    longint halt_at;
    longint start;
    longint finish;
    longint left;
    longint refused_start[$];
    bit taken;
    what = $sformatf("late response, queue %0d", q);
    $display("  queue %0d: late response %0d (hold %0d), running job above the failure %0d (cycle %0d)",
             q, late, hold, running, cycle);
    setup_queue(q, 4, 4, q[0], 1'b1);

    // Post the jobs, the one at p set to fail
    read_q(q, Q_CPL_HEAD, start_head);
    p = (start_head + 1) & 16'hFFFF;
    bad_addr = record_addr(q, p);
    cpl_error_at[bad_addr] = 1'b1;
    failed_before = q_failed[q];
    base = q_tail[q];
    post(q, OP_DECODE, 40);
    post(q, OP_DECODE, 60);
    if (late) post(q, OP_DECODE, 80);
    if (running) post(q, OP_DECODE, 3000);
    posted = (q_tail[q] - base) & 16'hFFFF;
    dropped = posted - 1;
    stale_tag = descs[key(q, base + 2)].tag;
    long_tag = descs[key(q, (q_tail[q] - 1) & 16'hFFFF)].tag;

    // Arm the tracker
    late_queue = q;
    late_pos = (p + 1) & 16'hFFFF;
    late_wait_response = 1'b0;
    late_wait_job = running;
    late_job_tag = long_tag;
    late_response_at = -1;
    late_job_at = -1;

    // Slow the responses so that the record above p is on the bus before p fails
    latency_min = cpl_latency_min;
    latency_max = cpl_latency_max;
    if (late) begin
      cpl_latency_min = 150;
      cpl_latency_max = 150;
    end
    doorbell(q);

    // Wait for the halt by the interrupt, or by polling when only a job runs
    fork
      begin
        if (late) hold_response(q, late_pos, failed_before, hold, what);
      end
      begin
        if (late) begin
          start = cycle;
          while (irq[q] !== 1'b1 && cycle - start < 20000) @(posedge clk);
          if (irq[q] !== 1'b1) fail($sformatf("%s: no interrupt at the halt", what));
        end else begin
          wait_status(q, Q_STATUS_HALTED_BIT, 1'b1, what);
        end
      end
    join
    halt_at = cycle;
    cpl_latency_min = latency_min;
    cpl_latency_max = latency_max;
    if (q_failed[q] != failed_before + 1) begin
      fail($sformatf("%s: %0d failed writes, expected 1", what, q_failed[q] - failed_before));
    end
    if (late && late_response_at >= 0) fail($sformatf("%s: late response before the halt", what));
    if (running && (!dispatched.exists(long_tag) || result_of.exists(long_tag))) begin
      fail($sformatf("%s: the job above the failure was not running at the halt", what));
    end

    // Retry the enable until it is taken. A refused write changes nothing.
    refused = 0;
    taken = 1'b0;
    while (!taken) begin
      start = cycle;
      u_axil.write(queue_reg(q, Q_CTRL), ctrl_value(q, 1'b1, 1'b1), 4'hF, resp);
      finish = cycle;
      left = late_left();
      if (resp === AXI_RESP_OKAY) begin
        taken = 1'b1;
        if (left < 0 || finish < left) begin
          fail($sformatf("%s: enable taken at cycle %0d while a job was in flight", what, finish));
        end else begin
          $display("  enable taken %0d cycles after the last job left, %0d attempts refused",
                   start - left, refused);
        end
      end else if (resp === AXI_RESP_SLVERR) begin
        refused++;
        refused_start.push_back(start);
        check_q(q, Q_CTRL, ctrl_value(q, 1'b0, 1'b1));
        check_q(q, Q_STATUS, 32'h0000_0202, 32'h0000_0F0F);
        check_q(q, Q_DROPPED, dropped);
        check_q(q, Q_CPL_HEAD, p);
        check_q(q, Q_DESC_HEAD, q_tail[q] & 16'hFFFF);
      end else begin
        fail($sformatf("%s: enable answered %b", what, resp));
        break;
      end
      if (!taken && cycle - halt_at > 5000) begin
        fail($sformatf("%s: enable still refused %0d cycles after the halt", what, cycle - halt_at));
        break;
      end
    end
    left = late_left();
    foreach (refused_start[n]) begin
      if (left >= 0 && refused_start[n] > left + LATE_SETTLE) begin
        fail($sformatf("%s: enable refused %0d cycles after the last job left", what,
                       refused_start[n] - left));
      end
    end
    if (refused == 0) fail($sformatf("%s: no enable attempt fell in the window", what));
    late_queue = -1;
    late_wait_response = 1'b0;
    late_wait_job = 1'b0;

    // Check the enable, with the ring going on at p
    check_q(q, Q_CTRL, ctrl_value(q, 1'b1, 1'b1));
    check_q(q, Q_STATUS, 32'h0000_0001, 32'h0000_0F0F);
    check_q(q, Q_DROPPED, 32'h0);
    check_q(q, Q_CPL_HEAD, p);
    repeat (10) @(posedge clk);
    if (irq[q] !== 1'b0) fail($sformatf("%s: interrupt high after the enable", what));
    cpl_error_at.delete(bad_addr);
    q_discarded[q] += dropped;
    restart_after_failure(q, q_tail[q]);
    q_next_record[q] = q_tail[q];
    acknowledge(q);

    // Run new jobs from p. The one at p + 1 runs long, so that the rest are written ahead.
    post(q, OP_DECODE, 30);
    post(q, OP_DECODE, 400);
    for (int n = 2; n < LATE_NEW_JOBS; n++) post(q, OP_DECODE, $urandom_range(10, 80));
    doorbell(q);
    follow_head(q, p, LATE_NEW_JOBS, stale_tag, late, what);
    wait_idle(what);
    acknowledge(q);
    check_accounts(q, what);
    read_q(q, Q_CPL_HEAD, value);
    $display("  queue %0d: positions %0d to %0d shown with new records (cycle %0d)", q, p,
             (value - 1) & 16'hFFFF, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Reset in a register write
  // ---------------------------------------------------------------------------

  bit reset_watch = 1'b0;

  // Flag a write response or a fetch after the reset
  always @(posedge clk) begin
    if (reset_watch && rst_n) begin
      if (bvalid !== 1'b0) fail("write response after the reset with no write issued");
      if (desc_req_valid !== 1'b0) fail("descriptor read requested after the reset");
    end
  end

  // Every queue register and the global state read their reset values
  task automatic check_reset_values(input string what);
    logic [7:0] offsets[17];
    logic [31:0] value;
    logic [1:0] resp;
    offsets = '{
        Q_CTRL,
        Q_STATUS,
        Q_DESC_BASE_LO,
        Q_DESC_BASE_HI,
        Q_DESC_SIZE,
        Q_DESC_TAIL,
        Q_DESC_HEAD,
        Q_CPL_BASE_LO,
        Q_CPL_BASE_HI,
        Q_CPL_SIZE,
        Q_CPL_HEAD,
        Q_CPL_TAIL,
        Q_IRQ_COUNT,
        Q_IRQ_TIMEOUT,
        Q_DROPPED,
        Q_ABORT_FIRST,
        Q_ABORT_COUNT
    };
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int n = 0; n < 17; n++) begin
        u_axil.read(queue_reg(q, offsets[n]), value, resp);
        if (resp !== AXI_RESP_OKAY || value !== 32'h0) begin
          fail($sformatf("%s: queue %0d register 0x%02h reads 0x%08h, response %b", what, q,
                         offsets[n], value, resp));
        end
      end
    end
    u_axil.read_check(REG_CTRL, 32'h0);
    u_axil.read_check(REG_STATUS, 32'h0);
    u_axil.read_check(REG_IRQ_STATUS, 32'h0);
    u_axil.read_check(REG_SLOT_BUSY, 32'h0);
  endtask

  // A disabled queue with two descriptors posted
  task automatic reset_prepare(input int q);
    u_axil.write_check(REG_CTRL, 32'h1);
    setup_queue(q, 4, 4, q[0], 1'b0);
    write_q(q, Q_CTRL, ctrl_value(q, 1'b0, 1'b0));
    post(q, OP_DECODE, 50);
    post(q, OP_ENCODE, 50);
    doorbell(q);
  endtask

  // Write a queue register and reset delay cycles after its address and data
  // handshake, for length cycles. A negative delay lets the write finish,
  // returns the cycles from the handshake to the response in latency and
  // resets two cycles after the response.
  task automatic reset_in_write(input int q, input logic [7:0] offset, input logic [31:0] value,
                                input int delay, input int length, output int latency);
    string what;
    logic [1:0] resp;
    logic [1:0] first_resp;
    logic [31:0] first_data;
    int edges;
    int unsigned reads_at_release;
    what = $sformatf("reset %0d cycles after the handshake of queue %0d register 0x%02h", delay, q,
                     offset);
    latency = 0;
    reset_prepare(q);
    fork
      begin
        u_axil.write(queue_reg(q, offset), value, 4'hF, resp);
      end
      begin
        bit address_taken;
        bit data_taken;
        address_taken = 1'b0;
        data_taken = 1'b0;
        do begin
          @(posedge clk);
          if (awvalid && awready && awaddr == queue_reg(q, offset)) address_taken = 1'b1;
          if (wvalid && wready) data_taken = 1'b1;
        end while (!(address_taken && data_taken));
        if (delay < 0) begin
          do begin
            @(posedge clk);
            latency++;
          end while (!(bvalid && bready) && latency < 100);
          repeat (2) @(posedge clk);
        end else begin
          repeat (delay) @(posedge clk);
        end

        // Reset and let the master drop its write
        $display("    reset %0d cycles after the handshake for %0d cycles (cycle %0d)", delay, length,
                 cycle);
        u_axil.abandon = 1'b1;
        u_axil.quiet();
        rst_n <= 1'b0;
        repeat (length) @(posedge clk);
        u_axil.flush();
        reset_reference();
        descs.delete();
        bounds_table.delete();
        desc_error_at.delete();
        cpl_error_at.delete();
        reads_at_release = desc_reads;
        reset_watch = 1'b1;
        rst_n <= 1'b1;

        // Read in the first cycle
        u_axil.read_now(queue_reg(q, offset), first_data, first_resp, edges);
        if (edges > 2 || first_resp !== AXI_RESP_OKAY || first_data !== 32'h0) begin
          fail($sformatf("%s: first read taken at edge %0d, 0x%08h response %b", what, edges,
                         first_data, first_resp));
        end
      end
    join
    u_axil.abandon = 1'b0;
    if (delay < 0 && resp !== AXI_RESP_OKAY) fail($sformatf("%s: write answered %b", what, resp));

    check_reset_values(what);
    repeat (50) @(posedge clk);
    if (desc_reads != reads_at_release) fail($sformatf("%s: descriptors fetched", what));
    if (core_clk_en !== '0 || unit_free_q != '1) fail($sformatf("%s: cores awake or units busy", what));
    reset_watch = 1'b0;
  endtask

  // Sweep the reset over one register write, once and for a few cycles
  task automatic reset_sweep(input logic [7:0] offset, input logic [31:0] value, inout int q);
    int latency;
    int ignored;
    reset_in_write(q, offset, value, -1, 2, latency);
    $display("  register 0x%02h: response %0d cycles after the handshake (cycle %0d)", offset,
             latency, cycle);
    q = (q + 1) % NUM_QUEUES;
    for (int delay = 0; delay <= latency; delay++) begin
      for (int length = 1; length <= 3; length += 2) begin
        reset_in_write(q, offset, value, delay, length, ignored);
        q = (q + 1) % NUM_QUEUES;
      end
    end
    $display("  register 0x%02h: %0d resets done (cycle %0d)", offset, 2 * (latency + 1), cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------------

  task automatic test_late_response();
    longint start;
    $display("test: enable after a late record response (cycle %0d)", cycle);
    start = cycle;
    u_axil.write_check(REG_CTRL, 32'h1);
    desc_latency_min = 3;
    desc_latency_max = 6;
    late_round(0, 1'b1, 100, 1'b0);
    late_round(1, 1'b1, 200, 1'b0);
    late_round(2, 1'b1, 300, 1'b0);
    late_round(3, 1'b0, 0, 1'b1);
    late_round(0, 1'b0, 0, 1'b1);
    late_round(1, 1'b1, 150, 1'b1);

    // Mix both at random on every queue
    for (int n = 0; n < NUM_QUEUES; n++) begin
      bit late;
      late = 1'($urandom);
      late_round(n, late, $urandom_range(100, 300), !late || 1'($urandom));
    end
    $display("  enable cases took %0d cycles", cycle - start);
  endtask

  task automatic test_reset_in_write();
    int q;
    longint start;
    $display("test: reset between a register write's handshake and its response (cycle %0d)",
             cycle);
    start = cycle;
    u_axil.write_check(REG_CTRL, 32'h1);
    u_axil.stall_percent = 0;
    u_axil.max_channel_delay = 0;
    q = 0;
    reset_sweep(Q_CTRL, 32'h1, q);
    reset_sweep(Q_DESC_BASE_LO, 32'h0007_7740, q);
    reset_sweep(Q_IRQ_COUNT, 32'd5, q);
    $display("  reset cases took %0d cycles", cycle - start);
  endtask
