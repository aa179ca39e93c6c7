// Job manager

module hnl_job_mgr
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
#(
    parameter  int NUM_CORES_P = NUM_CORES,
    localparam int CORE_SLOTS  = NUM_CORES_P * NUM_SLOTS,
    localparam int CHANNEL_W   = $clog2(NUM_STREAM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register bus and global enable
    input  logic         i_req_valid,
    input  hnl_reg_req_t i_req,
    output hnl_reg_rsp_t o_rsp,
    input  logic         i_enable,

    // Descriptor reads (RD_CLIENT_DESC)
    output logic           o_desc_req_valid,
    output hnl_dma_req_t   o_desc_req,
    input  logic           i_desc_req_ready,
    input  logic           i_desc_rdata_valid,
    input  hnl_dma_rdata_t i_desc_rdata,
    output logic           o_desc_rdata_ready,

    // Completion writes (WR_CLIENT_CPL)
    output logic           o_cpl_wreq_valid,
    output hnl_dma_wreq_t  o_cpl_wreq,
    input  logic           i_cpl_wreq_ready,
    output logic           o_cpl_wdata_valid,
    output hnl_dma_wdata_t o_cpl_wdata,
    input  logic           i_cpl_wdata_ready,
    input  logic           i_cpl_wresp_valid,
    input  hnl_dma_wresp_t i_cpl_wresp,

    // DMA bounds table
    output logic                       o_bounds_wr_valid,
    output logic        [JOB_ID_W-1:0] o_bounds_wr_job,
    output hnl_wbuf_e                  o_bounds_wr_buf,
    output hnl_bounds_t                o_bounds_wr,

    // Decoder slots
    input  logic            [CORE_SLOTS-1:0] i_slot_free,
    input  logic            [CORE_SLOTS-1:0] i_slot_retiring,
    output logic            [CORE_SLOTS-1:0] o_dispatch_valid,
    output hnl_job_t                         o_dispatch_job,
    input  logic            [CORE_SLOTS-1:0] i_done_valid,
    input  hnl_job_result_t [CORE_SLOTS-1:0] i_done_result,
    output logic            [CORE_SLOTS-1:0] o_done_ready,
    output hnl_stop_e       [CORE_SLOTS-1:0] o_slot_stop,
    output hnl_stop_e       [CORE_SLOTS-1:0] o_slot_stop_next,

    // Encoder
    input  logic            i_enc_free,
    output logic            o_enc_dispatch_valid,
    input  logic            i_enc_done_valid,
    input  hnl_job_result_t i_enc_done_result,
    output logic            o_enc_done_ready,
    output hnl_stop_e       o_enc_stop,

    // Stream channels
    output logic                           o_bind_valid,
    output logic [          CHANNEL_W-1:0] o_bind_channel,
    output logic [           JOB_ID_W-1:0] o_bind_job,
    input  logic [NUM_STREAM_CHANNELS-1:0] i_bound,
    output logic                           o_release_valid,
    output logic [           JOB_ID_W-1:0] o_release_job,
    output logic [        CPL_ENTRIES-1:0] o_job_stop,
    output logic                           o_skip_valid,
    output logic [          CHANNEL_W-1:0] o_skip_channel,

    // Power controller
    input  logic [NUM_CORES_P-1:0] i_core_awake,
    input  logic [NUM_CORES_P-1:0] i_core_waking,
    output logic [NUM_CORES_P-1:0] o_wake,

    // Status
    output logic [NUM_QUEUES-1:0] o_irq,
    output logic                  o_busy,
    output logic                  o_enc_busy,
    output logic [CORE_SLOTS-1:0] o_slot_busy
);

  // Decode slots come first, then the encoder
  localparam int UNITS = CORE_SLOTS + 1;
  localparam int ENCODER_UNIT = CORE_SLOTS;

  // Index widths of this build
  localparam int CORE_INDEX_W = (NUM_CORES_P > 1) ? $clog2(NUM_CORES_P) : 1;
  localparam int SLOT_INDEX_W = $clog2(CORE_SLOTS);
  localparam int UNIT_INDEX_W = $clog2(UNITS);

  // Completion buffer entries
  hnl_entry_state_e   [          CPL_ENTRIES-1:0]                            ent_state_r;
  logic               [          CPL_ENTRIES-1:0][              QUEUE_W-1:0] ent_queue_r;
  logic               [          CPL_ENTRIES-1:0][           RING_IDX_W-1:0] ent_ring_idx_r;
  logic               [          CPL_ENTRIES-1:0][           RING_IDX_W-1:0] ent_pos_r;
  logic               [          CPL_ENTRIES-1:0][AXI_ADDR_W-1:CPL_ADDR_LSB] ent_addr_r;
  logic               [          CPL_ENTRIES-1:0]                            ent_drop_r;
  hnl_op_e            [          CPL_ENTRIES-1:0]                            ent_op_r;
  logic               [          CPL_ENTRIES-1:0][                     31:0] ent_tag_r;
  hnl_job_status_e    [          CPL_ENTRIES-1:0]                            ent_code_r;
  logic               [          CPL_ENTRIES-1:0]                            ent_counts_valid_r;
  logic               [          CPL_ENTRIES-1:0]                            ent_discard_r;
  logic               [          CPL_ENTRIES-1:0]                            ent_free;
  logic               [          CPL_ENTRIES-1:0]                            ent_drop_nxt;
  logic                                                                      ret_drop;

  // Entries held by each queue
  logic               [           NUM_QUEUES-1:0][            PENDING_W-1:0] held_cnt_r;
  logic               [           NUM_QUEUES-1:0]                            idle;

  // Units: decoder slots and the encoder
  logic               [                UNITS-1:0]                            unit_busy_r;
  logic               [                UNITS-1:0][             JOB_ID_W-1:0] unit_job_r;
  logic               [                UNITS-1:0]                            unit_free;
  logic               [                UNITS-1:0]                            done_valid;
  hnl_job_result_t    [                UNITS-1:0]                            done_result;
  logic               [                UNITS-1:0]                            done_grant;
  // Units past the encoder never ask, so the top of the full-size pick is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [            NUM_UNITS-1:0]                            done_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [               UNIT_W-1:0]                            done_unit;
  logic               [               UNIT_W-1:0]                            done_last_r;
  logic                                                                      done_take;
  logic               [             JOB_ID_W-1:0]                            done_job;
  hnl_job_result_t                                                           done_report;
  logic                                                                      done_store_r;
  logic               [             JOB_ID_W-1:0]                            done_job_r;
  hnl_job_result_t                                                           done_report_r;
  logic               [                UNITS-1:0]                            unit_stop;

  // A slot holds up to two jobs: the one in unit_job_r and a next one
  logic               [           CORE_SLOTS-1:0]                            unit_next_r;
  logic               [           CORE_SLOTS-1:0][             JOB_ID_W-1:0] unit_job_next_r;
  logic               [           CORE_SLOTS-1:0]                            slot_in_seq;
  logic               [           CORE_SLOTS-1:0]                            slot_empty;
  logic               [           CORE_SLOTS-1:0]                            slot_second;
  logic               [           CORE_SLOTS-1:0]                            awake_empty;
  logic               [           CORE_SLOTS-1:0]                            awake_retiring;
  logic               [           CORE_SLOTS-1:0]                            awake_pick;

  // Dispatch sequence
  hnl_dispatch_seq_e                                                         seq_r;
  logic               [               UNIT_W-1:0]                            seq_unit_r;
  hnl_job_t                                                                  seq_job_r;
  logic               [              QUEUE_W-1:0]                            dispatch_last_high_r;
  logic               [              QUEUE_W-1:0]                            dispatch_last_low_r;
  logic               [          NUM_CORES_P-1:0]                            wake_r;

  // Queue registers and the paths
  hnl_queue_view_t    [           NUM_QUEUES-1:0]                            view;
  hnl_queue_event_t   [           NUM_QUEUES-1:0]                            queue_event;

  logic                                                                      alloc_valid;
  logic               [             JOB_ID_W-1:0]                            alloc_entry;
  logic               [              QUEUE_W-1:0]                            alloc_queue;
  logic               [           RING_IDX_W-1:0]                            alloc_ring_idx;
  logic                                                                      ret_valid;
  logic               [             JOB_ID_W-1:0]                            ret_entry;
  hnl_fetch_outcome_e                                                        ret_outcome;
  hnl_job_status_e                                                           ret_code;
  hnl_op_e                                                                   ret_op;
  logic               [                     31:0]                            ret_tag;
  logic               [           NUM_QUEUES-1:0]                            fetch_issue;
  logic               [           NUM_QUEUES-1:0]                            desc_consumed;
  logic               [           NUM_QUEUES-1:0]                            desc_error;
  logic               [           NUM_QUEUES-1:0]                            cpl_take;
  logic               [           RING_IDX_W-1:0]                            ret_pos;
  logic               [AXI_ADDR_W-1:CPL_ADDR_LSB]                            ret_addr;
  logic               [           NUM_QUEUES-1:0]                            stage_valid;
  hnl_job_t           [           NUM_QUEUES-1:0]                            stage_job;
  logic               [           NUM_QUEUES-1:0]                            stage_pop;

  logic                                                                      free_valid;
  logic               [             JOB_ID_W-1:0]                            free_entry;
  logic                                                                      issue_valid;
  logic               [             JOB_ID_W-1:0]                            issue_entry;
  logic                                                                      rsp_free_valid;
  logic               [             JOB_ID_W-1:0]                            rsp_free_entry;
  logic                                                                      set_valid;
  logic               [              QUEUE_W-1:0]                            set_queue;
  logic               [           RING_IDX_W-1:0]                            set_pos;
  logic                                                                      fail_valid;
  logic               [              QUEUE_W-1:0]                            fail_queue;
  logic               [           RING_IDX_W-1:0]                            fail_pos;
  logic               [           NUM_QUEUES-1:0]                            head_step;
  logic               [           NUM_QUEUES-1:0]                            flags_clear;
  logic               [           NUM_QUEUES-1:0][           RING_IDX_W-1:0] head;
  logic                                                                      counts_rd_en;
  logic               [             JOB_ID_W-1:0]                            counts_rd_addr;
  logic               [         CPL_COUNTS_W-1:0]                            counts_rd_data;

  // Dispatch decisions
  logic               [           CORE_SLOTS-1:0]                            awake_slots;
  logic               [           CORE_SLOTS-1:0]                            awake_free;
  logic                                                                      decode_ready;
  logic               [               UNIT_W-1:0]                            decode_unit;
  logic                                                                      encode_ready;
  logic               [           NUM_QUEUES-1:0]                            flush;
  logic               [           NUM_QUEUES-1:0]                            runnable;
  logic               [           NUM_QUEUES-1:0]                            wants_wake;
  logic               [           NUM_QUEUES-1:0]                            flush_pick;
  logic               [           NUM_QUEUES-1:0]                            run_pick;
  logic               [              QUEUE_W-1:0]                            run_queue;
  logic               [              QUEUE_W-1:0]                            flush_queue;
  logic                                                                      seq_accepts;
  logic                                                                      run_start;
  logic               [               UNIT_W-1:0]                            run_unit;
  logic               [             JOB_ID_W-1:0]                            seq_job_nxt_entry;
  logic               [          NUM_CORES_P-1:0]                            run_wake;
  logic               [          NUM_CORES_P-1:0]                            wake_target;
  logic                                                                      bounds_queue_valid;
  logic               [              QUEUE_W-1:0]                            bounds_queue;

  // Stream channel binding
  logic               [  NUM_STREAM_CHANNELS-1:0]                            channel_taken;
  logic               [           NUM_QUEUES-1:0]                            channel_waits;
  logic                                                                      bind_valid_r;
  logic               [            CHANNEL_W-1:0]                            bind_channel_r;
  logic               [             JOB_ID_W-1:0]                            bind_job_r;
  logic                                                                      release_valid_r;
  logic               [             JOB_ID_W-1:0]                            release_job_r;
  logic                                                                      skip_valid_r;
  logic               [            CHANNEL_W-1:0]                            skip_channel_r;

  // ---------------------------------------------------------------------------
  // Queue registers, fetch and completion writer
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_event[q].fetch_issue = fetch_issue[q];
      queue_event[q].desc_consumed = desc_consumed[q];
      queue_event[q].desc_error = desc_error[q];
      queue_event[q].cpl_take = cpl_take[q];
      queue_event[q].desc_pos = ret_pos;
      queue_event[q].head_step = head_step[q];
      queue_event[q].cpl_fail = fail_valid && (fail_queue == QUEUE_W'(q));
      queue_event[q].cpl_fail_pos = fail_pos;
      queue_event[q].bounds_done = bounds_queue_valid && (bounds_queue == QUEUE_W'(q))
          && (seq_r == SEQ_IDLE || seq_r == SEQ_DISPATCH);
      idle[q] = held_cnt_r[q] == '0;
      head[q] = view[q].cpl_head;
    end
  end

  hnl_job_queue_regs u_queue_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .o_rsp(o_rsp),
      .i_event(queue_event),
      .i_idle(idle),
      .o_view(view),
      .o_flags_clear(flags_clear),
      .o_irq(o_irq)
  );

  hnl_job_cpl_flags u_cpl_flags (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_set_valid(set_valid),
      .i_set_queue(set_queue),
      .i_set_pos(set_pos),
      .i_clear(flags_clear),
      .i_head(head),
      .o_step(head_step)
  );

  hnl_job_fetch u_fetch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(i_enable),
      .i_view(view),
      .i_held_cnt(held_cnt_r),
      .i_entry_free(ent_free),
      .o_desc_req_valid(o_desc_req_valid),
      .o_desc_req(o_desc_req),
      .i_desc_req_ready(i_desc_req_ready),
      .i_desc_rdata_valid(i_desc_rdata_valid),
      .i_desc_rdata(i_desc_rdata),
      .o_desc_rdata_ready(o_desc_rdata_ready),
      .o_alloc_valid(alloc_valid),
      .o_alloc_entry(alloc_entry),
      .o_alloc_queue(alloc_queue),
      .o_alloc_ring_idx(alloc_ring_idx),
      .o_ret_valid(ret_valid),
      .o_ret_entry(ret_entry),
      .o_ret_outcome(ret_outcome),
      .o_ret_code(ret_code),
      .o_ret_op(ret_op),
      .o_ret_tag(ret_tag),
      .o_fetch_issue(fetch_issue),
      .o_desc_consumed(desc_consumed),
      .o_desc_error(desc_error),
      .o_cpl_take(cpl_take),
      .o_ret_pos(ret_pos),
      .o_ret_addr(ret_addr),
      .o_stage_valid(stage_valid),
      .o_stage_job(stage_job),
      .i_stage_pop(stage_pop)
  );

  hnl_job_cpl_writer u_cpl_writer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_view(view),
      .i_ent_state(ent_state_r),
      .i_ent_discard(ent_discard_r),
      .i_ent_drop(ent_drop_r),
      .i_ent_queue(ent_queue_r),
      .i_ent_pos(ent_pos_r),
      .i_ent_addr(ent_addr_r),
      .i_ent_counts_valid(ent_counts_valid_r),
      .i_ent_code(ent_code_r),
      .i_ent_op(ent_op_r),
      .i_ent_tag(ent_tag_r),
      .i_ent_ring_idx(ent_ring_idx_r),
      .o_free_valid(free_valid),
      .o_free_entry(free_entry),
      .o_issue_valid(issue_valid),
      .o_issue_entry(issue_entry),
      .o_rsp_free_valid(rsp_free_valid),
      .o_rsp_free_entry(rsp_free_entry),
      .o_set_valid(set_valid),
      .o_set_queue(set_queue),
      .o_set_pos(set_pos),
      .o_fail_valid(fail_valid),
      .o_fail_queue(fail_queue),
      .o_fail_pos(fail_pos),
      .o_counts_rd_en(counts_rd_en),
      .o_counts_rd_addr(counts_rd_addr),
      .i_counts_rd_data(counts_rd_data),
      .o_wreq_valid(o_cpl_wreq_valid),
      .o_wreq(o_cpl_wreq),
      .i_wreq_ready(i_cpl_wreq_ready),
      .o_wdata_valid(o_cpl_wdata_valid),
      .o_wdata(o_cpl_wdata),
      .i_wdata_ready(i_cpl_wdata_ready),
      .i_wresp_valid(i_cpl_wresp_valid),
      .i_wresp(i_cpl_wresp)
  );

  // ---------------------------------------------------------------------------
  // Entries held per queue
  // ---------------------------------------------------------------------------

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_held
    logic taken;
    logic freed;
    logic answered;

    assign taken = alloc_valid && (alloc_queue == QUEUE_W'(q));
    assign freed = free_valid && (ent_queue_r[free_entry] == QUEUE_W'(q));
    assign answered = rsp_free_valid && (ent_queue_r[rsp_free_entry] == QUEUE_W'(q));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_cnt_r[q] <= '0;
      end else begin
        held_cnt_r[q] <= held_cnt_r[q] + PENDING_W'(taken) - PENDING_W'(freed)
            - PENDING_W'(answered);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------

  // Mark a descriptor that takes its position while a record write of its
  // queue fails. The failed position was taken earlier, so the new one lies
  // above it. A discarded return takes no position and stays unmarked.
  assign ret_drop = fail_valid && cpl_take[fail_queue] && !pos_before(
      ret_pos[POS_CMP_W-1:0], fail_pos[POS_CMP_W-1:0]
  );

  for (genvar e = 0; e < CPL_ENTRIES; e++) begin : g_entry
    logic done_here;
    logic free_here;

    assign ent_free[e] = (ent_state_r[e] == ENT_FREE);
    assign done_here = done_store_r && (done_job_r == JOB_ID_W'(e));
    assign free_here   = (free_valid && free_entry == JOB_ID_W'(e))
        || (rsp_free_valid && rsp_free_entry == JOB_ID_W'(e));

    // Mark jobs at or above a failed record position of their queue. A failed
    // answer and a position taken in this cycle count as well, so that no such
    // job starts in the cycle after the answer, when the queue shows the failure.
    always_comb begin
      logic placed;
      logic above_failed;
      logic above_answer;
      placed = !ent_free[e] && (ent_state_r[e] != ENT_FETCH);
      above_failed = view[ent_queue_r[e]].failed &&
          !pos_before(ent_pos_r[e][POS_CMP_W-1:0], view[ent_queue_r[e]].fail_pos[POS_CMP_W-1:0]);
      above_answer = fail_valid && (fail_queue == ent_queue_r[e]) &&
          !pos_before(ent_pos_r[e][POS_CMP_W-1:0], fail_pos[POS_CMP_W-1:0]);
      ent_drop_nxt[e] = (ret_valid && ret_entry == JOB_ID_W'(e)) ? ret_drop
          : placed && (above_failed || above_answer);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ent_drop_r[e] <= 1'b0;
      end else begin
        ent_drop_r[e] <= ent_drop_nxt[e];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ent_state_r[e] <= ENT_FREE;
        ent_queue_r[e] <= '0;
        ent_ring_idx_r[e] <= '0;
        ent_pos_r[e] <= '0;
        ent_addr_r[e] <= '0;
        ent_op_r[e] <= OP_NONE;
        ent_tag_r[e] <= '0;
        ent_code_r[e] <= JOB_OK;
        ent_counts_valid_r[e] <= 1'b0;
        ent_discard_r[e] <= 1'b0;
      end else begin
        // Allocate at fetch
        if (alloc_valid && alloc_entry == JOB_ID_W'(e)) begin
          ent_state_r[e] <= ENT_FETCH;
          ent_queue_r[e] <= alloc_queue;
          ent_ring_idx_r[e] <= alloc_ring_idx;
          ent_op_r[e] <= OP_NONE;
          ent_tag_r[e] <= '0;
          ent_code_r[e] <= JOB_OK;
          ent_counts_valid_r[e] <= 1'b0;
          ent_discard_r[e] <= 1'b0;
        end

        // Descriptor arrived, and took a record position unless discarded
        if (ret_valid && ret_entry == JOB_ID_W'(e)) begin
          ent_pos_r[e]  <= ret_pos;
          ent_addr_r[e] <= ret_addr;
          ent_op_r[e]   <= ret_op;
          ent_tag_r[e]  <= ret_tag;
          ent_code_r[e] <= ret_code;
          case (ret_outcome)
            FETCH_STAGED:   ent_state_r[e] <= ENT_STAGED;
            FETCH_COMPLETE: ent_state_r[e] <= ENT_DONE;
            default: begin
              ent_state_r[e]   <= ENT_DONE;
              ent_discard_r[e] <= 1'b1;
            end
          endcase
        end

        // Dispatched, or dropped from staging by an abort or a halt
        if (run_start && seq_job_nxt_entry == JOB_ID_W'(e)) begin
          ent_state_r[e] <= ENT_RUN;
        end
        if (flush_pick != '0 && stage_job[flush_queue].job_id == JOB_ID_W'(e)) begin
          ent_state_r[e] <= ENT_DONE;
          ent_code_r[e]  <= JOB_ABORTED;
        end

        // Job reported done
        if (done_here) begin
          ent_state_r[e] <= ENT_DONE;
          ent_code_r[e] <= done_report_r.status;
          ent_counts_valid_r[e] <= 1'b1;
        end

        // Record written, or dropped without a write
        if (issue_valid && issue_entry == JOB_ID_W'(e)) begin
          ent_state_r[e] <= ENT_WRITE;
        end
        if (free_here) begin
          ent_state_r[e] <= ENT_FREE;
        end
      end
    end
  end

  // Job counts, written at done and read by the completion writer in every cycle that its
  // record waits
  hnl_ram_1r1w #(
      .DEPTH(CPL_ENTRIES),
      .WIDTH(CPL_COUNTS_W)
  ) u_counts (
      .i_clk(i_clk),
      .i_rd_en(counts_rd_en && i_rst_n),
      .i_rd_addr(counts_rd_addr),
      .o_rd_data(counts_rd_data),
      .i_wr_en(done_store_r && i_rst_n),
      .i_wr_addr(done_job_r),
      .i_wr_data({
        done_report_r.mem_accesses,
        done_report_r.calls,
        done_report_r.crc_passes,
        done_report_r.blocks
      }),
      .i_wr_mask({CPL_COUNTS_W{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  function automatic logic [CORE_INDEX_W-1:0] core_of(logic [UNIT_W-1:0] unit);
    return CORE_INDEX_W'(unit >> 1);
  endfunction

  // A slot in the dispatch sequence takes no other job until its pulse has passed
  always_comb begin
    slot_in_seq = '0;
    if ((seq_r != SEQ_IDLE) && (seq_unit_r != UNIT_W'(ENCODER_UNIT))) begin
      slot_in_seq[seq_unit_r[SLOT_INDEX_W-1:0]] = 1'b1;
    end
  end

  // Empty slots, and slots whose one job has loaded and can take the next
  assign slot_empty  = i_slot_free & ~unit_busy_r[CORE_SLOTS-1:0];
  assign slot_second = i_slot_free & unit_busy_r[CORE_SLOTS-1:0] & ~unit_next_r & ~slot_in_seq;
  assign unit_free   = {i_enc_free && !unit_busy_r[ENCODER_UNIT], slot_empty | slot_second};

  always_comb begin
    for (int s = 0; s < CORE_SLOTS; s++) begin
      awake_slots[s] = i_core_awake[s/NUM_SLOTS];
    end
  end

  assign awake_free = unit_free[CORE_SLOTS-1:0] & awake_slots;
  assign awake_empty = slot_empty & awake_slots;
  assign decode_ready = awake_free != '0;
  assign encode_ready = unit_free[ENCODER_UNIT];

  // Lowest empty slot on an awake core, else the lowest whose one job has made its last
  // call, else the lowest that can take a next job
  assign awake_retiring = slot_second & i_slot_retiring & awake_slots;
  assign awake_pick = (awake_empty != '0) ? awake_empty
      : ((awake_retiring != '0) ? awake_retiring : awake_free);
  always_comb begin
    decode_unit = '0;
    for (int s = CORE_SLOTS - 1; s >= 0; s--) begin
      if (awake_pick[s]) begin
        decode_unit = UNIT_W'(s);
      end
    end
  end

  // The bound flags show a bind a cycle late, so the channel bound in the previous
  // cycle counts as taken too
  always_comb begin
    channel_taken = i_bound;
    if (bind_valid_r) begin
      channel_taken[bind_channel_r] = 1'b1;
    end
  end

  // Stream jobs whose channel is still taken
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      channel_waits[q] = (stage_job[q].op == OP_DECODE) && stage_job[q].flag_stream
          && channel_taken[stage_job[q].channel];
    end
  end

  // Heads that can start, and heads dropped by an abort or a failed record write.
  // A queue that failed goes on dispatching the jobs below the failed position
  // even when disabled, because the halt and a later enable wait for them.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic open;
      open = i_enable && (view[q].enabled || view[q].failed) && !view[q].aborting
          && !view[q].halted;
      flush[q] = stage_valid[q] && (view[q].aborting || ent_drop_r[stage_job[q].job_id]);
      runnable[q] = open && stage_valid[q] && !ent_drop_r[stage_job[q].job_id] && !channel_waits[q]
          && ((stage_job[q].op == OP_DECODE) ? decode_ready : encode_ready);
      wants_wake[q] = open && stage_valid[q] && (stage_job[q].op == OP_DECODE) && !decode_ready
          && !channel_waits[q];
    end
  end

  // The pick grants what class_pick grants, high class first and round robin inside
  // each class, but ranks the queues from registers alone. A runnable head is then
  // compared only with the heads ranked ahead of it, so the path from the stage
  // heads into the sequence's registers stays short.
  logic [NUM_QUEUES-1:0]                 queue_high;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] queue_ahead;
  hnl_job_t                              run_job;

  assign seq_accepts = (seq_r == SEQ_IDLE) || (seq_r == SEQ_DISPATCH);

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_high[q] = view[q].high_priority;
    end
  end

  // Rank every pair of queues by their turn after the last grant of their class
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [QUEUE_W-1:0] last;
      logic [QUEUE_W-1:0] turn;
      last = queue_high[q] ? dispatch_last_high_r : dispatch_last_low_r;
      turn = QUEUE_W'(q) - last - QUEUE_W'(1);
      for (int p = 0; p < NUM_QUEUES; p++) begin
        if (queue_high[p] != queue_high[q]) begin
          queue_ahead[q][p] = queue_high[p];
        end else begin
          queue_ahead[q][p] = (QUEUE_W'(p) - last - QUEUE_W'(1)) < turn;
        end
      end
    end
  end

  // Grant the first runnable head
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      run_pick[q] = seq_accepts && runnable[q] && ((runnable & queue_ahead[q]) == '0);
    end
  end

  assign run_start = seq_accepts && (runnable != '0);
  assign run_queue = queue_index(run_pick);
  assign run_unit = (run_job.op == OP_DECODE) ? decode_unit : UNIT_W'(ENCODER_UNIT);

  // Select the granted head
  always_comb begin
    run_job = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (run_pick[q]) begin
        run_job = run_job | stage_job[q];
      end
    end
  end

  assign seq_job_nxt_entry = run_job.job_id;

  // Lowest flushing queue
  always_comb begin
    flush_pick  = '0;
    flush_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (flush[q]) begin
        flush_pick = '0;
        flush_pick[q] = 1'b1;
        flush_queue = QUEUE_W'(q);
      end
    end
  end

  assign stage_pop = run_pick | flush_pick;

  // Wake one sleeping core when no awake core has a free slot
  always_comb begin
    logic found;
    wake_target = '0;
    found = 1'b0;
    for (int c = 0; c < NUM_CORES_P; c++) begin
      if (!found && !i_core_awake[c] && !i_core_waking[c]
          && (unit_free[NUM_SLOTS*c+:NUM_SLOTS] != '0)) begin
        wake_target[c] = 1'b1;
        found = 1'b1;
      end
    end
    if (wants_wake == '0 || i_core_waking != '0) begin
      wake_target = '0;
    end
  end

  // Bounds writes, then the dispatch pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= SEQ_IDLE;
      seq_unit_r <= '0;
      seq_job_r <= '0;
      dispatch_last_high_r <= QUEUE_W'(NUM_QUEUES - 1);
      dispatch_last_low_r <= QUEUE_W'(NUM_QUEUES - 1);
      wake_r <= '0;
    end else begin
      case (seq_r)
        SEQ_BOUNDS_OUTPUT: seq_r <= SEQ_BOUNDS_STATUS;
        SEQ_BOUNDS_STATUS: seq_r <= SEQ_BOUNDS_HARQ;
        SEQ_BOUNDS_HARQ: seq_r <= SEQ_DISPATCH;
        default: seq_r <= SEQ_IDLE;
      endcase
      if (run_start) begin
        seq_r <= SEQ_BOUNDS_OUTPUT;
        seq_unit_r <= run_unit;
        seq_job_r <= run_job;
        if ((run_pick & queue_high) != '0) begin
          dispatch_last_high_r <= run_queue;
        end else begin
          dispatch_last_low_r <= run_queue;
        end
      end

      // Keep the target core awake from the pick to the dispatch
      wake_r <= wake_target | run_wake;
      if (seq_r != SEQ_IDLE && seq_r != SEQ_DISPATCH && seq_unit_r != UNIT_W'(ENCODER_UNIT)) begin
        wake_r[core_of(seq_unit_r)] <= 1'b1;
      end
    end
  end

  // Wake the picked core in the pick cycle too, so it cannot fall asleep before the pulse
  always_comb begin
    run_wake = '0;
    if (run_start && run_unit != UNIT_W'(ENCODER_UNIT)) begin
      run_wake[core_of(run_unit)] = 1'b1;
    end
  end

  // The wake of a sleeping core is registered, so drop it when an awake core has
  // freed a slot in the meantime and the waiting job can go there instead
  assign o_wake = (wake_r & (i_core_awake | i_core_waking | {NUM_CORES_P{!decode_ready}})) | run_wake;

  always_comb begin
    o_dispatch_valid = '0;
    o_enc_dispatch_valid = 1'b0;
    if (seq_r == SEQ_DISPATCH && i_rst_n) begin
      if (seq_unit_r == UNIT_W'(ENCODER_UNIT)) begin
        o_enc_dispatch_valid = 1'b1;
      end else begin
        o_dispatch_valid[seq_unit_r[SLOT_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  assign o_dispatch_job = seq_job_r;

  // Bind a stream job's channel in the cycle after its pick, and free it once the
  // job's completion is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bind_valid_r <= 1'b0;
      bind_channel_r <= '0;
      bind_job_r <= '0;
      release_valid_r <= 1'b0;
      release_job_r <= '0;
    end else begin
      bind_valid_r <= run_start && (run_job.op == OP_DECODE) && run_job.flag_stream;
      release_valid_r <= done_take;
      if (run_start) begin
        bind_channel_r <= run_job.channel;
        bind_job_r <= seq_job_nxt_entry;
      end
      if (done_take) begin
        release_job_r <= done_job;
      end
    end
  end

  assign o_bind_valid = bind_valid_r && i_rst_n;
  assign o_bind_channel = bind_channel_r;
  assign o_bind_job = bind_job_r;
  assign o_release_valid = release_valid_r && i_rst_n;
  assign o_release_job = release_job_r;

  // Report a stream job dropped from its stage, whose chain its channel must skip
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_valid_r   <= 1'b0;
      skip_channel_r <= '0;
    end else begin
      skip_valid_r <= flush_pick != '0 && (stage_job[flush_queue].op == OP_DECODE)
          && stage_job[flush_queue].flag_stream;
      skip_channel_r <= stage_job[flush_queue].channel;
    end
  end

  assign o_skip_valid   = skip_valid_r && i_rst_n;
  assign o_skip_channel = skip_channel_r;

  // Completion ring bounds go out when no job bounds are being written
  always_comb begin
    bounds_queue_valid = 1'b0;
    bounds_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (view[q].bounds_pending) begin
        bounds_queue_valid = 1'b1;
        bounds_queue = QUEUE_W'(q);
      end
    end
  end

  always_comb begin
    o_bounds_wr_valid = i_rst_n;
    o_bounds_wr_job = seq_job_r.job_id;
    o_bounds_wr_buf = WBUF_OUTPUT;
    o_bounds_wr = '0;
    case (seq_r)
      SEQ_BOUNDS_OUTPUT: begin
        o_bounds_wr.base  = seq_job_r.out_addr;
        o_bounds_wr.bytes = seq_job_r.out_len;
      end
      SEQ_BOUNDS_STATUS: begin
        o_bounds_wr_buf   = WBUF_STATUS;
        o_bounds_wr.base  = seq_job_r.status_addr;
        o_bounds_wr.bytes = seq_job_r.status_len;
      end
      SEQ_BOUNDS_HARQ: begin
        o_bounds_wr_buf   = WBUF_HARQ;
        o_bounds_wr.base  = seq_job_r.harq_out_addr;
        o_bounds_wr.bytes = seq_job_r.harq_len;
      end
      default: begin
        o_bounds_wr_valid = bounds_queue_valid && i_rst_n;
        o_bounds_wr_job   = JOB_ID_W'(bounds_queue);
        o_bounds_wr_buf   = WBUF_CPL_RING;
        o_bounds_wr.base  = view[bounds_queue].cpl_base;
        o_bounds_wr.bytes = 32'(CPL_BYTES) << view[bounds_queue].cpl_size;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Done reports, one a cycle in round robin
  // ---------------------------------------------------------------------------

  assign done_valid = {i_enc_done_valid, i_done_valid} & unit_busy_r;

  always_comb begin
    done_result[CORE_SLOTS-1:0] = i_done_result;
    done_result[ENCODER_UNIT]   = i_enc_done_result;
  end

  // Pick on the full-size round robin, where units past the encoder never ask
  assign done_pick  = rr_pick_unit(NUM_UNITS'(done_valid), done_last_r);
  assign done_grant = done_pick[UNITS-1:0];
  assign done_unit  = unit_index(NUM_UNITS'(done_grant));

  // Select the granted report without indexing past the units, and store it
  // in the cycle after the handshake
  always_comb begin
    done_job = '0;
    done_report = '0;
    for (int u = 0; u < UNITS; u++) begin
      if (done_grant[u]) begin
        done_job = done_job | unit_job_r[u];
        done_report = done_report | done_result[u];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_store_r <= 1'b0;
      done_job_r <= '0;
      done_report_r <= '0;
    end else begin
      done_store_r <= done_take;
      if (done_take) begin
        done_job_r <= done_job;
        done_report_r <= done_report;
      end
    end
  end

  assign done_take = done_grant != '0;
  assign o_done_ready = i_rst_n ? done_grant[CORE_SLOTS-1:0] : '0;
  assign o_enc_done_ready = i_rst_n && done_grant[ENCODER_UNIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_busy_r <= '0;
      unit_job_r <= '0;
      unit_next_r <= '0;
      unit_job_next_r <= '0;
      done_last_r <= UNIT_W'(UNITS - 1);
    end else begin
      if (done_take) begin
        done_last_r <= done_unit;
      end

      // A slot's next job moves up when its first completes
      for (int u = 0; u < CORE_SLOTS; u++) begin
        logic pop;
        logic push;
        pop  = done_take && (done_unit == UNIT_W'(u));
        push = run_start && (run_unit == UNIT_W'(u));
        if (pop) begin
          if (unit_next_r[u]) begin
            unit_job_r[u]  <= unit_job_next_r[u];
            unit_next_r[u] <= 1'b0;
          end else begin
            unit_busy_r[u] <= 1'b0;
          end
        end
        if (push) begin
          if (unit_busy_r[u] && !pop) begin
            unit_next_r[u] <= 1'b1;
            unit_job_next_r[u] <= seq_job_nxt_entry;
          end else begin
            unit_busy_r[u] <= 1'b1;
            unit_job_r[u]  <= seq_job_nxt_entry;
          end
        end
      end

      // The encoder runs one job at a time
      if (done_take && (done_unit == UNIT_W'(ENCODER_UNIT))) begin
        unit_busy_r[ENCODER_UNIT] <= 1'b0;
      end
      if (run_start && (run_unit == UNIT_W'(ENCODER_UNIT))) begin
        unit_busy_r[ENCODER_UNIT] <= 1'b1;
        unit_job_r[ENCODER_UNIT]  <= seq_job_nxt_entry;
      end
    end
  end

  // Stop running jobs of an aborting or halted queue
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      logic [QUEUE_W-1:0] unit_queue;
      unit_queue   = ent_queue_r[unit_job_r[u]];
      unit_stop[u] = unit_busy_r[u] && (view[unit_queue].aborting || ent_drop_r[unit_job_r[u]]);
    end
    for (int s = 0; s < CORE_SLOTS; s++) begin
      logic [QUEUE_W-1:0] next_queue;
      next_queue = ent_queue_r[unit_job_next_r[s]];
      o_slot_stop[s] = unit_stop[s] ? STOP_ABORT : STOP_NONE;
      o_slot_stop_next[s] = (unit_next_r[s]
          && (view[next_queue].aborting || ent_drop_r[unit_job_next_r[s]]))
          ? STOP_ABORT : STOP_NONE;
    end
    o_enc_stop = unit_stop[ENCODER_UNIT] ? STOP_ABORT : STOP_NONE;
  end

  // Stop level of every running job, for the stream channels
  always_comb begin
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      o_job_stop[e] = (ent_state_r[e] == ENT_RUN) && (view[ent_queue_r[e]].aborting || ent_drop_r[e]);
    end
  end

  // Status
  assign o_busy = (ent_free != '1) || (unit_busy_r != '0);
  assign o_enc_busy = unit_busy_r[ENCODER_UNIT] || !i_enc_free;
  assign o_slot_busy = unit_busy_r[CORE_SLOTS-1:0];

  // Assertions
`ifndef SYNTHESIS
  logic unused_job_ids;
  always_comb begin
    unused_job_ids = ^done_report_r.job_id;
    for (int u = 0; u < UNITS; u++) begin
      unused_job_ids = unused_job_ids ^ (^done_result[u].job_id);
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |->
      !o_desc_req_valid && !o_desc_rdata_ready && !o_cpl_wreq_valid && !o_cpl_wdata_valid
      && !o_bounds_wr_valid && o_dispatch_valid == '0 && !o_enc_dispatch_valid
      && o_done_ready == '0 && !o_enc_done_ready && !o_bind_valid && !o_release_valid)
  else $error("%m: handshake active in reset");

  a_dispatch_free_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_start |-> unit_free[run_unit[UNIT_INDEX_W-1:0]])
  else $error("%m: dispatch to a unit that is not free");

  a_next_behind_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unit_next_r != '0 |-> (unit_next_r & ~unit_busy_r[CORE_SLOTS-1:0]) == '0)
  else $error("%m: a slot holds a next job without a first one");

  a_empty_slot_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start && (run_unit != UNIT_W'(ENCODER_UNIT)) && (awake_empty != '0)
      |-> !unit_busy_r[run_unit[UNIT_INDEX_W-1:0]])
  else $error("%m: next job dispatched behind a running one while an awake slot is empty");

  a_retiring_slot_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start && (run_unit != UNIT_W'(ENCODER_UNIT)) && (awake_retiring != '0)
      |-> !unit_busy_r[run_unit[UNIT_INDEX_W-1:0]] || i_slot_retiring[run_unit[SLOT_INDEX_W-1:0]])
  else $error("%m: next job sent behind a running job while a slot's only job retires");

  a_dispatch_awake_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start && run_unit != UNIT_W'(ENCODER_UNIT) |-> i_core_awake[core_of(
      run_unit
  )])
  else $error("%m: dispatch to a core that is not awake");

  a_done_job_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_take |-> done_report.job_id == done_job)
  else
    $error(
        "%m: done report names job %0d, unit %0d runs job %0d",
        done_report.job_id,
        done_unit,
        done_job
    );

  a_done_running_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_take |-> ent_state_r[done_job] == ENT_RUN)
  else $error("%m: done report for an entry that is not running");

  a_done_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({i_enc_done_valid, i_done_valid} & ~unit_busy_r) == '0)
  else $error("%m: done report from a unit with no job");

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_valid |-> ent_state_r[alloc_entry] == ENT_FREE)
  else $error("%m: allocated an entry in use");

  a_return_fetching_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_valid |-> ent_state_r[ret_entry] == ENT_FETCH)
  else $error("%m: descriptor returned for an entry that is not fetching");

  a_run_staged_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start |-> ent_state_r[seq_job_nxt_entry] == ENT_STAGED)
  else $error("%m: dispatched an entry that is not staged");

  // From the cycle after a failed answer, the queue shows the failure
  a_no_start_above_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start && view[run_queue].failed
      |-> pos_before(
      ent_pos_r[seq_job_nxt_entry][POS_CMP_W-1:0], view[run_queue].fail_pos[POS_CMP_W-1:0]
  ))
  else $error("%m: queue %0d started a job at or above its failed position", $sampled(run_queue));

  a_pick_by_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_pick == (seq_accepts
      ? class_pick(runnable, queue_high, dispatch_last_high_r, dispatch_last_low_r) : '0))
  else $error("%m: dispatch pick differs from the class round robin");

  a_dispatch_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_r != SEQ_IDLE && seq_r != SEQ_DISPATCH |=> $stable(
      seq_job_r
  ))
  else $error("%m: job changed during its dispatch sequence");

  a_bind_free_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bind_valid |-> !i_bound[o_bind_channel])
  else $error("%m: channel %0d bound twice", o_bind_channel);

  a_stream_dispatch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_start && (stage_job[run_queue].op == OP_DECODE) && stage_job[run_queue].flag_stream
      |-> !i_bound[stage_job[run_queue].channel] && !channel_taken[stage_job[run_queue].channel])
  else
    $error(
        "%m: stream job dispatched on taken channel %0d", $sampled(stage_job[run_queue].channel)
    );

  // A chain is reported exactly for a stream job popped from its stage without dispatch
  logic                 flush_stream;
  logic [CHANNEL_W-1:0] flush_channel;

  assign flush_stream = flush_pick != '0 && (stage_job[flush_queue].op == OP_DECODE)
      && stage_job[flush_queue].flag_stream;
  assign flush_channel = stage_job[flush_queue].channel;

  a_skip_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_stream |=> o_skip_valid && o_skip_channel == $past(
      flush_channel
  ))
  else $error("%m: dropped stream job not reported to its channel");

  a_skip_only_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flush_stream |=> !o_skip_valid)
  else $error("%m: chain reported with no stream job dropped");

  a_stop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_stop[0] != STOP_NONE && !o_done_ready[0] |=> o_slot_stop[0] != STOP_NONE)
  else $error("%m: stop released before the slot's done was taken");

  a_queue_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_cnt_r[0] <= PENDING_W'(CPL_QUEUE_CAP) && held_cnt_r[1] <= PENDING_W'(CPL_QUEUE_CAP)
      && held_cnt_r[2] <= PENDING_W'(CPL_QUEUE_CAP) && held_cnt_r[3] <= PENDING_W'(CPL_QUEUE_CAP))
  else $error("%m: a queue holds more completion entries than its cap");

  a_one_free_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid && rsp_free_valid |-> free_entry != rsp_free_entry)
  else $error("%m: one entry freed twice");

  // Count the entries of each queue in the table
  int table_held[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      table_held[q] = 0;
      for (int e = 0; e < CPL_ENTRIES; e++) begin
        if (ent_state_r[e] != ENT_FREE && ent_queue_r[e] == QUEUE_W'(q)) begin
          table_held[q]++;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    a_held_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) table_held[q] == int'(held_cnt_r[q]))
    else
      $error(
          "%m: queue %0d counts %0d held entries, the table holds %0d",
          q,
          held_cnt_r[q],
          table_held[q]
      );

    // Every held entry's position lies between the head and the next position
    a_entry_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_in_window(q))
    else $error("%m: queue %0d holds an entry outside its record positions", q);
  end

  function automatic logic entries_in_window(int q);
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      if (ent_state_r[e] != ENT_FREE && ent_state_r[e] != ENT_FETCH && !ent_discard_r[e]
          && ent_queue_r[e] == QUEUE_W'(q)
          && RING_ROOM_W'(RING_IDX_W'(ent_pos_r[e] - view[q].cpl_head))
             >= RING_ROOM_W'(RING_IDX_W'(view[q].cpl_alloc - view[q].cpl_head))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
