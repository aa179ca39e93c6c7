// DMA write engine

module hnl_dma_wr
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Write clients: completions, FE HARQ, encoder output, block output
    input  logic           i_req_valid [NUM_WR_ENGINE],
    output logic           o_req_ready [NUM_WR_ENGINE],
    input  hnl_dma_wreq_t  i_req       [NUM_WR_ENGINE],
    input  logic           i_data_valid[NUM_WR_ENGINE],
    output logic           o_data_ready[NUM_WR_ENGINE],
    input  hnl_dma_wdata_t i_data      [NUM_WR_ENGINE],
    output logic           o_resp_valid[NUM_WR_ENGINE],
    output hnl_dma_wresp_t o_resp      [NUM_WR_ENGINE],

    // Bounds table writes
    input logic                       i_bounds_wr_valid,
    input logic        [JOB_ID_W-1:0] i_bounds_wr_job,
    input hnl_wbuf_e                  i_bounds_wr_buf,
    input hnl_bounds_t                i_bounds_wr,

    // AXI4 write address, data and response
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    input  logic                  i_bvalid,
    output logic                  o_bready,

    output logic o_idle
);

  logic aw_fifo_room;
  logic aw_fifo_held;
  logic order_fifo_room;
  logic order_fifo_held;
  logic w_fifo_room;
  logic w_fifo_held;

  localparam int OUTSTANDING_W = $clog2(AXI_MAX_WRITES + 1);
  localparam int AW_W = $bits(hnl_axi_addr_t);
  localparam int W_W = $bits(hnl_axi_w_t);
  localparam int ORDER_W = $bits(hnl_wr_order_t);

  // Bounds checks
  logic check_valid[NUM_WR_ENGINE];
  hnl_dma_wreq_t check_req[NUM_WR_ENGINE];
  logic check_take[NUM_WR_ENGINE];
  logic result_valid[NUM_WR_ENGINE];
  logic result_oob[NUM_WR_ENGINE];

  // Client bursts and beats
  logic [NUM_WR_ENGINE-1:0] burst_valid;
  logic [AXI_ADDR_W-1:0] burst_addr[NUM_WR_ENGINE];
  logic [BURST_BEATS_W-1:0] burst_beats[NUM_WR_ENGINE];
  logic [NUM_WR_ENGINE-1:0] burst_grant;
  logic [NUM_WR_ENGINE-1:0] w_valid;
  hnl_wr_beat_t w_beat[NUM_WR_ENGINE];
  logic [NUM_WR_ENGINE-1:0] w_pop;
  logic [NUM_WR_ENGINE-1:0] b_valid;
  logic [NUM_WR_ENGINE-1:0] client_idle;

  // Address channel
  logic arb_valid;
  logic [WR_CLIENT_W-1:0] arb_index;
  logic [NUM_WR_ENGINE-1:0] arb_grant;
  logic issue;
  logic aw_empty;
  logic aw_full;
  hnl_axi_addr_t aw_push;
  hnl_axi_addr_t aw_head;
  logic [OUTSTANDING_W-1:0] outstanding_r;

  // Data channel
  hnl_wr_order_t order_push;
  hnl_wr_order_t order_head;
  logic order_empty;
  logic order_full;
  logic order_pop;
  logic [BURST_BEATS_W-1:0] w_count_r;
  logic w_load;
  logic w_empty;
  logic w_full;
  hnl_axi_w_t w_push;
  hnl_axi_w_t w_head;

  // Response register
  logic b_valid_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic b_error_r;
  logic unused_okay_bit;

  for (genvar client = 0; client < NUM_WR_ENGINE; client++) begin : g_client
    hnl_dma_wr_client #(
        .BUFFER_BEATS(wr_buffer_beats(client))
    ) u_client (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_enable(i_enable),
        .i_req_valid(i_req_valid[client]),
        .o_req_ready(o_req_ready[client]),
        .i_req(i_req[client]),
        .i_data_valid(i_data_valid[client]),
        .o_data_ready(o_data_ready[client]),
        .i_data(i_data[client]),
        .o_resp_valid(o_resp_valid[client]),
        .o_resp(o_resp[client]),
        .o_check_valid(check_valid[client]),
        .o_check_req(check_req[client]),
        .i_check_take(check_take[client]),
        .i_result_valid(result_valid[client]),
        .i_result_oob(result_oob[client]),
        .o_burst_valid(burst_valid[client]),
        .o_burst_addr(burst_addr[client]),
        .o_burst_beats(burst_beats[client]),
        .i_burst_grant(burst_grant[client]),
        .o_w_valid(w_valid[client]),
        .o_w_beat(w_beat[client]),
        .i_w_pop(w_pop[client]),
        .i_b_valid(b_valid[client]),
        .i_b_error(b_error_r),
        .o_idle(client_idle[client])
    );

    assign burst_grant[client] = issue && arb_grant[client];
    assign w_pop[client] = w_load && (order_head.client == WR_CLIENT_W'(client));
    assign b_valid[client] = b_valid_r && (b_id_r == AXI_ID_W'(WR_CLIENT_CPL) + AXI_ID_W'(client));
  end

  hnl_dma_bounds #(
      .N(NUM_WR_ENGINE)
  ) u_bounds (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bounds_wr_valid(i_bounds_wr_valid),
      .i_bounds_wr_job(i_bounds_wr_job),
      .i_bounds_wr_buf(i_bounds_wr_buf),
      .i_bounds_wr(i_bounds_wr),
      .i_check_valid(check_valid),
      .i_check_req(check_req),
      .o_check_take(check_take),
      .o_result_valid(result_valid),
      .o_result_oob(result_oob)
  );

  // Pick a client whose next burst is fully buffered
  hnl_dma_arbiter #(
      .N(NUM_WR_ENGINE)
  ) u_arbiter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(burst_valid),
      .i_advance(issue),
      .o_valid(arb_valid),
      .o_index(arb_index),
      .o_grant(arb_grant)
  );

  assign issue = arb_valid && !aw_full && !order_full
      && (outstanding_r < OUTSTANDING_W'(AXI_MAX_WRITES));

  always_comb begin
    aw_push.id = AXI_ID_W'(WR_CLIENT_CPL) + AXI_ID_W'(arb_index);
    aw_push.addr = burst_addr[arb_index];
    aw_push.len = AXI_LEN_W'(burst_beats[arb_index] - 1'b1);
    order_push.client = arb_index;
    order_push.beats = burst_beats[arb_index];
  end

  hnl_sync_fifo #(
      .DEPTH(2),
      .WIDTH(AW_W)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(aw_fifo_room),
      .i_data (aw_push),
      .o_valid(aw_fifo_held),
      .i_ready(o_awvalid && i_awready),
      .o_data (aw_head)
  );

  assign aw_full = !aw_fifo_room;
  assign aw_empty = !aw_fifo_held;

  assign o_awvalid = !aw_empty;
  assign o_awid = aw_head.id;
  assign o_awaddr = aw_head.addr;
  assign o_awlen = aw_head.len;
  assign o_awsize = AXI_SIZE_32B;
  assign o_awburst = AXI_BURST_INCR;

  // Send each burst's beats in address order
  hnl_sync_fifo #(
      .DEPTH(AXI_MAX_WRITES),
      .WIDTH(ORDER_W),
      .REGISTER_HEAD(1'b1)
  ) u_order_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(order_fifo_room),
      .i_data (order_push),
      .o_valid(order_fifo_held),
      .i_ready(order_pop),
      .o_data (order_head)
  );

  assign order_full = !order_fifo_room;
  assign order_empty = !order_fifo_held;

  assign w_load = !order_empty && w_valid[order_head.client] && !w_full;
  assign order_pop = w_load && (w_count_r == order_head.beats - 1'b1);

  always_comb begin
    w_push.data = w_beat[order_head.client].data;
    w_push.strb = w_beat[order_head.client].strb;
    w_push.last = (w_count_r == order_head.beats - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_count_r <= '0;
    end else if (w_load) begin
      w_count_r <= order_pop ? '0 : w_count_r + 1'b1;
    end
  end

  hnl_sync_fifo #(
      .DEPTH(2),
      .WIDTH(W_W)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_load),
      .o_ready(w_fifo_room),
      .i_data (w_push),
      .o_valid(w_fifo_held),
      .i_ready(o_wvalid && i_wready),
      .o_data (w_head)
  );

  assign w_full = !w_fifo_room;
  assign w_empty = !w_fifo_held;

  assign o_wvalid = !w_empty;
  assign o_wdata = w_head.data;
  assign o_wstrb = w_head.strb;
  assign o_wlast = w_head.last;

  // SLVERR and DECERR both set the upper response bit
  assign unused_okay_bit = i_bresp[0];

  // Register every response, which always finds room in its client's queue
  assign o_bready = i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_bvalid && o_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid && o_bready) begin
      b_id_r <= i_bid;
      b_error_r <= i_bresp[1];
    end
  end

  // Count bursts from issue to their response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(issue) - OUTSTANDING_W'(b_valid_r);
    end
  end

  assign o_idle = (&client_idle) && (outstanding_r == '0) && aw_empty && w_empty && order_empty
      && !b_valid_r;

  // Assertions
  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUTSTANDING_W'(AXI_MAX_WRITES))
  else $error("%m: %0d writes outstanding", outstanding_r);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> (outstanding_r != '0))
  else $error("%m: write response with no write outstanding");

  a_response_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> ((b_id_r >= AXI_ID_W'(WR_CLIENT_CPL)) && (b_id_r <= AXI_ID_W'(WR_CLIENT_BLOCK_OUTPUT))))
  else $error("%m: write response with unknown id %0d", b_id_r);

endmodule
