// Encoder transmission stream and write requests

module hnl_enc_emit
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic                                     i_start,
    input logic                                     i_enable,
    input logic                                     i_stop,
    input logic [         JOB_ID_W-1:0]             i_job_id,
    input logic [       AXI_ADDR_W-1:0]             i_out_addr,
    input logic [          CHAIN_W-1:0]             i_chain_len,
    input logic [            MSC_W-1:0]             i_msc,
    input logic [              T_W-1:0]             i_t_len,
    input logic [   ENC_COMPONENTS-1:0][STEP_W-1:0] i_kept,
    input logic [ENC_BLOCK_COUNT_W-1:0]             i_blocks_loaded,
    input logic                                     i_column_done,

    // Systematic and parity reads
    output logic [     ENC_BUF_W-1:0] o_sys_buf,
    output logic [               3:0] o_sys_word,
    input  logic [    ENC_WORD_W-1:0] i_sys_data,
    output logic                      o_par_half,
    output logic                      o_par_comp,
    output logic [ENC_WORD_IDX_W-1:0] o_par_word,
    input  logic [    ENC_WORD_W-1:0] i_par_data,

    // Stream pieces to the packer
    output logic           o_chunk_valid,
    output hnl_enc_chunk_t o_chunk,
    input  logic           i_chunk_ready,

    // DMA write requests and responses
    output logic          o_wr_req_valid,
    output hnl_dma_wreq_t o_wr_req,
    input  logic          i_wr_req_ready,
    input  logic          i_wr_resp_valid,
    input  logic          i_wr_resp_error,

    output logic               o_sys_read,
    output logic               o_par_release,
    output logic               o_stopped,
    output logic               o_finished,
    output logic               o_wr_idle,
    output logic               o_wr_error,
    output logic [COUNT_W-1:0] o_blocks
);

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_COLUMN,
    EMIT_SYS,
    EMIT_UPPER,
    EMIT_LOWER,
    EMIT_END,
    EMIT_DONE
  } emit_state_e;

  emit_state_e state_r;
  logic [ENC_COL_W-1:0] column_r;
  logic [STEP_W-1:0] left_r;
  logic [ENC_WORD_IDX_W-1:0] word_r;
  logic [2:0] carry_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [ENC_COL_W-1:0] done_columns_r;
  logic [ENC_COL_W-1:0] parity_ready_r;
  logic stopped_r;

  logic chunk_valid_r;
  hnl_enc_chunk_t chunk_r;

  logic req_valid_r;
  hnl_dma_wreq_t req_r;
  logic [ENC_INCR_W-1:0] incr_r[ENC_WR_OUTSTANDING];
  logic [ENC_WR_PTR_W-1:0] incr_wr_ptr_r;
  logic [ENC_WR_PTR_W-1:0] incr_rd_ptr_r;
  logic [ENC_WR_COUNT_W-1:0] outstanding_r;
  logic [COUNT_W-1:0] blocks_r;
  logic wr_error_r;

  // Column figures
  logic [ENC_COL_W-1:0] sys_left_r;
  logic [ENC_COL_W-1:0] columns_left_r;
  logic [ENC_COL_LEN_W-1:0] sys_len_r;
  logic [ENC_COL_LEN_W-1:0] parity_len_r;
  logic [ENC_COL_LEN_W-1:0] parity_round_r;
  logic [ENC_COL_LEN_W-1:0] carry_len_r;
  logic [AXI_ADDR_W-1:0] addr_sum_r;
  logic addr_due_r;
  logic has_sys;
  logic last_column;
  logic [ENC_COL_LEN_W-1:0] column_len;
  logic [ENC_COL_LEN_W-1:0] carry_len;
  logic [ENC_COL_LEN_W-1:0] column_bytes;
  logic own_done;
  logic [ENC_COL_W-1:0] done_target;
  logic [ENC_COL_W-1:0] flush_target;

  logic chunk_free;
  logic req_free;
  logic [ENC_WORD_COUNT_W-1:0] word_count;
  logic word_last;
  logic sys_ready;
  logic parity_ready;

  logic issue;
  logic [XFER_LEN_W-1:0] issue_bytes;
  logic [ENC_INCR_W-1:0] issue_incr;
  logic load_chunk;
  hnl_enc_chunk_t next_chunk;
  logic response_ok;

  // Request the whole bytes of a column, and the partial last byte of the stream. The last
  // column never has systematic bits, because m_sc is at least 1.
  assign has_sys = sys_left_r != '0;
  assign last_column = columns_left_r == ENC_COL_W'(1);
  assign column_len = has_sys ? sys_len_r : parity_len_r;
  assign carry_len = ENC_COL_LEN_W'(carry_r) + column_len;
  assign column_bytes = (ENC_COL_LEN_W'(carry_r) + (last_column ? parity_round_r : column_len))
      >> 3;

  // A request completes the transmissions whose last bit it holds
  assign own_done = last_column || (carry_len[2:0] == 3'd0);
  assign done_target = !has_sys ? ENC_COL_W'(i_chain_len) : (own_done ? column_r + 1'b1 : column_r);
  assign flush_target = has_sys ? column_r : ENC_COL_W'(i_chain_len);

  assign chunk_free = !chunk_valid_r || i_chunk_ready;
  assign req_free = !req_valid_r && (outstanding_r < ENC_WR_COUNT_W'(ENC_WR_OUTSTANDING));
  assign word_count = (left_r >= STEP_W'(ENC_WORD_W)) ? ENC_WORD_COUNT_W'(ENC_WORD_W)
      : ENC_WORD_COUNT_W'(left_r);
  assign word_last = left_r <= STEP_W'(ENC_WORD_W);
  assign sys_ready = !has_sys || (i_blocks_loaded > ENC_BLOCK_COUNT_W'(column_r));
  assign parity_ready = parity_ready_r > column_r;

  // Walk the column sections
  always_comb begin
    issue = 1'b0;
    issue_bytes = '0;
    issue_incr = '0;
    load_chunk = 1'b0;
    next_chunk = '0;
    case (state_r)
      EMIT_COLUMN: begin
        if (i_enable && i_stop) begin
          // Close the stream with the carried bits of the last whole transmission
          if (chunk_free && req_free) begin
            issue = carry_r != 3'd0;
            issue_bytes = XFER_LEN_W'(1);
            issue_incr = ENC_INCR_W'(flush_target - done_columns_r);
            load_chunk = 1'b1;
            next_chunk.column_end = 1'b1;
            next_chunk.stream_end = 1'b1;
          end
        end else if (i_enable && sys_ready && req_free) begin
          issue = column_bytes != '0;
          issue_bytes = XFER_LEN_W'(column_bytes);
          issue_incr = ENC_INCR_W'(done_target - done_columns_r);
        end
      end
      EMIT_SYS: begin
        load_chunk = chunk_free;
        next_chunk.data = i_sys_data;
        next_chunk.count = word_count;
      end
      EMIT_UPPER, EMIT_LOWER: begin
        load_chunk = parity_ready && (left_r != '0) && chunk_free;
        next_chunk.data = i_par_data;
        next_chunk.count = word_count;
      end
      EMIT_END: begin
        load_chunk = chunk_free;
        next_chunk.column_end = 1'b1;
        next_chunk.stream_end = last_column;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EMIT_IDLE;
      column_r <= '0;
      left_r <= '0;
      word_r <= '0;
      carry_r <= '0;
      addr_r <= '0;
      done_columns_r <= '0;
      parity_ready_r <= '0;
      stopped_r <= 1'b0;
      sys_left_r <= '0;
      columns_left_r <= '0;
      sys_len_r <= '0;
      parity_len_r <= '0;
      parity_round_r <= '0;
      carry_len_r <= '0;
      addr_due_r <= 1'b0;
    end else if (i_start) begin
      state_r <= EMIT_COLUMN;
      column_r <= '0;
      left_r <= '0;
      word_r <= '0;
      carry_r <= '0;
      addr_r <= i_out_addr;
      done_columns_r <= '0;
      parity_ready_r <= '0;
      stopped_r <= 1'b0;
      sys_left_r <= ENC_COL_W'(i_chain_len);
      columns_left_r <= ENC_COL_W'(i_chain_len) + ENC_COL_W'(i_msc);
      sys_len_r <= ENC_COL_LEN_W'(i_t_len) + ENC_COL_LEN_W'(i_kept[0]) + ENC_COL_LEN_W'(i_kept[1]);
      parity_len_r <= ENC_COL_LEN_W'(i_kept[0]) + ENC_COL_LEN_W'(i_kept[1]);
      parity_round_r <= ENC_COL_LEN_W'(i_kept[0]) + ENC_COL_LEN_W'(i_kept[1]) + ENC_COL_LEN_W'(7);
      addr_due_r <= 1'b0;
    end else begin
      addr_due_r <= 1'b0;
      if (i_column_done) begin
        parity_ready_r <= parity_ready_r + 1'b1;
      end

      case (state_r)
        EMIT_COLUMN: begin
          if (i_enable && i_stop) begin
            if (chunk_free && req_free) begin
              stopped_r <= 1'b1;
              done_columns_r <= flush_target;
              state_r <= EMIT_DONE;
            end
          end else if (i_enable && sys_ready && req_free) begin
            if (issue) begin
              done_columns_r <= done_target;
            end
            carry_len_r <= carry_len;
            addr_due_r <= 1'b1;
            word_r <= '0;
            if (has_sys) begin
              left_r  <= STEP_W'(i_t_len);
              state_r <= EMIT_SYS;
            end else begin
              left_r  <= i_kept[0];
              state_r <= EMIT_UPPER;
            end
          end
        end
        EMIT_SYS: begin
          if (load_chunk) begin
            left_r <= left_r - STEP_W'(word_count);
            word_r <= word_r + 1'b1;
            if (word_last) begin
              left_r  <= i_kept[0];
              word_r  <= '0;
              state_r <= EMIT_UPPER;
            end
          end
        end
        EMIT_UPPER: begin
          if (parity_ready && (left_r == '0)) begin
            left_r  <= i_kept[1];
            state_r <= EMIT_LOWER;
          end else if (load_chunk) begin
            left_r <= left_r - STEP_W'(word_count);
            word_r <= word_r + 1'b1;
            if (word_last) begin
              left_r  <= i_kept[1];
              word_r  <= '0;
              state_r <= EMIT_LOWER;
            end
          end
        end
        EMIT_LOWER: begin
          if (left_r == '0) begin
            state_r <= EMIT_END;
          end else if (load_chunk) begin
            left_r <= left_r - STEP_W'(word_count);
            word_r <= word_r + 1'b1;
            if (word_last) begin
              state_r <= EMIT_END;
            end
          end
        end
        EMIT_END: begin
          if (load_chunk) begin
            carry_r <= carry_len_r[2:0];
            addr_r <= addr_sum_r;
            column_r <= column_r + 1'b1;
            columns_left_r <= columns_left_r - 1'b1;
            if (has_sys) begin
              sys_left_r <= sys_left_r - 1'b1;
            end
            state_r <= last_column ? EMIT_DONE : EMIT_COLUMN;
          end
        end
        default: ;
      endcase
    end
  end

  // Form the next column's address once, in the cycle after its carry is known
  always_ff @(posedge i_clk) begin
    if (addr_due_r) begin
      addr_sum_r <= addr_r + AXI_ADDR_W'(carry_len_r >> 3);
    end
  end

  // Hold one stream piece
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
      chunk_r <= '0;
    end else if (i_start) begin
      chunk_valid_r <= 1'b0;
    end else if (load_chunk) begin
      chunk_valid_r <= 1'b1;
      chunk_r <= next_chunk;
    end else if (i_chunk_ready) begin
      chunk_valid_r <= 1'b0;
    end
  end

  // Count completed transmissions
  assign response_ok = !i_wr_resp_error && !wr_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r <= '0;
      incr_wr_ptr_r <= '0;
      incr_rd_ptr_r <= '0;
      outstanding_r <= '0;
      blocks_r <= '0;
      wr_error_r <= 1'b0;
    end else if (i_start) begin
      req_valid_r <= 1'b0;
      incr_wr_ptr_r <= '0;
      incr_rd_ptr_r <= '0;
      outstanding_r <= '0;
      blocks_r <= '0;
      wr_error_r <= 1'b0;
    end else begin
      if (issue) begin
        req_valid_r <= 1'b1;
        req_r.addr <= addr_r;
        req_r.bytes <= issue_bytes;
        req_r.job_id <= i_job_id;
        req_r.buffer <= WBUF_OUTPUT;
        incr_wr_ptr_r <= incr_wr_ptr_r + 1'b1;
      end else if (i_wr_req_ready) begin
        req_valid_r <= 1'b0;
      end

      if (i_wr_resp_valid) begin
        incr_rd_ptr_r <= incr_rd_ptr_r + 1'b1;
        if (response_ok) begin
          blocks_r <= blocks_r + COUNT_W'(incr_r[incr_rd_ptr_r]);
        end
        if (i_wr_resp_error) begin
          wr_error_r <= 1'b1;
        end
      end

      outstanding_r <= outstanding_r + ENC_WR_COUNT_W'(issue) - ENC_WR_COUNT_W'(i_wr_resp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      incr_r[incr_wr_ptr_r] <= issue_incr;
    end
  end

  assign o_sys_buf = column_r[ENC_BUF_W-1:0];
  assign o_sys_word = word_r[3:0];
  assign o_par_half = column_r[0];
  assign o_par_comp = state_r == EMIT_LOWER;
  assign o_par_word = word_r;
  assign o_chunk_valid = chunk_valid_r;
  assign o_chunk = chunk_r;
  assign o_wr_req_valid = req_valid_r;
  assign o_wr_req = req_r;
  assign o_sys_read = (state_r == EMIT_SYS) && load_chunk && word_last;
  assign o_par_release = (state_r == EMIT_END) && load_chunk;
  assign o_stopped = stopped_r;
  assign o_finished = (state_r == EMIT_DONE) && !chunk_valid_r;
  assign o_wr_idle = !req_valid_r && (outstanding_r == '0);
  assign o_wr_error = wr_error_r;
  assign o_blocks = blocks_r;

  // Assertions
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("%m: write request changed before it was taken");

  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_valid && !i_chunk_ready |=> o_chunk_valid && $stable(
      o_chunk
  ))
  else $error("%m: stream piece changed before it was taken");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> outstanding_r != '0)
  else $error("%m: write response without a request");

  a_incr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> issue_incr <= 2'd2)
  else $error("%m: one request completes %0d transmissions", issue_incr);

  a_column_figures :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == EMIT_COLUMN |-> has_sys == (column_r < ENC_COL_W'(i_chain_len))
      && last_column == (column_r == ENC_COL_W'(i_chain_len) + ENC_COL_W'(i_msc) - 1'b1))
  else $error("%m: column counters disagree at column %0d", column_r);

  a_last_without_sys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_column |-> !has_sys)
  else $error("%m: last column holds systematic bits");

  a_address_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == EMIT_END) |-> addr_sum_r == addr_r + AXI_ADDR_W'(carry_len_r >> 3))
  else $error("%m: next column address formed too late");

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_chunk && (state_r != EMIT_END) && (state_r != EMIT_COLUMN)
      |-> word_r < ENC_WORD_IDX_W'(ENC_PAR_WORDS))
  else $error("%m: word %0d past a section", word_r);
`endif

endmodule
