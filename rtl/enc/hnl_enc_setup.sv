// Encoder job setup

module hnl_enc_setup
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job start, profile and job fields held by the caller
    input logic                                       i_start,
    input logic      [           K_W-1:0]             i_k,
    input logic      [           J_W-1:0]             i_j,
    input hnl_taps_t                                  i_taps,
    input logic      [         MSC_W-1:0]             i_msc,
    input logic      [           T_W-1:0]             i_t_len,
    input logic      [PUNCT_PERIOD_W-1:0]             i_punct_period,
    input logic      [ENC_COMPONENTS-1:0][      31:0] i_punct_mask,
    input logic      [               5:0]             i_crc_len,
    input logic      [         CRC_W-1:0]             i_crc_poly,
    input logic      [         CRC_W-1:0]             i_crc_init,
    input logic      [        STEP_W-1:0]             i_steps,
    input logic      [        STEP_W-1:0]             i_n_par,
    input logic      [           T_W-1:0]             i_payload_bits,
    input logic      [ENC_COMPONENTS-1:0][STEP_W-1:0] i_kept,
    input logic      [       CHAIN_W-1:0]             i_chain_len,
    input logic      [              31:0]             i_in_len,
    input logic      [              31:0]             i_out_len,

    // Length check
    output logic o_check_done,
    output logic o_length_ok,

    // Tables, valid once o_ready is high
    output logic                                           o_ready,
    output logic [          ENC_ACC_W-1:0]                 o_tap_mask,
    output logic [     ENC_COMPONENTS-1:0][ENC_KEEP_W-1:0] o_keep,
    output logic [     ENC_KEEP_IDX_W-1:0]                 o_keep_wrap,
    output logic [                    1:0]                 o_tail_first,
    output logic [         ENC_TAIL_W-1:0]                 o_tail_steps,
    output logic [        ENC_CHUNK_W-1:0]                 o_tail_chunks,
    output logic [              CRC_W-1:0]                 o_crc_poly,
    output logic [              LANES-1:0]                 o_crc_inverse,
    output logic [              CRC_W-1:0]                 o_crc_init,
    output logic [ENC_PAYLOAD_BYTES_W-1:0]                 o_payload_bytes
);

  localparam int TAP_INDEX_W = 3;
  localparam int STREAM_W = 2;
  localparam int IN_PRODUCT_W = CHAIN_W + ENC_PAYLOAD_BYTES_W;
  localparam int SYS_PRODUCT_W = CHAIN_W + T_W;
  localparam int PAR_PRODUCT_W = ENC_COL_W + STEP_W + 1;
  localparam int TOTAL_W = PAR_PRODUCT_W + 1;
  localparam int CHECK_STEPS_W = 4;

  typedef enum logic [2:0] {
    CHECK_IDLE,
    CHECK_MULTIPLY,
    CHECK_ADD,
    CHECK_COMPARE,
    CHECK_DONE
  } check_state_e;

  logic tables_busy_r;
  logic [STREAM_W-1:0] stream_r;
  logic [TAP_INDEX_W-1:0] tap_r;
  logic taps_done_r;
  logic [ENC_KEEP_IDX_W-1:0] keep_index_r;
  logic [PUNCT_PERIOD_W-1:0] keep_phase_r;
  logic keep_done_r;
  logic [ENC_ACC_W-1:0] tap_mask_r;
  logic [ENC_COMPONENTS-1:0][ENC_KEEP_W-1:0] keep_r;

  logic [(1<<TAP_INDEX_W)-1:0][TAP_W-1:0] tap_row;
  logic [TAP_W-1:0] delay;
  logic [ENC_TAP_POS_W-1:0] tap_position;
  logic tap_used;

  check_state_e check_state_r;
  logic multiply_r;
  logic [CHECK_STEPS_W-1:0] check_step_r;
  logic [SYS_PRODUCT_W-1:0] chain_shift_r;
  logic [PAR_PRODUCT_W-1:0] columns_shift_r;
  logic [ENC_PAYLOAD_BYTES_W-1:0] payload_factor_r;
  logic [T_W-1:0] t_factor_r;
  logic [STEP_W:0] kept_factor_r;
  logic [IN_PRODUCT_W-1:0] in_bytes_r;
  logic [SYS_PRODUCT_W-1:0] sys_bits_r;
  logic [PAR_PRODUCT_W-1:0] par_bits_r;
  logic [TOTAL_W-1:0] total_bits_r;
  logic in_ok_r;
  logic length_ok_r;

  logic [K_W+STEP_W-1:0] padded_positions;
  logic [1:0] pad;
  logic [1:0] tail_first_r;
  logic [ENC_TAIL_W-1:0] tail_steps_r;
  logic [ENC_PAYLOAD_BYTES_W-1:0] payload_bytes_r;
  logic [CRC_W-1:0] crc_poly_r;
  logic [CRC_W-1:0] crc_init_r;
  logic [LANES-1:0] crc_inverse_r;
  logic [ENC_KEEP_IDX_W-1:0] keep_wrap_r;

  // Place one tap a cycle, stream i with delay b at bit k*b+k-1-i
  assign tap_row = ((1 << TAP_INDEX_W) * TAP_W)'(i_taps[stream_r]);
  assign delay = tap_row[tap_r];
  assign tap_used = (K_W'(stream_r) < i_k) && (J_W'(tap_r) < i_j);

  always_comb begin
    case (i_k)
      3'd1: tap_position = ENC_TAP_POS_W'(delay);
      3'd2: tap_position = ENC_TAP_POS_W'({delay, 1'b0});
      3'd3: tap_position = ENC_TAP_POS_W'({delay, 1'b0}) + ENC_TAP_POS_W'(delay);
      default: tap_position = ENC_TAP_POS_W'({delay, 2'b00});
    endcase
    tap_position = tap_position + ENC_TAP_POS_W'(i_k) - ENC_TAP_POS_W'(stream_r) - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tables_busy_r <= 1'b0;
      stream_r <= '0;
      tap_r <= '0;
      taps_done_r <= 1'b0;
      keep_index_r <= '0;
      keep_phase_r <= '0;
      keep_done_r <= 1'b0;
      tap_mask_r <= '0;
      keep_r <= '0;
    end else if (i_start) begin
      tables_busy_r <= 1'b1;
      stream_r <= '0;
      tap_r <= '0;
      taps_done_r <= 1'b0;
      keep_index_r <= '0;
      keep_phase_r <= '0;
      keep_done_r <= 1'b0;
      tap_mask_r <= '0;
      keep_r <= '0;
    end else if (tables_busy_r) begin
      // Walk the tap table
      if (!taps_done_r) begin
        if (tap_used) begin
          tap_mask_r[tap_position] <= 1'b1;
        end
        if (tap_r == TAP_INDEX_W'(J_MAX - 1)) begin
          tap_r <= '0;
          stream_r <= stream_r + 1'b1;
          taps_done_r <= stream_r == STREAM_W'(K_MAX - 1);
        end else begin
          tap_r <= tap_r + 1'b1;
        end
      end

      // Unroll the keep masks, one step a cycle
      if (!keep_done_r) begin
        for (int c = 0; c < ENC_COMPONENTS; c++) begin
          keep_r[c][keep_index_r] <= i_punct_mask[c][keep_phase_r[4:0]];
        end
        keep_phase_r <= (keep_phase_r == i_punct_period - 1'b1) ? '0 : keep_phase_r + 1'b1;
        keep_index_r <= keep_index_r + 1'b1;
        keep_done_r  <= keep_index_r == ENC_KEEP_IDX_W'(ENC_KEEP_W - 1);
      end

      if (taps_done_r && keep_done_r) begin
        tables_busy_r <= 1'b0;
      end
    end
  end

  // Check the buffer lengths, multiplying one bit a cycle. A flag of its own marks the
  // multiply, so that the state decode stays off the sums.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_state_r <= CHECK_IDLE;
      multiply_r <= 1'b0;
      check_step_r <= '0;
      chain_shift_r <= '0;
      columns_shift_r <= '0;
      payload_factor_r <= '0;
      t_factor_r <= '0;
      kept_factor_r <= '0;
      in_bytes_r <= '0;
      sys_bits_r <= '0;
      par_bits_r <= '0;
      total_bits_r <= '0;
      crc_inverse_r <= '0;
      in_ok_r <= 1'b0;
      length_ok_r <= 1'b0;
    end else if (i_start) begin
      check_state_r <= CHECK_MULTIPLY;
      multiply_r <= 1'b1;
      check_step_r <= '0;
      chain_shift_r <= SYS_PRODUCT_W'(i_chain_len);
      columns_shift_r <= PAR_PRODUCT_W'(i_chain_len) + PAR_PRODUCT_W'(i_msc);
      payload_factor_r <= ENC_PAYLOAD_BYTES_W'(i_payload_bits >> 3);
      t_factor_r <= i_t_len;
      kept_factor_r <= (STEP_W + 1)'(i_kept[0]) + (STEP_W + 1)'(i_kept[1]);
      in_bytes_r <= '0;
      sys_bits_r <= '0;
      crc_inverse_r <= LANES'(1);
      // Start the parity sum at 7 so that the total rounds up to whole bytes
      par_bits_r <= PAR_PRODUCT_W'(7);
      length_ok_r <= 1'b0;
    end else begin
      if (multiply_r) begin
        if (payload_factor_r[0]) begin
          in_bytes_r <= in_bytes_r + IN_PRODUCT_W'(chain_shift_r);
        end
        if (t_factor_r[0]) begin
          sys_bits_r <= sys_bits_r + chain_shift_r;
        end
        if (kept_factor_r[0]) begin
          par_bits_r <= par_bits_r + columns_shift_r;
        end
        chain_shift_r <= chain_shift_r << 1;
        columns_shift_r <= columns_shift_r << 1;
        payload_factor_r <= payload_factor_r >> 1;
        t_factor_r <= t_factor_r >> 1;
        kept_factor_r <= kept_factor_r >> 1;
        // Extend the CRC inverse series by one term a step
        for (int n = 1; n < LANES; n++) begin
          if (check_step_r == CHECK_STEPS_W'(n)) begin
            crc_inverse_r[n] <= enc_crc_inverse_term(crc_poly_r, crc_inverse_r, n);
          end
        end
        check_step_r <= check_step_r + 1'b1;
        if (check_step_r == CHECK_STEPS_W'(LANES - 1)) begin
          check_state_r <= CHECK_ADD;
          multiply_r <= 1'b0;
        end
      end

      case (check_state_r)
        CHECK_ADD: begin
          total_bits_r <= TOTAL_W'(sys_bits_r) + TOTAL_W'(par_bits_r);
          in_ok_r <= 32'(in_bytes_r) <= i_in_len;
          check_state_r <= CHECK_COMPARE;
        end
        CHECK_COMPARE: begin
          length_ok_r   <= in_ok_r && (i_chain_len != '0) && (32'(total_bits_r >> 3) <= i_out_len);
          check_state_r <= CHECK_DONE;
        end
        default: ;
      endcase
    end
  end

  // Derive job constants
  assign padded_positions = (K_W + STEP_W)'(i_k) * (K_W + STEP_W)'(i_steps);
  assign pad = 2'(padded_positions - (K_W + STEP_W)'(i_t_len));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_first_r <= '0;
      tail_steps_r <= '0;
      payload_bytes_r <= '0;
      crc_poly_r <= '0;
      crc_init_r <= '0;
      keep_wrap_r <= '0;
    end else if (i_start) begin
      tail_first_r <= (pad == 2'd0) ? 2'(i_k - 1'b1) : pad - 1'b1;
      tail_steps_r <= ENC_TAIL_W'(i_n_par - i_steps) + ENC_TAIL_W'(pad != 2'd0);
      payload_bytes_r <= ENC_PAYLOAD_BYTES_W'(i_payload_bits >> 3);
      keep_wrap_r <= enc_keep_wrap(i_punct_period);
      case (i_crc_len)
        6'd16: begin
          crc_poly_r <= {i_crc_poly[15:0], 16'h0};
          crc_init_r <= {i_crc_init[15:0], 16'h0};
        end
        6'd24: begin
          crc_poly_r <= {i_crc_poly[23:0], 8'h0};
          crc_init_r <= {i_crc_init[23:0], 8'h0};
        end
        default: begin
          crc_poly_r <= i_crc_poly;
          crc_init_r <= i_crc_init;
        end
      endcase
    end
  end

  assign o_check_done = check_state_r == CHECK_DONE;
  assign o_length_ok = length_ok_r;
  assign o_ready = !tables_busy_r && !i_start && taps_done_r && keep_done_r;
  assign o_tap_mask = tap_mask_r;
  assign o_keep = keep_r;
  assign o_keep_wrap = keep_wrap_r;
  assign o_tail_first = tail_first_r;
  assign o_tail_steps = tail_steps_r;
  assign o_tail_chunks = ENC_CHUNK_W'((tail_steps_r + ENC_TAIL_W'(LANES - 1)) >> 4);
  assign o_crc_poly = crc_poly_r;
  assign o_crc_inverse = crc_inverse_r;
  assign o_crc_init = crc_init_r;
  assign o_payload_bytes = payload_bytes_r;

  // Assertions
`ifndef SYNTHESIS
  a_multiply_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      multiply_r == (check_state_r == CHECK_MULTIPLY))
  else $error("%m: multiply flag disagrees with the check state");

  a_profile_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |=> (i_k >= 3'd1) && (i_k <= 3'(K_MAX)))
  else $error("%m: k out of range");

  a_profile_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |=> (i_punct_period >= 6'd1) && (i_punct_period <= 6'(PUNCT_PERIOD_MAX)))
  else $error("%m: puncture period out of range");

  a_tail_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_start
  ) |-> (tail_steps_r <= ENC_TAIL_W'(M_MAX + 1)) && (tail_steps_r != '0))
  else $error("%m: tail of %0d steps", tail_steps_r);
`endif

endmodule
