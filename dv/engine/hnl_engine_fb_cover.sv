// Engine decision-feedback cover points

module hnl_engine_fb_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_call_valid,
    input logic i_call_ready,
    input logic i_call_feedback,
    input logic i_decision_changed,
    input logic i_zero_weight_parity
);

  logic call_seen_r;
  logic last_feedback_r;
  logic call_taken;

  assign call_taken = i_call_valid && i_call_ready;

  // Remember the mode of the last call taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      call_seen_r <= 1'b0;
      last_feedback_r <= 1'b0;
    end else if (call_taken) begin
      call_seen_r <= 1'b1;
      last_feedback_r <= i_call_feedback;
    end
  end

  c_engine_fb_decision_changed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_changed);

  c_engine_fb_zero_weight_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_weight_parity);

  c_engine_fb_mode_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  call_taken && call_seen_r && (i_call_feedback != last_feedback_r));

endmodule
