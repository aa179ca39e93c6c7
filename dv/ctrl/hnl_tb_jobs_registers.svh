// Queue register write rules

  // Register groups of a queue
  logic [7:0] rw_offsets[9] = '{
      Q_CTRL,
      Q_DESC_BASE_LO,
      Q_DESC_BASE_HI,
      Q_DESC_SIZE,
      Q_CPL_BASE_LO,
      Q_CPL_BASE_HI,
      Q_CPL_SIZE,
      Q_IRQ_COUNT,
      Q_IRQ_TIMEOUT
  };
  logic [7:0] ring_offsets[6] = '{
      Q_DESC_BASE_LO, Q_DESC_BASE_HI, Q_DESC_SIZE, Q_CPL_BASE_LO, Q_CPL_BASE_HI, Q_CPL_SIZE
  };
  logic [7:0] ro_offsets[6] = '{
      Q_STATUS, Q_DESC_HEAD, Q_CPL_HEAD, Q_DROPPED, Q_ABORT_FIRST, Q_ABORT_COUNT
  };

  localparam logic [31:0] CTRL_ENABLE = 32'(1) << Q_CTRL_ENABLE_BIT;
  localparam logic [31:0] CTRL_HIGH = 32'(1) << Q_CTRL_HIGH_PRIORITY_BIT;
  localparam logic [31:0] CTRL_ABORT = 32'(1) << Q_CTRL_ABORT_BIT;
  localparam logic [31:0] CTRL_IRQ = 32'(1) << Q_CTRL_IRQ_ENABLE_BIT;
  localparam logic [31:0] STATUS_ENABLED = 32'(1) << Q_STATUS_ENABLED_BIT;
  localparam logic [31:0] STATUS_ABORTING = 32'(1) << Q_STATUS_ABORTING_BIT;
  localparam logic [31:0] STATUS_ABORT_DONE = 32'(1) << Q_STATUS_ABORT_DONE_BIT;
  localparam logic [31:0] STATUS_IRQ = 32'(1) << Q_STATUS_IRQ_BIT;

  // Expected value of each writable register, by queue and word
  logic [31:0] reg_model[NUM_QUEUES][18];

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [7:0] offset;
    logic [31:0] value;
    logic [3:0] strb;
    logic [1:0] want;
  } reg_write_t;

  function automatic int word(logic [7:0] offset);
    return int'(offset) / 4;
  endfunction

  // Bits of each register that hold a value
  function automatic logic [31:0] field_mask(logic [7:0] offset);
    case (offset)
      Q_CTRL: return CTRL_ENABLE | CTRL_HIGH | CTRL_IRQ;
      Q_DESC_BASE_LO: return 32'hFFFF_FFC0;
      Q_CPL_BASE_LO: return 32'hFFFF_FFE0;
      Q_DESC_BASE_HI, Q_CPL_BASE_HI: return 32'h0000_00FF;
      Q_DESC_SIZE, Q_CPL_SIZE: return 32'h0000_000F;
      Q_IRQ_COUNT: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] merged(logic [7:0] offset, logic [31:0] old, logic [31:0] value,
                                         logic [3:0] strb);
    logic [31:0] lanes;
    lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return ((old & ~lanes) | (value & lanes)) & field_mask(offset);
  endfunction

  function automatic reg_write_t reg_write(int q, logic [7:0] offset, logic [31:0] value,
                                           logic [3:0] strb = 4'hF,
                                           logic [1:0] want = AXI_RESP_OKAY);
    return '{queue: QUEUE_W'(q), offset: offset, value: value, strb: strb, want: want};
  endfunction

  // Apply a write to the model, in which an abort also clears ENABLE
  function automatic void note_write(reg_write_t w);
    int q;
    q = int'(w.queue);
    if (w.want != AXI_RESP_OKAY) return;
    reg_model[q][word(w.offset)] = merged(w.offset, reg_model[q][word(w.offset)], w.value, w.strb);
    if (w.offset == Q_CTRL && w.strb[0] && w.value[Q_CTRL_ABORT_BIT]) begin
      reg_model[q][word(Q_CTRL)] &= ~CTRL_ENABLE;
    end
  endfunction

  function automatic void note_setup(int q, bit high);
    reg_model[q][word(Q_CTRL)] = CTRL_ENABLE | (high ? CTRL_HIGH : '0);
    reg_model[q][word(Q_DESC_BASE_LO)] = q_desc_base[q][31:0];
    reg_model[q][word(Q_DESC_BASE_HI)] = 32'(q_desc_base[q][AXI_ADDR_W-1:32]);
    reg_model[q][word(Q_DESC_SIZE)] = 32'(q_desc_size[q]);
    reg_model[q][word(Q_CPL_BASE_LO)] = q_cpl_base[q][31:0];
    reg_model[q][word(Q_CPL_BASE_HI)] = 32'(q_cpl_base[q][AXI_ADDR_W-1:32]);
    reg_model[q][word(Q_CPL_SIZE)] = 32'(q_cpl_size[q]);
    reg_model[q][word(Q_IRQ_COUNT)] = '0;
    reg_model[q][word(Q_IRQ_TIMEOUT)] = '0;
  endfunction

  function automatic logic [31:0] model_of(int q, logic [7:0] offset);
    return reg_model[q][word(offset)];
  endfunction

  // Write a register and read it back as the next access
  task automatic poke(input int q, input logic [7:0] offset, input logic [31:0] value,
                      input logic [3:0] strb = 4'hF, input logic [1:0] want = AXI_RESP_OKAY);
    u_axil.write_check(queue_reg(q, offset), value, want, strb);
    note_write(reg_write(q, offset, value, strb, want));
    check_q(q, offset, model_of(q, offset));
  endtask

  // Write Q_CTRL, then read Q_CTRL and Q_STATUS as the next two accesses. The
  // interrupt bit is masked, because the line may follow up to 8 cycles late.
  task automatic write_ctrl(input int q, input logic [31:0] value, input logic [3:0] strb,
                            input logic [1:0] want, input logic [31:0] status,
                            input logic [31:0] status_mask = ~STATUS_IRQ);
    logic [31:0] ctrl_mask;
    u_axil.write_check(queue_reg(q, Q_CTRL), value, want, strb);
    note_write(reg_write(q, Q_CTRL, value, strb, want));
    ctrl_mask = status_mask[Q_STATUS_ABORTING_BIT] ? 32'hFFFF_FFFF : ~CTRL_ABORT;
    check_q(q, Q_CTRL, model_of(q, Q_CTRL) | (status[Q_STATUS_ABORTING_BIT] ? CTRL_ABORT : '0),
            ctrl_mask);
    check_q(q, Q_STATUS, status, status_mask);
  endtask

  task automatic check_registers(input int q);
    foreach (rw_offsets[n]) check_q(q, rw_offsets[n], model_of(q, rw_offsets[n]));
  endtask

  task automatic send_write(input reg_write_t w);
    u_axil.write_check(queue_reg(int'(w.queue), w.offset), w.value, w.want, w.strb);
  endtask

  // Queue up to three writes so that the master sends them back to back. Each
  // waits for the ticket of the one before it, to keep their order.
  task automatic write_series(input reg_write_t writes[$]);
    int unsigned first;
    first = u_axil.write_ticket;
    fork
      send_write(writes[0]);
      begin
        if (writes.size() > 1) begin
          wait (u_axil.write_ticket == first + 1);
          send_write(writes[1]);
        end
      end
      begin
        if (writes.size() > 2) begin
          wait (u_axil.write_ticket == first + 2);
          send_write(writes[2]);
        end
      end
    join
    foreach (writes[n]) note_write(writes[n]);
  endtask

  // Write a register and read it back with the read address sent in the cycle
  // after the write is taken, before its response if the port allows
  task automatic write_then_read(input int q, input logic [7:0] offset, input logic [31:0] value,
                                 input logic [3:0] strb = 4'hF,
                                 input logic [1:0] want = AXI_RESP_OKAY);
    note_write(reg_write(q, offset, value, strb, want));
    fork
      u_axil.write_check(queue_reg(q, offset), value, want, strb);
      begin
        bit address_taken;
        bit data_taken;
        address_taken = 1'b0;
        data_taken = 1'b0;
        do begin
          @(negedge clk);
          if (awvalid && awready) address_taken = 1'b1;
          if (wvalid && wready) data_taken = 1'b1;
        end while (!(address_taken && data_taken));
        check_q(q, offset, model_of(q, offset));
      end
    join
  endtask

  task automatic wait_dispatches(input int q, input int unsigned count, input string what);
    longint start;
    start = cycle;
    while (q_dispatches[q] < count) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail($sformatf("%s: queue %0d dispatched %0d of %0d jobs", what, q, q_dispatches[q], count));
        break;
      end
    end
  endtask

  // Check the end of an abort and close it in the reference. The discard is
  // checked only here, because it may be applied as late as ABORT_DONE.
  task automatic close_abort(input int q, input int unsigned first, input int unsigned discarded,
                             input string what);
    wait_status(q, Q_STATUS_ABORT_DONE_BIT, 1'b1, what);
    wait_head(q, q_ok[q] & 16'hFFFF, what);
    check_q(q, Q_ABORT_FIRST, first & 16'hFFFF);
    check_q(q, Q_ABORT_COUNT, discarded);
    check_q(q, Q_DESC_HEAD, q_tail[q] & 16'hFFFF);
    check_q(q, Q_DROPPED, 32'h0);
    q_discarded[q] += discarded;
    acknowledge(q);
    q_next_record[q] = q_tail[q];
    resync_positions(q);
    q_aborting[q] = 1'b0;
  endtask

  // Every ring register refuses a write and keeps its value
  task automatic refuse_rings(input int q);
    foreach (ring_offsets[n]) begin
      poke(q, ring_offsets[n], ~model_of(q, ring_offsets[n]), 4'hF, AXI_RESP_SLVERR);
    end
    poke(q, Q_DESC_BASE_LO, ~model_of(q, Q_DESC_BASE_LO), 4'h2, AXI_RESP_SLVERR);
  endtask

  // Every field and byte lane of one queue's registers
  task automatic register_fields(input int q);
    logic [31:0] value;
    logic [31:0] ctrl;
    logic [31:0] ro_want[6];

    // Take each lane alone, then none
    foreach (rw_offsets[n]) begin
      if (rw_offsets[n] == Q_CTRL) continue;
      poke(q, rw_offsets[n], 32'hFFFF_FFFF);
      poke(q, rw_offsets[n], $urandom);
      for (int lane = 0; lane < 4; lane++) begin
        poke(q, rw_offsets[n], ~model_of(q, rw_offsets[n]), 4'(1 << lane));
      end
      poke(q, rw_offsets[n], ~model_of(q, rw_offsets[n]), 4'h0);
    end

    // Sweep Q_CTRL the same way, with ABORT kept at 0
    value = 32'hFFFF_FFFF & ~CTRL_ABORT;
    write_ctrl(q, value, 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);
    value = $urandom & ~CTRL_ABORT;
    ctrl = merged(Q_CTRL, model_of(q, Q_CTRL), value, 4'hF);
    write_ctrl(q, value, 4'hF, AXI_RESP_OKAY, ctrl[Q_CTRL_ENABLE_BIT] ? STATUS_ENABLED : '0);
    for (int lane = 0; lane < 5; lane++) begin
      logic [3:0] strb;
      strb = (lane < 4) ? 4'(1 << lane) : 4'h0;
      value = ~model_of(q, Q_CTRL) & ~CTRL_ABORT;
      ctrl = merged(Q_CTRL, model_of(q, Q_CTRL), value, strb);
      write_ctrl(q, value, strb, AXI_RESP_OKAY, ctrl[Q_CTRL_ENABLE_BIT] ? STATUS_ENABLED : '0);
    end

    // Set and clear each field alone
    write_ctrl(q, 32'h0, 4'hF, AXI_RESP_OKAY, 32'h0);
    write_ctrl(q, CTRL_ENABLE, 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);
    write_ctrl(q, CTRL_ENABLE | CTRL_HIGH, 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);
    write_ctrl(q, CTRL_ENABLE | CTRL_HIGH | CTRL_IRQ, 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);
    write_ctrl(q, CTRL_HIGH | CTRL_IRQ, 4'hF, AXI_RESP_OKAY, 32'h0);
    write_ctrl(q, CTRL_IRQ, 4'hF, AXI_RESP_OKAY, 32'h0);
    write_ctrl(q, 32'h0, 4'hF, AXI_RESP_OKAY, 32'h0);

    // An empty lane 0 neither enables nor aborts
    write_ctrl(q, 32'hFFFF_FFFF, 4'hE, AXI_RESP_OKAY, 32'h0);

    // Abort the idle queue, which may finish before the read
    write_ctrl(q, CTRL_ENABLE, 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);
    write_ctrl(q, CTRL_ENABLE | CTRL_ABORT, 4'hF, AXI_RESP_OKAY, 32'h0,
               ~(STATUS_IRQ | STATUS_ABORTING | STATUS_ABORT_DONE));
    read_q(q, Q_STATUS, value);
    if ((value & (STATUS_ABORTING | STATUS_ABORT_DONE)) == 0) begin
      fail($sformatf("queue %0d: abort of an idle queue shows neither ABORTING nor ABORT_DONE", q));
    end
    wait_status(q, Q_STATUS_ABORT_DONE_BIT, 1'b1, "abort of an idle queue");
    check_q(q, Q_CTRL, model_of(q, Q_CTRL));

    // Refuse writes to the read-only registers
    ro_want = '{
        STATUS_ABORT_DONE,
        q_tail[q] & 16'hFFFF,
        q_ok[q] & 16'hFFFF,
        32'h0,
        q_tail[q] & 16'hFFFF,
        32'h0
    };
    foreach (ro_offsets[n]) begin
      check_q(q, ro_offsets[n], ro_want[n]);
      u_axil.write_check(queue_reg(q, ro_offsets[n]), ~ro_want[n], AXI_RESP_SLVERR);
      check_q(q, ro_offsets[n], ro_want[n]);
      u_axil.write_check(queue_reg(q, ro_offsets[n]), ~ro_want[n], AXI_RESP_SLVERR, 4'h1);
      check_q(q, ro_offsets[n], ro_want[n]);
    end
  endtask

  // Ring registers refused while enabled, with a job in flight and in an abort
  task automatic ring_locks(input int q);
    logic [31:0] high;
    int unsigned dispatches;
    int unsigned discarded_index;
    logic [31:0] refused[6];
    high = q[0] ? CTRL_HIGH : '0;
    setup_queue(q, 4, 4, q[0], 1'b0);
    note_setup(q, q[0]);
    check_registers(q);
    check_q(q, Q_STATUS, STATUS_ENABLED, ~STATUS_IRQ);
    refuse_rings(q);

    // Change the interrupt rules and priority while enabled
    poke(q, Q_IRQ_TIMEOUT, $urandom);
    poke(q, Q_IRQ_COUNT, $urandom, 4'h2);
    poke(q, Q_IRQ_TIMEOUT, 32'h0);
    poke(q, Q_IRQ_COUNT, 32'h0);
    write_ctrl(q, CTRL_ENABLE | (high ^ CTRL_HIGH), 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);
    write_ctrl(q, CTRL_ENABLE | high, 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);

    // Clear ENABLE while a job runs
    post(q, OP_DECODE, 2000);
    dispatches = q_dispatches[q] + 1;
    doorbell(q);
    wait_dispatches(q, dispatches, "ring lock");
    write_ctrl(q, high, 4'hF, AXI_RESP_OKAY, 32'h0);
    refuse_rings(q);

    // Post one more for the abort to discard, and hold the record of the running job
    post(q, OP_DECODE, 40);
    doorbell(q);
    discarded_index = (q_tail[q] - 1) & 16'hFFFF;
    cpl_block = 1'b1;
    q_aborting[q] = 1'b1;
    write_ctrl(q, high | CTRL_ABORT, 4'hF, AXI_RESP_OKAY, STATUS_ABORTING);
    refuse_rings(q);

    // Refuse every Q_CTRL write during the abort, empty ones included
    refused = '{CTRL_ENABLE, 32'h0, CTRL_IRQ, high ^ CTRL_HIGH, CTRL_ABORT, CTRL_ENABLE | CTRL_IRQ};
    foreach (refused[n]) write_ctrl(q, refused[n], 4'hF, AXI_RESP_SLVERR, STATUS_ABORTING);
    write_ctrl(q, CTRL_ENABLE, 4'h1, AXI_RESP_SLVERR, STATUS_ABORTING);
    write_ctrl(q, CTRL_ENABLE, 4'h0, AXI_RESP_SLVERR, STATUS_ABORTING);
    cpl_block = 1'b0;
    close_abort(q, discarded_index, 1, "ring lock abort");
    check_q(q, Q_CTRL, high);
    check_q(q, Q_STATUS, STATUS_ABORT_DONE, ~STATUS_IRQ);

    // Take ring writes again once disabled and idle
    foreach (ring_offsets[n]) poke(q, ring_offsets[n], ~model_of(q, ring_offsets[n]));

    // Gate the ABORT_DONE interrupt with IRQ_ENABLE, then clear it by enabling
    write_ctrl(q, high | CTRL_IRQ, 4'hF, AXI_RESP_OKAY, STATUS_ABORT_DONE);
    repeat (9) @(posedge clk);
    check_q(q, Q_STATUS, STATUS_ABORT_DONE | STATUS_IRQ);
    if (irq[q] !== 1'b1) fail($sformatf("queue %0d: interrupt low with ABORT_DONE and IRQ_ENABLE", q));
    write_ctrl(q, CTRL_ENABLE | CTRL_ABORT, 4'hE, AXI_RESP_OKAY, STATUS_ABORT_DONE);
    write_ctrl(q, high, 4'hF, AXI_RESP_OKAY, STATUS_ABORT_DONE);
    repeat (9) @(posedge clk);
    check_q(q, Q_STATUS, STATUS_ABORT_DONE);
    if (irq[q] !== 1'b0) fail($sformatf("queue %0d: interrupt high with IRQ_ENABLE clear", q));
    write_ctrl(q, CTRL_ENABLE | high | CTRL_IRQ, 4'hF, AXI_RESP_OKAY, STATUS_ENABLED);
    repeat (9) @(posedge clk);
    check_q(q, Q_STATUS, STATUS_ENABLED);
    if (irq[q] !== 1'b0) fail($sformatf("queue %0d: interrupt high after enabling", q));
    write_ctrl(q, 32'h0, 4'hF, AXI_RESP_OKAY, 32'h0);
  endtask

  // Accesses at the port's fastest rate, on queue q and its neighbour
  task automatic back_to_back(input int q);
    int other;
    other = (q + 1) % NUM_QUEUES;

    // Read in the cycle after the write is taken
    write_then_read(q, Q_IRQ_TIMEOUT, $urandom);
    write_then_read(q, Q_DESC_BASE_LO, $urandom, 4'h4);
    write_then_read(q, Q_CPL_SIZE, ~model_of(q, Q_CPL_SIZE));
    write_then_read(q, Q_CTRL, CTRL_HIGH | CTRL_IRQ, 4'h1);
    write_then_read(q, Q_CTRL, 32'h0);

    // Write one register twice, so that lanes merge and the later value stands
    write_series('{reg_write(q, Q_IRQ_TIMEOUT, $urandom, 4'h1),
                   reg_write(q, Q_IRQ_TIMEOUT, $urandom, 4'h8)});
    check_q(q, Q_IRQ_TIMEOUT, model_of(q, Q_IRQ_TIMEOUT));
    write_series('{reg_write(q, Q_CPL_BASE_LO, $urandom), reg_write(q, Q_CPL_BASE_LO, $urandom)});
    check_q(q, Q_CPL_BASE_LO, model_of(q, Q_CPL_BASE_LO));

    // Write two queues
    write_series('{reg_write(q, Q_DESC_BASE_LO, $urandom),
                   reg_write(other, Q_DESC_BASE_LO, $urandom)});
    check_q(q, Q_DESC_BASE_LO, model_of(q, Q_DESC_BASE_LO));
    check_q(other, Q_DESC_BASE_LO, model_of(other, Q_DESC_BASE_LO));
    write_series('{reg_write(q, Q_IRQ_COUNT, $urandom, 4'h2),
                   reg_write(other, Q_IRQ_COUNT, $urandom, 4'h1)});
    check_q(q, Q_IRQ_COUNT, model_of(q, Q_IRQ_COUNT));
    check_q(other, Q_IRQ_COUNT, model_of(other, Q_IRQ_COUNT));

    // Lock the rings with ENABLE at once, on its own queue only
    write_series('{reg_write(q, Q_CTRL, CTRL_ENABLE),
                   reg_write(q, Q_DESC_SIZE, ~model_of(q, Q_DESC_SIZE), 4'hF, AXI_RESP_SLVERR),
                   reg_write(other, Q_DESC_SIZE, ~model_of(other, Q_DESC_SIZE))});
    check_q(q, Q_CTRL, model_of(q, Q_CTRL));
    check_q(q, Q_STATUS, STATUS_ENABLED, ~STATUS_IRQ);
    check_q(q, Q_DESC_SIZE, model_of(q, Q_DESC_SIZE));
    check_q(other, Q_DESC_SIZE, model_of(other, Q_DESC_SIZE));
    write_series('{reg_write(q, Q_CTRL, 32'h0), reg_write(q, Q_CPL_BASE_HI, $urandom)});
    check_q(q, Q_CTRL, model_of(q, Q_CTRL));
    check_q(q, Q_STATUS, 32'h0, ~STATUS_IRQ);
    check_q(q, Q_CPL_BASE_HI, model_of(q, Q_CPL_BASE_HI));
    write_series('{reg_write(q, Q_CTRL, CTRL_HIGH), reg_write(other, Q_CTRL, CTRL_IRQ)});
    check_q(q, Q_CTRL, model_of(q, Q_CTRL));
    check_q(other, Q_CTRL, model_of(other, Q_CTRL));
  endtask

  task automatic test_register_writes();
    int unsigned saved_stall;
    int unsigned saved_delay;
    int unsigned dispatches[NUM_QUEUES];
    int unsigned records[NUM_QUEUES];
    longint start;
    $display("test: queue register writes (cycle %0d)", cycle);
    start = cycle;
    saved_stall = u_axil.stall_percent;
    saved_delay = u_axil.max_channel_delay;
    u_axil.stall_percent = 0;
    wait_idle("register writes");
    repeat (20) @(posedge clk);
    u_axil.write_check(REG_CTRL, 32'h1);

    // Start every queue disabled from known values
    for (int q = 0; q < NUM_QUEUES; q++) begin
      reg_model[q][word(Q_CTRL)] = '0;
      write_ctrl(q, 32'h0, 4'hF, AXI_RESP_OKAY, 32'h0);
      foreach (rw_offsets[n]) begin
        if (rw_offsets[n] != Q_CTRL) poke(q, rw_offsets[n], $urandom);
      end
    end

    $display("  fields, byte lanes and read-only registers (cycle %0d)", cycle);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      register_fields(q);
      for (int other = 0; other < NUM_QUEUES; other++) check_registers(other);
    end

    $display("  ring registers while enabled, in flight and aborting (cycle %0d)", cycle);
    for (int q = 0; q < NUM_QUEUES; q++) ring_locks(q);

    $display("  back-to-back accesses (cycle %0d)", cycle);
    u_axil.max_channel_delay = 0;
    for (int q = 0; q < NUM_QUEUES; q++) back_to_back(q);
    for (int q = 0; q < NUM_QUEUES; q++) check_registers(q);

    // Follow an abort at once with refused writes, on every queue
    $display("  writes right behind an abort (cycle %0d)", cycle);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 4, 4, q[0], 1'b0);
      note_setup(q, q[0]);
      post(q, OP_DECODE, 2000);
      dispatches[q] = q_dispatches[q] + 1;
      doorbell(q);
    end
    for (int q = 0; q < NUM_QUEUES; q++) wait_dispatches(q, dispatches[q], "abort series");
    cpl_block = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_aborting[q] = 1'b1;
      write_series('{reg_write(q, Q_CTRL, model_of(q, Q_CTRL) | CTRL_ABORT),
                     reg_write(q, Q_CTRL, CTRL_ENABLE, 4'hF, AXI_RESP_SLVERR),
                     reg_write(q, Q_DESC_SIZE, ~model_of(q, Q_DESC_SIZE), 4'hF, AXI_RESP_SLVERR)});
      check_q(q, Q_CTRL, model_of(q, Q_CTRL) | CTRL_ABORT);
      check_q(q, Q_STATUS, STATUS_ABORTING, ~STATUS_IRQ);
      check_q(q, Q_DESC_SIZE, model_of(q, Q_DESC_SIZE));
    end
    cpl_block = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) close_abort(q, q_tail[q], 0, "abort series");
    u_axil.max_channel_delay = saved_delay;

    // Configure every queue again and run jobs on it
    $display("  jobs after the register writes (cycle %0d)", cycle);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 4, 4, q[0], 1'b0);
      note_setup(q, q[0]);
      check_q(q, Q_STATUS, STATUS_ENABLED, ~STATUS_IRQ);
      records[q] = q_ok[q] + 2;
      post(q, OP_DECODE, 60);
      post(q, OP_ENCODE, 60);
      doorbell(q);
    end
    for (int q = 0; q < NUM_QUEUES; q++) wait_ok(q, records[q], "after register writes");
    wait_idle("after register writes");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      wait_head(q, q_ok[q] & 16'hFFFF, "after register writes");
      check_q(q, Q_DESC_HEAD, q_tail[q] & 16'hFFFF);
      check_q(q, Q_DROPPED, 32'h0);
      acknowledge(q);
      check_registers(q);
    end
    u_axil.stall_percent = saved_stall;
    $display("  register writes took %0d cycles", cycle - start);
  endtask
