// Round-robin arbiter

module hnl_dma_arbiter #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_request,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_index,
    output logic [    N-1:0] o_grant
);

  logic [IDX_W-1:0] last_r;
  logic found;
  logic [IDX_W-1:0] index;

  // Prefer the requests after the last grant
  always_comb begin
    found = 1'b0;
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (!found && i_request[i] && (IDX_W'(i) > last_r)) begin
        found = 1'b1;
        index = IDX_W'(i);
      end
    end
    for (int i = 0; i < N; i++) begin
      if (!found && i_request[i]) begin
        found = 1'b1;
        index = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else if (i_advance && found) begin
      last_r <= index;
    end
  end

  assign o_valid = found;
  assign o_index = index;

  always_comb begin
    o_grant = '0;
    if (found) begin
      o_grant[index] = 1'b1;
    end
  end

  // Assertions
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> found)
  else $error("%m: advance without a request");

endmodule
