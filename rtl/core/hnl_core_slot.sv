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

    // Dispatch, stops of the older and the newer job, and completion
    input  logic            i_dispatch_valid,
    input  hnl_job_t        i_dispatch_job,
    output logic            o_free,
    output logic            o_free_retiring,
    input  hnl_stop_e       i_stop,
    input  hnl_stop_e       i_stop_next,
    output logic            o_done_valid,
    output hnl_job_result_t o_done,
    input  logic            i_done_ready,
    output logic            o_busy,

    // Access counters of the load and call sides
    input  logic [COUNT_W-1:0] i_load_accesses,
    input  logic [COUNT_W-1:0] i_call_accesses,
    output logic               o_promote,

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
    input  logic          i_load_stream,

    // Stop of the loading job while it may hold a stream request
    output logic                o_stream_stop,
    output logic [JOB_ID_W-1:0] o_stream_job,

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

  // Setup stage: copy, length check, context and loads of the newest job
  typedef enum logic [3:0] {
    S_IDLE,
    S_COPY_REQUEST,
    S_COPY_HEAD,
    S_COPY_PERM,
    S_MULTIPLY,
    S_CHECK,
    S_DECIDE,
    S_CONTEXT,
    S_LOAD,
    S_HOLD
  } hnl_setup_state_e;

  // Window stage: the job whose calls run
  typedef enum logic [1:0] {
    V_EMPTY,
    V_START,
    V_RUN,
    V_END
  } hnl_window_stage_e;

  // Retire stage: the oldest job, waiting for its output
  typedef enum logic [1:0] {
    R_EMPTY,
    R_WAIT,
    R_SUM,
    R_DONE
  } hnl_retire_stage_e;

  localparam int RECORDS = 2;

  // Byte parts of the access sum
  localparam int SUM_PART_W = 8;
  localparam int SUM_PARTS = COUNT_W / SUM_PART_W;

  hnl_setup_state_e state_r;
  hnl_window_stage_e win_state_r;
  hnl_retire_stage_e ret_state_r;

  // Job records, oldest at the head
  logic head_r;
  logic [1:0] count_r;
  logic [RECORDS-1:0][JOB_ID_W-1:0] rec_job_id_r;
  hnl_job_status_e [RECORDS-1:0] rec_status_r;
  hnl_stop_e [RECORDS-1:0] rec_stop_r;
  logic [RECORDS-1:0] rec_error_r;
  logic [RECORDS-1:0] rec_stream_r;
  logic [RECORDS-1:0][COUNT_W-1:0] rec_calls_r;
  logic [RECORDS-1:0][COUNT_W-1:0] rec_load_acc_r;
  logic [RECORDS-1:0] rec_load_kept_r;
  logic [RECORDS-1:0][COUNT_W-1:0] rec_call_acc_r;
  logic [RECORDS-1:0] rec_call_kept_r;

  // Setup stage
  logic ld_rec_r;
  hnl_job_t ld_job_r;
  hnl_profile_full_t ld_profile_r;
  logic ld_half_r;
  logic ld_window_r;
  logic ld_promoted_r;
  logic ld_same_ring_r;

  // Geometry of the entries that the loader's ring indices point into
  logic [WIN_W-1:0] ring_w_r;
  logic [MSC_W-1:0] ring_msc_r;
  logic [GROUP_W:0] ring_buf_rows_r;
  logic [GROUP_W-1:0] ring_groups_r;
  logic [5:0] ring_par_words_r;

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
  logic [T_W-4:0] check_payload_bytes;

  // Window stage
  logic win_rec_r;
  logic win_ran_r;
  hnl_profile_full_t profile_r;
  logic [CHAIN_W-1:0] chain_len_r;
  logic flag_et_r;
  logic [JOB_ID_W-1:0] win_job_id_r;
  logic win_half_r;
  logic win_full_r;
  logic [BUF_IDX_W-1:0] origin_sys_r;
  logic [BUF_IDX_W-1:0] origin_ring_r;
  logic [AXI_ADDR_W-1:0] out_ptr_r;
  logic [AXI_ADDR_W-1:0] status_ptr_r;
  logic [T_W-4:0] payload_bytes;

  // Retire stage and the oldest job's output
  logic ret_rec_r;
  hnl_job_status_e done_status_r;
  logic [COUNT_W-1:0] done_accesses_r;
  logic [COUNT_W-1:0] blocks_r;
  logic [COUNT_W-1:0] passes_r;
  logic [COLUMN_W-1:0] drained_r;
  logic [COLUMN_W-1:0] handed_r;

  // Stage moves
  logic new_rec;
  logic dispatch;
  logic promote_ready;
  logic promote;
  logic retire;
  logic retire_done;
  logic pop;
  logic perm_in_use;
  logic load_start;
  logic ret_loading;
  logic [RECORDS-1:0] stop_request;
  hnl_stop_e [RECORDS-1:0] stop_in;
  hnl_stop_e [RECORDS-1:0] stop_nxt;
  logic [RECORDS-1:0] error_nxt;
  logic [RECORDS-1:0] stream_nxt;
  logic [RECORDS-1:0] stop_request_nxt;
  logic win_stop_r;
  logic [COLUMN_W-1:0] window_loaded_r;
  logic [RECORDS-1:0] rec_valid;
  logic older_present;
  logic older_in_window;
  logic older_ended;
  logic older_undrained;
  logic older_in_window_r;
  logic older_undrained_r;
  logic handoff;
  logic [COUNT_W:0] access_sum;
  logic [SUM_PARTS-1:0][SUM_PART_W:0] part_sum;
  logic [SUM_PARTS-1:0][SUM_PART_W:0] part_sum_carry;
  logic sum_carry;
  logic [COUNT_W-1:0] load_part;
  logic [COUNT_W-1:0] call_part;
  logic [COUNT_W-1:0] load_part_r;
  logic [COUNT_W-1:0] call_part_r;

  // Window, loader and check wiring
  logic window_start;
  logic window_release;
  logic window_finished;
  logic window_stopped;
  logic window_busy;
  logic [CHAIN_W-1:0] target;
  logic [COLUMN_W-1:0] loaded;
  logic [COLUMN_W-1:0] window_loaded;
  logic loads_outstanding;
  logic load_error;
  logic load_stream;
  logic origin_valid;
  logic [BUF_IDX_W-1:0] origin_sys;
  logic [BUF_IDX_W-1:0] origin_ring;
  logic check_start;
  logic check_next;
  logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] check_base;
  logic check_done;
  logic [CHECK_BLOCKS-1:0] check_pass;
  logic block_valid;
  logic block_ready;
  hnl_out_block_t block;

  assign check_payload_bytes = ld_profile_r.derived.payload_bits[T_W-1:3];
  assign payload_bytes = profile_r.derived.payload_bits[T_W-1:3];

  // Records held, and the stop each one receives
  assign rec_valid[0] = (count_r == 2'd2) || ((count_r == 2'd1) && !head_r);
  assign rec_valid[1] = (count_r == 2'd2) || ((count_r == 2'd1) && head_r);
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      stop_in[r] = (1'(r) == head_r) ? i_stop : i_stop_next;
      stop_request[r] = (rec_stop_r[r] != STOP_NONE) || rec_error_r[r] || rec_stream_r[r];
    end
  end

  // Stops and errors of each record in the next cycle. The window's own stop flop is
  // loaded from these, so that no record select lies on the path into the call issue.
  // Of a bus error and a stream error, the one that marks the job first is kept.
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      stop_nxt[r]   = rec_stop_r[r];
      error_nxt[r]  = rec_error_r[r];
      stream_nxt[r] = rec_stream_r[r];
      if (rec_valid[r] && (stop_in[r] != STOP_NONE) && (rec_stop_r[r] == STOP_NONE)) begin
        stop_nxt[r] = stop_in[r];
      end
      if (((load_error && (ld_rec_r == 1'(r))) || (i_write_error && (head_r == 1'(r))))
          && !rec_stream_r[r]) begin
        error_nxt[r] = 1'b1;
      end
      if (load_stream && (ld_rec_r == 1'(r)) && !error_nxt[r]) begin
        stream_nxt[r] = 1'b1;
      end
      if (dispatch && (new_rec == 1'(r))) begin
        stop_nxt[r]   = STOP_NONE;
        error_nxt[r]  = 1'b0;
        stream_nxt[r] = 1'b0;
      end
      stop_request_nxt[r] = (stop_nxt[r] != STOP_NONE) || error_nxt[r] || stream_nxt[r];
    end
  end

  // Compare every buffer with what the job needs. A stream job has no input buffer.
  assign lengths_ok = (ld_job_r.flag_stream || ({1'b0, ld_job_r.in_len} >= input_bytes_r))
      && ({1'b0, ld_job_r.out_len} >= output_bytes_r)
      && ({1'b0, ld_job_r.status_len} >= status_bytes_r)
      && (!(ld_job_r.flag_harq_combine || ld_job_r.flag_harq_store)
          || ({1'b0, ld_job_r.harq_len} >= harq_bytes_r));

  // The older job, seen from the setup stage while the slot holds two jobs. The loader
  // takes these a cycle late, which only holds its loads back for that cycle.
  assign older_present = (count_r == 2'd2) && (ld_rec_r != head_r);
  assign older_in_window = older_present && (win_state_r != V_EMPTY) && (win_rec_r == head_r);
  assign older_ended = (ret_state_r != R_EMPTY) || (win_state_r == V_END);
  assign older_undrained = older_present && !(older_ended && (drained_r == handed_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_in_window_r <= 1'b0;
      older_undrained_r <= 1'b0;
    end else begin
      older_in_window_r <= older_in_window;
      older_undrained_r <= older_undrained;
    end
  end

  // Stage moves
  assign new_rec = head_r ^ (count_r != 2'd0);
  assign dispatch = i_dispatch_valid && o_free;
  assign load_start = (state_r == S_CONTEXT) && i_ctx_ready;
  assign promote_ready = ((state_r == S_LOAD) && origin_valid) || (state_r == S_HOLD);
  assign promote = promote_ready && !ld_promoted_r && (win_state_r == V_EMPTY);
  assign retire = (win_state_r == V_END) && (ret_state_r == R_EMPTY);
  assign ret_loading = (state_r != S_IDLE) && (ld_rec_r == ret_rec_r);
  assign retire_done = (ret_state_r == R_WAIT) && i_output_idle && !ret_loading;
  assign pop = (ret_state_r == R_DONE) && i_done_ready;
  assign perm_in_use = (win_state_r == V_START) || (win_state_r == V_RUN);
  assign window_start = (win_state_r == V_START);
  assign window_release = retire;

  // A later job's first block waits until the retire stage is empty, so that the
  // output unit's reports belong to the oldest job
  assign o_block_valid = block_valid && (ret_state_r == R_EMPTY);
  assign block_ready = i_block_ready && (ret_state_r == R_EMPTY);
  assign handoff = block_valid && block_ready;

  // Select the load and call parts of the retiring job's accesses
  assign load_part = rec_load_kept_r[ret_rec_r] ? rec_load_acc_r[ret_rec_r] : i_load_accesses;
  assign call_part = rec_call_kept_r[ret_rec_r] ? rec_call_acc_r[ret_rec_r] : i_call_accesses;

  // Add each byte for a carry in of 0 and of 1, then select the bytes from the lowest
  // up. One ripple adder over the whole count was the longest path of the core.
  always_comb begin
    sum_carry = 1'b0;
    for (int p = 0; p < SUM_PARTS; p++) begin
      part_sum[p] = {1'b0, load_part_r[p*SUM_PART_W+:SUM_PART_W]}
          + {1'b0, call_part_r[p*SUM_PART_W+:SUM_PART_W]};
      part_sum_carry[p] = {1'b0, load_part_r[p*SUM_PART_W+:SUM_PART_W]}
          + {1'b0, call_part_r[p*SUM_PART_W+:SUM_PART_W]} + 1'b1;
      access_sum[p*SUM_PART_W+:SUM_PART_W] = sum_carry ? part_sum_carry[p][SUM_PART_W-1:0]
          : part_sum[p][SUM_PART_W-1:0];
      sum_carry = sum_carry ? part_sum_carry[p][SUM_PART_W] : part_sum[p][SUM_PART_W];
    end
    access_sum[COUNT_W] = sum_carry;
  end

  // Setup stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      ld_rec_r <= 1'b0;
      ld_job_r <= '0;
      ld_profile_r <= '0;
      ld_half_r <= 1'b0;
      ld_window_r <= 1'b0;
      ld_promoted_r <= 1'b0;
      ld_same_ring_r <= 1'b0;
      ring_w_r <= '0;
      ring_msc_r <= '0;
      ring_buf_rows_r <= '0;
      ring_groups_r <= '0;
      ring_par_words_r <= '0;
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
    end else begin
      if (promote) begin
        ld_promoted_r <= 1'b1;
      end

      case (state_r)
        S_IDLE: begin
          if (dispatch) begin
            state_r <= S_COPY_REQUEST;
            ld_rec_r <= new_rec;
            ld_job_r <= i_dispatch_job;
            ld_window_r <= 1'b0;
            ld_promoted_r <= 1'b0;
          end
        end
        S_COPY_REQUEST: begin
          // Copy beside a running window into the half that it does not read
          if (o_copy_req_valid && i_copy_req_ready) begin
            state_r   <= S_COPY_HEAD;
            ld_half_r <= perm_in_use && !win_half_r;
          end
        end
        S_COPY_HEAD: begin
          if (i_copy_head_valid) begin
            ld_profile_r <= i_copy_head.profile;
            state_r <= i_copy_head.empty ? S_HOLD : S_COPY_PERM;
          end
        end
        S_COPY_PERM: begin
          if (i_copy_perm_valid && i_copy_perm.last) begin
            state_r <= S_MULTIPLY;
            chain_bits_r <= MULTIPLY_BITS'(ld_job_r.chain_len);
            coded_bits_r <= MULTIPLY_BITS'(ld_job_r.chain_len)
                + MULTIPLY_BITS'(ld_profile_r.fields.msc);
            kept_sum_r <= (STEP_W + 1)'(ld_profile_r.derived.kept[0])
                + (STEP_W + 1)'(ld_profile_r.derived.kept[1]);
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
              + (chain_bits_r[MULTIPLY_BITS-1] ? 33'(ld_profile_r.fields.t_len) : 33'(0));
          output_bytes_r <= (output_bytes_r << 1)
              + (chain_bits_r[MULTIPLY_BITS-1] ? 33'(check_payload_bytes) : 33'(0));
          parity_bytes_r <= (parity_bytes_r << 1)
              + (coded_bits_r[MULTIPLY_BITS-1] ? 33'(kept_sum_r) : 33'(0));
          harq_parity_r <= (harq_parity_r << 1)
              + (coded_bits_r[MULTIPLY_BITS-1] ? 33'(ld_profile_r.derived.n_par) << 1 : 33'(0));
          chain_bits_r <= chain_bits_r << 1;
          coded_bits_r <= coded_bits_r << 1;
          multiply_step_r <= multiply_step_r + 1'b1;
          status_bytes_r <= 33'(ld_job_r.chain_len) << 2;
          if (multiply_step_r == ($clog2(MULTIPLY_BITS))'(MULTIPLY_BITS - 1)) begin
            state_r <= S_CHECK;
          end
        end
        S_CHECK: begin
          input_bytes_r <= systematic_bytes_r + parity_bytes_r;
          harq_bytes_r <= systematic_bytes_r + harq_parity_r;
          ld_same_ring_r <= (ld_profile_r.fields.w == ring_w_r)
              && (ld_profile_r.fields.msc == ring_msc_r)
              && (ld_profile_r.derived.buf_rows == ring_buf_rows_r)
              && (ld_profile_r.derived.groups == ring_groups_r)
              && (ld_profile_r.derived.par_words == ring_par_words_r);
          state_r <= S_DECIDE;
        end
        S_DECIDE: begin
          if (!lengths_ok || stop_request[ld_rec_r] || (ld_job_r.chain_len == '0)) begin
            state_r <= S_HOLD;
          end else begin
            state_r <= S_CONTEXT;
            ld_window_r <= 1'b1;
          end
        end
        S_CONTEXT: begin
          if (i_ctx_ready) begin
            state_r <= S_LOAD;
            ring_w_r <= ld_profile_r.fields.w;
            ring_msc_r <= ld_profile_r.fields.msc;
            ring_buf_rows_r <= ld_profile_r.derived.buf_rows;
            ring_groups_r <= ld_profile_r.derived.groups;
            ring_par_words_r <= ld_profile_r.derived.par_words;
          end
        end
        S_LOAD: begin
          if (!loads_outstanding && (ld_promoted_r || promote)) begin
            state_r <= S_IDLE;
          end
        end
        S_HOLD: begin
          if (ld_promoted_r || promote) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Window stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_state_r <= V_EMPTY;
      win_rec_r <= 1'b0;
      win_ran_r <= 1'b0;
      profile_r <= '0;
      chain_len_r <= '0;
      flag_et_r <= 1'b0;
      win_job_id_r <= '0;
      win_half_r <= 1'b0;
      win_full_r <= 1'b0;
      origin_sys_r <= '0;
      origin_ring_r <= '0;
      out_ptr_r <= '0;
      status_ptr_r <= '0;
    end else begin
      case (win_state_r)
        V_EMPTY: begin
          if (promote) begin
            win_state_r <= ld_window_r ? V_START : V_END;
            win_rec_r <= ld_rec_r;
            win_ran_r <= ld_window_r;
            profile_r <= ld_profile_r;
            chain_len_r <= ld_job_r.chain_len;
            flag_et_r <= ld_job_r.flag_et;
            win_job_id_r <= ld_job_r.job_id;
            win_half_r <= ld_half_r;
            win_full_r <= ld_profile_r.derived.groups > GROUP_W'(PERM_HALF_ROWS);
            origin_sys_r <= origin_sys;
            origin_ring_r <= origin_ring;
            out_ptr_r <= ld_job_r.out_addr;
            status_ptr_r <= ld_job_r.status_addr;
          end
        end
        V_START: win_state_r <= V_RUN;
        V_RUN: begin
          if (window_finished || window_stopped) begin
            win_state_r <= V_END;
          end
        end
        V_END: begin
          if (retire) begin
            win_state_r <= V_EMPTY;
          end
        end
        default: win_state_r <= V_EMPTY;
      endcase

      if (handoff) begin
        out_ptr_r <= out_ptr_r + AXI_ADDR_W'(payload_bytes);
        status_ptr_r <= status_ptr_r + AXI_ADDR_W'(4);
      end
    end
  end

  // Retire stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_state_r <= R_EMPTY;
      ret_rec_r <= 1'b0;
      done_status_r <= JOB_OK;
      done_accesses_r <= '0;
      load_part_r <= '0;
      call_part_r <= '0;
    end else begin
      case (ret_state_r)
        R_EMPTY: begin
          if (retire) begin
            ret_state_r <= R_WAIT;
            ret_rec_r   <= win_rec_r;
          end
        end
        R_WAIT: begin
          // Take both parts of the access count, then add them in the next cycle
          if (retire_done) begin
            ret_state_r <= R_SUM;
            load_part_r <= load_part;
            call_part_r <= call_part;
            if (rec_status_r[ret_rec_r] != JOB_OK) begin
              done_status_r <= rec_status_r[ret_rec_r];
            end else if (rec_stream_r[ret_rec_r]) begin
              done_status_r <= JOB_STREAM_ERROR;
            end else if (rec_error_r[ret_rec_r] || (rec_stop_r[ret_rec_r] == STOP_BUS_ERROR)) begin
              done_status_r <= JOB_BUS_ERROR;
            end else if (rec_stop_r[ret_rec_r] == STOP_ABORT) begin
              done_status_r <= JOB_ABORTED;
            end else begin
              done_status_r <= JOB_OK;
            end
          end
        end
        R_SUM: begin
          ret_state_r <= R_DONE;
          done_accesses_r <= access_sum[COUNT_W] ? '1 : access_sum[COUNT_W-1:0];
        end
        R_DONE: begin
          if (i_done_ready) begin
            ret_state_r <= R_EMPTY;
          end
        end
        default: ret_state_r <= R_EMPTY;
      endcase
    end
  end

  // Job records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= 1'b0;
      count_r <= '0;
      rec_job_id_r <= '0;
      for (int r = 0; r < RECORDS; r++) begin
        rec_status_r[r] <= JOB_OK;
        rec_stop_r[r]   <= STOP_NONE;
      end
      rec_error_r <= '0;
      rec_stream_r <= '0;
      win_stop_r <= 1'b0;
      rec_calls_r <= '0;
      rec_load_acc_r <= '0;
      rec_load_kept_r <= '0;
      rec_call_acc_r <= '0;
      rec_call_kept_r <= '0;
      blocks_r <= '0;
      passes_r <= '0;
      drained_r <= '0;
      handed_r <= '0;
    end else begin
      count_r <= count_r + 2'(dispatch) - 2'(pop);
      if (pop) begin
        head_r <= !head_r;
      end

      // Remember stops and errors of each job until it completes
      rec_stop_r   <= stop_nxt;
      rec_error_r  <= error_nxt;
      rec_stream_r <= stream_nxt;
      win_stop_r   <= stop_request_nxt[promote?ld_rec_r : win_rec_r];

      // Settle the status of a failed setup
      if ((state_r == S_COPY_HEAD) && i_copy_head_valid && i_copy_head.empty) begin
        rec_status_r[ld_rec_r] <= JOB_PROFILE_EMPTY;
      end
      if ((state_r == S_DECIDE) && !lengths_ok) begin
        rec_status_r[ld_rec_r] <= JOB_LENGTH_ERROR;
      end

      // Count calls of the window's job
      if (i_call_grant) begin
        rec_calls_r[win_rec_r] <= rec_calls_r[win_rec_r] + 1'b1;
      end

      // Keep each side's count with its job when the next job restarts that side
      if (promote && older_present) begin
        rec_call_acc_r[head_r]  <= i_call_accesses;
        rec_call_kept_r[head_r] <= 1'b1;
      end

      // Take a new job, keeping the load side of the job before it
      if (dispatch) begin
        if (count_r == 2'd1) begin
          rec_load_acc_r[head_r]  <= i_load_accesses;
          rec_load_kept_r[head_r] <= 1'b1;
        end
        rec_job_id_r[new_rec] <= i_dispatch_job.job_id;
        rec_status_r[new_rec] <= JOB_OK;
        rec_calls_r[new_rec] <= '0;
        rec_load_kept_r[new_rec] <= 1'b0;
        rec_call_kept_r[new_rec] <= 1'b0;
      end

      // Count the oldest job's blocks through the output unit
      if (i_written) begin
        blocks_r <= blocks_r + 1'b1;
        if (i_written_pass) begin
          passes_r <= passes_r + 1'b1;
        end
      end
      if (i_drained) begin
        drained_r <= drained_r + 1'b1;
      end
      if (handoff) begin
        handed_r <= handed_r + 1'b1;
      end
      if (pop) begin
        blocks_r  <= '0;
        passes_r  <= '0;
        drained_r <= '0;
        handed_r  <= '0;
      end
    end
  end

  // Window scheduler. It sees the load count a cycle late, which only delays a call
  // by that cycle. At promotion the count is still all ones for a cycle, while the
  // window has not reached its first call.
  assign window_loaded = ((state_r != S_IDLE) && (ld_rec_r == win_rec_r)) ? loaded : '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_loaded_r <= '0;
    end else begin
      window_loaded_r <= window_loaded;
    end
  end

  hnl_core_window #(
      .SLOT(SLOT)
  ) u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(window_start),
      .i_release(window_release),
      .i_profile(profile_r),
      .i_chain_len(chain_len_r),
      .i_flag_et(flag_et_r),
      .i_origin_sys(origin_sys_r),
      .i_origin_ring(origin_ring_r),
      .i_perm_half(win_half_r),
      .i_stop(win_stop_r),
      .o_finished(window_finished),
      .o_stopped(window_stopped),
      .o_call_busy(window_busy),
      .o_target(target),
      .o_call_valid(o_call_valid),
      .o_call(o_call),
      .i_call_grant(i_call_grant),
      .i_call_done(i_call_done),
      .i_changed(i_changed),
      .i_loaded(window_loaded_r),
      .o_check_start(check_start),
      .o_check_next(check_next),
      .o_check_base(check_base),
      .i_check_done(check_done),
      .i_check_pass(check_pass),
      .o_block_valid(block_valid),
      .o_block(block),
      .i_block_ready(block_ready)
  );

  // Loads of the transmissions
  hnl_core_loader #(
      .CORE_ID(CORE_ID),
      .SLOT(SLOT)
  ) u_loader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(load_start),
      .i_profile(ld_profile_r),
      .i_chain_len(ld_job_r.chain_len),
      .i_stop(stop_request[ld_rec_r]),
      .o_loaded(loaded),
      .o_outstanding(loads_outstanding),
      .o_error(load_error),
      .i_continue(ld_same_ring_r),
      .i_ring_free(!older_in_window_r && !older_undrained_r),
      .o_origin_valid(origin_valid),
      .o_origin_sys(origin_sys),
      .o_origin_ring(origin_ring),
      .i_target_valid((win_state_r == V_RUN) || ((win_state_r == V_END) && win_ran_r)),
      .i_target_older(win_rec_r != ld_rec_r),
      .i_target(target),
      .i_drained_older(older_undrained_r),
      .i_drained_own(head_r == ld_rec_r),
      .i_drained(drained_r),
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

  // A stream error ends a load like a bus error, without a transfer of its own
  assign load_stream = i_load_done && i_load_stream;

  // Withdraw the stream request of a loading job that stops for any reason
  assign o_stream_stop = (state_r != S_IDLE) && ld_job_r.flag_stream && stop_request[ld_rec_r];
  assign o_stream_job = ld_job_r.job_id;

  // Dispatch and profile copy
  assign o_free = (state_r == S_IDLE) && (count_r != 2'd2);
  assign o_free_retiring = o_free && (count_r == 2'd1)
      && ((win_state_r == V_END) || (ret_state_r != R_EMPTY));
  assign o_copy_req_valid = (state_r == S_COPY_REQUEST) && !(perm_in_use && win_full_r);
  assign o_copy_req.profile = ld_job_r.profile;
  assign o_copy_req.half = perm_in_use;
  assign o_perm_wr_valid = i_copy_perm_valid;
  assign o_perm_wr_row = i_copy_perm.group | (GROUP_W'(ld_half_r) << $clog2(PERM_HALF_ROWS));
  assign o_perm_wr_data = i_copy_perm.entries;
  assign o_promote = promote;

  // Front end context
  assign o_ctx_valid = (state_r == S_CONTEXT);
  assign o_ctx.job = ld_job_r;
  assign o_ctx.profile = ld_profile_r;

  // Finished blocks with their addresses
  always_comb begin
    o_block = block;
    o_block.job_id = win_job_id_r;
    o_block.out_addr = out_ptr_r;
    o_block.status_addr = status_ptr_r;
  end

  // Completion
  assign o_done_valid = (ret_state_r == R_DONE);
  always_comb begin
    o_done = '0;
    o_done.job_id = rec_job_id_r[ret_rec_r];
    o_done.status = done_status_r;
    o_done.blocks = blocks_r;
    o_done.crc_passes = passes_r;
    o_done.calls = rec_calls_r[ret_rec_r];
    o_done.mem_accesses = done_accesses_r;
  end
  assign o_busy = (count_r != 2'd0);

  // Assertions
  a_dispatch_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dispatch_valid |-> o_free)
  else $error("%m: dispatch to a busy slot");

  a_two_jobs_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2)
  else $error("%m: slot holds %0d jobs", count_r);

  a_head_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_head_valid |-> state_r == S_COPY_HEAD)
  else $error("%m: profile head outside a copy");

  a_perm_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_perm_valid |-> state_r == S_COPY_PERM)
  else $error("%m: permutation beat outside a copy");

  a_perm_half_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_perm_wr_valid && ld_half_r |-> int'(i_copy_perm.group) < PERM_HALF_ROWS)
  else $error("%m: permutation group %0d copied past its half", i_copy_perm.group);

  a_perm_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_perm_wr_valid && perm_in_use |-> !win_full_r && (ld_half_r != win_half_r))
  else $error("%m: permutation copied into the half the window reads");

  a_copy_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy_req_valid && !i_copy_req_ready |=> o_copy_req_valid
      && $stable(
      o_copy_req.profile
  ) && !$rose(
      o_copy_req.half
  ))
  else $error("%m: copy request dropped or narrowed");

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_call_valid |-> win_state_r == V_RUN)
  else $error("%m: call requested outside a run");

  a_multiplier_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_CHECK |-> chain_bits_r == '0 && coded_bits_r == '0)
  else $error("%m: length check left multiplier bits unused");

  a_done_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> !ret_loading && i_output_idle)
  else $error("%m: completion with transfers in flight");

  a_retire_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_state_r != R_EMPTY |-> rec_valid[ret_rec_r] && (ret_rec_r == head_r))
  else $error("%m: a job retires ahead of an older one");

  a_window_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (win_state_r != V_EMPTY) && (win_rec_r != head_r) |-> ret_state_r != R_EMPTY)
  else $error("%m: window runs a job while an older one is neither running nor retiring");

  a_block_of_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handoff |-> win_rec_r == head_r)
  else $error("%m: block handed over for a job that is not the oldest");

  a_window_stop_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_state_r != V_EMPTY |-> win_stop_r == stop_request[win_rec_r])
  else $error("%m: the window's stop differs from its job's record");

  a_one_error_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_error_r & rec_stream_r) == '0)
  else $error("%m: a job marked with both a bus error and a stream error");

  a_promote_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) promote |-> !window_busy)
  else $error("%m: job promoted while a call is in flight");

  if (COUNT_W % SUM_PART_W != 0) begin : g_bad_sum_parts
    $error("an access count of %0d bits does not split into bytes", COUNT_W);
  end

endmodule
