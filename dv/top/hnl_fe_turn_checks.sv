// Record turn checks of the front end

module hnl_fe_turn_checks (
    input logic i_clk,
    input logic i_rst_n,
    input logic mem_ok,
    input logic stream_ok,
    input logic take_rec,
    input logic pick_stream
);

  logic both_r;
  logic last_stream_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      both_r <= 1'b0;
      last_stream_r <= 1'b0;
    end else if (take_rec) begin
      both_r <= mem_ok && stream_ok;
      last_stream_r <= pick_stream;
    end
  end

  a_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_rec && mem_ok && stream_ok && both_r |-> pick_stream != last_stream_r)
  else $error("%m: one side took two records in a row while the other could go");

endmodule

bind hnl_fe_groups hnl_fe_turn_checks u_turn_checks (.*);
