// Block output write mux

module hnl_dma_wr_mux
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
#(
    parameter int N = NUM_CORES,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // One write port per core
    input  logic           i_req_valid [N],
    output logic           o_req_ready [N],
    input  hnl_dma_wreq_t  i_req       [N],
    input  logic           i_data_valid[N],
    output logic           o_data_ready[N],
    input  hnl_dma_wdata_t i_data      [N],
    output logic           o_resp_valid[N],
    output hnl_dma_wresp_t o_resp      [N],

    // Shared write client
    output logic           o_req_valid,
    input  logic           i_req_ready,
    output hnl_dma_wreq_t  o_req,
    output logic           o_data_valid,
    input  logic           i_data_ready,
    output hnl_dma_wdata_t o_data,
    input  logic           i_resp_valid,
    input  hnl_dma_wresp_t i_resp
);

  logic req_fifo_room;
  logic req_fifo_held;
  logic data_order_room;
  logic data_order_held;
  logic resp_order_room;
  logic resp_order_held;

  localparam int REQ_W = $bits(hnl_dma_wreq_t);

  logic [N-1:0] request;
  logic [N-1:0] request_r;
  logic arb_valid;
  logic [IDX_W-1:0] arb_index;
  logic [N-1:0] arb_grant;
  logic grant;
  logic req_empty;
  logic req_full;
  logic data_empty;
  logic data_full;
  logic [IDX_W-1:0] data_core;
  logic resp_empty;
  logic resp_full;
  logic [IDX_W-1:0] resp_core;
  logic data_fire;
  logic resp_valid_r;
  logic [IDX_W-1:0] resp_core_r;
  hnl_dma_wresp_t resp_r;

  // Arbitrate among the requests of the cycle before, so that no core's ready
  // waits on another core's valid. A request holds until it is taken, so a
  // registered one is still there, unless it was taken in that cycle.
  for (genvar core = 0; core < N; core++) begin : g_request
    assign request[core] = i_req_valid[core] && !o_req_ready[core];
    assign o_req_ready[core] = grant && arb_grant[core];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
    end else begin
      request_r <= request;
    end
  end

  hnl_dma_arbiter #(
      .N(N)
  ) u_arbiter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(request_r),
      .i_advance(grant),
      .o_valid(arb_valid),
      .o_index(arb_index),
      .o_grant(arb_grant)
  );

  assign grant = i_enable && arb_valid && !req_full && !data_full && !resp_full;

  hnl_sync_fifo #(
      .DEPTH(2),
      .WIDTH(REQ_W)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant),
      .o_ready(req_fifo_room),
      .i_data (i_req[arb_index]),
      .o_valid(req_fifo_held),
      .i_ready(o_req_valid && i_req_ready),
      .o_data (o_req)
  );

  assign req_full = !req_fifo_room;
  assign req_empty = !req_fifo_held;

  assign o_req_valid = !req_empty;

  // Pass data from the cores in grant order
  hnl_sync_fifo #(
      .DEPTH(WR_MUX_DEPTH),
      .WIDTH(IDX_W)
  ) u_data_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant),
      .o_ready(data_order_room),
      .i_data (arb_index),
      .o_valid(data_order_held),
      .i_ready(data_fire && o_data.last),
      .o_data (data_core)
  );

  assign data_full = !data_order_room;
  assign data_empty = !data_order_held;

  assign o_data_valid = !data_empty && i_data_valid[data_core];
  assign o_data = i_data[data_core];
  assign data_fire = o_data_valid && i_data_ready;

  for (genvar core = 0; core < N; core++) begin : g_data_ready
    assign o_data_ready[core] = !data_empty && (data_core == IDX_W'(core)) && i_data_ready;
  end

  // Return responses in grant order
  hnl_sync_fifo #(
      .DEPTH(WR_MUX_DEPTH),
      .WIDTH(IDX_W)
  ) u_resp_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant),
      .o_ready(resp_order_room),
      .i_data (arb_index),
      .o_valid(resp_order_held),
      .i_ready(i_resp_valid),
      .o_data (resp_core)
  );

  assign resp_full  = !resp_order_room;
  assign resp_empty = !resp_order_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
    end else begin
      resp_valid_r <= i_resp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_resp_valid) begin
      resp_core_r <= resp_core;
      resp_r <= i_resp;
    end
  end

  for (genvar core = 0; core < N; core++) begin : g_resp
    assign o_resp_valid[core] = resp_valid_r && (resp_core_r == IDX_W'(core));
    assign o_resp[core] = resp_r;
  end

  // Assertions
  a_granted_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> i_req_valid[arb_index])
  else $error("%m: block write request withdrawn before it was taken");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_valid |-> !resp_empty)
  else $error("%m: block write response with no request waiting");

endmodule
