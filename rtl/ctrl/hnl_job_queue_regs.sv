// Queue registers and interrupts

module hnl_job_queue_regs
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register bus
    input  logic         i_req_valid,
    input  hnl_reg_req_t i_req,
    output hnl_reg_rsp_t o_rsp,

    // Queue events and state
    input  hnl_queue_event_t [NUM_QUEUES-1:0] i_event,
    input  logic             [NUM_QUEUES-1:0] i_idle,
    output hnl_queue_view_t  [NUM_QUEUES-1:0] o_view,
    output logic             [NUM_QUEUES-1:0] o_flags_clear,
    output logic             [NUM_QUEUES-1:0] o_irq
);

  // Base bits below the entry size read 0
  localparam int DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int CPL_ALIGN_W = $clog2(CPL_BYTES);

  logic             [NUM_QUEUES-1:0]                  enable_r;
  logic             [NUM_QUEUES-1:0]                  high_r;
  logic             [NUM_QUEUES-1:0]                  irq_enable_r;
  logic             [NUM_QUEUES-1:0]                  aborting_r;
  logic             [NUM_QUEUES-1:0]                  abort_done_r;
  logic             [NUM_QUEUES-1:0]                  halted_r;
  hnl_queue_cause_e [NUM_QUEUES-1:0]                  cause_r;
  logic             [NUM_QUEUES-1:0]                  desc_stop_r;
  logic             [NUM_QUEUES-1:0]                  bounds_pending_r;
  logic             [NUM_QUEUES-1:0][ AXI_ADDR_W-1:0] desc_base_r;
  logic             [NUM_QUEUES-1:0][RING_SIZE_W-1:0] desc_size_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] desc_tail_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] desc_head_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] fetch_ptr_r;
  logic             [NUM_QUEUES-1:0][ AXI_ADDR_W-1:0] cpl_base_r;
  logic             [NUM_QUEUES-1:0][RING_SIZE_W-1:0] cpl_size_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] cpl_tail_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] cpl_head_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] alloc_r;
  logic             [NUM_QUEUES-1:0]                  fail_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] fail_pos_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] desc_error_pos_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] desc_mask_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] cpl_mask_r;
  logic             [NUM_QUEUES-1:0][ AXI_ADDR_W-1:0] cpl_next_addr_r;
  logic             [NUM_QUEUES-1:0][IRQ_COUNT_W-1:0] irq_count_r;
  logic             [NUM_QUEUES-1:0][IRQ_TIMER_W-1:0] irq_timeout_r;
  logic             [NUM_QUEUES-1:0][IRQ_TIMER_W-1:0] irq_timer_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] abort_first_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] abort_count_r;
  logic             [NUM_QUEUES-1:0]                  irq_r;
  logic             [NUM_QUEUES-1:0]                  ack_seen_r;
  logic             [NUM_QUEUES-1:0]                  tail_pending_r;
  logic             [NUM_QUEUES-1:0]                  ack_pending_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] tail_value_r;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] ack_value_r;
  hnl_reg_rsp_t                                       rsp_r;

  // Writable registers in their read layout
  logic             [NUM_QUEUES-1:0][           31:0] ctrl_word;
  logic             [NUM_QUEUES-1:0][           31:0] desc_base_lo_word;
  logic             [NUM_QUEUES-1:0][           31:0] desc_base_hi_word;
  logic             [NUM_QUEUES-1:0][           31:0] desc_size_word;
  logic             [NUM_QUEUES-1:0][           31:0] cpl_base_lo_word;
  logic             [NUM_QUEUES-1:0][           31:0] cpl_base_hi_word;
  logic             [NUM_QUEUES-1:0][           31:0] cpl_size_word;
  logic             [NUM_QUEUES-1:0][           31:0] irq_count_word;
  logic             [NUM_QUEUES-1:0][           31:0] irq_timeout_word;

  logic             [   QUEUE_W-1:0]                  bus_queue;
  logic             [           7:0]                  bus_offset;
  logic             [          31:0]                  read_value;
  logic                                               read_error;
  logic                                               read_only;
  logic                                               bus_write;
  hnl_queue_write_t [NUM_QUEUES-1:0]                  write_hit_nxt;
  hnl_queue_write_t [NUM_QUEUES-1:0]                  write_hit_r;
  logic             [          31:0]                  write_data_r;
  logic             [           3:0]                  write_strb_r;
  logic             [NUM_QUEUES-1:0]                  ctrl_refused;
  logic             [NUM_QUEUES-1:0]                  write_refused;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] unacked;
  logic             [NUM_QUEUES-1:0]                  irq_raw;
  logic             [NUM_QUEUES-1:0]                  tail_too_far;
  logic             [NUM_QUEUES-1:0]                  ack_too_far;
  logic             [NUM_QUEUES-1:0]                  enable_locked;
  logic             [NUM_QUEUES-1:0]                  config_locked;
  logic             [NUM_QUEUES-1:0]                  settled;
  logic             [NUM_QUEUES-1:0][ RING_IDX_W-1:0] dropped;

  assign bus_queue  = i_req.addr[9:8];
  assign bus_offset = i_req.addr[7:0];
  assign bus_write  = i_req_valid && i_req.write;

  function automatic logic [RING_ROOM_W-1:0] ring_entries(logic [RING_SIZE_W-1:0] size);
    return RING_ROOM_W'(1) << size;
  endfunction

  function automatic logic [RING_IDX_W-1:0] ring_mask(logic [RING_SIZE_W-1:0] size);
    return RING_IDX_W'(ring_entries(size) - 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------

  // Assemble each writable register once, for both the read mux and the
  // staged write merge
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ctrl_word[q] = '0;
      ctrl_word[q][Q_CTRL_ENABLE_BIT] = enable_r[q];
      ctrl_word[q][Q_CTRL_HIGH_PRIORITY_BIT] = high_r[q];
      ctrl_word[q][Q_CTRL_ABORT_BIT] = aborting_r[q];
      ctrl_word[q][Q_CTRL_IRQ_ENABLE_BIT] = irq_enable_r[q];
      desc_base_lo_word[q] = desc_base_r[q][31:0];
      desc_base_hi_word[q] = 32'(desc_base_r[q][AXI_ADDR_W-1:32]);
      desc_size_word[q] = 32'(desc_size_r[q]);
      cpl_base_lo_word[q] = cpl_base_r[q][31:0];
      cpl_base_hi_word[q] = 32'(cpl_base_r[q][AXI_ADDR_W-1:32]);
      cpl_size_word[q] = 32'(cpl_size_r[q]);
      irq_count_word[q] = 32'(irq_count_r[q]);
      irq_timeout_word[q] = 32'(irq_timeout_r[q]);
    end
  end

  // ---------------------------------------------------------------------------
  // Register reads and read-only registers
  // ---------------------------------------------------------------------------

  always_comb begin
    read_value = '0;
    read_error = 1'b0;
    read_only  = 1'b0;
    case (bus_offset)
      Q_CTRL: read_value = ctrl_word[bus_queue];
      Q_STATUS: begin
        read_value[Q_STATUS_ENABLED_BIT] = enable_r[bus_queue];
        read_value[Q_STATUS_HALTED_BIT] = halted_r[bus_queue];
        read_value[Q_STATUS_ABORTING_BIT] = aborting_r[bus_queue];
        read_value[Q_STATUS_ABORT_DONE_BIT] = abort_done_r[bus_queue];
        read_value[Q_STATUS_IRQ_BIT] = irq_r[bus_queue];
        read_value[Q_STATUS_CAUSE_LSB+:4] = cause_r[bus_queue];
        read_only = 1'b1;
      end
      Q_DESC_BASE_LO: read_value = desc_base_lo_word[bus_queue];
      Q_DESC_BASE_HI: read_value = desc_base_hi_word[bus_queue];
      Q_DESC_SIZE: read_value = desc_size_word[bus_queue];
      Q_DESC_TAIL: read_value[RING_IDX_W-1:0] = desc_tail_r[bus_queue];
      Q_DESC_HEAD: begin
        read_value[RING_IDX_W-1:0] = desc_head_r[bus_queue];
        read_only = 1'b1;
      end
      Q_CPL_BASE_LO: read_value = cpl_base_lo_word[bus_queue];
      Q_CPL_BASE_HI: read_value = cpl_base_hi_word[bus_queue];
      Q_CPL_SIZE: read_value = cpl_size_word[bus_queue];
      Q_CPL_HEAD: begin
        read_value[RING_IDX_W-1:0] = cpl_head_r[bus_queue];
        read_only = 1'b1;
      end
      Q_CPL_TAIL: read_value[RING_IDX_W-1:0] = cpl_tail_r[bus_queue];
      Q_IRQ_COUNT: read_value = irq_count_word[bus_queue];
      Q_IRQ_TIMEOUT: read_value = irq_timeout_word[bus_queue];
      Q_DROPPED: begin
        read_value[RING_IDX_W-1:0] = dropped[bus_queue];
        read_only = 1'b1;
      end
      Q_ABORT_FIRST: begin
        read_value[RING_IDX_W-1:0] = abort_first_r[bus_queue];
        read_only = 1'b1;
      end
      Q_ABORT_COUNT: begin
        read_value[RING_IDX_W-1:0] = abort_count_r[bus_queue];
        read_only = 1'b1;
      end
      default: begin
        read_error = 1'b1;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else if (i_req_valid) begin
      rsp_r.rdata <= i_req.write ? '0 : read_value;
      rsp_r.error <= read_error || (i_req.write && read_only);
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------

  // Stage writes for a cycle, which keeps the address decode and the read
  // multiplexer off the queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_hit_r  <= '0;
      write_data_r <= '0;
      write_strb_r <= '0;
    end else begin
      write_hit_r <= write_hit_nxt;
      if (bus_write) begin
        write_data_r <= i_req.wdata;
        write_strb_r <= i_req.wstrb;
      end
    end
  end

  // Answer refused writes and tail checks a cycle after the request
  always_comb begin
    o_rsp = rsp_r;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (write_refused[q] || (tail_pending_r[q] && tail_too_far[q])
          || (ack_pending_r[q] && ack_too_far[q])) begin
        o_rsp.error = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic write_here;
    logic [31:0] write_value;
    logic [31:0] merged;
    logic config_hit;
    logic ctrl_write;
    logic config_write;
    logic tail_write;
    logic ack_write;
    logic [RING_IDX_W-1:0] new_tail;
    logic [RING_IDX_W-1:0] new_ack;
    logic enable_rise;
    logic abort_finish;
    logic fail_lower;

    // Decode writes to this queue
    assign write_here = bus_write && (bus_queue == QUEUE_W'(q));
    assign write_hit_nxt[q] = '{
            ctrl: write_here && (bus_offset == Q_CTRL),
            desc_base_lo: write_here && (bus_offset == Q_DESC_BASE_LO),
            desc_base_hi: write_here && (bus_offset == Q_DESC_BASE_HI),
            desc_size: write_here && (bus_offset == Q_DESC_SIZE),
            cpl_base_lo: write_here && (bus_offset == Q_CPL_BASE_LO),
            cpl_base_hi: write_here && (bus_offset == Q_CPL_BASE_HI),
            cpl_size: write_here && (bus_offset == Q_CPL_SIZE),
            irq_count: write_here && (bus_offset == Q_IRQ_COUNT),
            irq_timeout: write_here && (bus_offset == Q_IRQ_TIMEOUT)
        };

    // Merge a staged write into the present value of its own register, picked
    // by the one-hot write flags
    assign write_value = ({32{write_hit_r[q].ctrl}} & ctrl_word[q])
        | ({32{write_hit_r[q].desc_base_lo}} & desc_base_lo_word[q])
        | ({32{write_hit_r[q].desc_base_hi}} & desc_base_hi_word[q])
        | ({32{write_hit_r[q].desc_size}} & desc_size_word[q])
        | ({32{write_hit_r[q].cpl_base_lo}} & cpl_base_lo_word[q])
        | ({32{write_hit_r[q].cpl_base_hi}} & cpl_base_hi_word[q])
        | ({32{write_hit_r[q].cpl_size}} & cpl_size_word[q])
        | ({32{write_hit_r[q].irq_count}} & irq_count_word[q])
        | ({32{write_hit_r[q].irq_timeout}} & irq_timeout_word[q]);

    assign merged = apply_strobes(write_value, write_data_r, write_strb_r);

    // Refuse every Q_CTRL write while the queue aborts, and one with ENABLE set
    // while a queue stopped by an error has a job in flight
    assign ctrl_refused[q] = aborting_r[q] || (enable_locked[q]
        && merged[Q_CTRL_ENABLE_BIT] && !merged[Q_CTRL_ABORT_BIT]);

    // Refuse base and size writes while the queue runs
    assign config_hit = write_hit_r[q].desc_base_lo || write_hit_r[q].desc_base_hi
        || write_hit_r[q].desc_size || write_hit_r[q].cpl_base_lo || write_hit_r[q].cpl_base_hi
        || write_hit_r[q].cpl_size;
    assign write_refused[q] = (write_hit_r[q].ctrl && ctrl_refused[q])
        || (config_hit && config_locked[q]);

    // Each register's write enable holds only its own checks, so the tail
    // arithmetic stays off the enables of the others
    assign ctrl_write = write_hit_r[q].ctrl && !ctrl_refused[q];
    assign config_write = config_hit && !config_locked[q];
    assign tail_write = tail_pending_r[q] && !tail_too_far[q];
    assign ack_write = ack_pending_r[q] && !ack_too_far[q];
    assign enable_rise = ctrl_write && !merged[Q_CTRL_ABORT_BIT] && merged[Q_CTRL_ENABLE_BIT]
        && !enable_r[q];
    assign abort_finish = aborting_r[q] && settled[q];

    // A queue stopped by an error can be enabled again only once it has halted
    // with no job in flight. Waiting for the halt, not only for the jobs, keeps
    // a re-enable from clearing the error before the head has reached it.
    assign enable_locked[q] = (halted_r[q] || fail_r[q] || desc_stop_r[q])
        && !(halted_r[q] && settled[q]);
    assign config_locked[q] = enable_r[q] || !i_idle[q] || aborting_r[q];
    assign unacked[q] = cpl_head_r[q] - cpl_tail_r[q];

    // No job in flight: none holds an entry, and the head has passed every
    // position or waits at a failed one
    assign settled[q] = i_idle[q]
        && ((cpl_head_r[q] == alloc_r[q]) || (fail_r[q] && cpl_head_r[q] == fail_pos_r[q]));
    assign dropped[q] = fail_r[q] ? alloc_r[q] - fail_pos_r[q] : '0;

    // Keep the lowest failed position
    assign fail_lower = i_event[q].cpl_fail && (!fail_r[q] || pos_before(
        i_event[q].cpl_fail_pos[POS_CMP_W-1:0], fail_pos_r[q][POS_CMP_W-1:0]
    ));

    // Merge tail writes into each queue's own registers, off the read mux
    always_comb begin
      for (int b = 0; b < RING_IDX_W / 8; b++) begin
        new_tail[8*b+:8] = i_req.wstrb[b] ? i_req.wdata[8*b+:8] : desc_tail_r[q][8*b+:8];
        new_ack[8*b+:8]  = i_req.wstrb[b] ? i_req.wdata[8*b+:8] : cpl_tail_r[q][8*b+:8];
      end
    end

    // Check them a cycle later
    assign tail_too_far[q] = RING_ROOM_W'(RING_IDX_W'(tail_value_r[q] - desc_head_r[q])) > ring_entries(
        desc_size_r[q]
    );
    assign ack_too_far[q] = (ack_value_r[q] - cpl_tail_r[q]) > unacked[q];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enable_r[q] <= 1'b0;
        high_r[q] <= 1'b0;
        irq_enable_r[q] <= 1'b0;
        aborting_r[q] <= 1'b0;
        abort_done_r[q] <= 1'b0;
        halted_r[q] <= 1'b0;
        cause_r[q] <= Q_CAUSE_NONE;
        desc_stop_r[q] <= 1'b0;
        bounds_pending_r[q] <= 1'b0;
        desc_base_r[q] <= '0;
        desc_size_r[q] <= '0;
        desc_tail_r[q] <= '0;
        desc_head_r[q] <= '0;
        fetch_ptr_r[q] <= '0;
        cpl_base_r[q] <= '0;
        cpl_size_r[q] <= '0;
        cpl_tail_r[q] <= '0;
        cpl_head_r[q] <= '0;
        alloc_r[q] <= '0;
        fail_r[q] <= 1'b0;
        fail_pos_r[q] <= '0;
        desc_error_pos_r[q] <= '0;
        desc_mask_r[q] <= '0;
        cpl_mask_r[q] <= '0;
        cpl_next_addr_r[q] <= '0;
        irq_count_r[q] <= '0;
        irq_timeout_r[q] <= '0;
        irq_timer_r[q] <= '0;
        abort_first_r[q] <= '0;
        abort_count_r[q] <= '0;
        irq_r[q] <= 1'b0;
        ack_seen_r[q] <= 1'b0;
        tail_pending_r[q] <= 1'b0;
        ack_pending_r[q] <= 1'b0;
        tail_value_r[q] <= '0;
        ack_value_r[q] <= '0;
      end else begin
        // Software writes
        if (ctrl_write) begin
          high_r[q] <= merged[Q_CTRL_HIGH_PRIORITY_BIT];
          irq_enable_r[q] <= merged[Q_CTRL_IRQ_ENABLE_BIT];
          if (merged[Q_CTRL_ABORT_BIT]) begin
            aborting_r[q] <= 1'b1;
            abort_done_r[q] <= 1'b0;
            enable_r[q] <= 1'b0;
          end else begin
            enable_r[q] <= merged[Q_CTRL_ENABLE_BIT];
          end
        end
        if (config_write && write_hit_r[q].desc_base_lo) begin
          desc_base_r[q][31:0] <= {merged[31:DESC_ALIGN_W], DESC_ALIGN_W'(0)};
        end
        if (config_write && write_hit_r[q].desc_base_hi) begin
          desc_base_r[q][AXI_ADDR_W-1:32] <= merged[BASE_HI_W-1:0];
        end
        if (config_write && write_hit_r[q].desc_size) begin
          desc_size_r[q] <= merged[RING_SIZE_W-1:0];
          desc_mask_r[q] <= ring_mask(merged[RING_SIZE_W-1:0]);
        end
        if (config_write && write_hit_r[q].cpl_base_lo) begin
          cpl_base_r[q][31:0] <= {merged[31:CPL_ALIGN_W], CPL_ALIGN_W'(0)};
        end
        if (config_write && write_hit_r[q].cpl_base_hi) begin
          cpl_base_r[q][AXI_ADDR_W-1:32] <= merged[BASE_HI_W-1:0];
        end
        if (config_write && write_hit_r[q].cpl_size) begin
          cpl_size_r[q] <= merged[RING_SIZE_W-1:0];
          cpl_mask_r[q] <= ring_mask(merged[RING_SIZE_W-1:0]);
        end
        if (write_hit_r[q].irq_count) begin
          irq_count_r[q] <= merged[IRQ_COUNT_W-1:0];
        end
        if (write_hit_r[q].irq_timeout) begin
          irq_timeout_r[q] <= merged[IRQ_TIMER_W-1:0];
        end
        tail_pending_r[q] <= write_here && (bus_offset == Q_DESC_TAIL);
        ack_pending_r[q]  <= write_here && (bus_offset == Q_CPL_TAIL);
        if (write_here && bus_offset == Q_DESC_TAIL) begin
          tail_value_r[q] <= new_tail;
        end
        if (write_here && bus_offset == Q_CPL_TAIL) begin
          ack_value_r[q] <= new_ack;
        end
        if (tail_write) begin
          desc_tail_r[q] <= tail_value_r[q];
        end
        if (ack_write) begin
          cpl_tail_r[q] <= ack_value_r[q];
        end

        // Clear the error state on enabling
        if (enable_rise) begin
          halted_r[q] <= 1'b0;
          cause_r[q] <= Q_CAUSE_NONE;
          abort_done_r[q] <= 1'b0;
        end

        // Restart the ring pointers of an idle queue. With jobs still in
        // flight the queue was only disabled, and its pointers stay valid.
        if (enable_rise && i_idle[q]) begin
          desc_stop_r[q] <= 1'b0;
          fetch_ptr_r[q] <= desc_head_r[q];
          bounds_pending_r[q] <= 1'b1;
        end

        // Go on at the failed position, which the head has reached
        if (enable_rise && fail_r[q]) begin
          fail_r[q] <= 1'b0;
        end

        // Ring progress
        if (i_event[q].fetch_issue) begin
          fetch_ptr_r[q] <= fetch_ptr_r[q] + 1'b1;
        end
        if (i_event[q].desc_consumed) begin
          desc_head_r[q] <= desc_head_r[q] + 1'b1;
        end
        if (i_event[q].desc_error) begin
          desc_stop_r[q] <= 1'b1;
          desc_error_pos_r[q] <= i_event[q].desc_pos;
        end
        if (i_event[q].head_step) begin
          cpl_head_r[q] <= cpl_head_r[q] + 1'b1;
        end
        if (i_event[q].bounds_done) begin
          bounds_pending_r[q] <= 1'b0;
        end

        // Record positions
        if (enable_rise && fail_r[q]) begin
          alloc_r[q] <= cpl_head_r[q];
        end else if (i_event[q].cpl_take) begin
          alloc_r[q] <= alloc_r[q] + 1'b1;
        end
        if (fail_lower) begin
          fail_r[q] <= 1'b1;
          fail_pos_r[q] <= i_event[q].cpl_fail_pos;
        end

        // Address of the next position
        cpl_next_addr_r[q] <= cpl_base_r[q]
            + (AXI_ADDR_W'(alloc_r[q] & cpl_mask_r[q]) << CPL_ADDR_LSB);

        // Halt once the head has passed a descriptor error record or reached a failed one
        if (!halted_r[q]) begin
          if (fail_r[q] && cpl_head_r[q] == fail_pos_r[q]) begin
            halted_r[q] <= 1'b1;
            enable_r[q] <= 1'b0;
            cause_r[q]  <= Q_CAUSE_CPL_WRITE_ERROR;
          end else if (desc_stop_r[q] && i_event[q].head_step
                       && cpl_head_r[q] == desc_error_pos_r[q]) begin
            halted_r[q] <= 1'b1;
            enable_r[q] <= 1'b0;
            cause_r[q]  <= Q_CAUSE_DESC_ERROR;
          end
        end

        // Finish an abort once every record is written or dropped
        if (abort_finish) begin
          aborting_r[q] <= 1'b0;
          abort_done_r[q] <= 1'b1;
          enable_r[q] <= 1'b0;
          desc_stop_r[q] <= 1'b0;
          abort_first_r[q] <= desc_head_r[q];
          abort_count_r[q] <= desc_tail_r[q] - desc_head_r[q];
          desc_head_r[q] <= desc_tail_r[q];
          fetch_ptr_r[q] <= desc_tail_r[q];
        end

        // Age of the oldest unacknowledged record
        // Restart the age a cycle after an acknowledgement, which keeps the
        // tail check off the timer
        ack_seen_r[q] <= ack_write;
        if (unacked[q] == '0 || ack_seen_r[q]) begin
          irq_timer_r[q] <= '0;
        end else if (irq_timer_r[q] != '1) begin
          irq_timer_r[q] <= irq_timer_r[q] + 1'b1;
        end

        irq_r[q] <= irq_enable_r[q] && irq_raw[q];
      end
    end

    // Interrupt causes
    always_comb begin
      logic count_hit;
      logic timeout_hit;
      count_hit = (irq_count_r[q] != '0) && (unacked[q] >= irq_count_r[q]);
      timeout_hit = (irq_timeout_r[q] != '0) && (unacked[q] != '0)
          && (irq_timer_r[q] >= irq_timeout_r[q]);
      irq_raw[q] = count_hit || timeout_hit || halted_r[q] || abort_done_r[q];
    end

    always_comb begin
      o_view[q].enabled = enable_r[q];
      o_view[q].high_priority = high_r[q];
      o_view[q].aborting = aborting_r[q];
      o_view[q].halted = halted_r[q];
      o_view[q].failed = fail_r[q];
      o_view[q].desc_stop = desc_stop_r[q];
      o_view[q].bounds_pending = bounds_pending_r[q];
      o_view[q].desc_base = desc_base_r[q];
      o_view[q].desc_mask = desc_mask_r[q];
      o_view[q].desc_tail = desc_tail_r[q];
      o_view[q].fetch_ptr = fetch_ptr_r[q];
      o_view[q].cpl_base = cpl_base_r[q];
      o_view[q].cpl_size = cpl_size_r[q];
      o_view[q].cpl_mask = cpl_mask_r[q];
      o_view[q].cpl_tail = cpl_tail_r[q];
      o_view[q].cpl_head = cpl_head_r[q];
      o_view[q].cpl_alloc = alloc_r[q];
      o_view[q].fail_pos = fail_pos_r[q];
      o_view[q].cpl_next_addr = cpl_next_addr_r[q];
    end

    // A queue that goes on after a failed write starts with no written flags
    assign o_flags_clear[q] = enable_rise && fail_r[q];
  end

  assign o_irq = irq_r;

  // Assertions
`ifndef SYNTHESIS
  logic unused_addr;
  assign unused_addr = ^{i_req.addr[15:10]};

  a_tail_check_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tail_pending_r != '0 || ack_pending_r != '0) |-> !i_req_valid)
  else $error("%m: register access while a tail write is being checked");

  a_write_check_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_hit_r != '0 |-> !i_req_valid)
  else $error("%m: register access while a write is being checked");

  a_one_write_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {write_hit_r, tail_pending_r, ack_pending_r}
  ))
  else $error("%m: more than one register write staged");

  a_staged_write_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_hit_r != '0 |-> !rsp_r.error)
  else $error("%m: a write staged for a register that refuses it outright");

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    a_fetch_within_posts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event[q].fetch_issue |-> fetch_ptr_r[q] != desc_tail_r[q])
    else $error("%m: queue %0d fetched past its tail", q);

    a_head_behind_fetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event[q].desc_consumed |-> desc_head_r[q] != fetch_ptr_r[q])
    else $error("%m: queue %0d consumed a descriptor it did not fetch", q);

    a_head_behind_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event[q].head_step |-> cpl_head_r[q] != alloc_r[q])
    else $error("%m: queue %0d head passed a position no job took", q);

    a_head_stops_at_failure :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event[q].head_step && fail_r[q] |-> cpl_head_r[q] != fail_pos_r[q])
    else $error("%m: queue %0d head passed a failed record", q);

    a_head_steps_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event[q].head_step |=> cpl_head_r[q] == $past(
        cpl_head_r[q]
    ) + 1'b1)
    else $error("%m: queue %0d head did not move over its written record", q);

    a_ring_never_overfull :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        RING_ROOM_W'(RING_IDX_W'(alloc_r[q] - cpl_tail_r[q])) <= ring_entries(
        cpl_size_r[q]
    ))
    else $error("%m: queue %0d completion ring holds more than its size", q);

    a_alloc_within_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        RING_ROOM_W'(RING_IDX_W'(alloc_r[q] - cpl_head_r[q])) <= RING_ROOM_W'(CPL_FLAGS))
    else $error("%m: queue %0d took a position beyond its written flags", q);

    a_failure_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fail_r[q] |-> RING_ROOM_W'(RING_IDX_W'(fail_pos_r[q] - cpl_head_r[q]))
                      < RING_ROOM_W'(RING_IDX_W'(alloc_r[q] - cpl_head_r[q])))
    else $error("%m: queue %0d failed position lies outside its fetched positions", q);

    a_stopped_queue_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (halted_r[q] || aborting_r[q] || abort_done_r[q]) |-> !enable_r[q])
    else $error("%m: queue %0d enabled while halted or aborted", q);

    a_enable_only_when_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_queue[q].ctrl_write && g_queue[q].merged[Q_CTRL_ENABLE_BIT]
        && !g_queue[q].merged[Q_CTRL_ABORT_BIT]
        && (halted_r[q] || fail_r[q] || desc_stop_r[q]) |-> halted_r[q] && settled[q])
    else $error("%m: queue %0d enabled again before it halted with no job in flight", q);

    a_no_fetch_while_stopped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event[q].fetch_issue |-> enable_r[q] && !aborting_r[q] && !halted_r[q]
                                   && !desc_stop_r[q] && !fail_r[q])
    else $error("%m: queue %0d fetched while stopped", q);
  end
`endif

endmodule
