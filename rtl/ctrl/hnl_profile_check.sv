// Profile commit checks

module hnl_profile_check
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Shadow fields, stable while a commit runs
    input hnl_profile_t i_shadow,

    // Commit steps: clear at the start, count kept bits once the steps are known
    input logic              i_clear,
    input logic              i_derive,
    input logic [STEP_W-1:0] i_steps,

    // Groups of the shadow permutation, in order
    input logic                    i_group_valid,
    input logic [  PERM_ROW_W-1:0] i_group_row,
    input logic [PERM_GROUP_W-1:0] i_group_entries,

    // Field checks and the values derived without a sequence
    output logic                 [ COMMIT_ERROR_W-1:0] o_field_error,
    output logic                 [COMMIT_DETAIL_W-1:0] o_field_detail,
    output hnl_profile_derived_t                       o_derived,

    // Permutation checks
    output logic                       o_busy,
    output logic                       o_perm_fail,
    output logic [ COMMIT_ERROR_W-1:0] o_perm_error,
    output logic [COMMIT_DETAIL_W-1:0] o_perm_detail,

    // Kept parity bits per column and component
    output logic                   o_kept_valid,
    output logic [1:0][STEP_W-1:0] o_kept
);

  // Permutation scan
  logic                                    scan_s1_valid_r;
  logic [  PERM_ROW_W-1:0]                 scan_s1_row_r;
  logic [       LANES-1:0]                 scan_s1_range_fail_r;
  logic                                    scan_s1_bank_clash_r;
  logic [       LANES-1:0][     BANKS-1:0] scan_s1_onehot_r;
  logic [       BANKS-1:0][PERM_ROW_W-1:0] scan_s1_bank_row_r;
  logic [       BANKS-1:0][ PERM_ROWS-1:0] seen_r;
  logic                                    range_found_r;
  logic [PERM_INDEX_W-1:0]                 range_pos_r;
  logic                                    bank_found_r;
  logic [  PERM_ROW_W-1:0]                 bank_row_r;
  logic                                    bijection_found_r;
  logic [PERM_INDEX_W-1:0]                 bijection_pos_r;

  // Kept parity count sequence
  logic                                    div_active_r;
  logic                                    div_done_r;
  logic [             3:0]                 div_count_r;
  logic [      STEP_W-1:0]                 div_numerator_r;
  logic [       POP_W-1:0]                 div_remainder_r;
  logic [             1:0][     POP_W-1:0] div_pop_r;
  logic [             1:0][    STEP_W-1:0] div_acc_r;
  logic                                    kept_valid_r;

  logic [       LANES-1:0][    PERM_W-1:0] scan_entries;
  logic [       LANES-1:0]                 lane_range_fail;
  logic [       LANES-1:0]                 lane_bank_fail;
  logic [       LANES-1:0][     BANKS-1:0] lane_onehot;
  logic [       BANKS-1:0][PERM_ROW_W-1:0] bank_row;
  logic [       BANKS-1:0]                 bank_seen;
  logic [       BANKS-1:0]                 bank_used;
  logic [       LANES-1:0]                 lane_duplicate;

  function automatic logic [LANE_W-1:0] lowest_lane(logic [LANES-1:0] lanes);
    logic [LANE_W-1:0] index;
    index = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (lanes[i]) begin
        index = LANE_W'(i);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------


  function automatic logic [T_W-1:0] wt_limit(logic [WIN_W-1:0] w);
    case (w)
      3'd1: return T_W'(1024);
      3'd2: return T_W'(1024);
      3'd3: return T_W'(1365);
      3'd4: return T_W'(1024);
      3'd5: return T_W'(819);
      default: return T_W'(682);
    endcase
  endfunction

  function automatic logic [5:0] crc_length(hnl_crc_sel_e sel);
    case (sel)
      CRC_16:  return 6'd16;
      CRC_24:  return 6'd24;
      CRC_32:  return 6'd32;
      default: return 6'd0;
    endcase
  endfunction

  // Check every field in the order of the error codes
  always_comb begin
    logic [K_MAX-1:0] tap_range;
    logic [K_MAX-1:0] tap_repeat;
    logic [  T_W-1:0] t_len;
    t_len = i_shadow.t_len;
    tap_range = '0;
    tap_repeat = '0;
    for (int i = 0; i < K_MAX; i++) begin
      for (int a = 0; a < J_MAX; a++) begin
        if (a < 32'(i_shadow.j) && i < 32'(i_shadow.k)) begin
          if (i_shadow.taps[i][a] > i_shadow.m) begin
            tap_range[i] = 1'b1;
          end
          for (int b = a + 1; b < J_MAX; b++) begin
            if (b < 32'(i_shadow.j) && i_shadow.taps[i][a] == i_shadow.taps[i][b]) begin
              tap_repeat[i] = 1'b1;
            end
          end
        end
      end
    end

    // Every value of the three early-termination bits of SH_SCHED is legal, so they are not checked.
    o_field_detail = '0;
    if (i_shadow.k == 0 || i_shadow.k > K_W'(K_MAX)) begin
      o_field_error = COMMIT_ERR_K;
    end else if (i_shadow.m == 0) begin
      o_field_error = COMMIT_ERR_M;
    end else if (i_shadow.j != 3'd4 && i_shadow.j != 3'd6) begin
      o_field_error = COMMIT_ERR_J;
    end else if (i_shadow.msc != 2'd1 && i_shadow.msc != 2'd2) begin
      o_field_error = COMMIT_ERR_MSC;
    end else if (i_shadow.w < {1'b0, i_shadow.msc} + 3'd1 || i_shadow.w > WIN_W'(W_MAX)) begin
      o_field_error = COMMIT_ERR_W;
    end else if (t_len == 0 || t_len > T_W'(T_MAX) || t_len[3:0] != 4'd0) begin
      o_field_error = COMMIT_ERR_T;
    end else if (t_len > wt_limit(i_shadow.w)) begin
      o_field_error = COMMIT_ERR_WT;
    end else if (t_len < ((i_shadow.msc == 2'd1) ? T_W'(32) : T_W'(48))) begin
      o_field_error = COMMIT_ERR_T_SUBBLOCK;
    end else if (i_shadow.iv == 0 || i_shadow.iv > IV_W'(IV_MAX)) begin
      o_field_error = COMMIT_ERR_IV;
    end else if (i_shadow.ih == 0 || i_shadow.ih > IH_W'(IH_MAX)) begin
      o_field_error = COMMIT_ERR_IH;
    end else if (i_shadow.min_sweeps == 0 || i_shadow.min_sweeps > i_shadow.ih) begin
      o_field_error = COMMIT_ERR_MIN_SWEEPS;
    end else if (i_shadow.punct_period == 0
                 || i_shadow.punct_period > PUNCT_PERIOD_W'(PUNCT_PERIOD_MAX)) begin
      o_field_error = COMMIT_ERR_PUNCT_PERIOD;
    end else if (T_W'(crc_length(i_shadow.crc_sel)) >= t_len) begin
      o_field_error = COMMIT_ERR_CRC_LEN;
    end else if (tap_range != '0) begin
      o_field_error  = COMMIT_ERR_TAP_RANGE;
      o_field_detail = COMMIT_DETAIL_W'(lowest_lane(LANES'(tap_range)));
    end else if (tap_repeat != '0) begin
      o_field_error  = COMMIT_ERR_TAP_REPEAT;
      o_field_detail = COMMIT_DETAIL_W'(lowest_lane(LANES'(tap_repeat)));
    end else begin
      o_field_error = COMMIT_OK;
    end
  end

  // Derive the per-profile values that need no sequence
  always_comb begin
    logic [T_W-1:0] t_len;
    logic [GROUP_W-1:0] groups;
    logic [T_W+THIRD_SHIFT-1:0] third_steps;
    logic [GROUP_W+THIRD_SHIFT:0] third_groups;
    logic [GROUP_W+THIRD_SHIFT:0] two_thirds_groups;
    t_len = i_shadow.t_len;
    groups = t_len[T_W-1:4];
    third_steps = (T_W + THIRD_SHIFT)'(t_len + T_W'(2)) * (T_W + THIRD_SHIFT)'(THIRD_MUL);
    third_groups = (GROUP_W + THIRD_SHIFT + 1)'(groups) * (GROUP_W + THIRD_SHIFT + 1)'(THIRD_MUL);
    two_thirds_groups = (GROUP_W + THIRD_SHIFT + 1)'({groups, 1'b0})
        * (GROUP_W + THIRD_SHIFT + 1)'(THIRD_MUL);

    o_derived = '0;
    case (i_shadow.k)
      3'd1: o_derived.steps = t_len;
      3'd2: o_derived.steps = STEP_W'((t_len + T_W'(1)) >> 1);
      3'd3: o_derived.steps = STEP_W'(third_steps >> THIRD_SHIFT);
      default: o_derived.steps = STEP_W'((t_len + T_W'(3)) >> 2);
    endcase
    o_derived.groups = groups;
    o_derived.sub_start[0] = '0;
    if (i_shadow.msc == 2'd2) begin
      o_derived.sub_start[1] = GROUP_W'(third_groups >> THIRD_SHIFT);
      o_derived.sub_start[2] = GROUP_W'(two_thirds_groups >> THIRD_SHIFT);
    end else begin
      o_derived.sub_start[1] = groups >> 1;
      o_derived.sub_start[2] = groups;
    end
    o_derived.sub_start[3] = groups;
    o_derived.buf_rows = (GROUP_W + 1)'(((t_len + T_W'(127)) >> 7) << 3);
    o_derived.crc_len = crc_length(i_shadow.crc_sel);
    o_derived.payload_bits = t_len - T_W'(o_derived.crc_len);
  end

  // ---------------------------------------------------------------------------
  // Permutation scan, one group a cycle
  // ---------------------------------------------------------------------------

  // Check range and banks of one group
  always_comb begin
    logic [BANKS-1:0] banks_before;
    scan_entries = i_group_entries;
    banks_before = '0;
    bank_row = '0;
    for (int i = 0; i < LANES; i++) begin
      lane_range_fail[i] = T_W'(scan_entries[i]) >= i_shadow.t_len;
      lane_onehot[i] = BANKS'(1) << scan_entries[i][LANE_W-1:0];
      lane_bank_fail[i] = (lane_onehot[i] & banks_before) != '0;
      banks_before = banks_before | lane_onehot[i];
      for (int b = 0; b < BANKS; b++) begin
        if (lane_onehot[i][b]) begin
          bank_row[b] = bank_row[b] | scan_entries[i][PERM_W-1:LANE_W];
        end
      end
    end
  end

  // Look up entries seen in earlier groups, one bitmap row per bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_seen[b] = seen_r[b][scan_s1_bank_row_r[b]];
      bank_used[b] = 1'b0;
      for (int i = 0; i < LANES; i++) begin
        bank_used[b] = bank_used[b] | scan_s1_onehot_r[i][b];
      end
    end
    for (int i = 0; i < LANES; i++) begin
      lane_duplicate[i] = (scan_s1_onehot_r[i] & bank_seen) != '0;
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_s1_valid_r <= 1'b0;
      scan_s1_row_r <= '0;
      scan_s1_range_fail_r <= '0;
      scan_s1_bank_clash_r <= 1'b0;
      scan_s1_onehot_r <= '0;
      scan_s1_bank_row_r <= '0;
      seen_r <= '0;
      range_found_r <= 1'b0;
      range_pos_r <= '0;
      bank_found_r <= 1'b0;
      bank_row_r <= '0;
      bijection_found_r <= 1'b0;
      bijection_pos_r <= '0;
    end else begin
      // Clear at the start of each commit
      if (i_clear) begin
        seen_r <= '0;
        range_found_r <= 1'b0;
        bank_found_r <= 1'b0;
        bijection_found_r <= 1'b0;
      end

      // Register the per-lane checks
      scan_s1_valid_r <= i_group_valid;
      if (i_group_valid) begin
        scan_s1_row_r <= i_group_row;
        scan_s1_range_fail_r <= lane_range_fail;
        scan_s1_bank_clash_r <= lane_bank_fail != '0;
        scan_s1_onehot_r <= lane_onehot;
        scan_s1_bank_row_r <= bank_row;
      end

      // Keep the first failing position of each check
      if (scan_s1_valid_r) begin
        for (int b = 0; b < BANKS; b++) begin
          if (bank_used[b]) begin
            seen_r[b][scan_s1_bank_row_r[b]] <= 1'b1;
          end
        end
        if (!range_found_r && scan_s1_range_fail_r != '0) begin
          range_found_r <= 1'b1;
          range_pos_r   <= {scan_s1_row_r, lowest_lane(scan_s1_range_fail_r)};
        end
        if (!bank_found_r && scan_s1_bank_clash_r) begin
          bank_found_r <= 1'b1;
          bank_row_r   <= scan_s1_row_r;
        end
        if (!bijection_found_r && lane_duplicate != '0) begin
          bijection_found_r <= 1'b1;
          bijection_pos_r   <= {scan_s1_row_r, lowest_lane(lane_duplicate)};
        end
      end
    end
  end

  // Report the lowest failing code
  assign o_busy = scan_s1_valid_r;
  assign o_perm_fail = range_found_r || bank_found_r || bijection_found_r;

  always_comb begin
    o_perm_error  = COMMIT_OK;
    o_perm_detail = '0;
    if (range_found_r) begin
      o_perm_error  = COMMIT_ERR_PERM_RANGE;
      o_perm_detail = COMMIT_DETAIL_W'(range_pos_r);
    end else if (bank_found_r) begin
      // First position of the clashing group
      o_perm_error  = COMMIT_ERR_PERM_BANK;
      o_perm_detail = COMMIT_DETAIL_W'({bank_row_r, LANE_W'(0)});
    end else if (bijection_found_r) begin
      o_perm_error  = COMMIT_ERR_PERM_BIJECTION;
      o_perm_detail = COMMIT_DETAIL_W'(bijection_pos_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Kept parity bits: shift-subtract over the bits of N with period P
  // ---------------------------------------------------------------------------


  function automatic logic [POP_W-1:0] popcount32(logic [31:0] bits);
    logic [POP_W-1:0] count;
    count = '0;
    for (int i = 0; i < 32; i++) begin
      count = count + POP_W'(bits[i]);
    end
    return count;
  endfunction

  function automatic logic [31:0] low_mask(logic [POP_W-1:0] width);
    logic [31:0] mask;
    for (int i = 0; i < 32; i++) begin
      mask[i] = 32'(i) < 32'(width);
    end
    return mask;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_active_r <= 1'b0;
      div_done_r <= 1'b0;
      div_count_r <= '0;
      div_numerator_r <= '0;
      div_remainder_r <= '0;
      div_pop_r <= '0;
      div_acc_r <= '0;
      kept_valid_r <= 1'b0;
    end else begin
      if (i_clear) begin
        div_done_r   <= 1'b0;
        kept_valid_r <= 1'b0;
      end
      if (i_derive) begin
        div_active_r <= 1'b1;
        div_count_r <= '0;
        div_numerator_r <= i_steps + STEP_W'(i_shadow.m);
        div_remainder_r <= '0;
        div_acc_r <= '0;
        for (int c = 0; c < 2; c++) begin
          div_pop_r[c] <= popcount32(i_shadow.punct_mask[c] & low_mask(i_shadow.punct_period));
        end
      end
      if (div_active_r) begin
        logic [POP_W-1:0] shifted;
        logic quotient_bit;
        shifted = {div_remainder_r[POP_W-2:0], div_numerator_r[STEP_W-1]};
        quotient_bit = shifted >= i_shadow.punct_period;
        div_remainder_r <= quotient_bit ? shifted - i_shadow.punct_period : shifted;
        div_numerator_r <= div_numerator_r << 1;
        for (int c = 0; c < 2; c++) begin
          div_acc_r[c] <= (div_acc_r[c] << 1) + (quotient_bit ? STEP_W'(div_pop_r[c]) : '0);
        end
        div_count_r <= div_count_r + 1'b1;
        if (div_count_r == 4'(DIV_STEPS - 1)) begin
          div_active_r <= 1'b0;
          div_done_r   <= 1'b1;
        end
      end
      if (div_done_r && !kept_valid_r) begin
        kept_valid_r <= 1'b1;
        for (int c = 0; c < 2; c++) begin
          div_acc_r[c] <= div_acc_r[c] +
              STEP_W'(popcount32(i_shadow.punct_mask[c] & low_mask(div_remainder_r)));
        end
      end
    end
  end

  assign o_kept_valid = kept_valid_r;
  assign o_kept = div_acc_r;

  // Assertions
`ifndef SYNTHESIS
  logic unused_shadow;
  assign unused_shadow = ^{i_shadow.iv, i_shadow.offset, i_shadow.scale, i_shadow.crc_poly,
                           i_shadow.crc_init, i_shadow.change_window, i_shadow.crc_next,
                           i_shadow.first_reverse, i_shadow.feedback, o_derived.n_par, o_derived.kept,
                           o_derived.par_words};

  a_groups_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_group_valid && scan_s1_valid_r |-> i_group_row == scan_s1_row_r + 1'b1)
  else $error("%m: permutation groups out of order");

  a_derive_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_derive |-> !div_active_r)
  else $error("%m: kept count restarted while running");

  a_kept_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      kept_valid_r
  ) |-> div_acc_r[0] <= i_steps + STEP_W'(i_shadow.m) &&
      div_acc_r[1] <= i_steps + STEP_W'(i_shadow.m))
  else $error("%m: more kept parity bits than parity steps");
`endif

endmodule
