// Decision-feedback cover points

module hnl_feedback_cover
  import hnl_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_call_valid,
    input logic          o_call_ready,
    input hnl_eng_call_t i_call,
    input logic          o_out_valid,
    input hnl_eng_out_t  o_out
);

  localparam int MARK_DECISION = 1;
  localparam int MARK_ZERO_WEIGHT = 2;

  logic call_taken;
  logic seen_call_r;
  logic last_feedback_r;
  logic to_feedback;
  logic to_definite;

  // Marks of the case's feedback calls, by job tag and call index
  int marks[logic [63:0]];
  bit marks_read = 1'b0;
  string path;

  // Modes of the calls each slot has started and not yet finished
  bit slot_modes[NUM_SLOTS][$];
  bit ended[NUM_SLOTS];
  bit ended_feedback[NUM_SLOTS];

  // Calls that the call monitor found equal to a marked model call
  logic decision_hit;
  logic zero_weight_hit;

  initial path = $sformatf("%m");

  assign call_taken = i_call_valid && o_call_ready;
  assign to_feedback = call_taken && seen_call_r && !last_feedback_r && i_call.feedback;
  assign to_definite = call_taken && seen_call_r && last_feedback_r && !i_call.feedback;

  // Track the last call's mode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_call_r <= 1'b0;
      last_feedback_r <= 1'b0;
    end else if (call_taken) begin
      seen_call_r <= 1'b1;
      last_feedback_r <= i_call.feedback;
    end
  end

  function automatic void read_marks();
    string case_dir;
    int fd;
    logic [31:0] tag;
    int index;
    int bits;
    marks_read = 1'b1;
    if (!$value$plusargs("case_dir=%s", case_dir)) return;
    fd = $fopen({case_dir, "/feedback_marks.txt"}, "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%h %h %h", tag, index, bits) == 3) marks[{tag, 32'(index)}] = bits;
    $fclose(fd);
  endfunction

  // Note each call's end with the mode it started in
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_modes[s].delete();
        ended[s] = 1'b0;
      end
    end else begin
      if (call_taken && !$isunknown(i_call.slot)) slot_modes[i_call.slot].push_back(i_call.feedback);
      if (o_out_valid && o_out.last === 1'b1 && !$isunknown(o_out.slot)) begin
        ended[o_out.slot] = 1'b1;
        ended_feedback[o_out.slot] = slot_modes[o_out.slot].size() != 0 && slot_modes[o_out.slot].pop_front();
      end
    end
  end

  // Read the call monitor's verdict half a cycle later, once it has taken the beat, so
  // that no edge order between the two modules matters
  always @(negedge i_clk) begin
    hnl_tb_call_pkg::core_state core;
    decision_hit = 1'b0;
    zero_weight_hit = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (ended[s]) begin
        ended[s] = 1'b0;
        if (!marks_read) read_marks();
        core = hnl_tb_call_pkg::core_of(path);
        if (core != null && core.calling[s] != null && !core.calling[s].failed && core.calling[s].calls > 0
            && ended_feedback[s] && marks.exists({core.calling[s].tag, 32'(core.calling[s].calls - 1)})) begin
          automatic int bits = marks[{core.calling[s].tag, 32'(core.calling[s].calls - 1)}];
          if ((bits & MARK_DECISION) != 0) decision_hit = 1'b1;
          if ((bits & MARK_ZERO_WEIGHT) != 0) zero_weight_hit = 1'b1;
        end
      end
    end
  end

  c_fb_mode_to_feedback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_feedback);

  c_fb_mode_to_definite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) to_definite);

  c_fb_flip_changes_decision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decision_hit);

  c_fb_zero_weight_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) zero_weight_hit);

endmodule

bind hnl_engine hnl_feedback_cover u_feedback_cover (.*);
