// SC-PCC encoder

module hnl_encoder
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch and completion
    input  logic            i_dispatch_valid,
    // The job and the profile head carry decoder fields that the encoder ignores.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hnl_job_t        i_dispatch_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            o_free,
    input  hnl_stop_e       i_stop,
    output logic            o_done_valid,
    input  logic            i_done_ready,
    output hnl_job_result_t o_done_result,

    // Profile copy
    output logic           o_copy_req_valid,
    output hnl_copy_req_t  o_copy_req,
    input  logic           i_copy_req_ready,
    input  logic           i_copy_head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hnl_copy_head_t i_copy_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           i_copy_perm_valid,
    input  hnl_copy_perm_t i_copy_perm,

    // DMA read client
    output logic           o_rd_req_valid,
    output hnl_dma_req_t   o_rd_req,
    input  logic           i_rd_req_ready,
    input  logic           i_rd_data_valid,
    input  hnl_dma_rdata_t i_rd_data,
    output logic           o_rd_data_ready,

    // DMA write client
    output logic           o_wr_req_valid,
    output hnl_dma_wreq_t  o_wr_req,
    input  logic           i_wr_req_ready,
    output logic           o_wr_data_valid,
    output hnl_dma_wdata_t o_wr_data,
    input  logic           i_wr_data_ready,
    input  logic           i_wr_resp_valid,
    input  hnl_dma_wresp_t i_wr_resp
);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_COPY_REQ,
    STATE_COPY_HEAD,
    STATE_CHECK,
    STATE_RUN,
    STATE_DONE
  } job_state_e;

  // Job
  job_state_e state_r;
  logic [JOB_ID_W-1:0] job_id_r;
  logic [PROFILE_IDX_W-1:0] profile_index_r;
  logic [CHAIN_W-1:0] chain_len_r;
  logic [AXI_ADDR_W-1:0] in_addr_r;
  logic [AXI_ADDR_W-1:0] out_addr_r;
  logic [31:0] in_len_r;
  logic [31:0] out_len_r;

  // Profile fields the encoder uses
  logic [K_W-1:0] k_r;
  logic [J_W-1:0] j_r;
  hnl_taps_t taps_r;
  logic [MSC_W-1:0] msc_r;
  logic [T_W-1:0] t_len_r;
  logic [PUNCT_PERIOD_W-1:0] punct_period_r;
  logic [ENC_COMPONENTS-1:0][31:0] punct_mask_r;
  logic [CRC_W-1:0] crc_poly_r;
  logic [CRC_W-1:0] crc_init_r;
  logic [STEP_W-1:0] steps_r;
  logic [STEP_W-1:0] n_par_r;
  logic [GROUP_W-1:0] groups_r;
  logic [SUBBLOCKS_MAX:0][GROUP_W-1:0] sub_start_r;
  logic [5:0] crc_len_r;
  logic [T_W-1:0] payload_bits_r;
  logic [ENC_COMPONENTS-1:0][STEP_W-1:0] kept_r;
  logic start_r;
  logic perm_wait_r;
  hnl_job_status_e status_r;
  logic [COUNT_W-1:0] blocks_r;
  logic stop_bus_r;
  logic head_take;
  logic stop_request_r;
  logic out_of_reset_r;
  logic running;
  logic finished;

  // Setup results
  logic check_done;
  logic length_ok;
  logic tables_ready;
  logic [ENC_ACC_W-1:0] tap_mask;
  logic [ENC_COMPONENTS-1:0][ENC_KEEP_W-1:0] keep;
  logic [ENC_KEEP_IDX_W-1:0] keep_wrap;
  logic [1:0] tail_first;
  logic [ENC_TAIL_W-1:0] tail_steps;
  logic [ENC_CHUNK_W-1:0] tail_chunks;
  logic [CRC_W-1:0] crc_poly_aligned;
  logic [LANES-1:0] crc_inverse;
  logic [CRC_W-1:0] crc_init_aligned;
  logic [ENC_PAYLOAD_BYTES_W-1:0] payload_bytes;

  // Loader and block store
  logic loader_error;
  logic loader_idle;
  logic [ENC_BLOCK_COUNT_W-1:0] blocks_loaded;
  logic [ENC_BLOCK_COUNT_W-1:0] blocks_released_r;
  logic store_wr_valid;
  logic [ENC_BUF_W-1:0] store_wr_buf;
  logic [ENC_ROW_W-1:0] store_wr_row;
  logic [LANES-1:0] store_wr_data;
  logic [ENC_BUF_W-1:0] store_rd_buf;
  logic [ENC_ROW_W-1:0] upper_row;
  logic [LANES-1:0] upper_bits;
  logic [BANKS-1:0][ENC_ROW_W-1:0] lower_rows;
  logic [BANKS-1:0] lower_bits;
  logic [ENC_BUF_W-1:0] sys_buf;
  logic [3:0] sys_word;
  logic [ENC_WORD_W-1:0] sys_bits;

  // Column source and component encoders
  logic source_enable;
  logic source_idle;
  logic column_read;
  logic group_valid;
  hnl_enc_token_t group_token;
  logic [ENC_COMPONENTS-1:0][LANES-1:0] group_bits;
  logic parity_idle;
  logic column_done;
  logic par_half;
  logic par_comp;
  logic [ENC_WORD_IDX_W-1:0] par_word;
  logic [ENC_WORD_W-1:0] par_data;

  // Stream
  logic chunk_valid;
  hnl_enc_chunk_t chunk;
  logic chunk_ready;
  logic sys_read;
  logic par_release;
  logic emit_stopped;
  logic emit_finished;
  logic wr_idle;
  logic wr_error;
  logic [COUNT_W-1:0] emit_blocks;
  logic packer_idle;

  // Release counts
  logic [ENC_COL_W-1:0] columns_read_r;
  logic [ENC_COL_W-1:0] sys_read_r;
  logic [ENC_COL_W-1:0] par_released_r;
  logic [ENC_COL_W-1:0] read_past_window;

  // Sequence the job
  assign head_take = i_copy_head_valid
      && ((state_r == STATE_COPY_REQ) || (state_r == STATE_COPY_HEAD));
  assign running = state_r == STATE_RUN;
  assign finished = emit_finished && packer_idle && wr_idle && loader_idle && source_idle
      && parity_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      job_id_r <= '0;
      profile_index_r <= '0;
      chain_len_r <= '0;
      in_addr_r <= '0;
      out_addr_r <= '0;
      in_len_r <= '0;
      out_len_r <= '0;
      start_r <= 1'b0;
      perm_wait_r <= 1'b0;
      status_r <= JOB_OK;
      blocks_r <= '0;
      stop_bus_r <= 1'b0;
    end else begin
      start_r <= 1'b0;

      if (i_copy_perm_valid && i_copy_perm.last) begin
        perm_wait_r <= 1'b0;
      end

      if (i_stop == STOP_BUS_ERROR) begin
        stop_bus_r <= 1'b1;
      end

      case (state_r)
        STATE_IDLE: begin
          if (i_dispatch_valid) begin
            job_id_r <= i_dispatch_job.job_id;
            profile_index_r <= i_dispatch_job.profile;
            chain_len_r <= i_dispatch_job.chain_len;
            in_addr_r <= i_dispatch_job.in_addr;
            out_addr_r <= i_dispatch_job.out_addr;
            in_len_r <= i_dispatch_job.in_len;
            out_len_r <= i_dispatch_job.out_len;
            stop_bus_r <= 1'b0;
            blocks_r <= '0;
            state_r <= STATE_COPY_REQ;
          end
        end
        STATE_COPY_REQ, STATE_COPY_HEAD: begin
          if (head_take && i_copy_head.empty) begin
            status_r <= JOB_PROFILE_EMPTY;
            state_r  <= STATE_DONE;
          end else if (head_take) begin
            perm_wait_r <= 1'b1;
            start_r <= 1'b1;
            state_r <= STATE_CHECK;
          end else if (i_copy_req_ready) begin
            state_r <= STATE_COPY_HEAD;
          end
        end
        STATE_CHECK: begin
          // Fail before any transfer, once the permutation copy has ended
          if (check_done && !start_r && !perm_wait_r) begin
            if (!length_ok) begin
              status_r <= JOB_LENGTH_ERROR;
              state_r  <= STATE_DONE;
            end else if (i_stop != STOP_NONE) begin
              status_r <= (i_stop == STOP_BUS_ERROR) ? JOB_BUS_ERROR : JOB_ABORTED;
              state_r  <= STATE_DONE;
            end else begin
              state_r <= STATE_RUN;
            end
          end
        end
        STATE_RUN: begin
          if (finished) begin
            blocks_r <= emit_blocks;
            if (loader_error || wr_error || stop_bus_r || (i_stop == STOP_BUS_ERROR)) begin
              status_r <= JOB_BUS_ERROR;
            end else if (emit_stopped) begin
              status_r <= JOB_ABORTED;
            end else begin
              status_r <= JOB_OK;
            end
            state_r <= STATE_DONE;
          end
        end
        STATE_DONE: begin
          if (i_done_ready) begin
            state_r <= STATE_IDLE;
          end
        end
        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  // Keep the profile fields of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_r <= '0;
      j_r <= '0;
      taps_r <= '0;
      msc_r <= '0;
      t_len_r <= '0;
      punct_period_r <= '0;
      punct_mask_r <= '0;
      crc_poly_r <= '0;
      crc_init_r <= '0;
      steps_r <= '0;
      n_par_r <= '0;
      groups_r <= '0;
      sub_start_r <= '0;
      crc_len_r <= '0;
      payload_bits_r <= '0;
      kept_r <= '0;
    end else if (head_take && !i_copy_head.empty) begin
      k_r <= i_copy_head.profile.fields.k;
      j_r <= i_copy_head.profile.fields.j;
      taps_r <= i_copy_head.profile.fields.taps;
      msc_r <= i_copy_head.profile.fields.msc;
      t_len_r <= i_copy_head.profile.fields.t_len;
      punct_period_r <= i_copy_head.profile.fields.punct_period;
      punct_mask_r <= i_copy_head.profile.fields.punct_mask;
      crc_poly_r <= i_copy_head.profile.fields.crc_poly;
      crc_init_r <= i_copy_head.profile.fields.crc_init;
      steps_r <= i_copy_head.profile.derived.steps;
      n_par_r <= i_copy_head.profile.derived.n_par;
      groups_r <= i_copy_head.profile.derived.groups;
      sub_start_r <= i_copy_head.profile.derived.sub_start;
      crc_len_r <= i_copy_head.profile.derived.crc_len;
      payload_bits_r <= i_copy_head.profile.derived.payload_bits;
      kept_r <= i_copy_head.profile.derived.kept;
    end
  end

  // Register the stop so that no ready of the job's ports depends on i_stop in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_request_r <= 1'b0;
      out_of_reset_r <= 1'b0;
    end else begin
      stop_request_r <= running && ((i_stop != STOP_NONE) || loader_error || wr_error);
      out_of_reset_r <= 1'b1;
    end
  end

  // Refuse jobs until the first cycle after reset
  assign o_free = out_of_reset_r && (state_r == STATE_IDLE);
  assign o_copy_req_valid = state_r == STATE_COPY_REQ;
  assign o_copy_req.profile = profile_index_r;
  assign o_copy_req.half = 1'b0;
  assign o_done_valid = state_r == STATE_DONE;
  assign o_done_result.job_id = job_id_r;
  assign o_done_result.status = status_r;
  assign o_done_result.blocks = blocks_r;
  assign o_done_result.crc_passes = '0;
  assign o_done_result.calls = '0;
  assign o_done_result.mem_accesses = '0;

  // Count released work
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      columns_read_r <= '0;
      sys_read_r <= '0;
      par_released_r <= '0;
    end else if (start_r) begin
      columns_read_r <= '0;
      sys_read_r <= '0;
      par_released_r <= '0;
    end else begin
      columns_read_r <= columns_read_r + ENC_COL_W'(column_read);
      sys_read_r <= sys_read_r + ENC_COL_W'(sys_read);
      par_released_r <= par_released_r + ENC_COL_W'(par_release);
    end
  end

  // Block t is free once column t+m_sc has read it and its systematic part has been sent
  assign read_past_window = (columns_read_r > ENC_COL_W'(msc_r))
      ? columns_read_r - ENC_COL_W'(msc_r) : '0;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocks_released_r <= '0;
    end else if (start_r) begin
      blocks_released_r <= '0;
    end else begin
      blocks_released_r <= ENC_BLOCK_COUNT_W'((read_past_window < sys_read_r)
          ? read_past_window : sys_read_r);
    end
  end

  hnl_enc_setup u_setup (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start_r),
      .i_k            (k_r),
      .i_j            (j_r),
      .i_taps         (taps_r),
      .i_msc          (msc_r),
      .i_t_len        (t_len_r),
      .i_punct_period (punct_period_r),
      .i_punct_mask   (punct_mask_r),
      .i_crc_len      (crc_len_r),
      .i_crc_poly     (crc_poly_r),
      .i_crc_init     (crc_init_r),
      .i_steps        (steps_r),
      .i_n_par        (n_par_r),
      .i_payload_bits (payload_bits_r),
      .i_kept         (kept_r),
      .i_chain_len    (chain_len_r),
      .i_in_len       (in_len_r),
      .i_out_len      (out_len_r),
      .o_check_done   (check_done),
      .o_length_ok    (length_ok),
      .o_ready        (tables_ready),
      .o_tap_mask     (tap_mask),
      .o_keep         (keep),
      .o_keep_wrap    (keep_wrap),
      .o_tail_first   (tail_first),
      .o_tail_steps   (tail_steps),
      .o_tail_chunks  (tail_chunks),
      .o_crc_poly     (crc_poly_aligned),
      .o_crc_inverse  (crc_inverse),
      .o_crc_init     (crc_init_aligned),
      .o_payload_bytes(payload_bytes)
  );

  hnl_enc_loader u_loader (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (start_r),
      .i_enable         (running),
      .i_drain          (stop_request_r),
      .i_job_id         (job_id_r),
      .i_in_addr        (in_addr_r),
      .i_chain_len      (chain_len_r),
      .i_payload_bytes  (payload_bytes),
      .i_groups         (groups_r),
      .i_crc_poly       (crc_poly_aligned),
      .i_crc_inverse    (crc_inverse),
      .i_crc_init       (crc_init_aligned),
      .i_blocks_released(blocks_released_r),
      .o_rd_req_valid   (o_rd_req_valid),
      .o_rd_req         (o_rd_req),
      .i_rd_req_ready   (i_rd_req_ready),
      .i_rd_data_valid  (i_rd_data_valid),
      .i_rd_data        (i_rd_data),
      .o_rd_data_ready  (o_rd_data_ready),
      .o_wr_valid       (store_wr_valid),
      .o_wr_buf         (store_wr_buf),
      .o_wr_row         (store_wr_row),
      .o_wr_data        (store_wr_data),
      .o_blocks_loaded  (blocks_loaded),
      .o_error          (loader_error),
      .o_idle           (loader_idle)
  );

  hnl_enc_block_store u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (store_wr_valid),
      .i_wr_buf    (store_wr_buf),
      .i_wr_row    (store_wr_row),
      .i_wr_data   (store_wr_data),
      .i_rd_buf    (store_rd_buf),
      .i_upper_row (upper_row),
      .o_upper_bits(upper_bits),
      .i_lower_rows(lower_rows),
      .o_lower_bits(lower_bits),
      .i_sys_buf   (sys_buf),
      .i_sys_word  (sys_word),
      .o_sys_bits  (sys_bits)
  );

  // Columns start only after the tables and the permutation are in place
  assign source_enable = running && tables_ready && !emit_stopped;

  hnl_enc_source u_source (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_perm_valid   (i_copy_perm_valid && perm_wait_r),
      .i_perm_group   (i_copy_perm.group[ENC_ROW_W-1:0]),
      .i_perm_entries (i_copy_perm.entries),
      .i_start        (start_r),
      .i_enable       (source_enable),
      .i_chain_len    (chain_len_r),
      .i_msc          (msc_r),
      .i_groups       (groups_r),
      .i_sub_start    (sub_start_r),
      .i_tail_chunks  (tail_chunks),
      .i_blocks_loaded(blocks_loaded),
      .i_par_released (par_released_r),
      .o_rd_buf       (store_rd_buf),
      .o_upper_row    (upper_row),
      .i_upper_bits   (upper_bits),
      .o_lower_rows   (lower_rows),
      .i_lower_bits   (lower_bits),
      .o_group_valid  (group_valid),
      .o_group_token  (group_token),
      .o_group_bits   (group_bits),
      .o_column_read  (column_read),
      .o_idle         (source_idle)
  );

  hnl_enc_parity u_parity (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start_r),
      .i_k          (k_r),
      .i_tap_mask   (tap_mask),
      .i_keep       (keep),
      .i_keep_wrap  (keep_wrap),
      .i_tail_first (tail_first),
      .i_tail_steps (tail_steps),
      .i_kept       (kept_r),
      .i_group_valid(group_valid),
      .i_group_token(group_token),
      .i_group_bits (group_bits),
      .i_rd_half    (par_half),
      .i_rd_comp    (par_comp),
      .i_rd_word    (par_word),
      .o_rd_data    (par_data),
      .o_column_done(column_done),
      .o_idle       (parity_idle)
  );

  hnl_enc_emit u_emit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start_r),
      .i_enable       (running),
      .i_stop         (stop_request_r),
      .i_job_id       (job_id_r),
      .i_out_addr     (out_addr_r),
      .i_chain_len    (chain_len_r),
      .i_msc          (msc_r),
      .i_t_len        (t_len_r),
      .i_kept         (kept_r),
      .i_blocks_loaded(blocks_loaded),
      .i_column_done  (column_done),
      .o_sys_buf      (sys_buf),
      .o_sys_word     (sys_word),
      .i_sys_data     (sys_bits),
      .o_par_half     (par_half),
      .o_par_comp     (par_comp),
      .o_par_word     (par_word),
      .i_par_data     (par_data),
      .o_chunk_valid  (chunk_valid),
      .o_chunk        (chunk),
      .i_chunk_ready  (chunk_ready),
      .o_wr_req_valid (o_wr_req_valid),
      .o_wr_req       (o_wr_req),
      .i_wr_req_ready (i_wr_req_ready),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_error(i_wr_resp.error || i_wr_resp.out_of_bounds),
      .o_sys_read     (sys_read),
      .o_par_release  (par_release),
      .o_stopped      (emit_stopped),
      .o_finished     (emit_finished),
      .o_wr_idle      (wr_idle),
      .o_wr_error     (wr_error),
      .o_blocks       (emit_blocks)
  );

  hnl_enc_packer u_packer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start_r),
      .i_chunk_valid  (chunk_valid),
      .i_chunk        (chunk),
      .o_chunk_ready  (chunk_ready),
      .o_wr_data_valid(o_wr_data_valid),
      .o_wr_data      (o_wr_data),
      .i_wr_data_ready(i_wr_data_ready),
      .o_idle         (packer_idle)
  );

  // Assertions
