// DMA read engine proof harness

module hnl_fv_dma_rd
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
(
    input logic i_clk,

    // Clients, every field free
    input logic         [NUM_RD_CLIENTS-1:0] i_req_valid,
    input hnl_dma_req_t [NUM_RD_CLIENTS-1:0] i_req,
    input logic         [NUM_RD_CLIENTS-1:0] i_data_ready,

    // Memory
    input logic                  i_arready,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,
    input logic                  i_rvalid,

    // Picks a request to follow
    input logic i_pick
);

  localparam int COUNT_W = 6;
  localparam int END_W = AXI_ADDR_W + 1;

  logic rst_n;
  logic started_r = 1'b0;
  logic enable_r;

  // Reset in the first cycle only, and enable a cycle later as the DMA top does
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= 1'b1;
    end
  end

  logic           req_valid  [NUM_RD_CLIENTS];
  logic           req_ready  [NUM_RD_CLIENTS];
  hnl_dma_req_t   req        [NUM_RD_CLIENTS];
  logic           data_valid [NUM_RD_CLIENTS];
  logic           data_ready [NUM_RD_CLIENTS];
  hnl_dma_rdata_t data       [NUM_RD_CLIENTS];

  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arvalid;
  logic                  rready;
  logic                  idle;

  logic [NUM_RD_CLIENTS-1:0] req_fire;
  logic [NUM_RD_CLIENTS-1:0] last_fire;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_view
    assign req_valid[c]  = i_req_valid[c];
    assign req[c]        = i_req[c];
    assign data_ready[c] = i_data_ready[c];
    assign req_fire[c]   = i_req_valid[c] && req_ready[c];
    assign last_fire[c]  = data_valid[c] && i_data_ready[c] && data[c].last;
  end

  hnl_dma_rd u_rd (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_enable(enable_r),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req(req),
      .o_data_valid(data_valid),
      .i_data_ready(data_ready),
      .o_data(data),
      .o_arid(arid),
      .o_araddr(araddr),
      .o_arlen(arlen),
      .o_arsize(arsize),
      .o_arburst(arburst),
      .o_arvalid(arvalid),
      .i_arready(i_arready),
      .i_rid(i_rid),
      .i_rdata(i_rdata),
      .i_rresp(i_rresp),
      .i_rlast(i_rlast),
      .i_rvalid(i_rvalid),
      .o_rready(rready),
      .o_idle(idle)
  );

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  logic ar_fire;
  logic r_end;
  logic [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] bus_open_r;
  logic [COUNT_W-1:0] bus_total_r;
  logic [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] req_open_r;

  assign ar_fire = arvalid && i_arready;
  assign r_end = i_rvalid && rready && i_rlast;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bus_open_r <= '0;
      bus_total_r <= '0;
      req_open_r <= '0;
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        bus_open_r[c] <= bus_open_r[c] + COUNT_W'(ar_fire && arid == AXI_ID_W'(c))
            - COUNT_W'(r_end && i_rid == AXI_ID_W'(c));
        req_open_r[c] <= req_open_r[c] + COUNT_W'(req_fire[c]) - COUNT_W'(last_fire[c]);
      end
      bus_total_r <= bus_total_r + COUNT_W'(ar_fire) - COUNT_W'(r_end);
    end
  end

  // Memory sends read data only on an ID with a burst open
  a_env_read_issued :
  assume property (@(posedge i_clk) !rst_n || !i_rvalid
      || (int'(i_rid) < NUM_RD_CLIENTS && bus_open_r[i_rid[RD_CLIENT_W-1:0]] != '0));

  // Clients ask for at least one byte, inside the 40-bit address space
  a_env_request_legal :
  assume property (@(posedge i_clk) !rst_n || requests_legal());

  function automatic logic requests_legal();
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      logic [END_W-1:0] last_end;
      last_end = {1'b0, i_req[c].addr} + {{(END_W - XFER_LEN_W) {1'b0}}, i_req[c].bytes};
      if (i_req_valid[c] && (i_req[c].bytes == '0
          || (last_end[AXI_ADDR_W] && last_end[AXI_ADDR_W-1:0] != '0))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Followed request: one client, picked while it has nothing open
  // ---------------------------------------------------------------------------

  logic [RD_CLIENT_W-1:0] client;
  logic pick;
  logic armed_r;
  logic [AXI_ADDR_W-1:0] first_r;
  logic [BEATS_W-1:0] beats_r;
  logic [BEATS_W-1:0] seen_r;
  logic [COUNT_W-1:0] bursts_r;
  logic [COUNT_W-1:0] ended_r;
  logic tracked_ar;
  logic [END_W-1:0] pick_end;
  logic [END_W-1:0] ar_end;
  logic [END_W-1:0] span_end;

  // No reset and no initial value, so the solver picks the client once
  always_ff @(posedge i_clk) client <= client;

  assign pick = i_pick && !armed_r && req_fire[client] && req_open_r[client] == '0
      && bus_open_r[client] == '0;
  assign pick_end = {1'b0, i_req[client].addr} + {{(END_W - XFER_LEN_W) {1'b0}}, i_req[client].bytes};
  assign tracked_ar = armed_r && ar_fire && arid == AXI_ID_W'(client) && seen_r < beats_r;
  assign ar_end = {1'b0, araddr} + (({{(END_W - AXI_LEN_W) {1'b0}}, arlen} + 1'b1) << BEAT_LSB);
  assign span_end = {1'b0, first_r} + ({{(END_W - BEATS_W) {1'b0}}, beats_r} << BEAT_LSB);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      armed_r <= 1'b0;
      first_r <= '0;
      beats_r <= '0;
      seen_r <= '0;
      bursts_r <= '0;
      ended_r <= '0;
    end else begin
      if (pick) begin
        armed_r <= 1'b1;
        first_r <= {i_req[client].addr[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}};
        beats_r <= BEATS_W'((pick_end - {1'b0, i_req[client].addr[AXI_ADDR_W-1:BEAT_LSB],
            {BEAT_LSB{1'b0}}} + END_W'(BEAT_BYTES - 1)) >> BEAT_LSB);
        seen_r <= '0;
        bursts_r <= '0;
        ended_r <= '0;
      end else if (armed_r && last_fire[client]) begin
        armed_r <= 1'b0;
      end
      if (tracked_ar) begin
        seen_r <= seen_r + BEATS_W'(int'(arlen) + 1);
        bursts_r <= bursts_r + 1'b1;
      end
      if (armed_r && r_end && i_rid == AXI_ID_W'(client)) begin
        ended_r <= ended_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef HNL_FV_PAGE
  // Every burst is beat aligned, at most 16 beats long and inside one 4 KB page
  p_ar_page :
  assert property (@(posedge i_clk) !rst_n || !arvalid
      || (araddr[BEAT_LSB-1:0] == '0 && int'(arlen) < AXI_MAX_BEATS
          && int'(araddr[11:0]) + (int'(arlen) + 1) * BEAT_BYTES <= PAGE_BYTES));
`endif

`ifdef HNL_FV_LIMIT
  // At most 16 reads between the address and the last beat
  p_read_limit :
  assert property (@(posedge i_clk) !rst_n || int'(bus_total_r) <= AXI_MAX_READS);
`endif

`ifdef HNL_FV_MATCH
  // A client gets a last beat only for a request it made
  p_read_answer_open :
  assert property (@(posedge i_clk) !rst_n || (last_fire & ~open_clients()) == '0);

  // A followed read's bursts stay inside its beats, and its last beat waits for them
  p_read_burst_inside :
  assert property (@(posedge i_clk) !rst_n || !tracked_ar
      || ({1'b0, araddr} >= {1'b0, first_r} && ar_end <= span_end));
  p_read_last_after_bursts :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && last_fire[client])
      || (seen_r == beats_r && ended_r >= bursts_r));
`endif

  function automatic logic [NUM_RD_CLIENTS-1:0] open_clients();
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      open_clients[c] = req_open_r[c] != '0;
    end
  endfunction

endmodule
