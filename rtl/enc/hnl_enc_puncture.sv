// Parity step select and puncture

module hnl_enc_puncture
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Candidate parity bits by end position, steps ending at first, first+k and on
    input logic                                i_valid,
    input logic               [ENC_CAND_W-1:0] i_cand,
    input logic               [       K_W-1:0] i_k,
    input logic               [           1:0] i_first,
    input logic               [     LANES-1:0] i_keep,
    input hnl_enc_punct_tag_t                  i_tag,

    // Kept bits, packed from bit 0
    output logic                                      o_valid,
    output logic               [           LANES-1:0] o_bits,
    output logic               [ENC_LANE_COUNT_W-1:0] o_count,
    output hnl_enc_punct_tag_t                        o_tag
);

  localparam int STAGES = 4;
  localparam int SHIFT_W = 4;

  logic [LANES-1:0] steps;

  logic a_valid_r;
  logic [LANES-1:0] a_steps_r;
  logic [LANES-1:0] a_keep_r;
  hnl_enc_punct_tag_t a_tag_r;

  logic [STAGES:0][LANES-1:0] valid;
  logic [STAGES:0][LANES-1:0] bits;
  logic [STAGES-1:0][LANES-1:0][SHIFT_W-1:0] shift;
  logic [ENC_LANE_COUNT_W-1:0] kept;

  logic out_valid_r;
  logic [LANES-1:0] out_bits_r;
  logic [ENC_LANE_COUNT_W-1:0] out_count_r;
  hnl_enc_punct_tag_t out_tag_r;

  // Pick every k-th end
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      case (i_k)
        3'd1: steps[j] = i_cand[j];
        3'd2: steps[j] = i_cand[2*j+1];
        3'd3: begin
          case (i_first)
            2'd0: steps[j] = i_cand[3*j];
            2'd1: steps[j] = i_cand[3*j+1];
            default: steps[j] = i_cand[3*j+2];
          endcase
        end
        default: steps[j] = i_cand[4*j+3];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_steps_r <= '0;
      a_keep_r  <= '0;
      a_tag_r   <= '0;
    end else begin
      a_valid_r <= i_valid;
      if (i_valid) begin
        a_steps_r <= steps;
        a_keep_r  <= i_keep;
        a_tag_r   <= i_tag;
      end
    end
  end

  // Move each kept bit down past the dropped bits below it, one shift bit a stage
  always_comb begin
    kept = '0;
    for (int j = 0; j < LANES; j++) begin
      kept = kept + ENC_LANE_COUNT_W'(a_keep_r[j]);
    end
  end

  for (genvar j = 0; j < LANES; j++) begin : g_dropped
    assign valid[0][j] = a_keep_r[j];
    assign bits[0][j]  = a_steps_r[j] & a_keep_r[j];
    assign shift[0][j] = SHIFT_W'($countones(~a_keep_r & LANES'((1 << j) - 1)));
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    for (genvar p = 0; p < LANES; p++) begin : g_lane
      logic stay;
      logic come;

      assign stay = valid[s][p] && !shift[s][p][s];
      if (p + (1 << s) < LANES) begin : g_above
        assign come = valid[s][p+(1<<s)] && shift[s][p+(1<<s)][s];
        assign bits[s+1][p] = come ? bits[s][p+(1<<s)] : (stay && bits[s][p]);
        if (s + 1 < STAGES) begin : g_shift
          assign shift[s+1][p] = come ? shift[s][p+(1<<s)] : shift[s][p];
        end
      end else begin : g_top
        assign come = 1'b0;
        assign bits[s+1][p] = stay && bits[s][p];
        if (s + 1 < STAGES) begin : g_shift
          assign shift[s+1][p] = shift[s][p];
        end
      end
      assign valid[s+1][p] = stay || come;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_bits_r  <= '0;
      out_count_r <= '0;
      out_tag_r   <= '0;
    end else begin
      out_valid_r <= a_valid_r;
      if (a_valid_r) begin
        out_bits_r  <= bits[STAGES];
        out_count_r <= kept;
        out_tag_r   <= a_tag_r;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_bits  = out_bits_r;
  assign o_count = out_count_r;
  assign o_tag   = out_tag_r;

  // Assertions
`ifndef SYNTHESIS
  a_first_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (i_k != 3'd3) |-> i_first == 2'(i_k - 1'b1))
  else $error("%m: first step end %0d for k=%0d", i_first, i_k);

  a_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r |-> (valid[STAGES] == enc_lane_mask(
      kept
  )))
  else $error("%m: kept bits not packed from bit 0");
`endif

endmodule