`ifndef SYNTHESIS
  a_dispatch_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dispatch_valid |-> o_free)
  else $error("%m: job dispatched to a busy encoder");

  a_dispatch_encode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch_valid |-> i_dispatch_job.op == OP_ENCODE)
  else $error("%m: job of operation %0d dispatched to the encoder", i_dispatch_job.op);

  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_result
  ))
  else $error("%m: result changed before it was taken");

  a_copy_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy_req_valid && !i_copy_req_ready && !head_take |=> o_copy_req_valid && $stable(
      o_copy_req
  ))
  else $error("%m: copy request dropped before it was taken");

  a_head_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_head_valid |-> head_take)
  else $error("%m: profile head without a copy request");

  a_perm_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_perm_valid |-> perm_wait_r)
  else $error("%m: permutation beat outside a copy");

  a_perm_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_perm_valid |-> i_copy_perm.group < GROUP_W'(ENC_ROWS))
  else $error("%m: permutation group %0d out of range", i_copy_perm.group);

  a_no_transfer_before_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !running |-> !o_rd_req_valid && !o_wr_req_valid && !o_wr_data_valid)
  else $error("%m: transfer outside a running job");

  a_all_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && (status_r == JOB_OK) |-> blocks_r == COUNT_W'(chain_len_r))
  else $error("%m: job completed with %0d of %0d blocks", blocks_r, chain_len_r);

  a_released_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blocks_released_r <= blocks_loaded)
  else $error("%m: block released before it was loaded");
`endif

endmodule
