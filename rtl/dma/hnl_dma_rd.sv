// DMA read engine

module hnl_dma_rd
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Read clients, indexed by hnl_rd_client_e
    input  logic           i_req_valid [NUM_RD_CLIENTS],
    output logic           o_req_ready [NUM_RD_CLIENTS],
    input  hnl_dma_req_t   i_req       [NUM_RD_CLIENTS],
    output logic           o_data_valid[NUM_RD_CLIENTS],
    input  logic           i_data_ready[NUM_RD_CLIENTS],
    output hnl_dma_rdata_t o_data      [NUM_RD_CLIENTS],

    // AXI4 read address and data
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,
    input  logic                  i_rvalid,
    output logic                  o_rready,

    output logic o_idle
);

  logic ar_fifo_room;
  logic ar_fifo_held;

  localparam int OUTSTANDING_W = $clog2(AXI_MAX_READS + 1);
  localparam int AR_W = $bits(hnl_axi_addr_t);

  // Client bursts
  logic [NUM_RD_CLIENTS-1:0] burst_valid;
  logic [AXI_ADDR_W-1:0] burst_addr[NUM_RD_CLIENTS];
  logic [BURST_BEATS_W-1:0] burst_beats[NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] burst_grant;
  logic [NUM_RD_CLIENTS-1:0] beat_valid;
  logic [NUM_RD_CLIENTS-1:0] client_idle;

  // Address channel
  logic arb_valid;
  logic [RD_CLIENT_W-1:0] arb_index;
  logic [NUM_RD_CLIENTS-1:0] arb_grant;
  logic issue;
  logic ar_empty;
  logic ar_full;
  hnl_axi_addr_t ar_push;
  hnl_axi_addr_t ar_head;
  logic [OUTSTANDING_W-1:0] outstanding_r;

  // Read data register
  logic r_valid_r;
  logic [AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic r_error_r;
  logic unused_okay_bit;
  logic r_last_r;

  for (genvar client = 0; client < NUM_RD_CLIENTS; client++) begin : g_client
    hnl_dma_rd_client #(
        .BUFFER_BEATS(rd_buffer_beats(client))
    ) u_client (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_enable(i_enable),
        .i_req_valid(i_req_valid[client]),
        .o_req_ready(o_req_ready[client]),
        .i_req(i_req[client]),
        .o_data_valid(o_data_valid[client]),
        .i_data_ready(i_data_ready[client]),
        .o_data(o_data[client]),
        .o_burst_valid(burst_valid[client]),
        .o_burst_addr(burst_addr[client]),
        .o_burst_beats(burst_beats[client]),
        .i_burst_grant(burst_grant[client]),
        .i_beat_valid(beat_valid[client]),
        .i_beat_data(r_data_r),
        .i_beat_error(r_error_r),
        .o_idle(client_idle[client])
    );

    assign burst_grant[client] = issue && arb_grant[client];
    assign beat_valid[client]  = r_valid_r && (r_id_r == AXI_ID_W'(client));
  end

  // Pick a client with a burst that fits its buffer
  hnl_dma_arbiter #(
      .N(NUM_RD_CLIENTS)
  ) u_arbiter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(burst_valid),
      .i_advance(issue),
      .o_valid(arb_valid),
      .o_index(arb_index),
      .o_grant(arb_grant)
  );

  assign issue = arb_valid && !ar_full && (outstanding_r < OUTSTANDING_W'(AXI_MAX_READS));

  always_comb begin
    ar_push.id   = AXI_ID_W'(arb_index);
    ar_push.addr = burst_addr[arb_index];
    ar_push.len  = AXI_LEN_W'(burst_beats[arb_index] - 1'b1);
  end

  // Hold the address in a two-entry buffer so the arbiter never waits on ARREADY
  hnl_sync_fifo #(
      .DEPTH(2),
      .WIDTH(AR_W)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(ar_fifo_room),
      .i_data (ar_push),
      .o_valid(ar_fifo_held),
      .i_ready(o_arvalid && i_arready),
      .o_data (ar_head)
  );

  assign ar_full = !ar_fifo_room;
  assign ar_empty = !ar_fifo_held;

  assign o_arvalid = !ar_empty;
  assign o_arid = ar_head.id;
  assign o_araddr = ar_head.addr;
  assign o_arlen = ar_head.len;
  assign o_arsize = AXI_SIZE_32B;
  assign o_arburst = AXI_BURST_INCR;

  // SLVERR and DECERR both set the upper response bit
  assign unused_okay_bit = i_rresp[0];

  // Register every read beat, which always finds room in its client's buffer
  assign o_rready = i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_rvalid && o_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid && o_rready) begin
      r_id_r <= i_rid;
      r_data_r <= i_rdata;
      r_error_r <= i_rresp[1];
      r_last_r <= i_rlast;
    end
  end

  // Count bursts from issue to their last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(issue) - OUTSTANDING_W'(r_valid_r && r_last_r);
    end
  end

  assign o_idle = (&client_idle) && (outstanding_r == '0) && ar_empty && !r_valid_r;

  // Assertions
  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUTSTANDING_W'(AXI_MAX_READS))
  else $error("%m: %0d reads outstanding", outstanding_r);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> (outstanding_r != '0))
  else $error("%m: read beat with no read outstanding");

  a_beat_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> (r_id_r < AXI_ID_W'(NUM_RD_CLIENTS)))
  else $error("%m: read beat with unknown id %0d", r_id_r);

endmodule
