// Encoder payload loader

module hnl_enc_loader
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic                           i_start,
    input logic                           i_enable,
    input logic                           i_drain,
    input logic [           JOB_ID_W-1:0] i_job_id,
    input logic [         AXI_ADDR_W-1:0] i_in_addr,
    input logic [            CHAIN_W-1:0] i_chain_len,
    input logic [ENC_PAYLOAD_BYTES_W-1:0] i_payload_bytes,
    input logic [            GROUP_W-1:0] i_groups,
    input logic [              CRC_W-1:0] i_crc_poly,
    input logic [              LANES-1:0] i_crc_inverse,
    input logic [              CRC_W-1:0] i_crc_init,
    input logic [  ENC_BLOCK_COUNT_W-1:0] i_blocks_released,

    // DMA read client
    output logic           o_rd_req_valid,
    output hnl_dma_req_t   o_rd_req,
    input  logic           i_rd_req_ready,
    input  logic           i_rd_data_valid,
    input  hnl_dma_rdata_t i_rd_data,
    output logic           o_rd_data_ready,

    // Block store rows
    output logic                 o_wr_valid,
    output logic [ENC_BUF_W-1:0] o_wr_buf,
    output logic [ENC_ROW_W-1:0] o_wr_row,
    output logic [    LANES-1:0] o_wr_data,

    output logic [ENC_BLOCK_COUNT_W-1:0] o_blocks_loaded,
    output logic                         o_error,
    output logic                         o_idle
);

  localparam int BYTE_INDEX_W = ENC_PAYLOAD_BYTES_W + 1;
  localparam int ROW_IN_BEAT_W = 4;
  localparam int STAGE_DEPTH = 2;

  // Requests
  logic req_valid_r;
  hnl_dma_req_t req_r;
  logic [ENC_BLOCK_COUNT_W-1:0] issued_r;
  logic [ENC_BLOCK_COUNT_W-1:0] to_issue_r;
  logic [AXI_ADDR_W-1:0] next_addr_r;
  logic [AXI_ADDR_W-1:0] addr_sum_r;
  logic addr_due_r;
  logic [$clog2(ENC_RD_AHEAD+1)-1:0] in_flight_r;
  logic issue;
  logic block_loaded;

  // Data beats, two deep so that a late beat never holds up a row
  logic [1:0] staged_r;
  logic [STAGE_DEPTH-1:0] stage_last_r;
  logic [AXI_DATA_W-1:0] stage_data_r[STAGE_DEPTH];
  logic beat_valid;
  logic beat_last;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [ENC_BLOCK_COUNT_W-1:0] done_r;
  logic error_r;
  logic beat_take;
  logic push;

  // Rows
  logic [ENC_BLOCK_COUNT_W-1:0] block_r;
  logic [ENC_ROW_W-1:0] row_r;
  logic [CRC_W-1:0] crc_r;
  logic buffer_free;
  logic rows_on;
  logic [BYTE_INDEX_W-1:0] low_byte;
  logic [BYTE_INDEX_W-1:0] high_byte;
  logic [1:0] low_crc_index;
  logic [1:0] high_crc_index;
  logic low_payload;
  logic high_payload;
  logic row_go;
  logic row_last;
  logic beat_done;
  logic [LANES-1:0] payload;
  logic [CRC_W-1:0] crc_low;
  logic [CRC_W-1:0] crc_after;
  logic [CRC_W-1:0] crc_source;

  // Request blocks ahead of the rows
  assign issue = i_enable && !i_drain && !req_valid_r && (to_issue_r != '0)
      && (in_flight_r != ($clog2(
      ENC_RD_AHEAD + 1
  ))'(ENC_RD_AHEAD));
  assign block_loaded = row_go && row_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r <= '0;
      issued_r <= '0;
      to_issue_r <= '0;
      in_flight_r <= '0;
      next_addr_r <= '0;
    end else if (i_start) begin
      req_valid_r <= 1'b0;
      issued_r <= '0;
      to_issue_r <= ENC_BLOCK_COUNT_W'(i_chain_len);
      in_flight_r <= '0;
      next_addr_r <= i_in_addr;
    end else begin
      if (issue) begin
        req_valid_r <= 1'b1;
        req_r.addr <= next_addr_r;
        req_r.bytes <= XFER_LEN_W'(i_payload_bytes);
        req_r.job_id <= i_job_id;
        issued_r <= issued_r + 1'b1;
        to_issue_r <= to_issue_r - 1'b1;
        next_addr_r <= addr_sum_r;
      end else if (i_rd_req_ready) begin
        req_valid_r <= 1'b0;
      end
      in_flight_r <= in_flight_r + ($clog2(
          ENC_RD_AHEAD + 1
      ))'(issue) - ($clog2(
          ENC_RD_AHEAD + 1
      ))'(block_loaded);
    end
  end

  // Form the next address a cycle after each start or request, because requests are at
  // least two cycles apart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_due_r <= 1'b0;
    end else begin
      addr_due_r <= i_start || issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (addr_due_r) begin
      addr_sum_r <= next_addr_r + AXI_ADDR_W'(i_payload_bytes);
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req = req_r;

  // Stage up to two beats. A full stage takes no beat in the cycle that frees it, so that the
  // ready to the DMA comes from flops. The refill follows a cycle later, while the rows of the
  // other staged beat are written.
  assign beat_take = i_rd_data_valid && o_rd_data_ready;
  assign o_rd_data_ready = i_drain || (i_enable && (staged_r != 2'(STAGE_DEPTH)));
  assign push = beat_take && !i_drain;
  assign beat_valid = staged_r != '0;
  assign beat_last = stage_last_r[0];
  assign beat_data = stage_data_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r <= '0;
      stage_last_r <= '0;
      done_r <= '0;
      error_r <= 1'b0;
    end else if (i_start) begin
      staged_r <= '0;
      done_r   <= '0;
      error_r  <= 1'b0;
    end else begin
      if (beat_take) begin
        done_r  <= done_r + ENC_BLOCK_COUNT_W'(i_rd_data.last);
        error_r <= error_r || i_rd_data.error;
      end
      if (i_drain) begin
        staged_r <= '0;
      end else begin
        staged_r <= staged_r + 2'(push) - 2'(beat_done);
        if (beat_done) begin
          stage_last_r[0] <= (push && (staged_r == 2'd1)) ? i_rd_data.last : stage_last_r[1];
        end else if (push && (staged_r == 2'd0)) begin
          stage_last_r[0] <= i_rd_data.last;
        end
        if (push && (staged_r == (beat_done ? 2'd2 : 2'd1))) begin
          stage_last_r[1] <= i_rd_data.last;
        end
      end
    end
  end

  // Shift the head beat down a row as its rows are written, so that the payload sits at bit 0
  always_ff @(posedge i_clk) begin
    if (!i_drain) begin
      if (beat_done) begin
        stage_data_r[0] <= (push && (staged_r == 2'd1)) ? i_rd_data.data : stage_data_r[1];
      end else if (push && (staged_r == 2'd0)) begin
        stage_data_r[0] <= i_rd_data.data;
      end else if (row_go && low_payload) begin
        stage_data_r[0] <= stage_data_r[0] >> LANES;
      end
      if (push && (staged_r == (beat_done ? 2'd2 : 2'd1))) begin
        stage_data_r[1] <= i_rd_data.data;
      end
    end
  end

  // Write one row a cycle
  assign buffer_free = block_r < ENC_BLOCK_COUNT_W'(ENC_BUFFERS) + i_blocks_released;
  assign rows_on = i_enable && !i_drain && (block_r < ENC_BLOCK_COUNT_W'(i_chain_len))
      && buffer_free;
  assign low_byte = BYTE_INDEX_W'({row_r, 1'b0});
  assign high_byte = low_byte + 1'b1;
  assign low_payload = low_byte < BYTE_INDEX_W'(i_payload_bytes);
  assign high_payload = high_byte < BYTE_INDEX_W'(i_payload_bytes);
  assign low_crc_index = 2'(low_byte - BYTE_INDEX_W'(i_payload_bytes));
  assign high_crc_index = 2'(high_byte - BYTE_INDEX_W'(i_payload_bytes));
  assign row_go = rows_on && (!low_payload || beat_valid);
  assign row_last = row_r == ENC_ROW_W'(i_groups - 1'b1);
  assign beat_done = row_go && low_payload
      && ((row_r[ROW_IN_BEAT_W-1:0] == '1) || !(high_byte + 1'b1 < BYTE_INDEX_W'(i_payload_bytes)));

  assign payload = beat_data[LANES-1:0];
  assign crc_low = enc_crc_advance(crc_r, i_crc_poly, i_crc_inverse, payload, 8);
  assign crc_after = high_payload ? enc_crc_advance(
      crc_r, i_crc_poly, i_crc_inverse, payload, LANES
  ) : crc_low;

  // A row that holds the last payload byte in its low half takes its first CRC byte from this
  // cycle's result, after that byte only.
  assign crc_source = low_payload ? crc_low : crc_r;

  assign o_wr_valid = row_go;
  assign o_wr_buf = block_r[ENC_BUF_W-1:0];
  assign o_wr_row = row_r;
  assign o_wr_data[7:0] = low_payload ? payload[7:0] : enc_crc_out_byte(crc_source, low_crc_index);
  assign o_wr_data[15:8] = high_payload ? payload[15:8] : enc_crc_out_byte(
      crc_source, high_crc_index
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
      row_r   <= '0;
      crc_r   <= '0;
    end else if (i_start) begin
      block_r <= '0;
      row_r   <= '0;
    end else if (!i_enable) begin
      crc_r <= i_crc_init;
    end else if (row_go) begin
      if (row_last) begin
        row_r   <= '0;
        block_r <= block_r + 1'b1;
        crc_r   <= i_crc_init;
      end else begin
        row_r <= row_r + 1'b1;
        if (low_payload) begin
          crc_r <= crc_after;
        end
      end
    end
  end

  assign o_blocks_loaded = block_r;
  assign o_error = error_r;
  assign o_idle = !req_valid_r && (done_r == issued_r) && !beat_valid;

  // Assertions
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("%m: read request changed before it was taken");

  a_block_end_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_done |-> beat_last == !(high_byte + 1'b1 < BYTE_INDEX_W'(i_payload_bytes)))
  else $error("%m: block %0d ends off its last beat", block_r);

  a_stage_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_r <= 2'(STAGE_DEPTH))
  else $error("%m: %0d beats staged", staged_r);

  a_stage_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && !(row_go && low_payload) && !i_drain |=> beat_valid && $stable(
      beat_data
  ))
  else $error("%m: staged beat changed before its rows were written");

  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && !i_drain && !i_rd_data.last |-> i_rd_data.bytes == BEAT_BYTE_W'(BEAT_BYTES))
  else $error("%m: short beat before the last");

  a_loaded_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_r <= issued_r)
  else $error("%m: block loaded before it was requested");

  a_address_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> addr_sum_r == next_addr_r + AXI_ADDR_W'(i_payload_bytes))
  else $error("%m: request address formed too late");

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(in_flight_r) == 32'(issued_r - block_r) || i_drain)
  else $error("%m: %0d blocks in flight, counters say %0d", in_flight_r, issued_r - block_r);

  a_data_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r <= issued_r)
  else $error("%m: read data without a request");
`endif

endmodule
