// Q_CTRL write races

  typedef enum int {
    RACE_FAILED_RESPONSE,
    RACE_FAILED_HEAD,
    RACE_FAILED_LAST_JOB,
    RACE_DESC_ERROR,
    RACE_DESC_HALT,
    RACE_DESC_HALT_DISABLED,
    RACE_ABORT_LAST_JOB,
    RACE_ABORT_END,
    RACE_DISABLE_FETCH,
    RACE_DISABLE_DISPATCH
  } race_e;

  typedef enum int {
    ORDER_WRITE_FIRST,
    ORDER_EVENT_FIRST,
    ORDER_EITHER,
    ORDER_NONE
  } race_order_e;

  localparam int RACE_KINDS = 10;
  localparam int RACE_QUEUE = 1;
  localparam int RACE_WINDOW = 6;
  localparam int RACE_FAR = 20;
  localparam int RACE_LEAD = 32;
  localparam int RACE_HOLD = 1000000;
  localparam int RACE_FAST = 2;
  localparam int RACE_CAP_JOBS = CPL_QUEUE_CAP;

  // Q_CTRL values beside those of the register phase
  localparam logic [31:0] CTRL_OFF = 32'h0;
  localparam logic [31:0] CTRL_ON = 32'h1;
  localparam logic [31:0] CTRL_ON_IRQ = 32'h9;
  localparam logic [31:0] CTRL_ON_HIGH_IRQ = 32'hB;
  localparam logic [31:0] CTRL_ABORT_IRQ = 32'hC;

  // Q_STATUS values beside those of the register phase
  localparam logic [31:0] STATUS_DESC_HALT = 32'h102;
  localparam logic [31:0] STATUS_CPL_HALT = 32'h202;

  // What the monitor saw of the present run
  bit race_armed = 1'b0;
  race_e race_kind = RACE_FAILED_RESPONSE;
  int race_write_queue = RACE_QUEUE;
  longint race_write_at = -1;
  longint race_answer_at = -1;
  longint race_event_at = -1;
  longint race_response_at = -1;
  logic [AXI_ADDR_W-1:0] race_read_addr = '0;

  // Latencies learnt from runs with the write far from the event
  int race_write_lag = 0;
  int race_event_lag[RACE_KINDS];
  int race_abort_lag = 0;
  int race_done_lag = 0;

  // Set by the preparation for the check and the finish
  logic [AXI_ADDR_W-1:0] race_fail_addr;
  int race_unit;
  int unsigned race_tag;

  int unsigned race_runs = 0;
  int unsigned race_failed_runs = 0;

  // Cycles of the write, its answer and the event
  always @(posedge clk) begin
    if (rst_n && race_armed) begin
      if (race_write_at < 0 && jm_req_valid && reg_req.write
          && reg_req.addr == queue_reg(race_write_queue, Q_CTRL)) begin
        race_write_at = cycle;
      end
      if (race_write_at >= 0 && race_answer_at < 0 && bvalid && bready) race_answer_at = cycle;
      if (race_response_at < 0 && cpl_wresp_valid) race_response_at = cycle;
      if (race_event_at < 0) begin
        case (race_kind)
          RACE_FAILED_LAST_JOB: if ((done_valid & done_ready) != '0) race_event_at = cycle;
          RACE_DESC_ERROR: begin
            if (desc_rdata_valid && desc_rdata_ready && desc_rdata.error) race_event_at = cycle;
          end
          RACE_DISABLE_FETCH: begin
            if (desc_req_valid && desc_req_ready && desc_req.addr == race_read_addr) begin
              race_event_at = cycle;
            end
          end
          RACE_DISABLE_DISPATCH: if (dispatch_valid != '0) race_event_at = cycle - DISPATCH_LATENCY;
          default: if (cpl_wresp_valid) race_event_at = cycle;
        endcase
      end
    end
  end

  function automatic string race_name(race_e kind);
    case (kind)
      RACE_FAILED_RESPONSE: return "ENABLE = 1 against a failed record write response";
      RACE_FAILED_HEAD: return "ENABLE = 1 against the head reaching the failed position";
      RACE_FAILED_LAST_JOB: return "ENABLE = 1 against the last job above the failure leaving";
      RACE_DESC_ERROR: return "ENABLE = 1 against a descriptor read error";
      RACE_DESC_HALT: return "ENABLE = 1 against the head passing the error record";
      RACE_DESC_HALT_DISABLED: return "ENABLE = 1 against the error record of a disabled queue";
      RACE_ABORT_LAST_JOB: return "ABORT = 1 against the last job leaving";
      RACE_ABORT_END: return "ENABLE = 1 against the end of an abort";
      RACE_DISABLE_FETCH: return "ENABLE = 0 against a descriptor read request";
      default: return "ENABLE = 0 against a dispatch";
    endcase
  endfunction

  function automatic string order_letter(race_order_e order);
    case (order)
      ORDER_WRITE_FIRST: return "W";
      ORDER_EVENT_FIRST: return "E";
      ORDER_EITHER: return "=";
      default: return "X";
    endcase
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] race_cpl_addr(int unsigned pos);
    return q_cpl_base[RACE_QUEUE] + AXI_ADDR_W'(CPL_BYTES * (pos % (1 << q_cpl_size[RACE_QUEUE])));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] race_desc_addr(int unsigned index);
    return q_desc_base[RACE_QUEUE]
        + AXI_ADDR_W'(DESC_BYTES * (index % (1 << q_desc_size[RACE_QUEUE])));
  endfunction

  // Compare a register of the queue and count a difference as a mix
  task automatic race_expect(input string what, input logic [7:0] offset, input logic [31:0] want,
                             inout bit agree);
    logic [31:0] value;
    read_q(RACE_QUEUE, offset, value);
    if (value !== want) begin
      fail($sformatf("%s: register 0x%02h reads 0x%08h, expected 0x%08h", what, offset, value,
                     want));
      agree = 1'b0;
    end
  endtask

  task automatic race_timeout(input longint start, input string what, inout bit late);
    @(posedge clk);
    if (!late && cycle - start > 20000) begin
      fail($sformatf("%s: time-out", what));
      late = 1'b1;
    end
  endtask

  task automatic wait_responses(input int count, input string what);
    longint start;
    bit late;
    start = cycle;
    late = 1'b0;
    while (response_queue.size() < count && !late) race_timeout(start, what, late);
  endtask

  task automatic wait_no_responses(input string what);
    longint start;
    bit late;
    start = cycle;
    late = 1'b0;
    while (response_queue.size() != 0 && !late) race_timeout(start, what, late);
  endtask

  // Hold record write responses from now on
  function automatic void hold_answers();
    cpl_latency_min = RACE_HOLD;
    cpl_latency_max = RACE_HOLD;
  endfunction

  // Let every held response and descriptor go now, and serve later ones at once
  function automatic void answer_all();
    cpl_latency_min = RACE_FAST;
    cpl_latency_max = RACE_FAST;
    desc_latency_min = RACE_FAST;
    desc_latency_max = RACE_FAST;
    foreach (response_queue[n]) begin
      if (response_queue[n].due > cycle + RACE_FAST) response_queue[n].due = cycle + RACE_FAST;
    end
    foreach (read_queue[n]) begin
      if (read_queue[n].due > cycle + RACE_FAST) read_queue[n].due = cycle + RACE_FAST;
    end
  endfunction

  // Wait for the unit that runs a job to see its stop, and return the unit
  task automatic wait_stop_seen(input int unsigned tag, input string what, output int unit);
    longint start;
    bit late;
    start = cycle;
    late = 1'b0;
    unit = -1;
    while (unit < 0 && !late) begin
      for (int u = 0; u < unit_count; u++) begin
        if (unit_state[u] == 1 && unit_job[u].tag == tag && unit_saw_stop[u]) unit = u;
      end
      if (unit < 0) race_timeout(start, what, late);
    end
  endtask

  task automatic wait_dispatched(input int unsigned tag, input string what);
    longint start;
    bit late;
    start = cycle;
    late = 1'b0;
    while (!dispatched.exists(tag) && !late) race_timeout(start, what, late);
  endtask

  // Reset the design and the reference, and set the queue up
  task automatic race_begin(input race_e kind);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    reset_reference();
    descs.delete();
    bounds_table.delete();
    desc_error_at.delete();
    cpl_error_at.delete();
    slot_hold <= '0;
    desc_latency_min = RACE_FAST;
    desc_latency_max = RACE_FAST;
    cpl_latency_min = RACE_FAST;
    cpl_latency_max = RACE_FAST;
    stall_percent = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    u_axil.write_check(REG_CTRL, 32'h1);
    if (kind == RACE_DISABLE_FETCH) setup_queue(RACE_QUEUE, 5, 5, 1'b0, 1'b0);
    else setup_queue(RACE_QUEUE, 4, 4, 1'b0, kind == RACE_ABORT_LAST_JOB);
    irq_rise[RACE_QUEUE] = -1;
  endtask

  // Bring the queue to the cycles before the event, which the testbench holds
  task automatic race_prepare(input race_e kind, input string what);
    int q;
    q = RACE_QUEUE;
    case (kind)
      RACE_FAILED_RESPONSE, RACE_FAILED_HEAD: begin
        race_fail_addr = race_cpl_addr(1);
        cpl_error_at[race_fail_addr] = 1'b1;
        hold_answers();
        post(q, OP_DECODE, 200);
        post(q, OP_DECODE, 20);
        post(q, OP_DECODE, 60);
        doorbell(q);
        wait_responses(1, what);
        if (!response_queue[0].error) begin
          fail($sformatf("%s: the first record is not the failing one", what));
        end
        if (kind == RACE_FAILED_HEAD) begin
          wait_responses(2, what);
          foreach (response_queue[n]) response_queue[n].due = cycle;
          wait_no_responses(what);
          wait_responses(1, what);
        end
      end
      RACE_FAILED_LAST_JOB: begin
        race_fail_addr = race_cpl_addr(1);
        cpl_error_at[race_fail_addr] = 1'b1;
        hold_answers();
        post(q, OP_DECODE, 20);
        post(q, OP_DECODE, 20);
        post(q, OP_DECODE, 3000);
        race_tag = descs[key(q, 2)].tag;
        doorbell(q);
        wait_responses(2, what);
        answer_all();

        // Hold the stopped job until its release
        wait_stop_seen(race_tag, what, race_unit);
        if (race_unit >= 0) unit_stop_at[race_unit] = cycle + RACE_HOLD;
        wait_status(q, Q_STATUS_HALTED_BIT, 1'b1, what);
      end
      RACE_DESC_ERROR: begin
        desc_latency_min = RACE_HOLD;
        desc_latency_max = RACE_HOLD;
        post(q, OP_DECODE, 200);
        post(q, OP_DECODE, 40, 1'b1);
        doorbell(q);
        begin
          longint start;
          bit late;
          start = cycle;
          late = 1'b0;
          while (read_queue.size() == 0 && !late) race_timeout(start, what, late);
          read_queue[0].due = cycle;
          while (!late && !(fetched_at.exists(race_desc_addr(0)) && read_queue.size() != 0
                            && read_queue[0].addr == race_desc_addr(1))) begin
            race_timeout(start, what, late);
          end
        end
        wait_dispatched(descs[key(q, 0)].tag, what);
      end
      RACE_DESC_HALT, RACE_DESC_HALT_DISABLED: begin
        hold_answers();
        if (kind == RACE_DESC_HALT) post(q, OP_DECODE, 200);
        post(q, OP_DECODE, 40, 1'b1);
        doorbell(q);
        wait_responses(1, what);
        if (kind == RACE_DESC_HALT) begin
          response_queue[0].due = cycle;
          wait_no_responses(what);
          wait_responses(1, what);
        end else begin
          write_q(q, Q_CTRL, CTRL_OFF);
        end
      end
      RACE_ABORT_LAST_JOB: begin
        hold_answers();
        post(q, OP_DECODE, 40);
        doorbell(q);
        wait_responses(1, what);
        q_aborting[q] = 1'b1;
      end
      RACE_ABORT_END: begin
        hold_answers();
        post(q, OP_DECODE, 3000);
        race_tag = descs[key(q, 0)].tag;
        doorbell(q);
        wait_dispatched(race_tag, what);
        q_aborting[q] = 1'b1;
        write_q(q, Q_CTRL, CTRL_ABORT);
        wait_stop_seen(race_tag, what, race_unit);
        unit_stop_at[race_unit] = cycle + 5;
        wait_responses(1, what);
      end
      RACE_DISABLE_FETCH: begin
        hold_answers();
        for (int n = 0; n <= RACE_CAP_JOBS; n++) post(q, OP_DECODE, 4);
        race_tag = descs[key(q, RACE_CAP_JOBS)].tag;
        race_read_addr = race_desc_addr(RACE_CAP_JOBS);
        doorbell(q);
        begin
          longint start;
          bit late;
          start = cycle;
          late = 1'b0;
          while (!fetched_at.exists(race_desc_addr(RACE_CAP_JOBS - 1)) && !late) begin
            race_timeout(start, what, late);
          end
        end
        repeat (100) @(posedge clk);
        if (response_queue.size() == 0) fail($sformatf("%s: no record write held", what));
        if (requested_at.exists(race_read_addr)) begin
          fail($sformatf("%s: descriptor %0d read with %0d completion entries held", what,
                         RACE_CAP_JOBS, RACE_CAP_JOBS));
        end
      end
      default: begin
        slot_hold <= '1;
        post(q, OP_DECODE, 20);
        race_tag = descs[key(q, 0)].tag;
        doorbell(q);
        begin
          longint start;
          bit late;
          start = cycle;
          late = 1'b0;
          while (!fetched_at.exists(race_desc_addr(0)) && !late) race_timeout(start, what, late);
        end
        repeat (20) @(posedge clk);
        if (dispatched.exists(race_tag)) fail($sformatf("%s: dispatched to a held slot", what));
      end
    endcase
  endtask

  // Let the held event go at cycle at
  task automatic race_release(input race_e kind, input longint at);
    case (kind)
      RACE_FAILED_LAST_JOB: unit_stop_at[race_unit] = at;
      RACE_DESC_ERROR: read_queue[0].due = at;
      RACE_DISABLE_DISPATCH: begin
        while (cycle < at) @(posedge clk);
        slot_hold <= '0;
      end
      default: response_queue[0].due = at;
    endcase
  endtask

  function automatic logic [31:0] race_value(race_e kind);
    case (kind)
      RACE_FAILED_RESPONSE, RACE_DESC_ERROR: return CTRL_ON_HIGH_IRQ;
      RACE_ABORT_LAST_JOB: return CTRL_ABORT_IRQ;
      RACE_DISABLE_FETCH, RACE_DISABLE_DISPATCH: return CTRL_OFF;
      default: return CTRL_ON_IRQ;
    endcase
  endfunction

  // Place the write so that it reaches the job manager at cycle at
  task automatic race_write(input longint at, input logic [31:0] value, input string what,
                            output logic [1:0] resp);
    int edges;
    if (cycle >= at - race_write_lag) fail($sformatf("%s: write placed in the past", what));
    while (cycle < at - race_write_lag) @(posedge clk);
    u_axil.write_now(queue_reg(race_write_queue, Q_CTRL), value, resp, edges);
  endtask

  // Learn the cycles from the issue of a write to its arrival at the job manager
  task automatic race_learn_write_lag();
    logic [1:0] resp;
    longint issue;
    race_begin(RACE_FAILED_RESPONSE);
    race_write_queue = 3;
    race_write_at = -1;
    race_answer_at = -1;
    race_event_at = -1;
    race_armed = 1'b1;
    race_write_lag = 0;
    issue = cycle + 4;
    race_write(issue, CTRL_OFF, "write latency", resp);
    repeat (2) @(posedge clk);
    race_armed = 1'b0;
    race_write_queue = RACE_QUEUE;
    if (resp !== AXI_RESP_OKAY || race_write_at < 0 || race_answer_at < 0) begin
      fail("write latency: Q_CTRL write not seen or refused");
    end
    race_write_lag = int'(race_write_at - issue);
    $display("  a write reaches the job manager %0d cycles after its issue, answered %0d later",
             race_write_lag, race_answer_at - race_write_at);
  endtask

  // Check the answer and the effect of the write, and return the order they show
  task automatic race_check(input race_e kind, input logic [1:0] resp, input longint event_at,
                            input int role, input string what, output race_order_e order);
    bit okay;
    bit agree;
    int q;
    q = RACE_QUEUE;
    okay = (resp === AXI_RESP_OKAY);
    agree = 1'b1;
    order = ORDER_NONE;
    if (resp !== AXI_RESP_OKAY && resp !== AXI_RESP_SLVERR) begin
      fail($sformatf("%s: answer %b", what, resp));
      return;
    end
    case (kind)

      // Taken before the failure or the error is known, refused after it
      RACE_FAILED_RESPONSE, RACE_DESC_ERROR: begin
        logic [31:0] status_halted;
        status_halted = (kind == RACE_DESC_ERROR) ? STATUS_DESC_HALT : STATUS_CPL_HALT;
        order = okay ? ORDER_WRITE_FIRST : ORDER_EVENT_FIRST;
        race_expect(what, Q_CTRL, okay ? CTRL_ON_HIGH_IRQ : CTRL_ON, agree);
        race_expect(what, Q_STATUS, STATUS_ENABLED, agree);
        race_expect(what, Q_CPL_HEAD, 32'd0, agree);

        // The halt follows once the oldest job ends
        answer_all();
        wait_status(q, Q_STATUS_HALTED_BIT, 1'b1, what);
        wait_queue_quiet(q, what);
        repeat (10) @(posedge clk);
        race_expect(what, Q_STATUS, status_halted | (okay ? STATUS_IRQ : 32'h0), agree);
        race_expect(what, Q_CTRL, okay ? (CTRL_ON_HIGH_IRQ & ~CTRL_ON) : CTRL_OFF, agree);
        if (kind == RACE_DESC_ERROR) begin
          race_expect(what, Q_CPL_HEAD, 32'd2, agree);
          race_expect(what, Q_DESC_HEAD, 32'd2, agree);
          race_expect(what, Q_DROPPED, 32'd0, agree);
        end else begin
          race_expect(what, Q_CPL_HEAD, 32'd1, agree);
          race_expect(what, Q_DESC_HEAD, 32'd3, agree);
          race_expect(what, Q_DROPPED, 32'd2, agree);
        end
        if (irq[q] !== okay) begin
          fail($sformatf("%s: interrupt %b at the halt", what, irq[q]));
          agree = 1'b0;
        end
      end

      // Refused while a job is in flight, taken once the queue has halted
      RACE_FAILED_HEAD, RACE_FAILED_LAST_JOB, RACE_DESC_HALT, RACE_DESC_HALT_DISABLED,
      RACE_ABORT_END: begin
        logic [31:0] status_stopped;
        logic [31:0] cpl_head;
        case (kind)
          RACE_DESC_HALT: status_stopped = STATUS_DESC_HALT;
          RACE_DESC_HALT_DISABLED: status_stopped = STATUS_DESC_HALT;
          RACE_ABORT_END: status_stopped = STATUS_ABORT_DONE;
          default: status_stopped = STATUS_CPL_HALT;
        endcase
        cpl_head = (kind == RACE_DESC_HALT) ? 32'd2 : 32'd1;
        order = okay ? ORDER_EVENT_FIRST : ORDER_WRITE_FIRST;
        answer_all();
        if (okay) begin
          repeat (20) @(posedge clk);
          race_expect(what, Q_CTRL, CTRL_ON_IRQ, agree);
          race_expect(what, Q_STATUS, STATUS_ENABLED, agree);
          race_expect(what, Q_DROPPED, 32'd0, agree);
        end else begin
          wait_queue_quiet(q, what);
          wait_status(q, (kind == RACE_ABORT_END) ? Q_STATUS_ABORT_DONE_BIT : Q_STATUS_HALTED_BIT,
                      1'b1, what);
          repeat (10) @(posedge clk);
          race_expect(what, Q_CTRL, CTRL_OFF, agree);
          race_expect(what, Q_STATUS, status_stopped, agree);
          race_expect(what, Q_DROPPED, (kind == RACE_FAILED_HEAD || kind == RACE_FAILED_LAST_JOB)
                      ? 32'd2 : 32'd0, agree);
        end
        race_expect(what, Q_CPL_HEAD, cpl_head, agree);
      end

      // Always taken. The abort ends when the job has left, or at once.
      RACE_ABORT_LAST_JOB: begin
        longint rise;
        bit waited;
        bit prompt;
        if (!okay) begin
          fail($sformatf("%s: abort refused", what));
          return;
        end
        answer_all();
        wait_status(q, Q_STATUS_ABORT_DONE_BIT, 1'b1, what);
        repeat (10) @(posedge clk);
        race_expect(what, Q_CTRL, CTRL_ABORT_IRQ & ~CTRL_ABORT, agree);
        race_expect(what, Q_STATUS, STATUS_ABORT_DONE | STATUS_IRQ, agree);
        race_expect(what, Q_CPL_HEAD, 32'd1, agree);
        race_expect(what, Q_DESC_HEAD, 32'd1, agree);
        race_expect(what, Q_DROPPED, 32'd0, agree);
        race_expect(what, Q_ABORT_FIRST, 32'd1, agree);
        race_expect(what, Q_ABORT_COUNT, 32'd0, agree);
        rise = irq_rise[q];
        if (rise <= event_at) begin
          fail($sformatf("%s: ABORT_DONE interrupt at cycle %0d, before the job left at %0d", what,
                         rise, event_at));
          agree = 1'b0;
        end
        if (role > 0) race_abort_lag = int'(rise - race_write_at);
        if (role < 0) race_done_lag = int'(rise - event_at);
        waited = (rise == event_at + race_done_lag);
        prompt = (rise == race_write_at + race_abort_lag);
        if (role > 0) order = ORDER_EVENT_FIRST;
        else if (role < 0) order = ORDER_WRITE_FIRST;
        else if (waited && prompt) order = ORDER_EITHER;
        else if (waited) order = ORDER_WRITE_FIRST;
        else if (prompt) order = ORDER_EVENT_FIRST;
        else begin
          fail($sformatf(
               "%s: ABORT_DONE interrupt %0d cycles after the job left and %0d after the write",
               what, rise - event_at, rise - race_write_at));
          agree = 1'b0;
        end
      end

      // Always taken. A job chosen by the answer's cycle runs, any other waits.
      default: begin
        logic [31:0] desc_head;
        bit ran;
        if (!okay) begin
          fail($sformatf("%s: disable refused", what));
          return;
        end
        race_expect(what, Q_CTRL, CTRL_OFF, agree);
        race_expect(what, Q_STATUS, 32'h0, agree);
        answer_all();
        repeat (60) @(posedge clk);
        ran = dispatched.exists(race_tag);
        if (ran && dispatch_cycle[race_tag] - DISPATCH_LATENCY > race_answer_at) begin
          fail($sformatf("%s: job chosen at cycle %0d, after the disable was answered at %0d", what,
                         dispatch_cycle[race_tag] - DISPATCH_LATENCY, race_answer_at));
          agree = 1'b0;
        end
        if (kind == RACE_DISABLE_FETCH) begin
          // A read after a disable answered before the first entry freed has no fetch
          // decision before the disable to come from
          if (requested_at.exists(race_read_addr) && race_answer_at < race_response_at) begin
            fail($sformatf("%s: descriptor read at cycle %0d, after the disable's answer at %0d",
                           what, requested_at[race_read_addr], race_answer_at));
            agree = 1'b0;
          end
          read_q(q, Q_DESC_HEAD, desc_head);
          if (desc_head != RACE_CAP_JOBS + int'(requested_at.exists(race_read_addr))) begin
            fail($sformatf("%s: Q_DESC_HEAD %0d with the last descriptor %0s", what, desc_head,
                           requested_at.exists(race_read_addr) ? "read" : "not read"));
            agree = 1'b0;
          end
          order = requested_at.exists(race_read_addr) ? ORDER_EVENT_FIRST : ORDER_WRITE_FIRST;
        end else begin
          order = ran ? ORDER_EVENT_FIRST : ORDER_WRITE_FIRST;
        end
        race_expect(what, Q_CTRL, CTRL_OFF, agree);
        race_expect(what, Q_STATUS, 32'h0, agree);
      end
    endcase
    if (!agree) order = ORDER_NONE;
  endtask

  // Enable the queue where the write did not, and run one more job through it
  task automatic race_finish(input race_e kind, input string what);
    int q;
    int unsigned head_after;
    logic [31:0] desc_head;
    logic [31:0] ctrl;
    bit agree;
    q = RACE_QUEUE;
    agree = 1'b1;
    answer_all();
    wait_queue_quiet(q, what);
    read_q(q, Q_DESC_HEAD, desc_head);
    if (kind <= RACE_FAILED_LAST_JOB) cpl_error_at.delete(race_fail_addr);
    read_q(q, Q_CTRL, ctrl);
    if (!ctrl[Q_CTRL_ENABLE_BIT]) write_q(q, Q_CTRL, CTRL_ON);
    q_aborting[q] = 1'b0;
    case (kind)
      RACE_FAILED_RESPONSE, RACE_FAILED_HEAD, RACE_FAILED_LAST_JOB: begin
        q_discarded[q] += 2;
        restart_after_failure(q, desc_head);
        q_next_record[q] = desc_head;
        head_after = 2;
      end
      RACE_DESC_ERROR, RACE_DESC_HALT: head_after = 3;
      RACE_DISABLE_FETCH: head_after = RACE_CAP_JOBS + 2;
      default: head_after = 2;
    endcase
    race_expect(what, Q_STATUS, STATUS_ENABLED, agree);
    race_expect(what, Q_DROPPED, 32'd0, agree);
    if (irq[q] !== 1'b0) fail($sformatf("%s: interrupt high after the enable", what));
    post(q, OP_DECODE, 20);
    doorbell(q);
    wait_ok(q, head_after, what);
    wait_idle(what);
    wait_head(q, head_after, what);
    check_accounts(q, what);
    race_expect(what, Q_STATUS, STATUS_ENABLED, agree);
  endtask

  // Run one write at offset cycles from the event, which the testbench holds and
  // lets go at a set cycle. A role of 1 or -1 marks the runs far after and far
  // before, which learn the event's latencies.
  task automatic race_once(input race_e kind, input int offset, input int role,
                           output int measured, output race_order_e order);
    string what;
    longint release_at;
    longint predicted_at;
    longint event_at;
    logic [1:0] resp;
    int errors_before;
    errors_before = errors + u_axil.errors;
    what = $sformatf("%s, offset %0d", race_name(kind), offset);
    race_begin(kind);
    race_prepare(kind, what);
    release_at = cycle + RACE_LEAD;
    race_kind = kind;
    race_write_at = -1;
    race_answer_at = -1;
    race_event_at = -1;
    race_response_at = -1;
    race_armed = 1'b1;
    fork
      race_release(kind, release_at);
      race_write(release_at + race_event_lag[int'(kind)] + offset, race_value(kind), what, resp);
    join

    // Let the event pass before the checks let anything else go
    predicted_at = release_at + race_event_lag[int'(kind)];
    while (race_event_at < 0 && cycle <= predicted_at + RACE_WINDOW) @(posedge clk);
    if (role > 0 && race_event_at >= 0) begin
      race_event_lag[int'(kind)] = int'(race_event_at - release_at);
    end
    event_at = (race_event_at >= 0) ? race_event_at : predicted_at;
    measured = int'(race_write_at - event_at);
    race_check(kind, resp, event_at, role, what, order);
    race_armed = 1'b0;
    race_finish(kind, what);
    race_runs++;
    if (order == ORDER_NONE || errors + u_axil.errors != errors_before) begin
      race_failed_runs++;
      $display("  %s: offset %0d (asked %0d) answered %0s, failed", race_name(kind), measured,
               offset, resp === AXI_RESP_OKAY ? "OKAY" : "SLVERR");
    end
  endtask

  // Sweep one event: far after, far before, then every offset of the window
  task automatic race_sweep(input race_e kind);
    race_order_e order;
    race_order_e window[2*RACE_WINDOW+1];
    bit seen[2*RACE_WINDOW+1];
    int counts[4];
    int measured;
    string line;
    race_order_e last;
    longint start;
    start = cycle;
    foreach (seen[n]) seen[n] = 1'b0;
    foreach (counts[n]) counts[n] = 0;
    race_event_lag[int'(kind)] = 1;

    // Far runs
    race_once(kind, RACE_FAR, 1, measured, order);
    if (order != ORDER_EVENT_FIRST) begin
      fail($sformatf("%s: write %0d cycles after the event not in the after order", race_name(kind),
                     measured));
    end
    race_once(kind, -RACE_FAR, -1, measured, order);
    if (order != ORDER_WRITE_FIRST) begin
      fail($sformatf("%s: write %0d cycles before the event not in the before order",
                     race_name(kind), -measured));
    end

    // Window
    for (int offset = -RACE_WINDOW; offset <= RACE_WINDOW; offset++) begin
      race_once(kind, offset, 0, measured, order);
      if (measured < -RACE_WINDOW || measured > RACE_WINDOW) begin
        fail($sformatf("%s: write asked at offset %0d arrived at %0d", race_name(kind), offset,
                       measured));
      end else begin
        seen[measured+RACE_WINDOW] = 1'b1;
        window[measured+RACE_WINDOW] = order;
      end
    end

    // Every offset once, one order change at most, both orders seen
    line = "";
    last = ORDER_WRITE_FIRST;
    for (int n = 0; n < 2 * RACE_WINDOW + 1; n++) begin
      if (!seen[n]) begin
        fail($sformatf("%s: no write at offset %0d", race_name(kind), n - RACE_WINDOW));
        line = {line, " ."};
        continue;
      end
      counts[window[n]]++;
      line = {line, " ", order_letter(window[n])};
      if (window[n] == ORDER_WRITE_FIRST && last == ORDER_EVENT_FIRST) begin
        fail($sformatf("%s: write first again at offset %0d", race_name(kind), n - RACE_WINDOW));
      end
      if (window[n] == ORDER_WRITE_FIRST || window[n] == ORDER_EVENT_FIRST) last = window[n];
    end
    if (counts[ORDER_WRITE_FIRST] == 0 || counts[ORDER_EVENT_FIRST] == 0) begin
      fail($sformatf("%s: the window shows one order only", race_name(kind)));
    end
    $display("  %s", race_name(kind));
    $display("    offsets %0d..%0d:%s", -RACE_WINDOW, RACE_WINDOW, line);
    $display("    write first %0d, event first %0d, either %0d, mixed %0d (%0d cycles)",
             counts[ORDER_WRITE_FIRST], counts[ORDER_EVENT_FIRST], counts[ORDER_EITHER],
             counts[ORDER_NONE], cycle - start);
  endtask

  task automatic test_ctrl_races();
    longint start;
    $display("test: Q_CTRL writes against queue events (cycle %0d)", cycle);
    start = cycle;
    u_axil.stall_percent = 0;
    u_axil.max_channel_delay = 0;
    race_learn_write_lag();
    for (int kind = RACE_FAILED_RESPONSE; kind <= RACE_DISABLE_DISPATCH; kind++) begin
      race_sweep(race_e'(kind));
    end
    $display("  abort latencies: %0d cycles from the write, %0d from the last response",
             race_abort_lag, race_done_lag);
    $display("  %0d runs, %0d failed, %0d cycles", race_runs, race_failed_runs, cycle - start);
  endtask
