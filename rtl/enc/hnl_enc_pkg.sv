// Encoder definitions

package hnl_enc_pkg;

  import hnl_pkg::*;

  // Block buffers for the m_sc+1 blocks of a column and one loading
  localparam int ENC_BUFFERS = MSC_MAX + 2;
  localparam int ENC_BUF_W = 2;
  localparam int ENC_ROWS = T_MAX / LANES;
  localparam int ENC_ROW_W = 6;

  // Emission words
  localparam int ENC_WORD_W = 64;
  localparam int ENC_WORD_COUNT_W = 7;
  localparam int ENC_ROWS_PER_WORD = ENC_WORD_W / LANES;
  localparam int ENC_PAR_WORDS = (N_MAX + ENC_WORD_W - 1) / ENC_WORD_W;
  localparam int ENC_WORD_IDX_W = 5;

  // Component encoders
  localparam int ENC_ACC_W = K_MAX * (M_MAX + 1);
  localparam int ENC_SUM_W = ENC_ACC_W + LANES;
  localparam int ENC_TAP_POS_W = 8;
  localparam int ENC_CAND_W = 64;
  localparam int ENC_LANE_COUNT_W = 5;
  localparam int ENC_KEEP_W = 48;
  localparam int ENC_KEEP_IDX_W = 6;
  localparam int ENC_PHASE_W = 5;
  localparam int ENC_TAIL_W = 7;
  localparam int ENC_CHUNK_W = 3;
  localparam int ENC_COMPONENTS = 2;

  // Loader
  localparam int ENC_PAYLOAD_BYTES_W = 8;
  localparam int ENC_RD_AHEAD = 16;
  localparam int ENC_BLOCK_COUNT_W = CHAIN_W + 1;

  // Emission and packer
  localparam int ENC_COL_W = CHAIN_W + 1;
  localparam int ENC_COL_LEN_W = 13;
  localparam int ENC_WR_OUTSTANDING = 16;
  localparam int ENC_WR_PTR_W = 4;
  localparam int ENC_WR_COUNT_W = 5;
  localparam int ENC_INCR_W = 2;
  localparam int ENC_PACK_W = AXI_DATA_W + 8 + ENC_WORD_W;
  localparam int ENC_FILL_W = 9;

  // Group of 16 column positions on its way to the component encoders
  typedef struct packed {
    logic half;
    logic first;
    logic last;
    logic [1:0] phase;
  } hnl_enc_token_t;

  // Tags that travel with a puncture beat
  typedef struct packed {
    logic half;
    logic first;
    logic last;
  } hnl_enc_punct_tag_t;

  // Piece of the transmission stream on its way to the packer
  typedef struct packed {
    logic [ENC_WORD_W-1:0] data;
    logic [ENC_WORD_COUNT_W-1:0] count;
    logic column_end;
    logic stream_end;
  } hnl_enc_chunk_t;

  // Advance a left-aligned CRC register over COUNT bits, bit 0 first. Feedback bit i of the
  // shift register is bit i of the input, less the earlier feedback bits that the polynomial
  // folds into it, so the feedback is INVERSE (1 over the polynomial's top bits as a power
  // series) applied to the input. That keeps the logic a few gates deep for any polynomial.
  function automatic logic [CRC_W-1:0] enc_crc_advance(
      logic [CRC_W-1:0] state, logic [CRC_W-1:0] poly, logic [LANES-1:0] inverse,
      logic [LANES-1:0] bits, int count);
    logic [LANES-1:0] input_bits;
    logic [LANES-1:0] feedback;
    logic [CRC_W-1:0] next;
    for (int i = 0; i < LANES; i++) begin
      input_bits[i] = bits[i] ^ state[CRC_W-1-i];
    end
    for (int i = 0; i < LANES; i++) begin
      feedback[i] = 1'b0;
      for (int k = 0; k <= i; k++) begin
        feedback[i] = feedback[i] ^ (inverse[i-k] & input_bits[k]);
      end
    end
    next = state << count;
    for (int k = 0; k < count; k++) begin
      if (feedback[k]) begin
        next = next ^ (poly << (count - 1 - k));
      end
    end
    return next;
  endfunction

  // Next term of the inverse series: q(n) is the XOR over d of p(d) q(n-d), p(d) = poly[32-d]
  function automatic logic enc_crc_inverse_term(logic [CRC_W-1:0] poly, logic [LANES-1:0] inverse,
                                                int n);
    logic term;
    term = 1'b0;
    for (int d = 1; d <= n; d++) begin
      term = term ^ (poly[CRC_W-d] & inverse[n-d]);
    end
    return term;
  endfunction

  // CRC byte e of a left-aligned register, first transmitted bit in bit 0
  function automatic logic [7:0] enc_crc_out_byte(logic [CRC_W-1:0] state, logic [1:0] index);
    logic [7:0] bits;
    for (int s = 0; s < 8; s++) begin
      bits[s] = state[CRC_W-1-8*int'(index)-s];
    end
    return bits;
  endfunction

  // Parity steps that end inside one group of 16 positions
  function automatic logic [ENC_LANE_COUNT_W-1:0] enc_group_steps(logic [K_W-1:0] k,
                                                                  logic [1:0] first);
    case (k)
      3'd1: return 5'd16;
      3'd2: return 5'd8;
      3'd3: return (first == 2'd0) ? 5'd6 : 5'd5;
      default: return 5'd4;
    endcase
  endfunction

  // Largest multiple of the puncture period that is at most 32
  function automatic logic [ENC_KEEP_IDX_W-1:0] enc_keep_wrap(logic [PUNCT_PERIOD_W-1:0] period);
    logic [ENC_KEEP_IDX_W-1:0] wrap;
    wrap = ENC_KEEP_IDX_W'(PUNCT_PERIOD_MAX);
    for (int p = 1; p <= PUNCT_PERIOD_MAX; p++) begin
      if (period == PUNCT_PERIOD_W'(p)) begin
        wrap = ENC_KEEP_IDX_W'(p * (PUNCT_PERIOD_MAX / p));
      end
    end
    return wrap;
  endfunction

  // Thermometer mask of the low count bits of a 16-lane beat
  function automatic logic [LANES-1:0] enc_lane_mask(logic [ENC_LANE_COUNT_W-1:0] count);
    logic [LANES-1:0] mask;
    for (int j = 0; j < LANES; j++) begin
      mask[j] = ENC_LANE_COUNT_W'(j) < count;
    end
    return mask;
  endfunction

endpackage
