// Block CRC, payload packing and status output

module hnl_core_output
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Finished blocks of the slots
    input  logic           [NUM_SLOTS-1:0] i_block_valid,
    input  hnl_out_block_t [NUM_SLOTS-1:0] i_block,
    output logic           [NUM_SLOTS-1:0] o_block_ready,

    // Decision store rows
    output logic [NUM_SLOTS-1:0]                 o_rd_valid,
    output logic [NUM_SLOTS-1:0][XHAT_ROW_W-1:0] o_rd_row,
    input  logic [NUM_SLOTS-1:0][     LANES-1:0] i_rd_bits,

    // Block output write port
    output logic           o_wr_req_valid,
    output hnl_dma_wreq_t  o_wr_req,
    input  logic           i_wr_req_ready,
    output logic           o_wr_data_valid,
    output hnl_dma_wdata_t o_wr_data,
    input  logic           i_wr_data_ready,
    input  logic           i_wr_resp_valid,
    input  hnl_dma_wresp_t i_wr_resp,

    // Results per slot
    output logic [NUM_SLOTS-1:0] o_drained,
    output logic [NUM_SLOTS-1:0] o_written,
    output logic [NUM_SLOTS-1:0] o_written_pass,
    output logic [NUM_SLOTS-1:0] o_write_error,
    output logic [NUM_SLOTS-1:0] o_idle
);

  typedef enum logic [2:0] {
    O_IDLE,
    O_PAYLOAD_REQUEST,
    O_FILL,
    O_SEND,
    O_CHECK_ROWS,
    O_CRC,
    O_STATUS_REQUEST,
    O_STATUS_DATA
  } hnl_output_state_e;

  typedef struct packed {
    logic slot;
    logic status;
    logic pass;
  } hnl_write_kind_t;

  localparam int ROWS_PER_BEAT = AXI_DATA_W / LANES;
  localparam int TAG_COUNT_W = $clog2(WRITE_TAGS + 1);
  localparam int DATA_GROUP_W = 32;
  localparam int DATA_GROUPS = AXI_DATA_W / DATA_GROUP_W;
  localparam int BLOCK_BITS = $bits(hnl_out_block_t);
  localparam int BLOCK_GROUPS = (BLOCK_BITS + DATA_GROUP_W - 1) / DATA_GROUP_W;

  hnl_output_state_e state_r;
  logic slot_r;
  hnl_out_block_t block_r;

  // One copy of the idle state and of the slot turn per 32 bits of the block register, so
  // that the take of a block does not select on one net across the whole register.
  // Synthesis would join equal registers, so the copies are kept.
  (* keep *) logic [BLOCK_GROUPS-1:0] idle_r;
  (* keep *) logic [BLOCK_GROUPS-1:0] turn_r;
  logic [BLOCK_GROUPS-1:0] group_pick;
  logic [BLOCK_GROUPS-1:0] group_slot;

  // Row reads
  logic [GROUP_W-1:0] payload_rows;
  logic [GROUP_W-1:0] row_r;
  logic [GROUP_W-1:0] beat_end_r;
  logic reading;
  logic data_valid_r;
  logic [GROUP_W-1:0] data_row_r;
  logic [LANES-1:0] row_bits;
  hnl_row_kind_e data_kind_r;
  logic [CRC_W-1:0] crc_r;
  logic [LANES-1:0] lookahead_r;
  logic [CRC_W-1:0] received_r;
  logic [CRC_W-1:0] crc_nxt;
  logic [CRC_W-1:0] received_nxt;
  logic crc_pass_r;
  logic finish_r;
  logic [AXI_DATA_W-1:0] beat_r;
  logic beat_full;
  logic rows_done;

  // The row address is held once for each slot's decision store, and its select tree
  // reaches every row of the store, so the copies are kept
  (* keep *) logic [NUM_SLOTS-1:0][XHAT_ROW_W-1:0] rd_row_r;

  // The beat's row writes are decoded as the rows are read, so that each row of the beat
  // loads from a flop of its own
  logic [ROWS_PER_BEAT-1:0] beat_write_r;

  // One copy of the status flag per 32 bits of write data. Synthesis would join equal
  // registers and put the whole beat back on one select net, so the copies are kept.
  (* keep *) logic [DATA_GROUPS-1:0] status_data_r;
  logic [AXI_DATA_W-1:0] status_word;

  // Responses
  logic tags_ready;
  logic tags_valid;
  hnl_write_kind_t tag_push;
  hnl_write_kind_t tag_head;
  logic tag_push_valid;
  logic payload_error_r;
  logic [NUM_SLOTS-1:0][TAG_COUNT_W-1:0] outstanding_r;
  logic pick;
  logic pick_slot;
  hnl_blk_crc_e crc_result;
  logic response_error;

  assign payload_rows = GROUP_W'((block_r.payload_bits + T_W'(LANES - 1)) >> $clog2(LANES));

  // Take finished blocks, alternating between the slots
  assign pick = (state_r == O_IDLE) && (i_block_valid != '0);
  assign pick_slot = (i_block_valid[0] && i_block_valid[1]) ? turn_r[0] : i_block_valid[1];
  always_comb begin
    o_block_ready = '0;
    o_block_ready[pick_slot] = pick;
  end

  always_comb begin
    for (int group = 0; group < BLOCK_GROUPS; group++) begin
      group_pick[group] = idle_r[group] && (i_block_valid != '0);
      group_slot[group] = (i_block_valid[0] && i_block_valid[1]) ? turn_r[group] : i_block_valid[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
    end else begin
      for (int bit_index = 0; bit_index < BLOCK_BITS; bit_index++) begin
        if (group_pick[bit_index/DATA_GROUP_W]) begin
          block_r[bit_index] <= i_block[group_slot[bit_index/DATA_GROUP_W]][bit_index];
        end
      end
    end
  end

  // Read rows of the current beat, or the CRC rows after the payload
  assign reading = ((state_r == O_FILL) && (row_r != beat_end_r))
      || ((state_r == O_CHECK_ROWS) && (row_r != block_r.groups));
  always_comb begin
    o_rd_valid = '0;
    o_rd_valid[slot_r] = reading;
  end
  assign o_rd_row = rd_row_r;
  assign row_bits = i_rd_bits[0] | i_rd_bits[1];

  // Fold each arriving row into the CRC and the beat
  assign crc_nxt = crc_row_lookahead(crc_r, row_bits, data_kind_r, block_r.crc_poly, lookahead_r);
  assign received_nxt = crc_collect(received_r, row_bits, data_kind_r);
  assign beat_full = data_valid_r && (data_row_r + 1'b1 == beat_end_r);
  assign rows_done = data_valid_r && (data_row_r + 1'b1 == block_r.groups);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= O_IDLE;
      slot_r <= 1'b0;
      turn_r <= '0;
      idle_r <= '1;
      row_r <= '0;
      beat_end_r <= '0;
      data_valid_r <= 1'b0;
      data_row_r <= '0;
      data_kind_r <= ROW_PAYLOAD;
      crc_r <= '0;
      lookahead_r <= LANES'(1);
      received_r <= '0;
      crc_pass_r <= 1'b0;
      finish_r <= 1'b0;
      beat_r <= '0;
      rd_row_r <= '0;
      beat_write_r <= '0;
      status_data_r <= '0;
    end else begin
      data_valid_r <= reading;
      finish_r <= rows_done;
      for (int row = 0; row < ROWS_PER_BEAT; row++) begin
        beat_write_r[row] <= reading && (LANE_W'(row_r) == LANE_W'(row)) && (row_r < payload_rows);
      end
      if (reading) begin
        row_r <= row_r + 1'b1;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          rd_row_r[slot] <= rd_row_r[slot] + 1'b1;
        end
        data_row_r  <= row_r;
        data_kind_r <= row_kind(row_r, block_r.payload_bits);
      end
      if (data_valid_r) begin
        crc_r <= crc_nxt;
        received_r <= received_nxt;
      end
      for (int row = 0; row < ROWS_PER_BEAT; row++) begin
        if (beat_write_r[row]) begin
          beat_r[row*LANES+:LANES] <= payload_part(row_bits, data_kind_r);
        end
      end

      // Compare a cycle after the last row to keep the CRC chain short
      if (finish_r) begin
        crc_pass_r <= crc_match(crc_r, received_r, block_r.crc_len);
      end

      case (state_r)
        O_IDLE: begin
          if (pick) begin
            state_r <= O_PAYLOAD_REQUEST;
            slot_r <= pick_slot;
            idle_r <= '0;
            turn_r <= {BLOCK_GROUPS{!pick_slot}};
            row_r <= '0;
            rd_row_r <= {NUM_SLOTS{i_block[pick_slot].xhat_base}};
            received_r <= '0;
            crc_pass_r <= 1'b0;
          end
        end
        O_PAYLOAD_REQUEST: begin
          lookahead_r <= crc_lookahead(block_r.crc_poly);
          if (i_wr_req_ready && tags_ready) begin
            state_r <= O_FILL;
            crc_r <= block_r.crc_init;
            beat_r <= '0;
            beat_end_r <= (payload_rows < GROUP_W'(ROWS_PER_BEAT)) ? payload_rows
                                                                    : GROUP_W'(ROWS_PER_BEAT);
          end
        end
        O_FILL: begin
          if (beat_full) begin
            state_r <= O_SEND;
          end
        end
        O_SEND: begin
          if (i_wr_data_ready) begin
            beat_r <= '0;
            if (beat_end_r != payload_rows) begin
              state_r <= O_FILL;
              beat_end_r <= (payload_rows - beat_end_r < GROUP_W'(ROWS_PER_BEAT)) ? payload_rows
                  : beat_end_r + GROUP_W'(ROWS_PER_BEAT);
            end else if (payload_rows != block_r.groups) begin
              state_r <= O_CHECK_ROWS;
            end else begin
              state_r <= O_STATUS_REQUEST;
            end
          end
        end
        O_CHECK_ROWS: begin
          if (rows_done) begin
            state_r <= O_CRC;
          end
        end
        O_CRC: begin
          state_r <= O_STATUS_REQUEST;
        end
        O_STATUS_REQUEST: begin
          if (i_wr_req_ready && tags_ready) begin
            state_r <= O_STATUS_DATA;
            status_data_r <= '1;
          end
        end
        O_STATUS_DATA: begin
          if (i_wr_data_ready) begin
            state_r <= O_IDLE;
            idle_r <= '1;
            status_data_r <= '0;
          end
        end
        default: begin
          state_r <= O_IDLE;
          idle_r  <= '1;
        end
      endcase
    end
  end

  // Write requests, held until the tag queue can track their responses
  assign crc_result = (block_r.crc_len == '0) ? BLK_CRC_NONE
                    : (crc_pass_r ? BLK_CRC_PASS : BLK_CRC_FAIL);
  assign o_wr_req_valid = ((state_r == O_PAYLOAD_REQUEST) || (state_r == O_STATUS_REQUEST))
      && tags_ready;
  always_comb begin
    o_wr_req = '0;
    o_wr_req.job_id = block_r.job_id;
    if (state_r == O_STATUS_REQUEST) begin
      o_wr_req.addr   = block_r.status_addr;
      o_wr_req.bytes  = XFER_LEN_W'(4);
      o_wr_req.buffer = WBUF_STATUS;
    end else begin
      o_wr_req.addr   = block_r.out_addr;
      o_wr_req.bytes  = XFER_LEN_W'(block_r.payload_bits >> 3);
      o_wr_req.buffer = WBUF_OUTPUT;
    end
  end

  // Data beats
  assign o_wr_data_valid = (state_r == O_SEND) || (state_r == O_STATUS_DATA);
  assign status_word = AXI_DATA_W'(blk_status_word(
      crc_result, block_r.stop, block_r.sweeps, block_r.calls
  ));

  always_comb begin
    o_wr_data = '0;
    o_wr_data.data = beat_r;
    for (int group = 0; group < DATA_GROUPS; group++) begin
      if (status_data_r[group]) begin
        o_wr_data.data[group*DATA_GROUP_W+:DATA_GROUP_W] =
            status_word[group*DATA_GROUP_W+:DATA_GROUP_W];
      end
    end
    o_wr_data.last = status_data_r[0] || (beat_end_r == payload_rows);
  end

  // Track responses in request order
  assign response_error  = i_wr_resp.error || i_wr_resp.out_of_bounds;
  assign tag_push_valid  = o_wr_req_valid && i_wr_req_ready;
  assign tag_push.slot   = slot_r;
  assign tag_push.status = (state_r == O_STATUS_REQUEST);
  assign tag_push.pass   = (crc_result == BLK_CRC_PASS);

  hnl_sync_fifo #(
      .DEPTH(WRITE_TAGS),
      .WIDTH($bits(hnl_write_kind_t))
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tag_push_valid),
      .o_ready(tags_ready),
      .i_data (tag_push),
      .o_valid(tags_valid),
      .i_ready(i_wr_resp_valid),
      .o_data (tag_head)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      payload_error_r <= 1'b0;
      outstanding_r   <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        outstanding_r[slot] <= outstanding_r[slot]
            + TAG_COUNT_W'(tag_push_valid && (tag_push.slot == 1'(slot)))
            - TAG_COUNT_W'(i_wr_resp_valid && (tag_head.slot == 1'(slot)));
      end
      if (i_wr_resp_valid) begin
        payload_error_r <= !tag_head.status && response_error;
      end
    end
  end

  // Report results to the slots
  always_comb begin
    o_drained = '0;
    o_written = '0;
    o_written_pass = '0;
    o_write_error = '0;
    o_drained[slot_r] = rows_done;
    if (i_wr_resp_valid) begin
      o_written[tag_head.slot] = tag_head.status && !response_error && !payload_error_r;
      o_written_pass[tag_head.slot] = tag_head.pass;
      o_write_error[tag_head.slot] = response_error;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      o_idle[slot] = (outstanding_r[slot] == '0) && !i_block_valid[slot]
          && !((state_r != O_IDLE) && (slot_r == 1'(slot)));
    end
  end

  // Assertions
  a_other_slot_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_bits[!slot_r] == '0)
  else $error("%m: the slot not being read returns a row");

  a_take_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle_r == {BLOCK_GROUPS{state_r == O_IDLE}} && turn_r == {BLOCK_GROUPS{turn_r[0]}})
  else $error("%m: idle or turn copies disagree");

  a_status_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_data_r == {DATA_GROUPS{state_r == O_STATUS_DATA}})
  else $error("%m: status flag copies disagree with the state");

  a_row_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_row_r == {NUM_SLOTS{block_r.xhat_base + XHAT_ROW_W'(row_r)}})
  else $error("%m: row address %0d is not the block's base plus its row", rd_row_r[0]);

  a_beat_row_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_write_r == ((data_valid_r && (data_row_r < payload_rows))
      ? ROWS_PER_BEAT'(1) << LANE_W'(data_row_r) : '0))
  else $error("%m: beat row write differs from the row in flight");

  a_lookahead_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_valid_r |-> crc_nxt == crc_row(
      crc_r, row_bits, data_kind_r, block_r.crc_poly
  ))
  else $error("%m: lookahead CRC fold differs from the bit-serial one");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> tags_valid)
  else $error("%m: write response without a request");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("%m: write request dropped before it was taken");

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ))
  else $error("%m: write data changed before it was taken");

  a_payload_whole_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick |-> i_block[pick_slot].payload_bits[2:0] == '0)
  else $error("%m: payload is not a whole number of bytes");

  a_block_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> i_block[pick_slot].groups != '0)
  else $error("%m: block without rows");

endmodule
