// Decoder core definitions

package hnl_core_pkg;

  import hnl_pkg::*;

  // Store geometry
  localparam int STORE_WORDS = STORE_ROWS / SYS_PER_WORD;
  localparam int SLOT_WORDS = STORE_ROWS_PER_SLOT / SYS_PER_WORD;
  localparam int WORD_ADDR_W = $clog2(STORE_WORDS);
  localparam int ENTRY_W = $clog2(SYS_PER_WORD);
  localparam int SYS_WORD_W = SYS_PER_WORD * LLR_W;
  localparam int EXT_WORD_W = EXT_PER_WORD * EXT_W;
  localparam int ROW_OFFSET_W = PERM_W - LANE_W;
  localparam int BUF_WORDS_MAX = GROUPS_MAX / BUF_ROW_ALIGN;
  localparam int BUF_WORDS_W = $clog2(BUF_WORDS_MAX + 1);

  // Parity regions, one per slot and component
  localparam int PAR_REGION_WORDS = 170;
  localparam int PAR_WORDS_W = 6;

  // Queues between the call issue, the engine and the write path
  localparam int IN_FIFO_DEPTH = 8;
  localparam int PAR_FIFO_DEPTH = 4;
  localparam int PAR_WRITE_SLICE_DEPTH = 2;
  localparam int PAR_AHEAD_W = $clog2(PAR_WRITE_SLICE_DEPTH + 2);
  localparam int CALL_FIFO_DEPTH = 2;
  localparam int DELAY_DEPTH = 32;
  localparam int WRITE_TAGS = 8;

  // Load ends a slot can hold, at most one a buffer of its ring
  localparam int LOAD_ENDS_W = BUF_IDX_W + 1;

  // Job accounting
  localparam int SUBBLOCK_IDX_W = 2;
  localparam int SUBBLOCK_SLOTS = 1 << SUBBLOCK_IDX_W;

  // Blocks a verdict checks at once, the target and block t+1
  localparam int CHECK_BLOCKS = 2;

  // Column positions and block indices carry one extra bit for the chain end
  localparam int COLUMN_W = CHAIN_W + 1;

  // Signed block index, so blocks left of the chain start can be named
  localparam int BLOCK_W = CHAIN_W + 2;

  // Store reads of one call, per sub-block of the column
  typedef struct packed {
    logic slot;
    hnl_comp_e comp;
    logic [GROUP_W-1:0] groups;
    logic [MSC_MAX:1][GROUP_W-1:0] sub_start;
    logic [MSC_MAX:0] known_zero;
    logic [MSC_MAX:0][WORD_ADDR_W-1:0] word_base;
    logic [MSC_MAX:0][XHAT_ROW_W-1:0] xhat_base;
    logic [MSC_MAX:0] xhat_enable;
    logic [MSC_MAX:0] target;  // watched by the no-change rule
    logic perm_half;
  } hnl_read_call_t;

  // Parity fetch of one call
  typedef struct packed {
    logic [PAR_ADDR_W-1:0]  base;
    logic [PAR_WORDS_W-1:0] words;
  } hnl_par_fetch_t;

  // One call as the window scheduler issues it
  typedef struct packed {
    hnl_eng_call_t  engine;
    hnl_read_call_t read;
    hnl_par_fetch_t par;
  } hnl_call_t;

  // Write addresses of one group, carried from the read to the write
  typedef struct packed {
    logic slot;
    hnl_comp_e comp;
    logic [LANES-1:0][PERM_W-1:0] perm;
    logic [WORD_ADDR_W-1:0] word_base;
    logic [XHAT_ROW_W-1:0] xhat_base;
    logic xhat_enable;
    logic target;
  } hnl_write_tag_t;

  // Store clear of one block buffer
  typedef struct packed {
    logic [WORD_ADDR_W-1:0] base;
    logic [BUF_WORDS_W-1:0] words;
  } hnl_clear_t;

  // Finished target block handed to the output unit
  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic [XHAT_ROW_W-1:0] xhat_base;
    logic [GROUP_W-1:0] groups;
    logic [T_W-1:0] payload_bits;
    logic [5:0] crc_len;
    logic [CRC_W-1:0] crc_poly;
    logic [CRC_W-1:0] crc_init;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] status_addr;
    hnl_blk_stop_e stop;
    logic [BLK_SWEEPS_W-1:0] sweeps;
    logic [CALL_COUNT_W-1:0] calls;
  } hnl_out_block_t;

  // Left-align a C-bit CRC value in the 32-bit register
  function automatic logic [CRC_W-1:0] crc_align(logic [CRC_W-1:0] value, logic [5:0] crc_len);
    case (crc_len)
      6'd16:   return {value[15:0], 16'h0000};
      6'd24:   return {value[23:0], 8'h00};
      6'd32:   return value;
      default: return '0;
    endcase
  endfunction

  // Payload and CRC content of one decision row
  typedef enum logic [1:0] {
    ROW_PAYLOAD = 2'd0,
    ROW_SPLIT   = 2'd1,
    ROW_CHECK   = 2'd2
  } hnl_row_kind_e;

  // Classify row 16*row .. 16*row+15, whose payload part is 16, 8 or 0 bits
  function automatic hnl_row_kind_e row_kind(logic [GROUP_W-1:0] row, logic [T_W-1:0] payload_bits);
    logic [T_W:0] start;
    start = (T_W + 1)'({row, LANE_W'(0)});
    if (start + (T_W + 1)'(LANES) <= {1'b0, payload_bits}) begin
      return ROW_PAYLOAD;
    end
    if (start < {1'b0, payload_bits}) begin
      return ROW_SPLIT;
    end
    return ROW_CHECK;
  endfunction

  // Advance a left-aligned CRC register over the first COUNT bits of a row
  function automatic logic [CRC_W-1:0] crc_advance(logic [CRC_W-1:0] state, logic [LANES-1:0] bits,
                                                   int count, logic [CRC_W-1:0] poly);
    logic [CRC_W-1:0] value;
    logic feedback;
    value = state;
    for (int lane = 0; lane < count; lane++) begin
      feedback = bits[lane] ^ value[CRC_W-1];
      value = {value[CRC_W-2:0], 1'b0} ^ (poly & {CRC_W{feedback}});
    end
    return value;
  endfunction

  // Fold the payload bits of a row into the CRC register
  function automatic logic [CRC_W-1:0] crc_row(logic [CRC_W-1:0] state, logic [LANES-1:0] bits,
                                               hnl_row_kind_e kind, logic [CRC_W-1:0] poly);
    case (kind)
      ROW_PAYLOAD: return crc_advance(state, bits, LANES, poly);
      ROW_SPLIT: return crc_advance(state, bits, LANES / 2, poly);
      default: return state;
    endcase
  endfunction

  // Multiply two polynomials over GF(2), modulo x^LANES
  function automatic logic [LANES-1:0] lane_poly_multiply(logic [LANES-1:0] left,
                                                          logic [LANES-1:0] right);
    logic [LANES-1:0] product;
    product = '0;
    for (int term = 0; term < LANES; term++) begin
      if (left[term]) begin
        product ^= right << term;
      end
    end
    return product;
  endfunction

  // Square a polynomial over GF(2), modulo x^LANES
  function automatic logic [LANES-1:0] lane_poly_square(logic [LANES-1:0] value);
    logic [LANES-1:0] square;
    square = '0;
    for (int term = 0; 2 * term < LANES; term++) begin
      square[2*term] = value[term];
    end
    return square;
  endfunction

  // Feedback bits of a row solve a triangular recurrence on the polynomial's
  // top bits C. Keep its inverse 1 / (1 + C) as a product of (1 + C^(2^i)),
  // because squaring is wiring, and the row fold then needs no serial chain.
  function automatic logic [LANES-1:0] crc_lookahead(logic [CRC_W-1:0] poly);
    logic [LANES-1:0] taps;
    logic [LANES-1:0] inverse;
    taps = '0;
    for (int distance = 1; distance < LANES; distance++) begin
      taps[distance] = poly[CRC_W-distance];
    end
    inverse = LANES'(1);
    for (int power = 1; power < LANES; power *= 2) begin
      inverse = lane_poly_multiply(inverse, taps ^ LANES'(1));
      taps = lane_poly_square(taps);
    end
    return inverse;
  endfunction

  // Fold a row as crc_row does, from the lookahead of the same polynomial
  function automatic logic [CRC_W-1:0] crc_row_lookahead(
      logic [CRC_W-1:0] state, logic [LANES-1:0] bits, hnl_row_kind_e kind, logic [CRC_W-1:0] poly,
      logic [LANES-1:0] lookahead);
    logic [LANES-1:0] inputs;
    logic [LANES-1:0] feedback;
    logic [CRC_W-1:0] full;
    logic [CRC_W-1:0] half;

    // Combine each data bit with the state bit it meets
    for (int lane = 0; lane < LANES; lane++) begin
      inputs[lane] = bits[lane] ^ state[CRC_W-1-lane];
    end

    // Solve for every feedback bit at once
    feedback = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int source = 0; source <= lane; source++) begin
        feedback[lane] ^= lookahead[lane-source] & inputs[source];
      end
    end

    // Add the shifted polynomial for each feedback bit
    full = state << LANES;
    half = state << (LANES / 2);
    for (int lane = 0; lane < LANES; lane++) begin
      if (feedback[lane]) begin
        full ^= poly << (LANES - 1 - lane);
      end
      if ((lane < LANES / 2) && feedback[lane]) begin
        half ^= poly << (LANES / 2 - 1 - lane);
      end
    end

    case (kind)
      ROW_PAYLOAD: return full;
      ROW_SPLIT: return half;
      default: return state;
    endcase
  endfunction

  // Shift the received CRC bits of a row in, first position most significant
  function automatic logic [CRC_W-1:0] crc_collect(logic [CRC_W-1:0] state, logic [LANES-1:0] bits,
                                                   hnl_row_kind_e kind);
    logic [CRC_W-1:0] value;
    value = state;
    for (int lane = 0; lane < LANES; lane++) begin
      if ((kind == ROW_CHECK) || ((kind == ROW_SPLIT) && (lane >= LANES / 2))) begin
        value = {value[CRC_W-2:0], bits[lane]};
      end
    end
    return value;
  endfunction

  // Keep the payload bits of a row for the output beat
  function automatic logic [LANES-1:0] payload_part(logic [LANES-1:0] bits, hnl_row_kind_e kind);
    case (kind)
      ROW_PAYLOAD: return bits;
      ROW_SPLIT: return {(LANES / 2)'(0), bits[LANES/2-1:0]};
      default: return '0;
    endcase
  endfunction

  // Compare a left-aligned computed CRC with the collected bits
  function automatic logic crc_match(logic [CRC_W-1:0] computed, logic [CRC_W-1:0] received,
                                     logic [5:0] crc_len);
    case (crc_len)
      6'd16:   return computed[31:16] == received[15:0];
      6'd24:   return computed[31:8] == received[23:0];
      6'd32:   return computed == received;
      default: return 1'b1;
    endcase
  endfunction

endpackage
