// Job slot control

module hnl_core_slot
  import hnl_pkg::*;
  import hnl_core_pkg::*;
#(
    parameter int CORE_ID = 0,
    parameter int SLOT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch, stop and completion
    input  logic                          i_dispatch_valid,
    input  hnl_job_t                      i_dispatch_job,
    output logic                          o_free,
    input  hnl_stop_e                     i_stop,
    output logic                          o_done_valid,
    output hnl_job_result_t               o_done,
    input  logic                          i_done_ready,
    input  logic            [COUNT_W-1:0] i_mem_accesses,
    output logic                          o_busy,

    // Profile copy
    output logic           o_copy_req_valid,
    output hnl_copy_req_t  o_copy_req,
    input  logic           i_copy_req_ready,
    input  logic           i_copy_head_valid,
    input  hnl_copy_head_t i_copy_head,
    input  logic           i_copy_perm_valid,
    input  hnl_copy_perm_t i_copy_perm,

    // Permutation copy writes
    output logic                          o_perm_wr_valid,
    output logic            [GROUP_W-1:0] o_perm_wr_row,
    output hnl_perm_group_t               o_perm_wr_data,

    // Front end context
    output logic            o_ctx_valid,
    output hnl_fe_context_t o_ctx,
    input  logic            i_ctx_ready,

    // Loads
    output logic          o_clear_valid,
    output hnl_clear_t    o_clear,
    input  logic          i_clear_done,
    output logic          o_load_valid,
    output hnl_load_req_t o_load,
    input  logic          i_load_ready,
    input  logic          i_load_done,
    input  logic          i_load_error,

    // Calls
    output logic      o_call_valid,
    output hnl_call_t o_call,
    input  logic      i_call_grant,
    input  logic      i_call_done,
    input  logic      i_changed,

    // Decision store rows for the verdict, target and block t+1
    output logic [CHECK_BLOCKS-1:0]                 o_check_rd_valid,
    output logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] o_check_rd_row,
    input  logic [CHECK_BLOCKS-1:0][     LANES-1:0] i_check_rd_bits,

    // Output unit
    output logic           o_block_valid,
    output hnl_out_block_t o_block,
    input  logic           i_block_ready,
    input  logic           i_drained,
    input  logic           i_written,
    input  logic           i_written_pass,
    input  logic           i_write_error,
    input  logic           i_output_idle
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_COPY_REQUEST,
    S_COPY_HEAD,
    S_COPY_PERM,
    S_MULTIPLY,
    S_CHECK,
    S_DECIDE,
    S_CONTEXT,
    S_RUN,
    S_DRAIN,
    S_DONE
  } hnl_slot_state_e;

  hnl_slot_state_e state_r;

  // Job and profile copies
  hnl_job_t job_r;
  hnl_profile_full_t profile_r;
  hnl_job_status_e status_r;
  hnl_stop_e stop_seen_r;
  logic error_r;

  // Length check
  logic [32:0] input_bytes_r;
  logic [32:0] output_bytes_r;
  logic [32:0] status_bytes_r;
  logic [32:0] harq_bytes_r;
  logic [32:0] systematic_bytes_r;
  logic [32:0] parity_bytes_r;
  logic [32:0] harq_parity_r;
  logic lengths_ok;

  // Shift-and-add multiplier of the length check, one multiplier bit a cycle
  localparam int MULTIPLY_BITS = CHAIN_W + 1;
  logic [MULTIPLY_BITS-1:0] chain_bits_r;
  logic [MULTIPLY_BITS-1:0] coded_bits_r;
  logic [STEP_W:0] kept_sum_r;
  logic [$clog2(MULTIPLY_BITS)-1:0] multiply_step_r;

  // Job counters
  logic [COUNT_W-1:0] calls_r;
  logic [COUNT_W-1:0] blocks_r;
  logic [COUNT_W-1:0] passes_r;
  logic [COLUMN_W-1:0] drained_r;
  logic [AXI_ADDR_W-1:0] out_ptr_r;
  logic [AXI_ADDR_W-1:0] status_ptr_r;
  logic [T_W-4:0] payload_bytes;

  // Window, loader and check wiring
  logic start;
  logic release_window;
  logic stop_request;
  logic window_finished;
  logic window_stopped;
  logic window_busy;
  logic [CHAIN_W-1:0] target;
  logic [COLUMN_W-1:0] loaded;
  logic loads_outstanding;
  logic load_error;
  logic check_start;
  logic check_next;
  logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] check_base;
  logic check_done;
  logic [CHECK_BLOCKS-1:0] check_pass;
  logic block_valid;
  hnl_out_block_t block;

  assign payload_bytes = profile_r.derived.payload_bits[T_W-1:3];
  assign stop_request = (stop_seen_r != STOP_NONE) || error_r;
  assign start = (state_r == S_CONTEXT) && i_ctx_ready;
  assign release_window = (state_r == S_DONE) && i_done_ready;

  // Compare every buffer with what the job needs
  assign lengths_ok = ({1'b0, job_r.in_len} >= input_bytes_r)
      && ({1'b0, job_r.out_len} >= output_bytes_r)
      && ({1'b0, job_r.status_len} >= status_bytes_r)
      && (!(job_r.flag_harq_combine || job_r.flag_harq_store)
          || ({1'b0, job_r.harq_len} >= harq_bytes_r));

  // Run the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      job_r <= '0;
      profile_r <= '0;
      status_r <= JOB_OK;
      stop_seen_r <= STOP_NONE;
      error_r <= 1'b0;
      input_bytes_r <= '0;
      output_bytes_r <= '0;
      status_bytes_r <= '0;
      harq_bytes_r <= '0;
      systematic_bytes_r <= '0;
      parity_bytes_r <= '0;
      harq_parity_r <= '0;
      chain_bits_r <= '0;
      coded_bits_r <= '0;
      kept_sum_r <= '0;
      multiply_step_r <= '0;
      calls_r <= '0;
      blocks_r <= '0;
      passes_r <= '0;
      drained_r <= '0;
      out_ptr_r <= '0;
      status_ptr_r <= '0;
    end else begin
      // Remember stops and write errors until the job completes
      if ((state_r != S_IDLE) && (state_r != S_DONE)) begin
        if ((i_stop != STOP_NONE) && (stop_seen_r == STOP_NONE)) begin
          stop_seen_r <= i_stop;
        end
        if (i_write_error || load_error) begin
          error_r <= 1'b1;
        end
      end

      // Count calls and written blocks
      if (i_call_grant) begin
        calls_r <= calls_r + 1'b1;
      end
      if (i_written) begin
        blocks_r <= blocks_r + 1'b1;
        if (i_written_pass) begin
          passes_r <= passes_r + 1'b1;
        end
      end
      if (i_drained) begin
        drained_r <= drained_r + 1'b1;
      end
      if (block_valid && i_block_ready) begin
        out_ptr_r <= out_ptr_r + AXI_ADDR_W'(payload_bytes);
        status_ptr_r <= status_ptr_r + AXI_ADDR_W'(4);
      end

      case (state_r)
        S_IDLE: begin
          if (i_dispatch_valid) begin
            state_r <= S_COPY_REQUEST;
            job_r <= i_dispatch_job;
            status_r <= JOB_OK;
            stop_seen_r <= STOP_NONE;
            error_r <= 1'b0;
            calls_r <= '0;
            blocks_r <= '0;
            passes_r <= '0;
            drained_r <= '0;
            out_ptr_r <= i_dispatch_job.out_addr;
            status_ptr_r <= i_dispatch_job.status_addr;
          end
        end
        S_COPY_REQUEST: begin
          if (i_copy_req_ready) begin
            state_r <= S_COPY_HEAD;
          end
        end
        S_COPY_HEAD: begin
          if (i_copy_head_valid) begin
            profile_r <= i_copy_head.profile;
            if (i_copy_head.empty) begin
              status_r <= JOB_PROFILE_EMPTY;
              state_r  <= S_DONE;
            end else begin
              state_r <= S_COPY_PERM;
            end
          end
        end
        S_COPY_PERM: begin
          if (i_copy_perm_valid && i_copy_perm.last) begin
            state_r <= S_MULTIPLY;
            chain_bits_r <= MULTIPLY_BITS'(job_r.chain_len);
            coded_bits_r <= MULTIPLY_BITS'(job_r.chain_len) + MULTIPLY_BITS'(profile_r.fields.msc);
            kept_sum_r <= (STEP_W + 1)'(profile_r.derived.kept[0])
                + (STEP_W + 1)'(profile_r.derived.kept[1]);
            multiply_step_r <= '0;
            systematic_bytes_r <= '0;
            parity_bytes_r <= '0;
            harq_parity_r <= '0;
            output_bytes_r <= '0;
          end
        end
        S_MULTIPLY: begin
          // Take the multiplier bits from the top, doubling the sums each cycle
          systematic_bytes_r <= (systematic_bytes_r << 1)
              + (chain_bits_r[MULTIPLY_BITS-1] ? 33'(profile_r.fields.t_len) : 33'(0));
          output_bytes_r <= (output_bytes_r << 1)
              + (chain_bits_r[MULTIPLY_BITS-1] ? 33'(payload_bytes) : 33'(0));
          parity_bytes_r <= (parity_bytes_r << 1)
              + (coded_bits_r[MULTIPLY_BITS-1] ? 33'(kept_sum_r) : 33'(0));
          harq_parity_r <= (harq_parity_r << 1)
              + (coded_bits_r[MULTIPLY_BITS-1] ? 33'(profile_r.derived.n_par) << 1 : 33'(0));
          chain_bits_r <= chain_bits_r << 1;
          coded_bits_r <= coded_bits_r << 1;
          multiply_step_r <= multiply_step_r + 1'b1;
          status_bytes_r <= 33'(job_r.chain_len) << 2;
          if (multiply_step_r == ($clog2(MULTIPLY_BITS))'(MULTIPLY_BITS - 1)) begin
            state_r <= S_CHECK;
          end
        end
        S_CHECK: begin
          input_bytes_r <= systematic_bytes_r + parity_bytes_r;
          harq_bytes_r <= systematic_bytes_r + harq_parity_r;
          state_r <= S_DECIDE;
        end
        S_DECIDE: begin
          if (!lengths_ok) begin
            status_r <= JOB_LENGTH_ERROR;
            state_r  <= S_DONE;
          end else if (stop_request || (job_r.chain_len == '0)) begin
            state_r <= S_DRAIN;
          end else begin
            state_r <= S_CONTEXT;
          end
        end
        S_CONTEXT: begin
          if (i_ctx_ready) begin
            state_r <= S_RUN;
          end
        end
        S_RUN: begin
          if (window_finished || window_stopped) begin
            state_r <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (!window_busy && !loads_outstanding && i_output_idle) begin
            state_r <= S_DONE;
            if (error_r || (stop_seen_r == STOP_BUS_ERROR)) begin
              status_r <= JOB_BUS_ERROR;
            end else if (stop_seen_r == STOP_ABORT) begin
              status_r <= JOB_ABORTED;
            end
          end
        end
        S_DONE: begin
          if (i_done_ready) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Window scheduler
  hnl_core_window #(
      .SLOT(SLOT)
  ) u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .i_release(release_window),
      .i_profile(profile_r),
      .i_chain_len(job_r.chain_len),
      .i_flag_et(job_r.flag_et),
      .i_stop(stop_request),
      .o_finished(window_finished),
      .o_stopped(window_stopped),
      .o_call_busy(window_busy),
      .o_target(target),
      .o_call_valid(o_call_valid),
      .o_call(o_call),
      .i_call_grant(i_call_grant),
      .i_call_done(i_call_done),
      .i_changed(i_changed),
      .i_loaded(loaded),
      .o_check_start(check_start),
      .o_check_next(check_next),
      .o_check_base(check_base),
      .i_check_done(check_done),
      .i_check_pass(check_pass),
      .o_block_valid(block_valid),
      .o_block(block),
      .i_block_ready(i_block_ready)
  );

  // Loads of the transmissions
  hnl_core_loader #(
      .CORE_ID(CORE_ID),
      .SLOT(SLOT)
  ) u_loader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .i_profile(profile_r),
      .i_chain_len(job_r.chain_len),
      .i_stop(stop_request),
      .i_target(target),
      .i_drained(drained_r),
      .o_loaded(loaded),
      .o_outstanding(loads_outstanding),
      .o_error(load_error),
      .o_clear_valid(o_clear_valid),
      .o_clear(o_clear),
      .i_clear_done(i_clear_done),
      .o_load_valid(o_load_valid),
      .o_load(o_load),
      .i_load_ready(i_load_ready),
      .i_load_done(i_load_done),
      .i_load_error(i_load_error)
  );

  // Verdict CRCs for early termination
  hnl_core_crc_check u_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(check_start),
      .i_check_next(check_next),
      .i_base(check_base),
      .i_groups(profile_r.derived.groups),
      .i_payload_bits(profile_r.derived.payload_bits),
      .i_crc_len(profile_r.derived.crc_len),
      .i_crc_poly(crc_align(profile_r.fields.crc_poly, profile_r.derived.crc_len)),
      .i_crc_init(crc_align(profile_r.fields.crc_init, profile_r.derived.crc_len)),
      .o_done(check_done),
      .o_pass(check_pass),
      .o_rd_valid(o_check_rd_valid),
      .o_rd_row(o_check_rd_row),
      .i_rd_bits(i_check_rd_bits)
  );

  // Profile copy
  assign o_free = (state_r == S_IDLE);
  assign o_copy_req_valid = (state_r == S_COPY_REQUEST);
  assign o_copy_req.profile = job_r.profile;
  assign o_perm_wr_valid = i_copy_perm_valid;
  assign o_perm_wr_row = i_copy_perm.group;
  assign o_perm_wr_data = i_copy_perm.entries;

  // Front end context
  assign o_ctx_valid = (state_r == S_CONTEXT);
  assign o_ctx.job = job_r;
  assign o_ctx.profile = profile_r;

  // Finished blocks with their addresses
  assign o_block_valid = block_valid;
  always_comb begin
    o_block = block;
    o_block.job_id = job_r.job_id;
    o_block.out_addr = out_ptr_r;
    o_block.status_addr = status_ptr_r;
  end

  // Completion
  assign o_done_valid = (state_r == S_DONE);
  always_comb begin
    o_done = '0;
    o_done.job_id = job_r.job_id;
    o_done.status = status_r;
    o_done.blocks = blocks_r;
    o_done.crc_passes = passes_r;
    o_done.calls = calls_r;
    o_done.mem_accesses = i_mem_accesses;
  end
  assign o_busy = (state_r != S_IDLE);

  // Assertions
  a_dispatch_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dispatch_valid |-> o_free)
  else $error("%m: dispatch to a busy slot");

  a_head_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_head_valid |-> state_r == S_COPY_HEAD)
  else $error("%m: profile head outside a copy");

  a_perm_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_perm_valid |-> state_r == S_COPY_PERM)
  else $error("%m: permutation beat outside a copy");

  a_copy_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy_req_valid && !i_copy_req_ready |=> o_copy_req_valid && $stable(
      o_copy_req
  ))
  else $error("%m: copy request dropped");

  a_ctx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_valid && !i_ctx_ready |=> o_ctx_valid && $stable(
      o_ctx
  ))
  else $error("%m: context dropped before the front end took it");

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ))
  else $error("%m: completion changed before it was taken");

  a_no_calls_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_call_valid |-> state_r == S_RUN)
  else $error("%m: call requested outside a run");

  a_multiplier_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_CHECK |-> chain_bits_r == '0 && coded_bits_r == '0)
  else $error("%m: length check left multiplier bits unused");

  a_done_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> !window_busy && !loads_outstanding)
  else $error("%m: completion with transfers in flight");

endmodule
