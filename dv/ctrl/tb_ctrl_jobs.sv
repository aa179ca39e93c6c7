// Job manager and power controller testbench

`timescale 1ns / 1ps

`include "hnl_tb_check.svh"

module tb_ctrl_jobs;

  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;

  localparam int UNITS = NUM_UNITS;
  localparam int TIMEOUT_CYCLES = 600000;
  // Cycles from the choice of a slot to the dispatch pulse (bounds writes)
  localparam int DISPATCH_LATENCY = 4;

  typedef struct packed {
    logic [31:0] tag;
    logic [1:0] op;
    logic [PROFILE_IDX_W-1:0] profile;
    logic flag_et;
    logic flag_harq_combine;
    logic flag_harq_store;
    logic flag_stream;
    logic [DESC_CHANNEL_W-1:0] channel;
    logic [CHAIN_W-1:0] chain_len;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] status_addr;
    logic [AXI_ADDR_W-1:0] harq_in_addr;
    logic [AXI_ADDR_W-1:0] harq_out_addr;
    logic [31:0] in_len;
    logic [31:0] out_len;
    logic [31:0] status_len;
    logic [31:0] harq_len;
    logic read_error;
  } desc_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint cycle_limit = TIMEOUT_CYCLES;
  int unsigned errors = 0;

  // Loop bounds held in variables, which the compiler does not unroll
  int unit_count = UNITS;
  int desc_bytes = DESC_BYTES;
  int beat_bytes = BEAT_BYTES;
  int cpl_bytes = CPL_BYTES;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  `include "hnl_tb_regs_nets.svh"

  logic desc_req_valid;
  hnl_dma_req_t desc_req;
  logic desc_req_ready;
  logic desc_rdata_valid;
  hnl_dma_rdata_t desc_rdata;
  logic desc_rdata_ready;
  logic cpl_wreq_valid;
  hnl_dma_wreq_t cpl_wreq;
  logic cpl_wreq_ready;
  logic cpl_wdata_valid;
  hnl_dma_wdata_t cpl_wdata;
  logic cpl_wdata_ready;
  logic cpl_wresp_valid;
  hnl_dma_wresp_t cpl_wresp;
  logic bounds_wr_valid;
  logic [JOB_ID_W-1:0] bounds_wr_job;
  hnl_wbuf_e bounds_wr_buf;
  hnl_bounds_t bounds_wr;

  logic [SLOT_UNITS-1:0] slot_free;
  logic [SLOT_UNITS-1:0] slot_retiring;
  logic [SLOT_UNITS-1:0] dispatch_valid;
  hnl_job_t dispatch_job;
  logic [SLOT_UNITS-1:0] done_valid;
  hnl_job_result_t [SLOT_UNITS-1:0] done_result;
  logic [SLOT_UNITS-1:0] done_ready;
  hnl_stop_e [SLOT_UNITS-1:0] slot_stop;
  hnl_stop_e [SLOT_UNITS-1:0] slot_stop_next;
  logic enc_free;
  logic enc_dispatch_valid;
  logic enc_done_valid;
  hnl_job_result_t enc_done_result;
  logic enc_done_ready;
  hnl_stop_e enc_stop;
  logic skip_valid;
  logic [DESC_CHANNEL_W-1:0] skip_channel;

  logic [NUM_CORES-1:0] core_busy;
  logic [NUM_CORES-1:0] core_awake;
  logic [NUM_CORES-1:0] core_waking;
  logic [NUM_CORES-1:0] wake;
  logic [NUM_CORES-1:0] core_clk_en;
  logic [NUM_CORES-1:0] core_mem_en;
  logic [NUM_QUEUES-1:0] irq;
  logic busy;
  logic enc_busy;
  logic [SLOT_UNITS-1:0] slot_busy;

  `include "hnl_tb_axil.svh"

  hnl_regs u_regs (
      `include "hnl_tb_regs_connect.svh"
      .i_busy(busy),
      .i_encoder_busy(enc_busy),
      .i_core_awake(core_awake),
      .i_irq(irq),
      .i_slot_busy(slot_busy),
      .i_stream_bound('0),
      .i_stream_request('0),
      .i_stream_dropped('0)
  );

  hnl_job_mgr u_job_mgr (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(jm_req_valid),
      .i_req(reg_req),
      .o_rsp(jm_rsp),
      .i_enable(enable),
      .o_desc_req_valid(desc_req_valid),
      .o_desc_req(desc_req),
      .i_desc_req_ready(desc_req_ready),
      .i_desc_rdata_valid(desc_rdata_valid),
      .i_desc_rdata(desc_rdata),
      .o_desc_rdata_ready(desc_rdata_ready),
      .o_cpl_wreq_valid(cpl_wreq_valid),
      .o_cpl_wreq(cpl_wreq),
      .i_cpl_wreq_ready(cpl_wreq_ready),
      .o_cpl_wdata_valid(cpl_wdata_valid),
      .o_cpl_wdata(cpl_wdata),
      .i_cpl_wdata_ready(cpl_wdata_ready),
      .i_cpl_wresp_valid(cpl_wresp_valid),
      .i_cpl_wresp(cpl_wresp),
      .o_bounds_wr_valid(bounds_wr_valid),
      .o_bounds_wr_job(bounds_wr_job),
      .o_bounds_wr_buf(bounds_wr_buf),
      .o_bounds_wr(bounds_wr),
      .i_slot_free(slot_free),
      .i_slot_retiring(slot_retiring),
      .o_dispatch_valid(dispatch_valid),
      .o_dispatch_job(dispatch_job),
      .i_done_valid(done_valid),
      .i_done_result(done_result),
      .o_done_ready(done_ready),
      .o_slot_stop(slot_stop),
      .o_slot_stop_next(slot_stop_next),
      .i_enc_free(enc_free),
      .o_enc_dispatch_valid(enc_dispatch_valid),
      .i_enc_done_valid(enc_done_valid),
      .i_enc_done_result(enc_done_result),
      .o_enc_done_ready(enc_done_ready),
      .o_enc_stop(enc_stop),
      .o_bind_valid(),
      .o_bind_channel(),
      .o_bind_job(),
      .i_bound('0),
      .o_release_valid(),
      .o_release_job(),
      .o_job_stop(),
      .o_skip_valid(skip_valid),
      .o_skip_channel(skip_channel),
      .i_core_awake(core_awake),
      .i_core_waking(core_waking),
      .o_wake(wake),
      .o_irq(irq),
      .o_busy(busy),
      .o_enc_busy(enc_busy),
      .o_slot_busy(slot_busy)
  );

  hnl_power_ctrl u_power (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_core_busy(core_busy),
      .i_wake(wake),
      .o_core_awake(core_awake),
      .o_core_waking(core_waking),
      .o_core_clk_en(core_clk_en),
      .o_core_mem_en(core_mem_en)
  );

  // Profile store range is not under test here
  always_ff @(posedge clk) begin
    prof_rsp.rdata <= '0;
    prof_rsp.error <= prof_req_valid;
  end

  // Nothing may be accepted or offered in reset, and every core is clocked
  always @(posedge clk) begin
    if (!rst_n) begin
      if ({awready, wready, arready, bvalid, rvalid, desc_req_valid, desc_rdata_ready,
           cpl_wreq_valid, cpl_wdata_valid, bounds_wr_valid, dispatch_valid, enc_dispatch_valid,
           done_ready, enc_done_ready} !== '0) begin
        fail("handshake output high or unknown in reset");
      end
      if (core_clk_en !== '1 || core_mem_en !== '1) fail("core enables low or unknown in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Memory, descriptors and the reference of what each record must hold
  // ---------------------------------------------------------------------------

  logic [7:0] memory[logic [AXI_ADDR_W-1:0]];
  desc_t descs[int unsigned];
  bit desc_error_at[logic [AXI_ADDR_W-1:0]];
  bit cpl_error_at[logic [AXI_ADDR_W-1:0]];
  hnl_job_result_t result_of[int unsigned];
  bit dispatched[int unsigned];
  int unsigned duration_of[int unsigned];
  hnl_bounds_t bounds_table[int unsigned];
  int unsigned next_tag = 32'h100;
  int unsigned unstarted_records = 0;

  // Per-queue reference state
  logic [AXI_ADDR_W-1:0] q_desc_base[NUM_QUEUES];
  logic [AXI_ADDR_W-1:0] q_cpl_base[NUM_QUEUES];
  int q_desc_size[NUM_QUEUES];
  int q_cpl_size[NUM_QUEUES];
  int unsigned q_tail[NUM_QUEUES];
  int unsigned q_next_record[NUM_QUEUES];
  int unsigned q_pos_offset[NUM_QUEUES];
  bit q_fail_valid[NUM_QUEUES];
  int unsigned q_fail_pos[NUM_QUEUES];
  longint q_fail_cycle[NUM_QUEUES];
  bit written_at[int unsigned];
  bit ok_at[int unsigned];
  int unsigned q_ack[NUM_QUEUES];
  int unsigned q_ok[NUM_QUEUES];
  int unsigned q_failed[NUM_QUEUES];
  int unsigned q_late_drops[NUM_QUEUES];
  int unsigned q_records[NUM_QUEUES];
  int unsigned q_discarded[NUM_QUEUES];
  bit q_aborting[NUM_QUEUES];
  int unsigned q_dispatches[NUM_QUEUES];
  int unsigned q_last_dispatch[NUM_QUEUES];
  bit q_any_dispatch[NUM_QUEUES];
  longint q_last_write_cycle[NUM_QUEUES];

  function automatic int unsigned key(int q, int unsigned index);
    return (q << 16) | (index & 16'hFFFF);
  endfunction

  function automatic bit bad_descriptor(desc_t d);
    return !(d.op == OP_ENCODE || d.op == OP_DECODE) || d.chain_len == 0;
  endfunction

  function automatic hnl_job_result_t slot_result(hnl_job_t job, bit stopped, longint ran);
    hnl_job_result_t result;
    result.job_id = job.job_id;
    result.status = stopped ? JOB_ABORTED : JOB_OK;
    result.blocks = stopped ? 32'(ran / 16) : 32'(job.chain_len);
    result.crc_passes = job.tag ^ 32'h0000_5555;
    result.calls = job.tag * 3;
    result.mem_accesses = ~job.tag;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Bounds table model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && bounds_wr_valid) begin
      bounds_table[(int'(bounds_wr_job)<<2)|int'(bounds_wr_buf)] = bounds_wr;
    end
  end

  function automatic bit bounds_match(int job, hnl_wbuf_e buffer, logic [AXI_ADDR_W-1:0] base,
                                      logic [31:0] bytes);
    int unsigned index;
    index = (job << 2) | int'(buffer);
    if (!bounds_table.exists(index)) return 1'b0;
    return bounds_table[index].base == base && bounds_table[index].bytes == bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor reads: in order, with latency, stalls and injected errors
  // ---------------------------------------------------------------------------

  int unsigned desc_latency_min = 5;
  int unsigned desc_latency_max = 40;
  int unsigned stall_percent = 30;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    longint due;
  } read_t;

  read_t read_queue[$];
  longint requested_at[logic [AXI_ADDR_W-1:0]];
  longint fetched_at[logic [AXI_ADDR_W-1:0]];
  int unsigned descriptor_at[logic [AXI_ADDR_W-1:0]];
  logic desc_req_ready_q = 1'b0;
  logic desc_rdata_valid_q = 1'b0;
  hnl_dma_rdata_t desc_rdata_q;
  int read_beat = 0;
  int unsigned desc_reads = 0;

  assign desc_req_ready = desc_req_ready_q;
  assign desc_rdata_valid = desc_rdata_valid_q;
  assign desc_rdata = desc_rdata_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      desc_req_ready_q   <= 1'b0;
      desc_rdata_valid_q <= 1'b0;
      read_beat = 0;
    end else begin
      // Take a request
      if (desc_req_valid && desc_req_ready_q) begin
        if (`HNL_DIFFERS(desc_req.bytes, XFER_LEN_W'(DESC_BYTES)) || $isunknown(desc_req.addr)) begin
          fail($sformatf("descriptor read of %0d bytes at 0x%0h, expected 64", desc_req.bytes,
                         desc_req.addr));
        end
        desc_reads++;
        requested_at[desc_req.addr] = cycle;
        read_queue.push_back('{addr: desc_req.addr,
                             due: cycle + $urandom_range(desc_latency_min, desc_latency_max)});
      end
      desc_req_ready_q <= ($urandom_range(99) >= stall_percent);

      // Return the beats of the oldest request
      if (desc_rdata_valid_q && desc_rdata_ready) begin
        if (read_beat == 1) begin
          fetched_at[read_queue[0].addr] = cycle;
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat = 1;
        end
      end
      desc_rdata_valid_q <= 1'b0;
      if (read_queue.size() != 0 && read_queue[0].due <= cycle && $urandom_range(
              99
          ) >= stall_percent) begin
        logic [AXI_ADDR_W-1:0] base;
        base = read_queue[0].addr + AXI_ADDR_W'(BEAT_BYTES * read_beat);
        for (int b = 0; b < beat_bytes; b++) begin
          desc_rdata_q.data[8*b+:8] <= memory.exists(base + AXI_ADDR_W'(b)) ?
              memory[base+AXI_ADDR_W'(b)] : 8'hEE;
        end
        desc_rdata_q.bytes <= BEAT_BYTE_W'(BEAT_BYTES);
        desc_rdata_q.last  <= (read_beat == 1);
        desc_rdata_q.error <= desc_error_at.exists(read_queue[0].addr);
        desc_rdata_valid_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion writes: check every record as it arrives
  // ---------------------------------------------------------------------------

  int unsigned cpl_latency_min = 1;
  int unsigned cpl_latency_max = 30;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [QUEUE_W-1:0] queue_id;
  } write_t;

  typedef struct packed {
    longint due;
    logic error;
    logic [QUEUE_W-1:0] queue_id;
    logic [15:0] pos;
  } response_t;

  write_t write_queue[$];
  response_t response_queue[$];

  // Held slots read as not free. One can be let go a set number of cycles
  // after the next failed record write response (0 is the response's own cycle).
  logic [SLOT_UNITS-1:0] slot_hold = '0;
  bit release_armed = 1'b0;
  int release_delay = 0;
  int release_slot = 0;
  longint release_at = -1;
  logic cpl_wreq_ready_q = 1'b0;
  logic cpl_wdata_ready_q = 1'b0;
  logic cpl_wresp_valid_q = 1'b0;
  hnl_dma_wresp_t cpl_wresp_q;

  assign cpl_wreq_ready = cpl_wreq_ready_q;
  assign cpl_wdata_ready = cpl_wdata_ready_q;
  assign cpl_wresp_valid = cpl_wresp_valid_q;
  assign cpl_wresp = cpl_wresp_q;

  // Whether position a lies at or above position b of one queue
  function automatic bit at_or_above(int unsigned a, int unsigned b);
    return ((a - b) & 16'hFFFF) < 16'h8000;
  endfunction

  // Forget checked jobs in long runs
  bit forget_jobs = 1'b0;

  // Check one record against the descriptor and what its unit reported, and
  // return its record position. Records of one queue may arrive in any order,
  // but each goes to the position its descriptor took.
  function automatic int unsigned check_record(int q, logic [AXI_ADDR_W-1:0] addr,
                                               logic [255:0] beat);
    logic [31:0] status;
    int unsigned ring_index;
    int unsigned ring_entries;
    int unsigned pos;
    logic [AXI_ADDR_W-1:0] expected_addr;
    desc_t d;
    logic [31:0] want_tag;
    logic [7:0] want_code;
    logic [7:0] want_op;
    logic [127:0] want_counts;
    status = beat[CPL_STATUS*8+:32];
    ring_index = status[CPL_STATUS_RING_IDX_LSB+:16];
    ring_entries = 1 << q_cpl_size[q];
    pos = (ring_index - q_pos_offset[q]) & 16'hFFFF;
    expected_addr = q_cpl_base[q] + AXI_ADDR_W'(32 * (pos % ring_entries));
    if ($isunknown(status[CPL_STATUS_RING_IDX_LSB+:16])) begin
      fail($sformatf("queue %0d record with an unknown descriptor index", q));
    end
    if (`HNL_DIFFERS(addr, expected_addr)) begin
      fail($sformatf("queue %0d record for descriptor %0d at 0x%0h, expected 0x%0h", q,
                     ring_index, addr, expected_addr));
    end
    if (((pos - q_ack[q]) & 16'hFFFF) >= ring_entries) begin
      fail($sformatf(
           "queue %0d record %0d written over an unacknowledged one (ack %0d)", q, pos, q_ack[q]));
    end
    if (written_at.exists(key(q, pos))) begin
      fail($sformatf("queue %0d record position %0d written twice", q, pos));
    end
    written_at[key(q, pos)] = 1'b1;
    if (at_or_above(ring_index, q_next_record[q])) q_next_record[q] = ring_index + 1;
    q_records[q]++;
    if (!descs.exists(key(q, ring_index))) begin
      fail($sformatf("queue %0d record for descriptor %0d that was never posted", q, ring_index));
      return pos;
    end
    d = descs[key(q, ring_index)];
    want_counts = '0;
    want_tag = d.tag;
    want_op = 8'(d.op);
    if (d.read_error) begin
      want_tag  = '0;
      want_op   = 8'(OP_NONE);
      want_code = JOB_DESC_ERROR;
    end else if (bad_descriptor(d)) begin
      want_code = JOB_BAD_DESCRIPTOR;
    end else if (result_of.exists(d.tag)) begin
      want_code = result_of[d.tag].status;
      want_counts = {
        result_of[d.tag].mem_accesses,
        result_of[d.tag].calls,
        result_of[d.tag].crc_passes,
        result_of[d.tag].blocks
      };
    end else begin
      want_code = JOB_ABORTED;
      unstarted_records++;
      if (!q_aborting[q]) begin
        fail($sformatf("queue %0d descriptor %0d completed without running", q, ring_index));
      end
    end
    // Case inequality, so that an unknown bit in a record fails
    if (beat[CPL_TAG*8+:32] !== want_tag || status[7:0] !== want_code
        || status[15:8] !== want_op || beat[CPL_BLOCKS*8+:128] !== want_counts
        || beat[255:192] !== '0) begin
      fail($sformatf(
           {
             "queue %0d descriptor %0d record: tag 0x%0h status 0x%08h counts 0x%0h,",
             " expected tag 0x%0h code %0d op %0d counts 0x%0h"
           },
           q,
           ring_index,
           beat[31:0],
           status,
           beat[CPL_BLOCKS*8+:128],
           want_tag,
           want_code,
           want_op,
           want_counts
           ));
    end
    if (forget_jobs) begin
      result_of.delete(d.tag);
      dispatched.delete(d.tag);
      dispatch_cycle.delete(d.tag);
      dispatch_unit.delete(d.tag);
      duration_of.delete(d.tag);
    end
    return pos;
  endfunction

  // A failed write at pos hides every record at or above the lowest failed position
  function automatic void record_failed(int q, int unsigned pos);
    if (q_fail_valid[q] && at_or_above(pos, q_fail_pos[q])) return;
    q_fail_valid[q] = 1'b1;
    q_fail_pos[q] = pos;
    q_fail_cycle[q] = cycle;
    foreach (ok_at[k]) begin
      if ((k >> 16) == q && at_or_above(k & 16'hFFFF, pos)) begin
        ok_at.delete(k);
        q_ok[q]--;
        q_late_drops[q]++;
      end
    end
  endfunction

  // Enabling after a failed write goes on at the failed position
  function automatic void restart_after_failure(int q, int unsigned desc_head);
    if (!q_fail_valid[q]) return;
    foreach (written_at[k]) begin
      if ((k >> 16) == q && at_or_above(k & 16'hFFFF, q_fail_pos[q])) written_at.delete(k);
    end
    q_pos_offset[q] = (desc_head - q_fail_pos[q]) & 16'hFFFF;
    q_fail_valid[q] = 1'b0;
    q_failed[q] = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_queue.delete();
      response_queue.delete();
      cpl_wreq_ready_q  <= 1'b0;
      cpl_wdata_ready_q <= 1'b0;
      cpl_wresp_valid_q <= 1'b0;
    end else begin
      // Requests: ring bounds, buffer and length
      if (cpl_wreq_valid && cpl_wreq_ready_q) begin
        int q;
        q = int'(cpl_wreq.job_id);
        if (`HNL_DIFFERS(cpl_wreq.buffer, WBUF_CPL_RING) || $isunknown(cpl_wreq.job_id)
            || $isunknown(cpl_wreq.addr) || q >= NUM_QUEUES
            || `HNL_DIFFERS(cpl_wreq.bytes, XFER_LEN_W'(CPL_BYTES))) begin
          fail("completion request with the wrong buffer, queue or length");
        end else if (!bounds_match(
                q, WBUF_CPL_RING, q_cpl_base[q], 32'(CPL_BYTES) << q_cpl_size[q]
            )) begin
          fail($sformatf("queue %0d completion ring bounds not written", q));
        end else if (cpl_wreq.addr < q_cpl_base[q] || cpl_wreq.addr + CPL_BYTES
                     > q_cpl_base[q] + (AXI_ADDR_W'(CPL_BYTES) << q_cpl_size[q])) begin
          fail($sformatf("queue %0d completion write outside its ring", q));
        end
        write_queue.push_back('{addr: cpl_wreq.addr, queue_id: cpl_wreq.job_id[QUEUE_W-1:0]});
      end
      cpl_wreq_ready_q <= !cpl_block && ($urandom_range(99) >= stall_percent);

      // Data: store it unless an error is injected there, and check the record
      if (cpl_wdata_valid && cpl_wdata_ready_q) begin
        write_t w;
        bit failed;
        int unsigned pos;
        if (write_queue.size() == 0) begin
          fail("completion data without a request");
        end else begin
          w = write_queue.pop_front();
          failed = cpl_error_at.exists(w.addr);
          if (cpl_wdata.last !== 1'b1) fail("completion record not in one beat");
          pos = check_record(int'(w.queue_id), w.addr, cpl_wdata.data);
          if (!failed) begin
            for (int b = 0; b < cpl_bytes; b++) begin
              memory[w.addr+AXI_ADDR_W'(b)] = cpl_wdata.data[8*b+:8];
            end
          end
          response_queue.push_back('{due: cycle + $urandom_range(cpl_latency_min, cpl_latency_max),
                                   error: failed, queue_id: w.queue_id, pos: 16'(pos)});
        end
      end
      cpl_wdata_ready_q <= ($urandom_range(99) >= stall_percent);

      // Responses in order, one cycle each
      cpl_wresp_valid_q <= 1'b0;
      if (!cpl_wresp_valid_q && response_queue.size() != 0 && response_queue[0].due <= cycle) begin
        response_t r;
        int q;
        r = response_queue.pop_front();
        q = int'(r.queue_id);
        cpl_wresp_valid_q <= 1'b1;
        cpl_wresp_q.error <= r.error;
        cpl_wresp_q.out_of_bounds <= 1'b0;
        if (r.error) begin
          q_failed[q]++;
          record_failed(q, r.pos);
          if (release_armed) begin
            release_at = cycle + release_delay;
            release_armed = 1'b0;
          end
        end else if (q_fail_valid[q] && at_or_above(r.pos, q_fail_pos[q])) begin
          q_late_drops[q]++;
        end else begin
          q_ok[q]++;
          ok_at[key(q, r.pos)] = 1'b1;
          q_last_write_cycle[q] = cycle;
        end
      end

      if (release_at >= 0 && cycle >= release_at) begin
        slot_hold[release_slot] <= 1'b0;
        release_at = -1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decoder slots and the encoder
  // ---------------------------------------------------------------------------

  int unit_state[UNITS];
  hnl_job_t unit_job[UNITS];
  longint unit_start[UNITS];
  longint unit_end[UNITS];
  longint unit_stop_at[UNITS];
  bit unit_saw_stop[UNITS];
  hnl_job_result_t unit_result[UNITS];
  logic [UNITS-1:0] unit_free_q = '1;
  logic [UNITS-1:0] unit_done_q = '0;
  logic [UNITS-1:0] unit_busy_q = '0;
  logic [UNITS-1:0] unit_retiring_q = '0;
  int unsigned stops_seen = 0;
  int unsigned q_stops[NUM_QUEUES];
  longint dispatch_cycle[int unsigned];
  int dispatch_unit[int unsigned];

  // With second_jobs set, a slot takes a next job once its running job is half done,
  // as a core's slot does once the job's loads have ended, and starts it when the first
  // job's completion is taken
  bit second_jobs = 1'b0;
  bit unit_next[UNITS];
  hnl_job_t unit_next_job[UNITS];
  bit unit_next_stop[UNITS];
  int unsigned next_dispatches = 0;
  int unsigned next_stops_seen = 0;

  function automatic bit slot_takes_next(int u);
    return second_jobs && (u < SLOT_UNITS) && !unit_next[u]
        && (unit_state[u] == 2 || (unit_state[u] == 1
        && cycle >= unit_start[u] + (unit_end[u] - unit_start[u]) / 2));
  endfunction

  assign slot_free = unit_free_q[SLOT_UNITS-1:0] & ~slot_hold;
  assign slot_retiring = unit_retiring_q[SLOT_UNITS-1:0];
  assign enc_free = unit_free_q[ENC_UNIT];
  assign done_valid = unit_done_q[SLOT_UNITS-1:0];
  assign enc_done_valid = unit_done_q[ENC_UNIT];

  always_comb begin
    for (int s = 0; s < SLOT_UNITS; s++) done_result[s] = unit_result[s];
    enc_done_result = unit_result[ENC_UNIT];
    for (int c = 0; c < NUM_CORES; c++) begin
      core_busy[c] = unit_busy_q[2*c] || unit_busy_q[2*c+1];
    end
  end

  // Check a dispatched job against its descriptor and the bounds table
  function automatic void check_dispatch(int unit, hnl_job_t job);
    desc_t d;
    int q;
    int unsigned pos;
    q = int'(job.queue);
    if ($isunknown({job.queue, job.ring_idx, job.job_id})) begin
      fail($sformatf("unit %0d got a job for queue %b descriptor %b as job id %b", unit, job.queue,
                     job.ring_idx, job.job_id));
      return;
    end
    if (!descs.exists(key(q, job.ring_idx))) begin
      fail($sformatf(
           "unit %0d got a job for queue %0d descriptor %0d never posted", unit, q, job.ring_idx));
      return;
    end
    d = descs[key(q, job.ring_idx)];
    if (d.read_error || bad_descriptor(d)) begin
      fail($sformatf("queue %0d descriptor %0d dispatched though it is not a job", q, job.ring_idx
           ));
    end
    if (`HNL_DIFFERS(job.tag, d.tag) || `HNL_DIFFERS(job.op, hnl_op_e'(d.op))
        || `HNL_DIFFERS(job.profile, d.profile) || `HNL_DIFFERS(job.flag_et, d.flag_et)
        || `HNL_DIFFERS(job.flag_harq_combine, d.flag_harq_combine)
        || `HNL_DIFFERS(job.flag_harq_store, d.flag_harq_store)
        || `HNL_DIFFERS(job.chain_len, d.chain_len) || `HNL_DIFFERS(job.in_addr, d.in_addr)
        || `HNL_DIFFERS(job.out_addr, d.out_addr) || `HNL_DIFFERS(job.status_addr, d.status_addr)
        || `HNL_DIFFERS(job.harq_in_addr, d.harq_in_addr)
        || `HNL_DIFFERS(job.harq_out_addr, d.harq_out_addr) || `HNL_DIFFERS(job.in_len, d.in_len)
        || `HNL_DIFFERS(job.out_len, d.out_len) || `HNL_DIFFERS(job.status_len, d.status_len)
        || `HNL_DIFFERS(job.harq_len, d.harq_len)) begin
      fail($sformatf("queue %0d descriptor %0d dispatched with fields that differ", q, job.ring_idx
           ));
    end
    if (dispatched.exists(d.tag)) begin
      fail($sformatf("queue %0d descriptor %0d dispatched twice", q, job.ring_idx));
    end
    dispatched[d.tag] = 1'b1;
    dispatch_cycle[d.tag] = cycle;
    dispatch_unit[d.tag] = unit;
    if ((job.op == OP_DECODE) != (unit < SLOT_UNITS)) begin
      fail($sformatf("%s job sent to unit %0d", job.op.name(), unit));
    end
    if (unit < SLOT_UNITS && {core_awake[unit/2], core_clk_en[unit/2]} !== 2'b11) begin
      fail($sformatf("job dispatched to slot %0d on a core that is not awake", unit));
    end
    if (q_any_dispatch[q] && (((job.ring_idx - q_last_dispatch[q]) & 16'hFFFF) == 0
                              || ((job.ring_idx - q_last_dispatch[q]) & 16'hFFFF) > 16'h7FFF))
    begin
      fail($sformatf(
           "queue %0d dispatched descriptor %0d after %0d", q, job.ring_idx, q_last_dispatch[q]));
    end

    // Refuse a start at or above a failed position after the failure's own cycle. A
    // job reaches its slot four cycles after the block has chosen the slot.
    pos = (job.ring_idx - q_pos_offset[q]) & 16'hFFFF;
    if (q_fail_valid[q] && at_or_above(pos, q_fail_pos[q])
        && cycle > q_fail_cycle[q] + 1 + DISPATCH_LATENCY) begin
      fail($sformatf(
           "queue %0d descriptor %0d (position %0d) chosen %0d cycles after the failed write at %0d",
           q,
           job.ring_idx,
           pos,
           cycle - 1 - DISPATCH_LATENCY - q_fail_cycle[q],
           q_fail_pos[q]
           ));
    end

    q_any_dispatch[q]  = 1'b1;
    q_last_dispatch[q] = job.ring_idx;
    q_dispatches[q]++;
    if (!bounds_match(
            int'(job.job_id), WBUF_OUTPUT, d.out_addr, d.out_len
        ) || !bounds_match(
            int'(job.job_id), WBUF_STATUS, d.status_addr, d.status_len
        ) || !bounds_match(
            int'(job.job_id), WBUF_HARQ, d.harq_out_addr, d.harq_len
        )) begin
      fail($sformatf(
           "queue %0d descriptor %0d dispatched before its bounds were written", q, job.ring_idx));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UNITS; u++) begin
        unit_state[u] = 0;
        unit_next[u]  = 1'b0;
      end
      unit_free_q <= '1;
      unit_done_q <= '0;
      unit_busy_q <= '0;
      unit_retiring_q <= '0;
    end else begin
      for (int u = 0; u < unit_count; u++) begin
        logic dispatch_here;
        logic ready_here;
        hnl_stop_e stop_here;
        dispatch_here = (u < SLOT_UNITS) ? dispatch_valid[u] : enc_dispatch_valid;
        ready_here = (u < SLOT_UNITS) ? done_ready[u] : enc_done_ready;
        stop_here = (u < SLOT_UNITS) ? slot_stop[u] : enc_stop;
        if (u < SLOT_UNITS && unit_state[u] != 0 && core_clk_en[u/2] !== 1'b1) begin
          fail($sformatf("slot %0d lost its clock while busy", u));
        end
        // A next job waits behind the running one and sees its own stop
        if (u < SLOT_UNITS && unit_next[u] && slot_stop_next[u] != STOP_NONE && !unit_next_stop[u]) begin
          unit_next_stop[u] = 1'b1;
          next_stops_seen++;
        end
        if (unit_state[u] != 0 && dispatch_here && slot_takes_next(u)) begin
          check_dispatch(u, dispatch_job);
          unit_next[u] = 1'b1;
          unit_next_job[u] = dispatch_job;
          unit_next_stop[u] = 1'b0;
          next_dispatches++;
          dispatch_here = 1'b0;
        end
        if (u < SLOT_UNITS && dispatch_here && slot_hold[u]) begin
          fail($sformatf("dispatch to slot %0d, which is held not free", u));
        end
        case (unit_state[u])
          0: begin
            if (ready_here) fail($sformatf("done taken from idle unit %0d", u));
            if (dispatch_here) begin
              check_dispatch(u, dispatch_job);
              unit_job[u] = dispatch_job;
              unit_start[u] = cycle;
              unit_end[u] = cycle +
                  (duration_of.exists(dispatch_job.tag) ? duration_of[dispatch_job.tag] : 40);
              unit_stop_at[u] = 0;
              unit_saw_stop[u] = 1'b0;
              unit_state[u] = 1;
              unit_free_q[u] <= 1'b0;
            end
          end
          1: begin
            if (dispatch_here) fail($sformatf("dispatch to busy unit %0d", u));
            if (stop_here != STOP_NONE && !unit_saw_stop[u]) begin
              unit_saw_stop[u] = 1'b1;
              unit_stop_at[u]  = cycle + $urandom_range(50, 300);
              stops_seen++;
              q_stops[unit_job[u].queue]++;
            end
            if (cycle >= unit_end[u] || (unit_saw_stop[u] && cycle >= unit_stop_at[u])) begin
              unit_result[u] = slot_result(unit_job[u], unit_saw_stop[u], cycle - unit_start[u]);
              unit_state[u]  = 2;
              unit_done_q[u] <= 1'b1;
            end
          end
          default: begin
            if (dispatch_here) fail($sformatf("dispatch to busy unit %0d", u));
            if (unit_done_q[u] && ready_here) begin
              result_of[unit_job[u].tag] = unit_result[u];
              unit_state[u] = 0;
              unit_done_q[u] <= 1'b0;
              unit_free_q[u] <= 1'b1;

              // The next job moves up and starts now
              if (u < SLOT_UNITS && unit_next[u]) begin
                unit_job[u] = unit_next_job[u];
                unit_start[u] = cycle;
                unit_end[u] = cycle + (duration_of.exists(unit_job[u].tag) ?
                    duration_of[unit_job[u].tag] : 40);
                unit_saw_stop[u] = unit_next_stop[u];
                unit_stop_at[u] = cycle + $urandom_range(50, 300);
                unit_next[u] = 1'b0;
                unit_state[u] = 1;
                unit_free_q[u] <= 1'b0;
              end
            end
          end
        endcase
        if (u < SLOT_UNITS && unit_state[u] != 0) begin
          unit_free_q[u] <= slot_takes_next(u);
        end
        unit_busy_q[u] <= (unit_state[u] != 0);
        unit_retiring_q[u] <= (unit_state[u] == 2) && slot_takes_next(u);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Software side
  // ---------------------------------------------------------------------------

  task automatic write_q(input int q, input logic [7:0] offset, input logic [31:0] value,
                         input logic [1:0] want = AXI_RESP_OKAY);
    u_axil.write_check(queue_reg(q, offset), value, want);
  endtask

  task automatic read_q(input int q, input logic [7:0] offset, output logic [31:0] value);
    logic [1:0] resp;
    u_axil.read(queue_reg(q, offset), value, resp);
    if (resp !== AXI_RESP_OKAY) fail($sformatf("queue %0d register 0x%02h refused", q, offset));
    if ($isunknown(value)) begin
      fail($sformatf("queue %0d register 0x%02h read 0x%08h", q, offset, value));
    end
  endtask

  task automatic check_q(input int q, input logic [7:0] offset, input logic [31:0] want,
                         input logic [31:0] mask = 32'hFFFF_FFFF);
    u_axil.read_check(queue_reg(q, offset), want, mask);
  endtask

  task automatic setup_queue(input int q, input int desc_size, input int cpl_size, input bit high,
                             input bit irq_enable, input int irq_count = 0,
                             input int irq_timeout = 0);
    logic [31:0] head;
    logic [ 7:0] offsets[8];
    logic [31:0] values [8];
    write_q(q, Q_CTRL, 32'h0);
    q_desc_base[q] = 40'h12_0000_0000 + AXI_ADDR_W'(q) * 40'h10_0000;
    q_cpl_base[q] = 40'h34_0000_0000 + AXI_ADDR_W'(q) * 40'h10_0000 + 40'h40;
    q_desc_size[q] = desc_size;
    q_cpl_size[q] = cpl_size;
    offsets = '{
        Q_DESC_BASE_LO,
        Q_DESC_BASE_HI,
        Q_DESC_SIZE,
        Q_CPL_BASE_LO,
        Q_CPL_BASE_HI,
        Q_CPL_SIZE,
        Q_IRQ_COUNT,
        Q_IRQ_TIMEOUT
    };
    values = '{
        q_desc_base[q][31:0],
        32'(q_desc_base[q][AXI_ADDR_W-1:32]),
        32'(desc_size),
        q_cpl_base[q][31:0],
        32'(q_cpl_base[q][AXI_ADDR_W-1:32]),
        32'(cpl_size),
        32'(irq_count),
        32'(irq_timeout)
    };
    for (int n = 0; n < 8; n++) write_q(q, offsets[n], values[n]);
    read_q(q, Q_CPL_HEAD, head);
    q_ack[q] = head;
    write_q(q, Q_CPL_TAIL, head);
    write_q(q, Q_CTRL,
            32'((1 << Q_CTRL_ENABLE_BIT) | (int'(high) << Q_CTRL_HIGH_PRIORITY_BIT)
                           | (int'(irq_enable) << Q_CTRL_IRQ_ENABLE_BIT)));
  endtask

  // Descriptors are built in one place: post() queues a request that the
  // process below serves at the next clock edge
  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [1:0] op;
    logic [31:0] duration;
    logic read_error;
    logic [CHAIN_W-1:0] chain;
    logic stream;
    logic [DESC_CHANNEL_W-1:0] channel;
  } post_t;

  post_t post_pending[$];
  int unsigned post_ticket = 0;
  int unsigned post_served = 0;

  always @(posedge clk) begin
    while (post_pending.size() != 0) begin
      post_t request;
      desc_t d;
      logic [AXI_ADDR_W-1:0] addr;
      logic [511:0] bytes;
      int unsigned index;
      int q;
      request = post_pending.pop_front();
      q = int'(request.queue_id);
      index = q_tail[q];
      d = '0;
      d.tag = next_tag++;
      d.op = request.op;
      d.profile = PROFILE_IDX_W'($urandom);
      d.flag_et = 1'($urandom);
      d.flag_harq_combine = 1'($urandom);
      d.flag_harq_store = 1'($urandom);
      d.chain_len = request.chain;
      d.flag_stream = request.stream;
      d.channel = request.channel;
      d.in_addr = {8'h50, 32'($urandom)};
      d.out_addr = {8'h60, 32'($urandom)};
      d.status_addr = {8'h70, 32'($urandom)};
      d.harq_in_addr = {8'h80, 32'($urandom)};
      d.harq_out_addr = {8'h90, 32'($urandom)};
      d.in_len = $urandom;
      d.out_len = $urandom;
      d.status_len = $urandom;
      d.harq_len = $urandom;
      d.read_error = request.read_error;
      bytes = '0;
      bytes[DESC_CONTROL*8+:32] = {
        d.chain_len,
        d.channel,
        d.flag_stream,
        d.flag_harq_store,
        d.flag_harq_combine,
        d.flag_et,
        1'b0,
        d.profile,
        2'b0,
        d.op
      };
      bytes[DESC_TAG*8+:32] = d.tag;
      bytes[DESC_IN_ADDR*8+:64] = 64'(d.in_addr);
      bytes[DESC_OUT_ADDR*8+:64] = 64'(d.out_addr);
      bytes[DESC_STATUS_ADDR*8+:64] = 64'(d.status_addr);
      bytes[DESC_HARQ_IN_ADDR*8+:64] = 64'(d.harq_in_addr);
      bytes[DESC_HARQ_OUT_ADDR*8+:64] = 64'(d.harq_out_addr);
      bytes[DESC_IN_LEN*8+:32] = d.in_len;
      bytes[DESC_OUT_LEN*8+:32] = d.out_len;
      bytes[DESC_STATUS_LEN*8+:32] = d.status_len;
      bytes[DESC_HARQ_LEN*8+:32] = d.harq_len;
      addr = q_desc_base[q] + AXI_ADDR_W'(DESC_BYTES * (index % (1 << q_desc_size[q])));
      for (int b = 0; b < desc_bytes; b++) memory[addr+AXI_ADDR_W'(b)] = bytes[8*b+:8];
      descriptor_at[addr] = key(q, index);
      if (fetched_at.exists(addr)) fetched_at.delete(addr);
      if (requested_at.exists(addr)) requested_at.delete(addr);
      if (request.read_error) desc_error_at[addr] = 1'b1;
      else if (desc_error_at.exists(addr)) desc_error_at.delete(addr);
      descs[key(q, index)] = d;
      duration_of[d.tag] = request.duration;
      q_tail[q] = (index + 1) & 16'hFFFF;
      post_served++;
    end
  end

  // Write one descriptor at the tail; the doorbell is separate
  task automatic post(input int q, input hnl_op_e op, input int duration = 40,
                      input bit read_error = 1'b0, input int chain = 3, input bit stream = 1'b0,
                      input int channel = 0);
    int unsigned ticket;
    ticket = post_ticket++;
    post_pending.push_back('{queue_id: QUEUE_W'(q), op: op, duration: duration,
                           read_error: read_error, chain: CHAIN_W'(chain), stream: stream,
                           channel: DESC_CHANNEL_W'(channel)});
    while (post_served <= ticket) @(posedge clk);
  endtask

  task automatic doorbell(input int q);
    write_q(q, Q_DESC_TAIL, q_tail[q]);
  endtask

  // Acknowledge records up to a position; each must have been written with OKAY.
  // Acknowledged positions leave the reference, so that the next lap can take them.
  task automatic acknowledge_to(input int q, input logic [31:0] head);
    for (int unsigned pos = q_ack[q]; (pos & 16'hFFFF) != head; pos++) begin
      if (!ok_at.exists(key(q, pos & 16'hFFFF))) begin
        fail($sformatf("queue %0d head %0d shows position %0d, which has no record", q, head,
                       pos & 16'hFFFF));
        break;
      end
      ok_at.delete(key(q, pos & 16'hFFFF));
      written_at.delete(key(q, pos & 16'hFFFF));
    end
    q_ack[q] = head;
    write_q(q, Q_CPL_TAIL, head);
  endtask

  // Acknowledge every record that the head shows
  task automatic acknowledge(input int q);
    logic [31:0] head;
    read_q(q, Q_CPL_HEAD, head);
    acknowledge_to(q, head);
  endtask

  // Acknowledge in the background until told to stop
  bit auto_ack[NUM_QUEUES];

  initial begin
    for (int q = 0; q < NUM_QUEUES; q++) auto_ack[q] = 1'b0;
    forever begin
      repeat (37) @(posedge clk);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (auto_ack[q] && rst_n && q_ok[q] != q_ack[q]) acknowledge(q);
      end
    end
  end

  task automatic wait_ok(input int q, input int unsigned count, input string what);
    longint start;
    start = cycle;
    while (q_ok[q] < count) begin
      @(posedge clk);
      if (cycle - start > 60000) begin
        fail($sformatf("%s: queue %0d wrote %0d of %0d records", what, q, q_ok[q], count));
        break;
      end
    end
  endtask

  task automatic wait_status(input int q, input int bit_index, input bit value, input string what);
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      read_q(q, Q_STATUS, status);
      if (cycle - start > 60000) begin
        fail($sformatf("%s: queue %0d status 0x%08h", what, q, status));
        break;
      end
    end while (status[bit_index] != value);
  endtask

  task automatic wait_idle(input string what);
    longint start;
    start = cycle;
    while (busy !== 1'b0 || unit_free_q != '1) begin
      @(posedge clk);
      if (cycle - start > 60000) begin
        fail($sformatf("%s: design still busy", what));
        break;
      end
    end
  endtask

  // The head passes written records one a cycle, so it may still be on its way
  task automatic wait_head(input int q, input logic [31:0] want, input string what);
    logic [31:0] head;
    longint start;
    start = cycle;
    do begin
      read_q(q, Q_CPL_HEAD, head);
      if (cycle - start > 2 * CPL_FLAGS + 100) begin
        fail($sformatf("%s: queue %0d completion head %0d, expected %0d", what, q, head, want));
        break;
      end
    end while (head != want);
  endtask

  // Every descriptor consumed so far has exactly one record, written or dropped
  task automatic check_accounts(input int q, input string what);
    logic [31:0] head;
    logic [31:0] cpl_head;
    logic [31:0] dropped;
    wait_head(q, q_ok[q] & 16'hFFFF, what);
    read_q(q, Q_DESC_HEAD, head);
    read_q(q, Q_CPL_HEAD, cpl_head);
    read_q(q, Q_DROPPED, dropped);
    if (head != (q_tail[q] & 16'hFFFF)) begin
      fail($sformatf("%s: queue %0d head %0d, tail %0d", what, q, head, q_tail[q]));
    end
    if (cpl_head != (q_ok[q] & 16'hFFFF)) begin
      fail($sformatf("%s: queue %0d completion head %0d, %0d written", what, q, cpl_head, q_ok[q]));
    end
    if (((q_ok[q] + dropped + q_discarded[q]) & 16'hFFFF) != head) begin
      fail($sformatf(
           "%s: queue %0d consumed %0d, written %0d, dropped %0d, discarded %0d",
           what,
           q,
           head,
           q_ok[q],
           dropped,
           q_discarded[q]
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt monitor
  // ---------------------------------------------------------------------------

  longint irq_rise[NUM_QUEUES];
  longint irq_fall[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] irq_q = '0;

  always @(posedge clk) begin
    irq_q <= irq;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (irq[q] && !irq_q[q]) irq_rise[q] = cycle;
      if (!irq[q] && irq_q[q]) irq_fall[q] = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Channels reported for stream jobs ended without dispatch
  // ---------------------------------------------------------------------------

  int skip_seen[$];

  always @(posedge clk) begin
    if (rst_n && skip_valid !== 1'b0) begin
      if ($isunknown({skip_valid, skip_channel})) fail("chain report unknown");
      else skip_seen.push_back(int'(skip_channel));
    end
  end

  // Compare the reports with the channels of the given jobs, in order
  function automatic void check_skips(string what, int expected[$]);
    string seen_list;
    string expected_list;
    seen_list = "";
    expected_list = "";
    foreach (skip_seen[n]) seen_list = {seen_list, $sformatf(" %0d", skip_seen[n])};
    foreach (expected[n]) expected_list = {expected_list, $sformatf(" %0d", expected[n])};
    $display("  %s: channels reported:%s (expected:%s)", what, seen_list, expected_list);
    if (seen_list != expected_list) begin
      fail($sformatf("%s: channels reported:%s, expected:%s", what, seen_list, expected_list));
    end
    skip_seen.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Positions go on from the head, and descriptors from Q_DESC_HEAD
  task automatic resync_positions(input int q);
    logic [31:0] desc_head;
    logic [31:0] cpl_head;
    read_q(q, Q_DESC_HEAD, desc_head);
    read_q(q, Q_CPL_HEAD, cpl_head);
    q_pos_offset[q] = (desc_head - cpl_head) & 16'hFFFF;
  endtask

  task automatic reset_reference();
    written_at.delete();
    ok_at.delete();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_tail[q] = 0;
      q_next_record[q] = 0;
      q_pos_offset[q] = 0;
      q_fail_valid[q] = 1'b0;
      q_fail_pos[q] = 0;
      q_ack[q] = 0;
      q_ok[q] = 0;
      q_failed[q] = 0;
      q_late_drops[q] = 0;
      q_records[q] = 0;
      q_discarded[q] = 0;
      q_aborting[q] = 1'b0;
      q_dispatches[q] = 0;
      q_any_dispatch[q] = 1'b0;
      q_stops[q] = 0;
      auto_ack[q] = 1'b0;
    end
  endtask

  task automatic test_basic();
    $display("test: four queues, both classes, encode and decode (cycle %0d)", cycle);
    u_axil.read_check(REG_STATUS, 32'h0);
    u_axil.read_check(REG_CORE_AWAKE, 32'h0);
    setup_queue(0, 4, 4, 1'b1, 1'b0);
    setup_queue(1, 4, 3, 1'b0, 1'b0);
    setup_queue(2, 5, 4, 1'b1, 1'b0);
    setup_queue(3, 4, 5, 1'b0, 1'b0);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      auto_ack[q] = 1'b1;
      for (int n = 0; n < 12; n++) begin
        post(q, ($urandom_range(4) == 0) ? OP_ENCODE : OP_DECODE, $urandom_range(20, 200));
      end
    end
    post(1, OP_NONE);
    post(1, OP_DECODE);
    post(2, OP_DECODE, 30, 1'b0, 0);
    post(2, hnl_op_e'(2'd3));
    post(2, OP_ENCODE);
    for (int q = 0; q < NUM_QUEUES; q++) doorbell(q);

    // Nothing moves until the global enable is set
    repeat (200) @(posedge clk);
    if (q_dispatches[0] != 0 || q_records[0] != 0) fail("jobs ran with CTRL.ENABLE low");
    if (desc_reads != 0) fail($sformatf("%0d descriptors read with CTRL.ENABLE low", desc_reads));
    for (int q = 0; q < NUM_QUEUES; q++) check_q(q, Q_DESC_HEAD, 32'h0);
    u_axil.write_check(REG_CTRL, 32'h1);
    for (int q = 0; q < NUM_QUEUES; q++) wait_ok(q, q_tail[q], "basic");
    wait_idle("basic");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      acknowledge(q);
      check_accounts(q, "basic");
      check_q(q, Q_STATUS, 32'h1);
      auto_ack[q] = 1'b0;
    end
    u_axil.read_check(REG_STATUS, 32'h0);
    u_axil.read_check(REG_SLOT_BUSY, 32'h0);
  endtask

  // The next job of a queue arrived from memory well before now
  function automatic bit high_job_waiting(int q);
    int unsigned index;
    logic [AXI_ADDR_W-1:0] addr;
    index = (q_last_dispatch[q] + 1) & 16'hFFFF;
    if (index == q_tail[q]) return 1'b0;
    addr = q_desc_base[q] + AXI_ADDR_W'(DESC_BYTES * (index % (1 << q_desc_size[q])));
    return descriptor_at.exists(
        addr
    ) && descriptor_at[addr] == key(
        q, index
    ) && fetched_at.exists(
        addr
    ) && fetched_at[addr] + 10 < cycle;
  endfunction

  // High class first, round robin inside it
  task automatic test_priority();
    int dispatches_at_fill;
    int low_during_backlog;
    int worst_gap;
    $display("test: priority classes and round robin (cycle %0d)", cycle);
    desc_latency_min = 3;
    desc_latency_max = 6;
    setup_queue(0, 4, 5, 1'b1, 1'b0);
    setup_queue(1, 4, 5, 1'b1, 1'b0);
    setup_queue(2, 5, 5, 1'b0, 1'b0);
    for (int q = 0; q < 3; q++) q_dispatches[q] = 0;
    for (int q = 0; q < 3; q++) begin
      auto_ack[q] = 1'b1;
      for (int n = 0; n < 14; n++) post(q, OP_DECODE, 400);
    end
    for (int q = 0; q < 3; q++) doorbell(q);

    // After every slot has been filled once, a freed slot goes to the low queue
    // only when neither high queue's next job had arrived from memory
    dispatches_at_fill = 0;
    low_during_backlog = 0;
    worst_gap = 0;
    while (q_dispatches[0] + q_dispatches[1] + q_dispatches[2] < SLOT_UNITS) @(posedge clk);
    begin
      int unsigned low_seen;
      low_seen = q_dispatches[2];
      while (q_dispatches[0] < 12 || q_dispatches[1] < 12) begin
        int gap;
        @(posedge clk);
        gap = int'(q_dispatches[0]) - int'(q_dispatches[1]);
        if (gap < 0) gap = -gap;
        if (gap > worst_gap) worst_gap = gap;
        if (q_dispatches[2] != low_seen) begin
          low_seen = q_dispatches[2];
          for (int q = 0; q < 2; q++) begin
            if (high_job_waiting(q)) low_during_backlog++;
          end
        end
        if (cycle > 400000) break;
      end
    end
    if (low_during_backlog != 0) begin
      fail($sformatf(
           "low queue dispatched %0d jobs while a high queue's job waited", low_during_backlog));
    end
    if (worst_gap > 2) fail($sformatf("round robin drifted by %0d dispatches", worst_gap));
    $display("  high queues %0d and %0d, low %0d dispatched", q_dispatches[0], q_dispatches[1],
             q_dispatches[2]);
    for (int q = 0; q < 3; q++) wait_ok(q, q_tail[q], "priority");
    wait_idle("priority");
    for (int q = 0; q < 3; q++) begin
      acknowledge(q);
      check_accounts(q, "priority");
      auto_ack[q] = 1'b0;
    end
    desc_latency_min = 5;
    desc_latency_max = 40;
  endtask

  // A queue waiting for the encoder does not hold up others; order stays per queue
  task automatic test_encoder_blocking();
    int unsigned first_enc;
    longint enc_start;
    longint enc_end;
    int decodes_meanwhile;
    $display("test: queue waiting for the encoder (cycle %0d)", cycle);
    for (int q = 1; q < 4; q++) auto_ack[q] = 1'b1;
    post(3, OP_ENCODE, 600);
    post(3, OP_ENCODE, 100);
    first_enc = descs[key(3, (q_tail[3]-2)&16'hFFFF)].tag;
    doorbell(3);
    while (!dispatched.exists(first_enc)) @(posedge clk);
    post(1, OP_ENCODE, 100);
    post(1, OP_DECODE, 50);
    post(1, OP_DECODE, 50);
    doorbell(1);
    for (int n = 0; n < 6; n++) post(2, OP_DECODE, 50);
    doorbell(2);
    for (int q = 1; q < 4; q++) wait_ok(q, q_tail[q], "encoder");
    wait_idle("encoder");
    enc_start = dispatch_cycle[first_enc];
    enc_end = enc_start + 600;
    decodes_meanwhile = 0;
    for (int n = 0; n < 6; n++) begin
      int unsigned tag;
      tag = descs[key(2, (q_tail[2]-6+n)&16'hFFFF)].tag;
      if (dispatch_cycle[tag] > enc_start && dispatch_cycle[tag] < enc_end) decodes_meanwhile++;
    end
    if (decodes_meanwhile != 6) begin
      fail($sformatf("only %0d decode jobs ran while the encoder was busy", decodes_meanwhile));
    end
    for (int q = 1; q < 4; q++) begin
      acknowledge(q);
      check_accounts(q, "encoder");
      auto_ack[q] = 1'b0;
    end
  endtask

  // One queue's completion ring fills and is never drained while another runs
  task automatic test_full_ring();
    logic [31:0] value;
    longint start;
    $display("test: full completion ring on one queue (cycle %0d)", cycle);
    write_q(0, Q_CTRL, 32'h0);
    setup_queue(0, 4, 2, 1'b1, 1'b0);
    setup_queue(1, 5, 4, 1'b0, 1'b0);
    auto_ack[1] = 1'b1;
    for (int n = 0; n < 10; n++) post(0, OP_DECODE, 30);
    for (int n = 0; n < 20; n++) post(1, ($urandom_range(3) == 0) ? OP_ENCODE : OP_DECODE, 60);
    doorbell(0);
    doorbell(1);
    wait_ok(1, q_tail[1], "full ring, other queue");
    wait_ok(0, q_ack[0] + 4, "full ring");
    repeat (300) @(posedge clk);
    if (q_ok[0] != q_ack[0] + 4) begin
      fail($sformatf("full ring: %0d records in a ring of 4", q_ok[0] - q_ack[0]));
    end
    read_q(0, Q_DESC_HEAD, value);
    if (value != ((q_tail[0] - 6) & 16'hFFFF)) begin
      fail($sformatf(
           "full ring: %0d descriptors fetched, expected 4 of 10",
           (value - (q_tail[0] - 10)) & 16'hFFFF
           ));
    end

    // Free two records: exactly two more jobs run
    q_ack[0] = q_ack[0] + 2;
    write_q(0, Q_CPL_TAIL, q_ack[0] & 16'hFFFF);
    wait_ok(0, q_ack[0] + 4, "full ring after two acks");
    repeat (300) @(posedge clk);
    check_q(0, Q_DESC_HEAD, (q_tail[0] - 4) & 16'hFFFF);

    // Abort the full queue: nothing is in flight, so it finishes at once
    q_aborting[0] = 1'b1;
    start = cycle;
    write_q(0, Q_CTRL, 32'h4);
    wait_status(0, Q_STATUS_ABORT_DONE_BIT, 1'b1, "abort of the full queue");
    if (cycle - start > 200) fail("abort of a full queue waited for software");
    check_q(0, Q_ABORT_FIRST, (q_tail[0] - 4) & 16'hFFFF);
    check_q(0, Q_ABORT_COUNT, 32'd4);
    q_discarded[0] += 4;
    check_accounts(0, "full ring");
    q_next_record[0] = q_tail[0];
    resync_positions(0);
    q_aborting[0] = 1'b0;
    wait_ok(1, q_tail[1], "full ring, other queue");
    acknowledge(1);
    check_accounts(1, "full ring");
    auto_ack[1] = 1'b0;
    acknowledge(0);
  endtask

  // A queue whose oldest job runs long writes the records behind it ahead of
  // the head, holds at most its cap of entries and runs at most 128 positions
  // past the head
  bit cpl_block = 1'b0;

  task automatic test_queue_cap();
    int unsigned base;
    int unsigned long_tag;
    int unsigned ok_before;
    int unsigned other_before;
    logic [31:0] head;
    logic [31:0] start_head;
    $display("test: records ahead of a long job, per-queue cap and flag window (cycle %0d)",
             cycle);
    setup_queue(0, 5, 6, 1'b0, 1'b0);
    setup_queue(1, 4, 4, 1'b0, 1'b0);
    read_q(0, Q_CPL_HEAD, start_head);
    base = q_tail[0];
    ok_before = q_ok[0];
    post(0, OP_DECODE, 4000);
    long_tag = descs[key(0, base)].tag;
    for (int n = 0; n < 28; n++) post(0, OP_DECODE, 20);
    doorbell(0);
    repeat (1500) @(posedge clk);
    read_q(0, Q_DESC_HEAD, head);
    if (((head - base) & 16'hFFFF) != 29) begin
      fail($sformatf("ahead: %0d descriptors fetched behind a long job, expected 29",
                     (head - base) & 16'hFFFF));
    end
    if (q_ok[0] != ok_before + 28) begin
      fail($sformatf("ahead: %0d records written behind a long job, expected 28",
                     q_ok[0] - ok_before));
    end
    check_q(0, Q_CPL_HEAD, start_head);

    // Another queue still gets entries and finishes first
    auto_ack[1] = 1'b1;
    for (int n = 0; n < 6; n++) post(1, OP_DECODE, 20);
    doorbell(1);
    wait_ok(1, q_ok[1] + 6, "queue cap, other queue");
    if (result_of.exists(long_tag)) fail("ahead: the other queue waited for the long job");
    wait_ok(0, ok_before + 29, "ahead");
    wait_idle("ahead");
    wait_head(0, (start_head + 29) & 16'hFFFF, "ahead");
    acknowledge(0);
    acknowledge(1);
    check_accounts(0, "ahead");
    check_accounts(1, "ahead");

    // With the completion port held, ended jobs keep their entries. The queue
    // stops at its cap, and the other queue still fetches its own reserve, but
    // no more, because queues 2 and 3 keep theirs.
    cpl_block = 1'b1;
    base = q_tail[0];
    ok_before = q_ok[0];
    other_before = q_ok[1];
    for (int n = 0; n < 28; n++) post(0, OP_DECODE, 20);
    doorbell(0);
    repeat (1500) @(posedge clk);
    read_q(0, Q_DESC_HEAD, head);
    if (((head - base) & 16'hFFFF) != CPL_QUEUE_CAP) begin
      fail($sformatf(
           "queue cap: %0d descriptors fetched with the records held, expected %0d",
           (head - base) & 16'hFFFF,
           CPL_QUEUE_CAP
           ));
    end
    base = q_tail[1];
    for (int n = 0; n < 6; n++) post(1, OP_DECODE, 20);
    doorbell(1);
    repeat (500) @(posedge clk);
    read_q(1, Q_DESC_HEAD, head);
    if (((head - base) & 16'hFFFF) != CPL_QUEUE_RESERVE) begin
      fail($sformatf(
           "queue cap: the other queue fetched %0d of 6 with the first at its cap, expected %0d",
           (head - base) & 16'hFFFF,
           CPL_QUEUE_RESERVE
           ));
    end
    cpl_block = 1'b0;
    wait_ok(0, ok_before + 28, "queue cap");
    wait_ok(1, other_before + 6, "queue cap, other queue");
    wait_idle("queue cap");
    acknowledge(0);
    acknowledge(1);
    check_accounts(0, "queue cap");
    check_accounts(1, "queue cap");
    auto_ack[1] = 1'b0;

    // A long job holds the head: the queue takes exactly 128 positions from it
    setup_queue(0, 8, 8, 1'b0, 1'b0);
    read_q(0, Q_CPL_HEAD, start_head);
    base = q_tail[0];
    ok_before = q_ok[0];
    post(0, OP_DECODE, 9000);
    for (int n = 0; n < CPL_FLAGS + 12; n++) post(0, OP_DECODE, 20);
    doorbell(0);
    repeat (7000) @(posedge clk);
    read_q(0, Q_DESC_HEAD, head);
    if (((head - base) & 16'hFFFF) != CPL_FLAGS) begin
      fail($sformatf("flag window: %0d descriptors fetched behind a long job, expected %0d",
                     (head - base) & 16'hFFFF, CPL_FLAGS));
    end
    check_q(0, Q_CPL_HEAD, start_head);
    wait_ok(0, ok_before + CPL_FLAGS + 13, "flag window");
    wait_idle("flag window");
    acknowledge(0);
    check_accounts(0, "flag window");
  endtask

  // Two busy queues whose record writes are answered late fill the buffer up to
  // the reserves of the other two, and the high-priority queue 2 then reads its
  // descriptor at once. Descriptors with no operation complete at the fetch, so
  // only their record writes hold their entries.
  localparam int RESERVE_LATE = 6000;
  localparam int RESERVE_READ_BOUND = 50;

  task automatic check_fetched(input int q, input int unsigned base, input int unsigned want,
                               input string what);
    logic [31:0] head;
    read_q(q, Q_DESC_HEAD, head);
    if (((head - base) & 16'hFFFF) != want) begin
      fail($sformatf("%s: queue %0d fetched %0d descriptors, expected %0d", what, q,
                     (head - base) & 16'hFFFF, want));
    end
  endtask

  task automatic test_queue_reserve();
    int unsigned base[NUM_QUEUES];
    int unsigned ok_before[NUM_QUEUES];
    logic [AXI_ADDR_W-1:0] addr;
    longint rung;
    int unsigned others;
    $display("test: every queue keeps its reserve of completion entries (cycle %0d)", cycle);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 5, 5, q == 2, 1'b0);
      base[q] = q_tail[q];
      ok_before[q] = q_ok[q];
    end
    cpl_latency_min = RESERVE_LATE;
    cpl_latency_max = RESERVE_LATE;

    // Fill from queues 0 and 1
    for (int n = 0; n < 26; n++) post(0, OP_NONE);
    doorbell(0);
    repeat (300) @(posedge clk);
    for (int n = 0; n < 26; n++) post(1, OP_NONE);
    doorbell(1);
    repeat (600) @(posedge clk);
    others = CPL_ENTRIES - CPL_QUEUE_CAP - 2 * CPL_QUEUE_RESERVE;
    check_fetched(0, base[0], CPL_QUEUE_CAP, "reserve");
    check_fetched(1, base[1], others, "reserve");
    $display("  queues 0 and 1 checked with their records unanswered (cycle %0d)", cycle);

    // Queue 2 must read its descriptor at once
    addr = q_desc_base[2] + AXI_ADDR_W'(DESC_BYTES * (q_tail[2] % (1 << q_desc_size[2])));
    post(2, OP_NONE);
    rung = cycle;
    doorbell(2);
    while (!requested_at.exists(addr) && cycle - rung <= RESERVE_READ_BOUND) @(posedge clk);
    if (!requested_at.exists(addr)) begin
      fail($sformatf("reserve: queue 2 read no descriptor within %0d cycles of its doorbell write",
                     RESERVE_READ_BOUND));
    end

    // Queues 3 and 2 fill their reserves, and the buffer is then full
    for (int n = 0; n < CPL_QUEUE_RESERVE + 1; n++) post(3, OP_NONE);
    doorbell(3);
    for (int n = 0; n < CPL_QUEUE_RESERVE; n++) post(2, OP_NONE);
    doorbell(2);
    repeat (300) @(posedge clk);
    check_fetched(0, base[0], CPL_QUEUE_CAP, "reserve, buffer full");
    check_fetched(1, base[1], others, "reserve, buffer full");
    check_fetched(2, base[2], CPL_QUEUE_RESERVE, "reserve, buffer full");
    check_fetched(3, base[3], CPL_QUEUE_RESERVE, "reserve, buffer full");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q_ok[q] != ok_before[q]) fail("reserve: a record write was answered before the checks");
    end

    // Answer on time again, and every queue runs to its tail
    cpl_latency_min = 1;
    cpl_latency_max = 30;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      wait_ok(q, ok_before[q] + ((q_tail[q] - base[q]) & 16'hFFFF), "reserve");
    end
    wait_idle("reserve");
    $display("  queue 2 read its first descriptor %0d cycles after its doorbell write",
             requested_at[addr] - rung);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      acknowledge(q);
      check_accounts(q, "reserve");
    end
  endtask

  // Abort with jobs running, staged and posted but not fetched
  task automatic test_abort();
    logic [31:0] value;
    int unsigned dispatches_before;
    int unsigned running;
    int unsigned first;
    int unsigned recorded;
    $display("test: abort with jobs in flight (cycle %0d)", cycle);
    setup_queue(2, 5, 5, 1'b0, 1'b0);
    auto_ack[2] = 1'b1;
    for (int n = 0; n < 24; n++) post(2, OP_DECODE, 3000);
    // Abort once every slot is busy, so jobs also wait in staging
    dispatches_before = q_dispatches[2];
    doorbell(2);
    while (q_dispatches[2] < dispatches_before + SLOT_UNITS) @(posedge clk);
    repeat (100) @(posedge clk);
    unstarted_records = 0;
    stops_seen = 0;
    q_aborting[2] = 1'b1;
    write_q(2, Q_CTRL, 32'h5);
    write_q(2, Q_CTRL, 32'h1, AXI_RESP_SLVERR);
    wait_status(2, Q_STATUS_ABORT_DONE_BIT, 1'b1, "abort");
    check_q(2, Q_STATUS, 32'h8);
    wait_idle("abort");
    recorded = q_records[2];
    if (stops_seen < SLOT_UNITS) begin
      fail($sformatf("only %0d running jobs were stopped", stops_seen));
    end
    if (unstarted_records == 0) fail("abort: no staged job completed as aborted");
    read_q(2, Q_ABORT_FIRST, value);
    first = value;
    if (first != (q_next_record[2] & 16'hFFFF)) begin
      fail($sformatf("abort: first discarded %0d, expected %0d", first, q_next_record[2]));
    end
    check_q(2, Q_ABORT_COUNT, (q_tail[2] - first) & 16'hFFFF);
    $display("  %0d stopped, %0d never started, %0d discarded", stops_seen, unstarted_records,
             (q_tail[2] - first) & 16'hFFFF);
    q_discarded[2] += (q_tail[2] - first) & 16'hFFFF;
    check_accounts(2, "abort");
    q_next_record[2] = q_tail[2];
    resync_positions(2);
    q_aborting[2] = 1'b0;

    // Re-enable and run again
    write_q(2, Q_CTRL, 32'h1);
    for (int n = 0; n < 3; n++) post(2, OP_DECODE, 40);
    doorbell(2);
    wait_ok(2, q_ok[2] + 3, "after abort");
    check_q(2, Q_STATUS, 32'h1);
    auto_ack[2] = 1'b0;
    acknowledge(2);
  endtask

  // Staged stream jobs that an abort or a dropped record position ends without dispatch
  // are reported to their channels in ring order, and no other job is. It leaves positions
  // dropped and descriptors discarded, so it runs last before the reset.
  task automatic test_stream_skip();
    logic [31:0] value;
    logic [31:0] head;
    logic [AXI_ADDR_W-1:0] bad_addr;
    int unsigned start;
    int unsigned first;
    int unsigned dispatches_before;
    int unsigned ok_before;
    int expected[$];
    int none[$];
    desc_t d;
    $display("test: chains reported for stream jobs ended without dispatch (cycle %0d)", cycle);
    skip_seen.delete();

    // Abort with every slot held, so the fetched jobs wait in staging. A stream descriptor
    // with L = 0 is refused and reports nothing.
    setup_queue(1, 5, 5, 1'b0, 1'b0);
    auto_ack[1] = 1'b1;
    slot_hold <= '1;
    start = q_tail[1];
    post(1, OP_DECODE, 40, 1'b0, 0, 1'b1, 2);
    post(1, OP_DECODE, 40, 1'b0, 3, 1'b1, 5);
    post(1, OP_DECODE, 40, 1'b0, 3, 1'b1, 9);
    post(1, OP_DECODE, 40, 1'b0, 3, 1'b0, 0);
    post(1, OP_DECODE, 40, 1'b0, 3, 1'b1, 12);
    doorbell(1);
    repeat (400) @(posedge clk);
    unstarted_records = 0;
    q_aborting[1] = 1'b1;
    write_q(1, Q_CTRL, 32'h5);
    wait_status(1, Q_STATUS_ABORT_DONE_BIT, 1'b1, "stream abort");
    wait_idle("stream abort");
    read_q(1, Q_ABORT_FIRST, value);
    first = value;
    for (int unsigned index = start; index != first; index = (index + 1) & 16'hFFFF) begin
      d = descs[key(1, index)];
      if (d.flag_stream && !bad_descriptor(d)) expected.push_back(int'(d.channel));
    end
    $display("  %0d never started, %0d discarded", unstarted_records, (q_tail[1] - first) & 16'hFFFF);
    if (unstarted_records == 0) fail("stream abort: no staged job completed as aborted");
    check_skips("stream abort", expected);
    expected.delete();
    q_discarded[1] += (q_tail[1] - first) & 16'hFFFF;
    check_accounts(1, "stream abort");
    q_next_record[1] = q_tail[1];
    resync_positions(1);
    q_aborting[1] = 1'b0;
    auto_ack[1] = 1'b0;

    // A failed record write of a running job drops the jobs staged behind it. The job
    // behind those is not fetched until the queue is enabled again, and then runs.
    setup_queue(3, 5, 4, 1'b0, 1'b1);
    bad_addr = q_cpl_base[3] + AXI_ADDR_W'(32 * (q_ack[3] % 16));
    cpl_error_at[bad_addr] = 1'b1;
    slot_hold <= ~SLOT_UNITS'(1);
    dispatches_before = q_dispatches[3];
    post(3, OP_DECODE, 600);
    post(3, OP_DECODE, 40, 1'b0, 3, 1'b0, 0);
    post(3, OP_DECODE, 40, 1'b0, 3, 1'b1, 4);
    post(3, OP_DECODE, 40, 1'b0, 3, 1'b1, 6);
    doorbell(3);
    while (q_dispatches[3] == dispatches_before) @(posedge clk);
    slot_hold <= '1;
    wait_status(3, Q_STATUS_HALTED_BIT, 1'b1, "stream record error");
    wait_idle("stream record error");
    expected = '{4};
    check_skips("stream record error", expected);
    read_q(3, Q_DESC_HEAD, head);
    cpl_error_at.delete(bad_addr);
    acknowledge(3);
    ok_before = q_ok[3];
    restart_after_failure(3, head);
    q_next_record[3] = head;

    // Dispatched stream jobs report nothing
    slot_hold <= '0;
    write_q(3, Q_CTRL, 32'h1);
    post(3, OP_DECODE, 40, 1'b0, 3, 1'b1, 8);
    post(3, OP_DECODE, 40, 1'b0, 3, 1'b1, 11);
    doorbell(3);
    wait_ok(3, ok_before + 3, "stream jobs dispatched");
    acknowledge(3);
    check_skips("stream jobs dispatched", none);
  endtask

  // A descriptor read fails while earlier jobs of its queue run
  task automatic test_desc_error();
    int unsigned base;
    int unsigned ok_before;
    logic [31:0] value;
    $display("test: descriptor read error with jobs in flight (cycle %0d)", cycle);
    setup_queue(1, 4, 4, 1'b0, 1'b1, 0, 0);
    auto_ack[3] = 1'b1;
    base = q_tail[1];
    ok_before = q_ok[1];
    for (int n = 0; n < 8; n++) post(1, OP_DECODE, 400, n == 4);
    for (int n = 0; n < 8; n++) post(3, OP_DECODE, 100);
    doorbell(1);
    doorbell(3);
    wait_status(1, Q_STATUS_HALTED_BIT, 1'b1, "descriptor error");
    check_q(1, Q_STATUS, 32'h0000_0112, 32'h0000_0F1F);
    if (irq[1] !== 1'b1) fail("descriptor error did not raise the interrupt");
    if (q_ok[1] != ok_before + 5) begin
      fail($sformatf("descriptor error: %0d records, expected 5", q_ok[1] - ok_before));
    end
    for (int n = 0; n < 4; n++) begin
      if (!result_of.exists(descs[key(1, base+n)].tag)) begin
        fail($sformatf("job %0d before the error did not run", n));
      end
    end
    for (int n = 4; n < 8; n++) begin
      if (dispatched.exists(descs[key(1, base+n)].tag)) begin
        fail($sformatf("job %0d at or after the error ran", n));
      end
    end
    check_q(1, Q_DESC_HEAD, (base + 5) & 16'hFFFF);
    read_q(1, Q_DROPPED, value);
    if (value != 0) fail("descriptor error dropped records");

    // Fix the ring and enable again: the rest runs
    acknowledge(1);
    for (int n = 5; n < 8; n++) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = q_desc_base[1] + AXI_ADDR_W'(DESC_BYTES * ((base + n) % 16));
      if (desc_error_at.exists(addr)) desc_error_at.delete(addr);
    end
    write_q(1, Q_CTRL, 32'h9);
    if (irq[1] !== 1'b0) fail("interrupt still high after enabling the halted queue");
    wait_ok(1, ok_before + 8, "after descriptor error");
    wait_ok(3, q_tail[3], "beside descriptor error");
    acknowledge(1);
    acknowledge(3);
    check_accounts(1, "descriptor error");
    check_accounts(3, "descriptor error");
    auto_ack[3] = 1'b0;
    write_q(1, Q_CTRL, 32'h1);
  endtask

  // A completion write fails
  task automatic test_cpl_error();
    logic [31:0] value;
    logic [AXI_ADDR_W-1:0] bad_addr;
    int unsigned good_before;
    $display("test: failed completion write (cycle %0d)", cycle);
    setup_queue(3, 5, 4, 1'b1, 1'b1);
    good_before = q_ok[3];
    stops_seen = 0;
    bad_addr = q_cpl_base[3] + AXI_ADDR_W'(32 * ((q_ack[3] + 3) % 16));
    cpl_error_at[bad_addr] = 1'b1;
    for (int n = 0; n < 12; n++) post(3, OP_DECODE, 60 + 40 * n);
    doorbell(3);
    wait_status(3, Q_STATUS_HALTED_BIT, 1'b1, "completion error");
    check_q(3, Q_STATUS, 32'h0000_0212, 32'h0000_0F1F);
    if (irq[3] !== 1'b1) fail("completion error did not raise the interrupt");
    write_q(3, Q_CTRL, 32'h1, AXI_RESP_SLVERR);
    wait_idle("completion error");
    repeat (50) @(posedge clk);
    if (stops_seen == 0) fail("running jobs of the halted queue were not stopped");
    if (q_ok[3] != good_before + 3) begin
      fail($sformatf("completion error: %0d records written, expected 3", q_ok[3] - good_before));
    end
    read_q(3, Q_DROPPED, value);
    $display("  %0d written, %0d dropped", q_ok[3] - good_before, value);
    if (value == 0) fail("nothing counted as dropped");
    begin
      logic [31:0] head;
      read_q(3, Q_DESC_HEAD, head);
      if (((q_ok[3] + value) & 16'hFFFF) != head) begin
        fail($sformatf(
             "completion error: consumed %0d, written %0d, dropped %0d", head, q_ok[3], value));
      end
      cpl_error_at.delete(bad_addr);
      acknowledge(3);
      write_q(3, Q_CTRL, 32'h1);
      restart_after_failure(3, head);
      q_next_record[3] = head;
      for (int n = 0; n < 4; n++) post(3, OP_DECODE, 40);
      doorbell(3);
      wait_ok(3, q_ok[3] + ((q_tail[3] - head) & 16'hFFFF), "after completion error");
      acknowledge(3);
      check_q(3, Q_DESC_HEAD, q_tail[3] & 16'hFFFF);
      check_q(3, Q_DROPPED, 32'h0);
    end
    write_q(3, Q_CTRL, 32'h1);
  endtask

  // Three jobs, the second record's write fails, then disable and enable
  task automatic test_cpl_error_enable();
    logic [AXI_ADDR_W-1:0] bad_addr;
    logic [31:0] head;
    int unsigned good_before;
    $display("test: enabling after a failed completion write (cycle %0d)", cycle);
    setup_queue(0, 4, 4, 1'b0, 1'b1);
    good_before = q_ok[0];
    bad_addr = q_cpl_base[0] + AXI_ADDR_W'(32 * ((q_ack[0] + 1) % 16));
    cpl_error_at[bad_addr] = 1'b1;
    post(0, OP_DECODE, 40);
    post(0, OP_DECODE, 60);
    post(0, OP_DECODE, 3000);
    doorbell(0);

    // Halted with cause 2 and ENABLE cleared
    wait_status(0, Q_STATUS_HALTED_BIT, 1'b1, "enable after completion error");
    if (unit_free_q == '1) fail("enable after completion error: no job left in flight");
    check_q(0, Q_STATUS, 32'h0000_0212);
    check_q(0, Q_CTRL, 32'h8);

    // Refused while records are in flight, with no effect
    write_q(0, Q_CTRL, 32'hB, AXI_RESP_SLVERR);
    check_q(0, Q_CTRL, 32'h8);
    wait_idle("enable after completion error");
    repeat (20) @(posedge clk);
    if (q_ok[0] != good_before + 1) begin
      fail($sformatf(
           "enable after completion error: %0d records written, expected 1", q_ok[0] - good_before
           ));
    end
    check_q(0, Q_DROPPED, 32'd2);
    check_q(0, Q_STATUS, 32'h0000_0212);

    // ENABLE = 0 clears nothing, ENABLE = 1 clears the halt and the count
    write_q(0, Q_CTRL, 32'h8);
    check_q(0, Q_STATUS, 32'h0000_0212);
    check_q(0, Q_DROPPED, 32'd2);
    cpl_error_at.delete(bad_addr);
    read_q(0, Q_DESC_HEAD, head);
    write_q(0, Q_CTRL, 32'h9);
    check_q(0, Q_STATUS, 32'h1);
    check_q(0, Q_DROPPED, 32'h0);
    check_q(0, Q_CTRL, 32'h9);
    if (irq[0] !== 1'b0) fail("enable after completion error: interrupt still high");

    // The queue runs again from the next descriptor. Enabling cleared
    // Q_DROPPED, so the two dropped records join the discarded count.
    q_discarded[0] += 2;
    restart_after_failure(0, head);
    q_next_record[0] = head;
    acknowledge(0);
    post(0, OP_DECODE, 40);
    doorbell(0);
    wait_ok(0, q_ok[0] + 1, "after enabling");
    wait_idle("after enabling");
    acknowledge(0);
    check_accounts(0, "enable after completion error");
    write_q(0, Q_CTRL, 32'h1);
  endtask

  // Post four jobs on queue 2 with the record write two above the head set to
  // fail, and wait until it has failed while the oldest job still runs
  task automatic start_failure_ahead(input string what, output logic [AXI_ADDR_W-1:0] bad_addr,
                                     output logic [31:0] start_head, output int unsigned ok_before,
                                     output int unsigned long_tag, output int unsigned base);
    setup_queue(2, 4, 4, 1'b0, 1'b1);
    read_q(2, Q_CPL_HEAD, start_head);
    ok_before = q_ok[2];
    bad_addr = q_cpl_base[2] + AXI_ADDR_W'(32 * ((start_head + 2) % 16));
    cpl_error_at[bad_addr] = 1'b1;
    long_tag = next_tag;
    base = q_tail[2];
    post(2, OP_DECODE, 3000);
    post(2, OP_DECODE, 20);
    post(2, OP_DECODE, 40);
    post(2, OP_DECODE, 6000);
    doorbell(2);

    repeat (800) @(posedge clk);
    if (result_of.exists(long_tag)) fail($sformatf("%s: the long job ended too soon", what));
    if (q_failed[2] != 1) fail($sformatf("%s: %0d failed writes", what, q_failed[2]));
    check_q(2, Q_STATUS, 32'h1, 32'h3);
    check_q(2, Q_CPL_HEAD, start_head);
  endtask

  // A record written ahead, then a failed write above it while the oldest job
  // runs: the head passes the two below the failure and stops there
  task automatic test_cpl_error_ahead();
    logic [AXI_ADDR_W-1:0] bad_addr;
    logic [31:0] start_head;
    logic [31:0] head;
    int unsigned ok_before;
    int unsigned long_tag;
    int unsigned base;
    $display("test: failed completion write above a record written ahead (cycle %0d)", cycle);

    // Fetching has stopped, the head waits for the oldest job, nothing halts yet
    start_failure_ahead("failure ahead", bad_addr, start_head, ok_before, long_tag, base);
    check_q(2, Q_DROPPED, 32'd2);

    // Clearing ENABLE is taken, and the jobs below the failure still run.
    // Setting it again is refused while a job is in flight.
    write_q(2, Q_CTRL, 32'h8);
    check_q(2, Q_CTRL, 32'h8);
    write_q(2, Q_CTRL, 32'h9, AXI_RESP_SLVERR);
    check_q(2, Q_CTRL, 32'h8);

    // The oldest job ends: the head passes it and the record written ahead
    wait_status(2, Q_STATUS_HALTED_BIT, 1'b1, "failure ahead");
    check_q(2, Q_STATUS, 32'h0000_0212, 32'h0000_0F1F);
    check_q(2, Q_CPL_HEAD, (start_head + 2) & 16'hFFFF);
    if (q_ok[2] != ok_before + 2) begin
      fail($sformatf("failure ahead: %0d records shown, expected 2", q_ok[2] - ok_before));
    end
    wait_idle("failure ahead");
    check_q(2, Q_DROPPED, 32'd2);
    read_q(2, Q_DESC_HEAD, head);
    if (((head - base) & 16'hFFFF) != 4) fail("failure ahead: not four jobs fetched");

    // Enabled again, the next job takes the failed position
    enable_after_failure(2, bad_addr, 2, "after failure ahead");
    write_q(2, Q_CTRL, 32'h1);
  endtask

  // Enable a queue again after a failed write, an abort or both: the next job
  // takes the failed position, and the dropped records join the discarded ones
  task automatic enable_after_failure(input int q, input logic [AXI_ADDR_W-1:0] bad_addr,
                                      input int unsigned dropped, input string what);
    logic [31:0] head;
    int unsigned ok_before;
    cpl_error_at.delete(bad_addr);
    acknowledge(q);
    read_q(q, Q_DESC_HEAD, head);
    q_discarded[q] += dropped;
    write_q(q, Q_CTRL, 32'h9);
    check_q(q, Q_STATUS, 32'h1);
    check_q(q, Q_DROPPED, 32'h0);
    restart_after_failure(q, head);
    q_aborting[q] = 1'b0;
    ok_before = q_ok[q];
    for (int n = 0; n < 2; n++) post(q, OP_DECODE, 30);
    doorbell(q);
    wait_ok(q, ok_before + 2, what);
    wait_idle(what);
    acknowledge(q);
    check_accounts(q, what);
  endtask

  // Abort after a failed record write while the oldest job runs below it, then
  // an abort of a queue that has already halted
  task automatic test_cpl_abort_failed();
    logic [AXI_ADDR_W-1:0] bad_addr;
    logic [31:0] start_head;
    int unsigned ok_before;
    int unsigned long_tag;
    int unsigned base;
    $display("test: abort after a failed completion write (cycle %0d)", cycle);

    // The write two above the head fails while the oldest job runs
    start_failure_ahead("abort after failure", bad_addr, start_head, ok_before, long_tag, base);
    write_q(2, Q_CTRL, 32'hB, AXI_RESP_SLVERR);
    check_q(2, Q_CTRL, 32'h9);

    // The abort is taken, and only a write with ENABLE set is refused while it runs
    q_aborting[2] = 1'b1;
    write_q(2, Q_CTRL, 32'hC);
    check_q(2, Q_CTRL, 32'hC);
    write_q(2, Q_CTRL, 32'h9, AXI_RESP_SLVERR);
    check_q(2, Q_CTRL, 32'hC);

    // The long job stops with ABORTED at its own position, and the head
    // passes it and the record written ahead and halts at the failure
    wait_status(2, Q_STATUS_ABORT_DONE_BIT, 1'b1, "abort after failure");
    wait_idle("abort after failure");
    check_q(2, Q_STATUS, 32'h0000_021A, 32'h0000_0F1F);
    check_q(2, Q_CTRL, 32'h8);
    if (!result_of.exists(long_tag) || result_of[long_tag].status != JOB_ABORTED) begin
      fail("abort after failure: the long job was not stopped by the abort");
    end
    check_q(2, Q_CPL_HEAD, (start_head + 2) & 16'hFFFF);
    if (q_ok[2] != ok_before + 2) begin
      fail($sformatf("abort after failure: %0d records shown, expected 2", q_ok[2] - ok_before));
    end
    check_q(2, Q_DROPPED, 32'd2);
    check_q(2, Q_DESC_HEAD, (base + 4) & 16'hFFFF);
    check_q(2, Q_ABORT_FIRST, (base + 4) & 16'hFFFF);
    check_q(2, Q_ABORT_COUNT, 32'h0);
    enable_after_failure(2, bad_addr, 2, "after abort after failure");

    // A failure at the head halts the queue, and an abort of it then ends at once
    read_q(2, Q_CPL_HEAD, start_head);
    bad_addr = q_cpl_base[2] + AXI_ADDR_W'(32 * (start_head % 16));
    cpl_error_at[bad_addr] = 1'b1;
    post(2, OP_DECODE, 30);
    post(2, OP_DECODE, 30);
    doorbell(2);
    wait_status(2, Q_STATUS_HALTED_BIT, 1'b1, "abort of a halted queue");
    wait_idle("abort of a halted queue");
    check_q(2, Q_STATUS, 32'h0000_0212, 32'h0000_0F1F);
    q_aborting[2] = 1'b1;
    write_q(2, Q_CTRL, 32'hC);
    wait_status(2, Q_STATUS_ABORT_DONE_BIT, 1'b1, "abort of a halted queue");
    check_q(2, Q_STATUS, 32'h0000_021A, 32'h0000_0F1F);
    check_q(2, Q_CPL_HEAD, start_head);
    check_q(2, Q_DROPPED, 32'd2);
    enable_after_failure(2, bad_addr, 2, "after abort of a halted queue");
    write_q(2, Q_CTRL, 32'h1);
  endtask

  // Abort that also sets IRQ_ENABLE: the line rises with ABORT_DONE
  task automatic test_abort_irq();
    logic [31:0] value;
    int unsigned dispatches_before;
    int unsigned first;
    $display("test: abort with the interrupt enabled (cycle %0d)", cycle);
    setup_queue(2, 5, 5, 1'b0, 1'b0);
    auto_ack[2] = 1'b1;
    for (int n = 0; n < 6; n++) post(2, OP_DECODE, 3000);
    dispatches_before = q_dispatches[2];
    doorbell(2);
    while (q_dispatches[2] < dispatches_before + 3) @(posedge clk);
    q_aborting[2] = 1'b1;
    write_q(2, Q_CTRL, 32'hC);
    check_q(2, Q_CTRL, 32'hC);
    write_q(2, Q_CTRL, 32'h1, AXI_RESP_SLVERR);
    check_q(2, Q_CTRL, 32'hC);
    wait_status(2, Q_STATUS_ABORT_DONE_BIT, 1'b1, "abort with interrupt");
    wait_idle("abort with interrupt");
    auto_ack[2] = 1'b0;
    acknowledge(2);
    repeat (4) @(posedge clk);
    check_q(2, Q_STATUS, 32'h18);
    check_q(2, Q_CTRL, 32'h8);
    check_q(2, Q_DROPPED, 32'h0);
    u_axil.read_check(REG_IRQ_STATUS, 32'h4, 32'h4);
    if (irq[2] !== 1'b1) fail("abort with interrupt: line low after ABORT_DONE");
    read_q(2, Q_ABORT_FIRST, value);
    first = value;
    q_discarded[2] += (q_tail[2] - first) & 16'hFFFF;
    check_accounts(2, "abort with interrupt");
    q_next_record[2] = q_tail[2];
    resync_positions(2);
    q_aborting[2] = 1'b0;

    // Enabling clears ABORT_DONE and the line
    write_q(2, Q_CTRL, 32'h9);
    check_q(2, Q_STATUS, 32'h1);
    if (irq[2] !== 1'b0) fail("abort with interrupt: line high after enabling");
    write_q(2, Q_CTRL, 32'h1);
  endtask

  // Clearing CTRL.ENABLE stops fetch and dispatch, and running jobs finish
  task automatic test_global_enable();
    logic [31:0] head_before;
    logic [31:0] rung_head;
    int unsigned reads_before;
    int unsigned dispatches_start;
    int unsigned dispatches_before;
    int unsigned ok_start;
    int unsigned rung_ok;
    $display("test: global enable stops fetch and dispatch (cycle %0d)", cycle);
    setup_queue(1, 5, 5, 1'b0, 1'b0);
    auto_ack[1] = 1'b1;
    for (int n = 0; n < 20; n++) post(1, OP_DECODE, 400);
    dispatches_start = q_dispatches[1];
    ok_start = q_ok[1];
    doorbell(1);
    while (q_dispatches[1] < dispatches_start + 2) @(posedge clk);
    u_axil.write_check(REG_CTRL, 32'h0);

    // Let reads already granted return, then nothing more may move
    repeat (200) @(posedge clk);
    reads_before = desc_reads;
    dispatches_before = q_dispatches[1];
    read_q(1, Q_DESC_HEAD, head_before);
    if (head_before == (q_tail[1] & 16'hFFFF)) fail("global enable: every descriptor was fetched");

    // A queue with empty staging rung while low is not fetched either
    read_q(0, Q_DESC_HEAD, rung_head);
    rung_ok = q_ok[0];
    for (int n = 0; n < 4; n++) post(0, OP_DECODE, 40);
    doorbell(0);
    repeat (2000) @(posedge clk);
    if (desc_reads != reads_before) begin
      fail($sformatf(
           "global enable: %0d descriptors read with CTRL.ENABLE low", desc_reads - reads_before));
    end
    if (q_dispatches[1] != dispatches_before) fail("global enable: job dispatched while low");
    check_q(1, Q_DESC_HEAD, head_before);
    check_q(0, Q_DESC_HEAD, rung_head);
    if (unit_free_q != '1) fail("global enable: running jobs did not finish");
    if (q_ok[1] - ok_start != q_dispatches[1] - dispatches_start) begin
      fail($sformatf(
           "global enable: %0d records for %0d jobs run",
           q_ok[1] - ok_start,
           q_dispatches[1] - dispatches_start
           ));
    end

    // Set it again: the rest runs
    u_axil.write_check(REG_CTRL, 32'h1);
    wait_ok(1, q_tail[1], "global enable");
    wait_ok(0, rung_ok + 4, "global enable");
    wait_idle("global enable");
    acknowledge(1);
    acknowledge(0);
    check_accounts(1, "global enable");
    check_accounts(0, "global enable");
    auto_ack[1] = 1'b0;
  endtask

  // Interrupts by count and by timeout
  task automatic test_interrupts();
    longint written;
    $display("test: interrupt count and timeout (cycle %0d)", cycle);
    setup_queue(0, 4, 4, 1'b1, 1'b1, 3, 0);
    post(0, OP_DECODE, 20);
    post(0, OP_DECODE, 20);
    doorbell(0);
    wait_ok(0, q_ok[0] + 2, "interrupt count");
    repeat (20) @(posedge clk);
    if (irq[0] !== 1'b0) fail("interrupt raised below the count");
    post(0, OP_DECODE, 20);
    doorbell(0);
    wait_ok(0, q_ok[0] + 1, "interrupt count");
    repeat (4) @(posedge clk);
    if (irq[0] !== 1'b1) fail("interrupt not raised at the count");
    u_axil.read_check(REG_IRQ_STATUS, 32'h1, 32'h1);
    acknowledge(0);
    repeat (3) @(posedge clk);
    if (irq[0] !== 1'b0) fail("interrupt not cleared by the acknowledgement");

    // Timeout only
    write_q(0, Q_IRQ_COUNT, 32'd0);
    write_q(0, Q_IRQ_TIMEOUT, 32'd300);
    post(0, OP_DECODE, 20);
    doorbell(0);
    wait_ok(0, q_ok[0] + 1, "interrupt timeout");
    written = q_last_write_cycle[0];
    while (!irq[0] && cycle < written + 400) @(posedge clk);
    @(posedge clk);
    if (irq[0] !== 1'b1 || irq_rise[0] < written + 300 || irq_rise[0] > written + 304) begin
      fail($sformatf(
           "timeout interrupt rose %0d cycles after the record, expected 300 to 304",
           irq_rise[0] - written
           ));
    end
    acknowledge(0);
    repeat (3) @(posedge clk);
    if (irq[0] !== 1'b0) fail("timeout interrupt not cleared by the acknowledgement");

    // A disabled interrupt stays low
    write_q(0, Q_CTRL, 32'h3);
    post(0, OP_DECODE, 20);
    doorbell(0);
    wait_ok(0, q_ok[0] + 1, "interrupt disabled");
    repeat (400) @(posedge clk);
    if (irq[0] !== 1'b0) fail("interrupt raised with IRQ_ENABLE low");
    check_q(0, Q_STATUS, 32'h01, 32'h1F);
    acknowledge(0);
  endtask

  // Awake cores are filled first, and idle cores go to sleep
  task automatic test_power();
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned dispatches_before;
    $display("test: dispatch and core power (cycle %0d)", cycle);
    write_q(0, Q_IRQ_TIMEOUT, 32'd0);
    wait_idle("power");
    repeat (40) @(posedge clk);
    u_axil.read_check(REG_CORE_AWAKE, 32'h0);
    if (core_clk_en !== '0 || core_mem_en !== '0) fail("idle cores keep their enables high");
    for (int n = 0; n < 6; n++) begin
      post(0, OP_DECODE, 30);
      doorbell(0);
      wait_ok(0, q_ok[0] + 1, "power");
      acknowledge(0);
    end
    for (int n = 0; n < 6; n++) begin
      int unsigned tag;
      tag = descs[key(0, (q_tail[0]-6+n)&16'hFFFF)].tag;
      if (dispatch_unit[tag] / 2 != 0) begin
        fail($sformatf("single jobs went to core %0d", dispatch_unit[tag] / 2));
      end
    end
    for (int n = 0; n < 4; n++) post(0, OP_DECODE, 2000);
    dispatches_before = q_dispatches[0];
    doorbell(0);
    while (q_dispatches[0] < dispatches_before + 4) @(posedge clk);
    repeat (20) @(posedge clk);
    u_axil.read(REG_CORE_AWAKE, value, resp);
    if (`HNL_DIFFERS(value, 32'h3)) fail($sformatf("four jobs woke cores 0x%02h, expected 0x03", value));
    wait_ok(0, q_ok[0] + 4, "power");
    acknowledge(0);
    wait_idle("power");
    repeat (40) @(posedge clk);
    u_axil.read_check(REG_CORE_AWAKE, 32'h0);
  endtask

  // Slots take next jobs behind running ones, and an abort reaches jobs that wait there
  task automatic test_next_jobs();
    int unsigned dispatches_before;
    $display("test: next jobs behind running ones (cycle %0d)", cycle);
    second_jobs = 1'b1;
    next_dispatches = 0;
    next_stops_seen = 0;
    setup_queue(1, 5, 5, 1'b0, 1'b0);
    setup_queue(3, 5, 5, 1'b0, 1'b0);
    auto_ack[1] = 1'b1;
    auto_ack[3] = 1'b1;
    for (int n = 0; n < 2 * SLOT_UNITS; n++) post(1, OP_DECODE, $urandom_range(600, 1200));
    doorbell(1);
    wait_ok(1, q_tail[1], "next jobs");
    if (next_dispatches == 0) fail("no job was dispatched behind a running one");
    $display("  %0d jobs dispatched behind running ones", next_dispatches);

    // Long jobs fill every slot, then jobs of an aborted queue wait behind them
    for (int n = 0; n < SLOT_UNITS; n++) post(1, OP_DECODE, 3000);
    dispatches_before = q_dispatches[1];
    doorbell(1);
    while (q_dispatches[1] < dispatches_before + SLOT_UNITS) @(posedge clk);
    for (int n = 0; n < 4; n++) post(3, OP_DECODE, 200);
    dispatches_before = q_dispatches[3];
    doorbell(3);
    while (q_dispatches[3] < dispatches_before + 4) @(posedge clk);
    q_aborting[3] = 1'b1;
    write_q(3, Q_CTRL, 32'h4);
    wait_status(3, Q_STATUS_ABORT_DONE_BIT, 1'b1, "abort of next jobs");
    wait_idle("next jobs");
    if (next_stops_seen == 0) fail("no stop reached a job waiting behind a running one");
    q_aborting[3] = 1'b0;
    check_accounts(1, "next jobs");
    auto_ack[1] = 1'b0;
    auto_ack[3] = 1'b0;
    acknowledge(1);
    acknowledge(3);
    write_q(3, Q_CTRL, 32'h1);
    second_jobs = 1'b0;
  endtask

  // Reset with traffic on every queue, then an access in the first cycle
  task automatic test_reset();
    logic [ 1:0] first_bresp;
    logic [ 1:0] first_rresp;
    logic [31:0] first_data;
    $display("test: reset in mid-traffic (cycle %0d)", cycle);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      setup_queue(q, 4, 4, q[0], 1'b1, 2, 500);
      auto_ack[q] = 1'b1;
      for (int n = 0; n < 10; n++)
      post(q, ($urandom_range(3) == 0) ? OP_ENCODE : OP_DECODE, $urandom_range(50, 500));
      doorbell(q);
    end
    repeat (600) @(posedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) auto_ack[q] = 1'b0;
    repeat (100) @(posedge clk);
    if (busy !== 1'b1 || q_records[0] + q_records[1] + q_records[2] + q_records[3] == 0) begin
      fail("reset test: no traffic in flight when the reset came");
    end
    u_axil.abandon = 1'b1;
    u_axil.quiet();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    u_axil.flush();
    u_axil.abandon = 1'b0;
    reset_reference();
    descs.delete();
    bounds_table.delete();
    desc_error_at.delete();
    cpl_error_at.delete();
    rst_n <= 1'b1;
    u_axil.access_now(queue_reg(0, Q_DESC_BASE_LO), 32'h0000_1000, queue_reg(0, Q_CTRL),
                      first_bresp, first_data, first_rresp);
    if (first_bresp !== AXI_RESP_OKAY || first_rresp !== AXI_RESP_OKAY || first_data !== 0) begin
      fail($sformatf(
           "first access after reset: %0d %0d 0x%08h", first_bresp, first_rresp, first_data));
    end
    check_q(0, Q_DESC_BASE_LO, 32'h0000_1000);

    // Base bits below the entry size and reserved size bits ignore writes
    write_q(1, Q_DESC_BASE_LO, 32'h0000_107F);
    check_q(1, Q_DESC_BASE_LO, 32'h0000_1040);
    write_q(1, Q_CPL_BASE_LO, 32'h0000_203F);
    check_q(1, Q_CPL_BASE_LO, 32'h0000_2020);
    write_q(1, Q_DESC_SIZE, 32'hFFFF_FF13);
    check_q(1, Q_DESC_SIZE, 32'h0000_0003);
    write_q(1, Q_CPL_SIZE, 32'h0000_0125);
    check_q(1, Q_CPL_SIZE, 32'h0000_0005);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      check_q(q, Q_STATUS, 32'h0);
      check_q(q, Q_DESC_HEAD, 32'h0);
      check_q(q, Q_CPL_HEAD, 32'h0);
      check_q(q, Q_DROPPED, 32'h0);
    end
    u_axil.read_check(REG_CTRL, 32'h0);
    u_axil.read_check(REG_STATUS, 32'h0);
    u_axil.read_check(REG_IRQ_STATUS, 32'h0);
    if (irq !== '0 || busy !== 1'b0) fail("interrupt or busy after reset");
    repeat (30) @(posedge clk);
    if (core_clk_en !== '0) fail("cores awake after reset");

    // The design runs again
    u_axil.write_check(REG_CTRL, 32'h1);
    for (int q = 0; q < 2; q++) begin
      setup_queue(q, 4, 4, 1'b0, 1'b0);
      auto_ack[q] = 1'b1;
      for (int n = 0; n < 6; n++) post(q, OP_DECODE, 50);
      post(q, OP_ENCODE, 50);
      doorbell(q);
    end
    for (int q = 0; q < 2; q++) wait_ok(q, q_tail[q], "after reset");
    wait_idle("after reset");
    for (int q = 0; q < 2; q++) begin
      acknowledge(q);
      check_accounts(q, "after reset");
    end
  endtask


  // ---------------------------------------------------------------------------
  // Ring index wrap
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] ctrl_value(int q, bit enable, bit irq_enable, bit abort = 1'b0);
    return 32'((int'(enable) << Q_CTRL_ENABLE_BIT) | (int'(q[0]) << Q_CTRL_HIGH_PRIORITY_BIT)
               | (int'(abort) << Q_CTRL_ABORT_BIT) | (int'(irq_enable) << Q_CTRL_IRQ_ENABLE_BIT));
  endfunction

  // Record positions that posted descriptors take and software has not acknowledged
  function automatic int unsigned unacknowledged(int q);
    return (q_tail[q] - q_pos_offset[q] - q_ack[q]) & 16'hFFFF;
  endfunction

  // No unit holds a job of the queue and none of its records is on the bus
  function automatic bit queue_quiet(int q);
    for (int u = 0; u < unit_count; u++) begin
      if (unit_state[u] != 0 && int'(unit_job[u].queue) == q) return 1'b0;
      if (unit_next[u] && int'(unit_next_job[u].queue) == q) return 1'b0;
    end
    foreach (write_queue[n]) if (int'(write_queue[n].queue_id) == q) return 1'b0;
    foreach (response_queue[n]) if (int'(response_queue[n].queue_id) == q) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_queue_quiet(input int q, input string what);
    longint start;
    start = cycle;
    while (!queue_quiet(q)) begin
      @(posedge clk);
      if (cycle - start > 60000) begin
        fail($sformatf("%s: queue %0d still has jobs", what, q));
        break;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_failed(input int q, input int unsigned count, input string what);
    longint start;
    start = cycle;
    while (q_failed[q] < count) begin
      @(posedge clk);
      if (cycle - start > 60000) begin
        fail($sformatf("%s: queue %0d saw %0d failed writes of %0d", what, q, q_failed[q], count));
        break;
      end
    end
  endtask

  // Post short jobs, one in eight an encode job, and wait until all are in memory
  task automatic post_short(input int q, input int count);
    int unsigned last;
    for (int n = 0; n < count; n++) begin
      last = post_ticket++;
      post_pending.push_back('{queue_id: QUEUE_W'(q),
                             op: ($urandom_range(7) == 0) ? OP_ENCODE : OP_DECODE,
                             duration: $urandom_range(2, 6), read_error: 1'b0, chain: CHAIN_W'(3),
                             stream: 1'b0, channel: '0});
    end
    while (post_served <= last) @(posedge clk);
  endtask

  // Run short jobs through a queue, acknowledging whenever half its ring shows
  task automatic run_jobs(input int q, input int unsigned count, input string what);
    int unsigned left;
    int unsigned ring;
    int unsigned reported;
    left = count;
    ring = 1 << q_cpl_size[q];
    reported = 0;
    while (left != 0 || unacknowledged(q) != 0) begin
      int unsigned batch;
      int unsigned want;
      longint start;
      batch = ring - unacknowledged(q);
      if (batch > left) batch = left;
      if (batch != 0) begin
        post_short(q, batch);
        doorbell(q);
        left -= batch;
      end

      want = (unacknowledged(q) < ring / 2) ? unacknowledged(q) : ring / 2;
      start = cycle;
      while (((q_ok[q] - q_ack[q]) & 16'hFFFF) < want) begin
        @(posedge clk);
        if (cycle - start > 20000) begin
          fail($sformatf("%s: queue %0d stopped at descriptor %0d", what, q, q_tail[q]));
          return;
        end
      end
      acknowledge(q);

      if (count - left >= reported + 16384) begin
        reported += 16384;
        $display("  queue %0d: %0d jobs run, descriptor tail %0d (cycle %0d)", q, reported,
                 q_tail[q], cycle);
      end
    end
  endtask

  // Four jobs from position start: a doorbell past the ring is refused, the
  // interrupt rises at the fourth pending record, and an acknowledgement past
  // the head is refused
  task automatic wrap_irq_ack(input int q, input string what);
    logic [31:0] start;
    int unsigned ok_before;
    longint since;
    start = q_ack[q];
    ok_before = q_ok[q];
    write_q(q, Q_IRQ_COUNT, 32'd4);
    write_q(q, Q_CTRL, ctrl_value(q, 1'b1, 1'b1));

    // Refuse a doorbell of 17 descriptors
    write_q(q, Q_DESC_TAIL, (q_tail[q] + 17) & 16'hFFFF, AXI_RESP_SLVERR);
    check_q(q, Q_DESC_TAIL, q_tail[q]);

    // Stay below the count with three records
    since = cycle;
    for (int n = 0; n < 3; n++) post(q, OP_DECODE, 4);
    doorbell(q);
    wait_ok(q, ok_before + 3, what);
    wait_head(q, (start + 3) & 16'hFFFF, what);
    repeat (20) @(posedge clk);
    if (irq[q] !== 1'b0 || irq_rise[q] >= since) begin
      fail($sformatf("%s: interrupt raised with three records pending", what));
    end

    // Reach it with the fourth
    post(q, OP_DECODE, 4);
    doorbell(q);
    wait_ok(q, ok_before + 4, what);
    wait_head(q, (start + 4) & 16'hFFFF, what);
    repeat (2) @(posedge clk);
    if (irq[q] !== 1'b1) fail($sformatf("%s: interrupt low with four records pending", what));
    u_axil.read_check(REG_IRQ_STATUS, 32'(1 << q), 32'(1 << q));
    check_q(q, Q_STATUS, 32'h11, 32'h1F);

    // Acknowledge two, refuse one past the head, then take the rest
    acknowledge_to(q, (start + 2) & 16'hFFFF);
    repeat (3) @(posedge clk);
    if (irq[q] !== 1'b0) fail($sformatf("%s: interrupt high with two records pending", what));
    write_q(q, Q_CPL_TAIL, (start + 5) & 16'hFFFF, AXI_RESP_SLVERR);
    check_q(q, Q_CPL_TAIL, (start + 2) & 16'hFFFF);
    acknowledge(q);
    check_q(q, Q_CPL_TAIL, (start + 4) & 16'hFFFF);
    write_q(q, Q_IRQ_COUNT, 32'd0);
  endtask

  // A running job at the head, the record above it written ahead and the next
  // write failed, then the enable that lets the ring go on at the failed position
  task automatic wrap_failure(input int q, input string what);
    logic [AXI_ADDR_W-1:0] bad_addr;
    logic [31:0] head;
    int unsigned start;
    int unsigned failed_pos;
    int unsigned desc_start;
    int unsigned failed_before;
    int unsigned ok_before;
    start = q_ack[q];
    failed_pos = (start + 2) & 16'hFFFF;
    desc_start = q_tail[q];
    failed_before = q_failed[q];
    bad_addr = q_cpl_base[q] + AXI_ADDR_W'(32 * (failed_pos % (1 << q_cpl_size[q])));
    cpl_error_at[bad_addr] = 1'b1;

    // The failing job runs long enough for both jobs above it to be fetched
    post(q, OP_DECODE, 300);
    post(q, OP_DECODE, 4);
    post(q, OP_DECODE, 80);
    post(q, OP_DECODE, 4);
    post(q, OP_DECODE, 4);
    doorbell(q);

    // Hold the head below the failure while the oldest job runs
    wait_failed(q, failed_before + 1, what);
    check_q(q, Q_CPL_HEAD, start);
    check_q(q, Q_STATUS, 32'h1, 32'h3);
    if (irq[q] !== 1'b0) fail($sformatf("%s: interrupt before the halt", what));
    write_q(q, Q_CTRL, ctrl_value(q, 1'b1, 1'b1), AXI_RESP_SLVERR);

    // Halt at the failure once the oldest job ends
    wait_status(q, Q_STATUS_HALTED_BIT, 1'b1, what);
    check_q(q, Q_STATUS, 32'h0000_0212, 32'h0000_0F1F);
    check_q(q, Q_CPL_HEAD, failed_pos);
    if (irq[q] !== 1'b1) fail($sformatf("%s: interrupt low at the halt", what));
    wait_queue_quiet(q, what);
    check_q(q, Q_DESC_HEAD, (desc_start + 5) & 16'hFFFF);
    check_q(q, Q_DROPPED, 32'd3);
    check_accounts(q, what);

    // Enable again and refill from the failed position
    cpl_error_at.delete(bad_addr);
    acknowledge(q);
    read_q(q, Q_DESC_HEAD, head);
    q_discarded[q] += 3;
    write_q(q, Q_CTRL, ctrl_value(q, 1'b1, 1'b1));
    check_q(q, Q_STATUS, 32'h1);
    check_q(q, Q_DROPPED, 32'h0);
    if (irq[q] !== 1'b0) fail($sformatf("%s: interrupt high after the enable", what));
    restart_after_failure(q, head);
    q_next_record[q] = head;
    ok_before = q_ok[q];
    post(q, OP_DECODE, 4);
    post(q, OP_DECODE, 4);
    doorbell(q);
    wait_ok(q, ok_before + 2, what);
    wait_head(q, (failed_pos + 2) & 16'hFFFF, what);
  endtask

  // An abort with two jobs running, records written ahead and two descriptors
  // left unfetched for want of completion ring room
  task automatic wrap_abort(input int q, input string what);
    int unsigned fetched;
    int unsigned desc_start;
    int unsigned cpl_start;
    int unsigned ok_before;
    int unsigned dispatches_before;
    int unsigned stops_before;
    longint start;
    fetched = (1 << q_cpl_size[q]) - unacknowledged(q);
    desc_start = q_tail[q];
    cpl_start = (q_tail[q] - q_pos_offset[q]) & 16'hFFFF;
    ok_before = q_ok[q];
    dispatches_before = q_dispatches[q];
    stops_before = q_stops[q];
    post(q, OP_DECODE, 2000);
    post(q, OP_DECODE, 2000);
    for (int n = 2; n < fetched + 2; n++) post(q, OP_DECODE, 4);
    doorbell(q);

    // Wait for the short records and both long jobs to start
    wait_ok(q, ok_before + fetched - 2, what);
    start = cycle;
    while (q_dispatches[q] < dispatches_before + fetched && cycle - start < 20000) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check_q(q, Q_DESC_HEAD, (desc_start + fetched) & 16'hFFFF);
    check_q(q, Q_CPL_HEAD, cpl_start);

    // Abort with the interrupt enabled
    q_aborting[q] = 1'b1;
    write_q(q, Q_CTRL, ctrl_value(q, 1'b0, 1'b1, 1'b1));
    wait_status(q, Q_STATUS_ABORT_DONE_BIT, 1'b1, what);
    check_q(q, Q_STATUS, 32'h18, 32'hF1F);
    if (irq[q] !== 1'b1) fail($sformatf("%s: interrupt low at ABORT_DONE", what));
    if (q_stops[q] != stops_before + 2) begin
      fail($sformatf("%s: %0d running jobs stopped, expected 2", what, q_stops[q] - stops_before));
    end
    check_q(q, Q_ABORT_FIRST, (desc_start + fetched) & 16'hFFFF);
    check_q(q, Q_ABORT_COUNT, 32'd2);
    check_q(q, Q_DESC_HEAD, q_tail[q]);
    check_q(q, Q_CPL_HEAD, (cpl_start + fetched) & 16'hFFFF);
    check_q(q, Q_DROPPED, 32'h0);
    q_discarded[q] += 2;
    check_accounts(q, what);
    q_next_record[q] = q_tail[q];
    resync_positions(q);
    q_aborting[q] = 1'b0;

    // Enable again
    write_q(q, Q_CTRL, ctrl_value(q, 1'b1, 1'b1));
    check_q(q, Q_STATUS, 32'h1);
    if (irq[q] !== 1'b0) fail($sformatf("%s: interrupt high after the enable", what));
    acknowledge(q);
  endtask

  // Run a queue up to start, pass its wrap with every event, then run on
  task automatic wrap_queue(input int q, input int unsigned start);
    string what;
    what = $sformatf("wrap, queue %0d", q);
    run_jobs(q, start, what);
    $display("  queue %0d: events from descriptor %0d (cycle %0d)", q, q_tail[q], cycle);
    wrap_irq_ack(q, what);
    $display("  queue %0d: interrupt and acknowledgements done, next position %0d", q, q_ack[q]);
    wrap_failure(q, what);
    $display("  queue %0d: failed write done, next descriptor %0d", q, q_tail[q]);
    wrap_abort(q, what);
    $display("  queue %0d: abort done, next descriptor %0d, next position %0d", q, q_tail[q],
             q_ack[q]);
    run_jobs(q, 64, what);
    check_accounts(q, what);
    check_q(q, Q_STATUS, 32'h1);
    $display("  queue %0d: %0d records written, descriptor tail %0d (cycle %0d)", q, q_ok[q],
             q_tail[q], cycle);
  endtask

  // Each queue starts its events at its own distance from the wrap, so that
  // on some queue each event straddles it
  task automatic test_wrap();
    $display("test: ring index wrap on four queues at once (cycle %0d)", cycle);
    forget_jobs = 1'b1;
    desc_latency_min = 1;
    desc_latency_max = 4;
    cpl_latency_max = 4;
    stall_percent = 10;
    u_axil.stall_percent = 10;
    u_axil.write_check(REG_CTRL, 32'h1);
    for (int q = 0; q < NUM_QUEUES; q++) setup_queue(q, 4, 3, q[0], 1'b0);
    fork
      wrap_queue(0, 32'hFFFE);
      wrap_queue(1, 32'hFFFA);
      wrap_queue(2, 32'hFFEE);
      wrap_queue(3, 32'hFFF9);
    join
    wait_idle("wrap");
  endtask

  // ---------------------------------------------------------------------------
  // Drop mark
  // ---------------------------------------------------------------------------

  // An encode job's record write fails while a decode job waits behind it for a
  // slot, and slot 0 is let go delay cycles after the failed response
  task automatic drop_mark_once(input int delay);
    logic [AXI_ADDR_W-1:0] bad_addr;
    logic [AXI_ADDR_W-1:0] staged_addr;
    logic [31:0] start_head;
    int unsigned keeper_tag;
    int unsigned staged_tag;
    int unsigned staged_index;
    int unsigned failed_before;
    longint start;
    string what;
    what = $sformatf("drop mark, slot freed %0d cycles after the failure", delay);
    $display("  slot freed %0d cycles after the failed response (cycle %0d)", delay, cycle);
    setup_queue(0, 4, 4, 1'b1, 1'b0);
    setup_queue(2, 4, 4, 1'b0, 1'b1);

    // Keep core 0 awake with a long job in slot 1, and hold every slot
    slot_hold <= ~SLOT_UNITS'(2);
    post(0, OP_DECODE, 1500);
    keeper_tag = descs[key(0, (q_tail[0] - 1) & 16'hFFFF)].tag;
    doorbell(0);
    start = cycle;
    while (!dispatched.exists(keeper_tag) && cycle - start < 2000) @(posedge clk);
    if (!dispatched.exists(keeper_tag) || dispatch_unit[keeper_tag] != 1) begin
      fail($sformatf("%s: the long job did not start in slot 1", what));
    end
    slot_hold <= '1;

    // Stage the decode job behind the failing encode job
    read_q(2, Q_CPL_HEAD, start_head);
    bad_addr = q_cpl_base[2] + AXI_ADDR_W'(32 * (start_head % 16));
    cpl_error_at[bad_addr] = 1'b1;
    failed_before = q_failed[2];
    post(2, OP_ENCODE, 150);
    staged_index = q_tail[2];
    post(2, OP_DECODE, 20);
    staged_tag = descs[key(2, staged_index)].tag;
    staged_addr = q_desc_base[2] + AXI_ADDR_W'(DESC_BYTES * (staged_index % 16));
    release_slot = 0;
    release_delay = delay;
    release_armed = 1'b1;
    doorbell(2);

    // Free slot 0 and check the staged job stays
    wait_failed(2, failed_before + 1, what);
    if (!fetched_at.exists(staged_addr) || fetched_at[staged_addr] >= q_fail_cycle[2]) begin
      fail($sformatf("%s: the decode job was not fetched before the failure", what));
    end
    repeat (delay + 40) @(posedge clk);
    if (slot_hold[0] !== 1'b0) fail($sformatf("%s: slot 0 still held", what));
    if (dispatched.exists(staged_tag)) begin
      if (dispatch_cycle[staged_tag] <= q_fail_cycle[2] + 1 + DISPATCH_LATENCY) begin
        $display("  the staged job was chosen in the failed response's own cycle");
      end else begin
        fail($sformatf("%s: the staged job started", what));
      end
    end

    // Halt at the failed position with both positions dropped
    wait_status(2, Q_STATUS_HALTED_BIT, 1'b1, what);
    check_q(2, Q_STATUS, 32'h0000_0212, 32'h0000_0F1F);
    check_q(2, Q_CPL_HEAD, start_head);
    check_q(2, Q_DESC_HEAD, q_tail[2]);
    check_q(2, Q_DROPPED, 32'd2);
    if (irq[2] !== 1'b1) fail($sformatf("%s: interrupt low at the halt", what));

    // Let the slots go and enable the queue again
    slot_hold <= '0;
    wait_queue_quiet(2, what);
    enable_after_failure(2, bad_addr, 2, what);
    acknowledge(0);
    check_accounts(0, what);
    write_q(2, Q_CTRL, 32'h1);
  endtask

  // A slot frees in the failed response's cycle, one later and two later
  task automatic test_drop_mark();
    $display("test: staged job above a failed record write (cycle %0d)", cycle);
    u_axil.write_check(REG_CTRL, 32'h1);
    for (int delay = 0; delay < 3; delay++) drop_mark_once(delay);
  endtask

  `include "hnl_tb_jobs_registers.svh"

  // ---------------------------------------------------------------------------
  // Q_CTRL write races
  // ---------------------------------------------------------------------------

  `include "hnl_tb_jobs_races.svh"

  `include "hnl_tb_jobs_late.svh"

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  // +case=wrap, +case=drop_mark, +case=ctrl_races, +case=late_response or
  // +case=reset_in_write runs that case alone, and no case runs the rest
  initial begin
    int seed;
    string case_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    void'($urandom(seed));
    $display("tb_ctrl_jobs: seed %0d", seed);
    reset_reference();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    u_axil.stall_percent = 30;
    if (case_name == "wrap") begin
      cycle_limit = 4000000;
      test_wrap();
    end else if (case_name == "drop_mark") begin
      test_drop_mark();
    end else if (case_name == "ctrl_races") begin
      test_ctrl_races();
    end else if (case_name == "late_response") begin
      test_late_response();
    end else if (case_name == "reset_in_write") begin
      test_reset_in_write();
    end else if (case_name == "") begin
      test_basic();
      test_priority();
      test_encoder_blocking();
      test_full_ring();
      test_queue_cap();
      test_queue_reserve();
      test_abort();
      test_desc_error();
      test_cpl_error();
      test_cpl_error_enable();
      test_cpl_error_ahead();
      test_cpl_abort_failed();
      test_abort_irq();
      test_global_enable();
      test_interrupts();
      test_power();
      test_next_jobs();
      test_register_writes();
      test_stream_skip();
      test_reset();
    end else begin
      fail($sformatf("no case %s", case_name));
    end

    errors += u_axil.errors;
    if (errors == 0) begin
      $display("tb_ctrl_jobs: 1 passed, 0 failed");
    end else begin
      $display("tb_ctrl_jobs: 0 passed, 1 failed (%0d errors)", errors);
      $fatal(1, "tb_ctrl_jobs failed");
    end
    $finish;
  end

  initial begin
    while (cycle < cycle_limit) @(posedge clk);
    $fatal(1, "tb_ctrl_jobs: time-out at cycle %0d", cycle);
  end

endmodule
