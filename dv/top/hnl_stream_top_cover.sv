// Stream framing cover points

module hnl_stream_top_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       o_framing_error,
    input logic [2:0] o_framing_kind
);

  c_stream_framing_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_framing_error && o_framing_kind == 3'd0);

  c_stream_framing_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_framing_error && o_framing_kind == 3'd1);

  c_stream_framing_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_framing_error && o_framing_kind == 3'd2);

  c_stream_framing_mark :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_framing_error && o_framing_kind == 3'd3);

  c_stream_framing_oversize :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_framing_error && o_framing_kind == 3'd4);

endmodule

bind hnl_stream_in hnl_stream_top_cover u_stream_top_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_framing_error(o_framing_error),
    .o_framing_kind(o_framing_kind)
);
