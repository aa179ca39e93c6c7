// Component encoders and parity buffers

module hnl_enc_parity
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // Job constants
    input logic [           K_W-1:0]                 i_k,
    input logic [     ENC_ACC_W-1:0]                 i_tap_mask,
    input logic [ENC_COMPONENTS-1:0][ENC_KEEP_W-1:0] i_keep,
    input logic [ENC_KEEP_IDX_W-1:0]                 i_keep_wrap,
    input logic [               1:0]                 i_tail_first,
    input logic [    ENC_TAIL_W-1:0]                 i_tail_steps,
    input logic [ENC_COMPONENTS-1:0][    STEP_W-1:0] i_kept,

    // Groups of upper and lower column positions
    input logic                                           i_group_valid,
    input hnl_enc_token_t                                 i_group_token,
    input logic           [ENC_COMPONENTS-1:0][LANES-1:0] i_group_bits,

    // Word read for the stream
    input  logic                      i_rd_half,
    input  logic                      i_rd_comp,
    input  logic [ENC_WORD_IDX_W-1:0] i_rd_word,
    output logic [    ENC_WORD_W-1:0] o_rd_data,

    output logic o_column_done,
    output logic o_idle
);

  localparam int HALVES = 2;

  typedef enum logic [1:0] {
    TAIL_IDLE,
    TAIL_WAIT,
    TAIL_RUN
  } tail_state_e;

  // Accumulators hold the partial parity of end positions ahead of the group
  logic [ENC_COMPONENTS-1:0][ENC_ACC_W-1:0] acc_r;
  logic [ENC_COMPONENTS-1:0][ENC_SUM_W-1:0] sum;

  // Finished end positions of the group
  logic e_valid_r;
  hnl_enc_token_t e_token_r;
  logic [ENC_COMPONENTS-1:0][LANES-1:0] e_ends_r;

  // Main puncture input
  logic [1:0] main_first;
  logic [ENC_LANE_COUNT_W-1:0] main_steps;
  logic [ENC_PHASE_W-1:0] phase_r;
  logic [ENC_PHASE_W-1:0] main_phase;
  logic [ENC_KEEP_IDX_W:0] main_phase_sum;
  logic [ENC_PHASE_W-1:0] main_phase_next;
  logic [ENC_COMPONENTS-1:0][LANES-1:0] main_keep;
  hnl_enc_punct_tag_t main_tag;

  // Tail unit
  tail_state_e tail_state_r;
  logic tail_half_r;
  logic [ENC_COMPONENTS-1:0][ENC_ACC_W-1:0] tail_snap_r;
  logic [ENC_TAIL_W-1:0] tail_left_r;
  logic [ENC_PHASE_W-1:0] tail_phase_r;
  logic [ENC_KEEP_IDX_W:0] tail_phase_sum;
  logic [ENC_LANE_COUNT_W-1:0] tail_count;
  logic tail_last;
  logic tail_valid;
  logic [ENC_COMPONENTS-1:0][LANES-1:0] tail_keep;
  hnl_enc_punct_tag_t tail_tag;
  logic [ENC_COMPONENTS-1:0][ENC_ACC_W-1:0] tail_shifted;

  // Puncture outputs
  logic [ENC_COMPONENTS-1:0] main_out_valid;
  logic [ENC_COMPONENTS-1:0][LANES-1:0] main_out_bits;
  logic [ENC_COMPONENTS-1:0][ENC_LANE_COUNT_W-1:0] main_out_count;
  hnl_enc_punct_tag_t [ENC_COMPONENTS-1:0] main_out_tag;
  logic [ENC_COMPONENTS-1:0] tail_out_valid;
  logic [ENC_COMPONENTS-1:0][LANES-1:0] tail_out_bits;
  logic [ENC_COMPONENTS-1:0][ENC_LANE_COUNT_W-1:0] tail_out_count;
  hnl_enc_punct_tag_t [ENC_COMPONENTS-1:0] tail_out_tag;

  // Parity halves
  logic [ENC_COMPONENTS-1:0][HALVES-1:0] half_done;
  logic [ENC_COMPONENTS-1:0][HALVES-1:0] half_busy;
  logic [ENC_COMPONENTS-1:0][HALVES-1:0][ENC_WORD_W-1:0] half_data;

  // Accumulate the group
  always_comb begin
    for (int c = 0; c < ENC_COMPONENTS; c++) begin
      sum[c] = i_group_token.first ? '0 : ENC_SUM_W'(acc_r[c]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_group_bits[c][lane]) begin
          sum[c] = sum[c] ^ (ENC_SUM_W'(i_tap_mask) << lane);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      e_valid_r <= 1'b0;
      e_token_r <= '0;
      e_ends_r <= '0;
    end else begin
      e_valid_r <= i_group_valid;
      if (i_group_valid) begin
        e_token_r <= i_group_token;
        for (int c = 0; c < ENC_COMPONENTS; c++) begin
          acc_r[c] <= sum[c][ENC_SUM_W-1:LANES];
          e_ends_r[c] <= sum[c][LANES-1:0];
        end
      end
    end
  end

  // Select step ends and keep bits
  assign main_first = (i_k == 3'd3) ? 2'd2 - e_token_r.phase : 2'(i_k - 1'b1);
  assign main_steps = enc_group_steps(i_k, main_first);
  assign main_phase = e_token_r.first ? '0 : phase_r;
  assign main_phase_sum = (ENC_KEEP_IDX_W + 1)'(main_phase) + (ENC_KEEP_IDX_W + 1)'(main_steps);
  assign main_phase_next = (main_phase_sum >= (ENC_KEEP_IDX_W + 1)'(i_keep_wrap))
      ? ENC_PHASE_W'(main_phase_sum - (ENC_KEEP_IDX_W + 1)'(i_keep_wrap))
      : ENC_PHASE_W'(main_phase_sum);
  assign main_tag = '{half: e_token_r.half, first: e_token_r.first, last: 1'b0};

  always_comb begin
    for (int c = 0; c < ENC_COMPONENTS; c++) begin
      main_keep[c] = i_keep[c][ENC_KEEP_IDX_W'(main_phase)+:LANES] & enc_lane_mask(main_steps);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (e_valid_r) begin
      phase_r <= main_phase_next;
    end
  end

  // Run the tail from a snapshot
  assign tail_valid = tail_state_r == TAIL_RUN;
  assign tail_count = (tail_left_r >= ENC_TAIL_W'(LANES)) ? ENC_LANE_COUNT_W'(LANES)
      : ENC_LANE_COUNT_W'(tail_left_r);
  assign tail_last = tail_left_r <= ENC_TAIL_W'(LANES);
  assign tail_phase_sum = (ENC_KEEP_IDX_W + 1)'(tail_phase_r) + (ENC_KEEP_IDX_W + 1)'(LANES);
  assign tail_tag = '{half: tail_half_r, first: 1'b0, last: tail_last};

  always_comb begin
    for (int c = 0; c < ENC_COMPONENTS; c++) begin
      tail_keep[c] = i_keep[c][ENC_KEEP_IDX_W'(tail_phase_r)+:LANES] & enc_lane_mask(tail_count);
      case (i_k)
        3'd1: tail_shifted[c] = tail_snap_r[c] >> LANES;
        3'd2: tail_shifted[c] = tail_snap_r[c] >> (2 * LANES);
        3'd3: tail_shifted[c] = tail_snap_r[c] >> (3 * LANES);
        default: tail_shifted[c] = tail_snap_r[c] >> (4 * LANES);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_state_r <= TAIL_IDLE;
      tail_half_r  <= 1'b0;
      tail_snap_r  <= '0;
      tail_left_r  <= '0;
      tail_phase_r <= '0;
    end else if (i_start) begin
      tail_state_r <= TAIL_IDLE;
    end else begin
      case (tail_state_r)
        TAIL_IDLE: begin
          if (i_group_valid && i_group_token.last) begin
            tail_state_r <= TAIL_WAIT;
            tail_half_r  <= i_group_token.half;
            for (int c = 0; c < ENC_COMPONENTS; c++) begin
              tail_snap_r[c] <= sum[c][ENC_SUM_W-1:LANES];
            end
          end
        end
        TAIL_WAIT: begin
          tail_state_r <= TAIL_RUN;
          tail_left_r  <= i_tail_steps;
          tail_phase_r <= main_phase_next;
        end
        default: begin
          tail_snap_r <= tail_shifted;
          tail_left_r <= tail_left_r - ENC_TAIL_W'(LANES);
          tail_phase_r <= (tail_phase_sum >= (ENC_KEEP_IDX_W + 1)'(i_keep_wrap))
              ? ENC_PHASE_W'(tail_phase_sum - (ENC_KEEP_IDX_W + 1)'(i_keep_wrap))
              : ENC_PHASE_W'(tail_phase_sum);
          if (tail_last) begin
            tail_state_r <= TAIL_IDLE;
          end
        end
      endcase
    end
  end

  // Puncture groups and tails
  for (genvar c = 0; c < ENC_COMPONENTS; c++) begin : g_component
    hnl_enc_puncture u_main (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(e_valid_r),
        .i_cand (ENC_CAND_W'(e_ends_r[c])),
        .i_k    (i_k),
        .i_first(main_first),
        .i_keep (main_keep[c]),
        .i_tag  (main_tag),
        .o_valid(main_out_valid[c]),
        .o_bits (main_out_bits[c]),
        .o_count(main_out_count[c]),
        .o_tag  (main_out_tag[c])
    );

    hnl_enc_puncture u_tail (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(tail_valid),
        .i_cand (tail_snap_r[c][ENC_CAND_W-1:0]),
        .i_k    (i_k),
        .i_first(i_tail_first),
        .i_keep (tail_keep[c]),
        .i_tag  (tail_tag),
        .o_valid(tail_out_valid[c]),
        .o_bits (tail_out_bits[c]),
        .o_count(tail_out_count[c]),
        .o_tag  (tail_out_tag[c])
    );

    // Each half takes the group of its own column or that column's tail
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      logic from_main;
      logic from_tail;

      assign from_main = main_out_valid[c] && (main_out_tag[c].half == 1'(h));
      assign from_tail = tail_out_valid[c] && (tail_out_tag[c].half == 1'(h));

      hnl_enc_parity_half u_half (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_start   (i_start),
          .i_valid   (from_main || from_tail),
          .i_bits    (from_tail ? tail_out_bits[c] : main_out_bits[c]),
          .i_count   (from_tail ? tail_out_count[c] : main_out_count[c]),
          .i_first   (from_main && main_out_tag[c].first),
          .i_last    (from_tail && tail_out_tag[c].last),
          .i_expected(i_kept[c]),
          .i_rd_word (i_rd_word),
          .o_rd_data (half_data[c][h]),
          .o_done    (half_done[c][h]),
          .o_busy    (half_busy[c][h])
      );

`ifndef SYNTHESIS
      a_one_source :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(from_main && from_tail))
      else $error("%m: group and tail meet in one parity half");
`endif
    end
  end

  assign o_rd_data = half_data[i_rd_comp][i_rd_half];
  assign o_column_done = |half_done[0];
  assign o_idle = !e_valid_r && (tail_state_r == TAIL_IDLE) && !(|main_out_valid)
      && !(|tail_out_valid) && !(|half_busy);

  // Assertions
`ifndef SYNTHESIS
  a_tail_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_group_valid && i_group_token.last |-> tail_state_r == TAIL_IDLE)
  else $error("%m: column ended while the tail unit was busy");

  a_tail_wait_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_state_r == TAIL_WAIT |-> e_valid_r && e_token_r.last)
  else $error("%m: tail phase taken from the wrong group");

  a_components_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) half_done[0] == half_done[1])
  else $error("%m: components closed a column apart");

  a_main_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e_valid_r |-> ENC_KEEP_IDX_W'(main_phase) < i_keep_wrap)
  else $error("%m: keep phase past its wrap");

  a_tail_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_valid |-> ENC_KEEP_IDX_W'(tail_phase_r) < i_keep_wrap)
  else $error("%m: tail keep phase past its wrap");
`endif

endmodule
