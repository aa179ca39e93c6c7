// DMA write engine proof harness

`ifdef HNL_FV_PAGE
`define HNL_FV_SPLIT
`endif
`ifdef HNL_FV_MATCH
`define HNL_FV_SPLIT
`endif
`ifdef HNL_FV_BOUNDS
`define HNL_FV_SPLIT
`endif

module hnl_fv_dma_wr
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
(
    input logic i_clk,

    // Clients, every field free
    input logic           [NUM_WR_ENGINE-1:0] i_req_valid,
    input hnl_dma_wreq_t  [NUM_WR_ENGINE-1:0] i_req,
    input logic           [NUM_WR_ENGINE-1:0] i_data_valid,
    input hnl_dma_wdata_t [NUM_WR_ENGINE-1:0] i_data,

    input logic                       i_bounds_wr_valid,
    input logic        [JOB_ID_W-1:0] i_bounds_wr_job,
    input hnl_wbuf_e                  i_bounds_wr_buf,
    input hnl_bounds_t                i_bounds_wr,

    // Memory
    input logic                i_awready,
    input logic                i_wready,
    input logic [AXI_ID_W-1:0] i_bid,
    input logic [         1:0] i_bresp,
    input logic                i_bvalid,

    // Picks a request to follow
    input logic i_pick
);

  localparam int COUNT_W = 6;
  localparam int END_W = AXI_ADDR_W + 1;
  localparam int IDS = 1 << AXI_ID_W;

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

  logic           req_valid  [NUM_WR_ENGINE];
  logic           req_ready  [NUM_WR_ENGINE];
  hnl_dma_wreq_t  req        [NUM_WR_ENGINE];
  logic           data_valid [NUM_WR_ENGINE];
  logic           data_ready [NUM_WR_ENGINE];
  hnl_dma_wdata_t data       [NUM_WR_ENGINE];
  logic           resp_valid [NUM_WR_ENGINE];
  hnl_dma_wresp_t resp       [NUM_WR_ENGINE];

  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  bready;
  logic                  idle;

  logic [NUM_WR_ENGINE-1:0] req_fire;
  logic [NUM_WR_ENGINE-1:0] answer;

  for (genvar c = 0; c < NUM_WR_ENGINE; c++) begin : g_view
    assign req_valid[c]  = i_req_valid[c];
    assign req[c]        = i_req[c];
    assign data_valid[c] = i_data_valid[c];
    assign data[c]       = i_data[c];
    assign req_fire[c]   = i_req_valid[c] && req_ready[c];
    assign answer[c]     = resp_valid[c];
  end

  hnl_dma_wr u_wr (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_enable(enable_r),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req(req),
      .i_data_valid(data_valid),
      .o_data_ready(data_ready),
      .i_data(data),
      .o_resp_valid(resp_valid),
      .o_resp(resp),
      .i_bounds_wr_valid(i_bounds_wr_valid),
      .i_bounds_wr_job(i_bounds_wr_job),
      .i_bounds_wr_buf(i_bounds_wr_buf),
      .i_bounds_wr(i_bounds_wr),
      .o_awid(awid),
      .o_awaddr(awaddr),
      .o_awlen(awlen),
      .o_awsize(awsize),
      .o_awburst(awburst),
      .o_awvalid(awvalid),
      .i_awready(i_awready),
      .o_wdata(wdata),
      .o_wstrb(wstrb),
      .o_wlast(wlast),
      .o_wvalid(wvalid),
      .i_wready(i_wready),
      .i_bid(i_bid),
      .i_bresp(i_bresp),
      .i_bvalid(i_bvalid),
      .o_bready(bready),
      .o_idle(idle)
  );

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  logic aw_fire;
  logic b_fire;
  logic [IDS-1:0][COUNT_W-1:0] bus_open_r;
  logic [COUNT_W-1:0] bus_total_r;
  logic [NUM_WR_ENGINE-1:0][COUNT_W-1:0] req_open_r;

  assign aw_fire = awvalid && i_awready;
  assign b_fire = i_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bus_open_r <= '0;
      bus_total_r <= '0;
      req_open_r <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        bus_open_r[id] <= bus_open_r[id] + COUNT_W'(aw_fire && awid == AXI_ID_W'(id))
            - COUNT_W'(b_fire && i_bid == AXI_ID_W'(id));
      end
      for (int c = 0; c < NUM_WR_ENGINE; c++) begin
        req_open_r[c] <= req_open_r[c] + COUNT_W'(req_fire[c]) - COUNT_W'(answer[c]);
      end
      bus_total_r <= bus_total_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
    end
  end

  // Memory answers only an ID with a burst open. The write data channel is
  // left free, so a response may come before the burst's data.
  a_env_write_issued :
  assume property (@(posedge i_clk) !rst_n || !i_bvalid || bus_open_r[i_bid] != '0);

  // Clients ask for at least one byte, inside the 40-bit address space
  a_env_request_legal :
  assume property (@(posedge i_clk) !rst_n || requests_legal());

  function automatic logic requests_legal();
    for (int c = 0; c < NUM_WR_ENGINE; c++) begin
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
  // Followed bounds entry and request: one client, picked while it has nothing open
  // ---------------------------------------------------------------------------

  logic [WR_CLIENT_W-1:0] client;
  logic [JOB_ID_W-1:0] job;
  hnl_wbuf_e buffer;
  logic [AXI_ID_W-1:0] client_id;

  // No reset and no initial value, so the solver picks them once
  always_ff @(posedge i_clk) begin
    client <= client;
    job <= job;
    buffer <= buffer;
  end

  assign client_id = AXI_ID_W'(WR_CLIENT_CPL) + AXI_ID_W'(client);

  logic shadow_valid_r;
  logic [AXI_ADDR_W-1:0] shadow_base_r;
  logic [31:0] shadow_bytes_r;
  logic bounds_hit;

  assign bounds_hit = i_bounds_wr_valid && i_bounds_wr_job == job && i_bounds_wr_buf == buffer;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      shadow_valid_r <= 1'b0;
      shadow_base_r <= '0;
      shadow_bytes_r <= '0;
    end else if (bounds_hit) begin
      shadow_valid_r <= 1'b1;
      shadow_base_r <= i_bounds_wr.base;
      shadow_bytes_r <= i_bounds_wr.bytes;
    end
  end

  logic pick;
  logic armed_r;
  logic inside_r;
  logic [AXI_ADDR_W-1:0] first_r;
  logic [BEATS_W-1:0] beats_r;
  logic [BEATS_W-1:0] seen_r;
  logic [COUNT_W-1:0] bursts_r;
  logic [COUNT_W-1:0] answered_r;
  logic error_r;
  logic follow;
  logic tracked_aw;
  logic tracked_b;
  logic [END_W-1:0] pick_end;
  logic [END_W-1:0] shadow_limit;
  logic [END_W-1:0] aw_end;
  logic [END_W-1:0] span_end;

  assign pick = i_pick && !armed_r && req_fire[client] && req_open_r[client] == '0
      && bus_open_r[client_id] == '0 && !bounds_hit
      && i_req[client].job_id == job && i_req[client].buffer == buffer;
  assign pick_end = {1'b0, i_req[client].addr} + {{(END_W - XFER_LEN_W) {1'b0}}, i_req[client].bytes};
  assign shadow_limit = {1'b0, shadow_base_r} + {{(END_W - 32) {1'b0}}, shadow_bytes_r};
  assign aw_end = {1'b0, awaddr} + (({{(END_W - AXI_LEN_W) {1'b0}}, awlen} + 1'b1) << BEAT_LSB);
  assign span_end = {1'b0, first_r} + ({{(END_W - BEATS_W) {1'b0}}, beats_r} << BEAT_LSB);

  // Where the bounds table is cut out, every burst of the ID after the pick counts
`ifdef HNL_FV_BOUNDS
  assign follow = inside_r;
`else
  assign follow = 1'b1;
`endif

  assign tracked_aw = armed_r && aw_fire && awid == client_id && follow && seen_r < beats_r;
  assign tracked_b = armed_r && b_fire && i_bid == client_id && answered_r < bursts_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      armed_r <= 1'b0;
      inside_r <= 1'b0;
      first_r <= '0;
      beats_r <= '0;
      seen_r <= '0;
      bursts_r <= '0;
      answered_r <= '0;
      error_r <= 1'b0;
    end else begin
      if (pick) begin
        armed_r <= 1'b1;
        inside_r <= shadow_valid_r && i_req[client].addr >= shadow_base_r
            && pick_end <= shadow_limit;
        first_r <= {i_req[client].addr[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}};
        beats_r <= BEATS_W'((pick_end - {1'b0, i_req[client].addr[AXI_ADDR_W-1:BEAT_LSB],
            {BEAT_LSB{1'b0}}} + END_W'(BEAT_BYTES - 1)) >> BEAT_LSB);
        seen_r <= '0;
        bursts_r <= '0;
        answered_r <= '0;
        error_r <= 1'b0;
      end else if (armed_r && answer[client]) begin
        armed_r <= 1'b0;
      end
      if (tracked_aw) begin
        seen_r <= seen_r + BEATS_W'(int'(awlen) + 1);
        bursts_r <= bursts_r + 1'b1;
      end
      if (tracked_b) begin
        answered_r <= answered_r + 1'b1;
        error_r <= error_r || i_bresp[1];
      end
    end
  end

  // The job manager never rewrites a bounds entry while a write names it
  a_env_bounds_held :
  assume property (@(posedge i_clk) !rst_n || !(armed_r && bounds_hit));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef HNL_FV_PAGE
  // Every burst is beat aligned, at most 16 beats long and inside one 4 KB page
  p_aw_page :
  assert property (@(posedge i_clk) !rst_n || !awvalid
      || (awaddr[BEAT_LSB-1:0] == '0 && int'(awlen) < AXI_MAX_BEATS
          && int'(awaddr[11:0]) + (int'(awlen) + 1) * BEAT_BYTES <= PAGE_BYTES));
`endif

`ifdef HNL_FV_LIMIT
  // At most 8 writes between the address and the response
  p_write_limit :
  assert property (@(posedge i_clk) !rst_n || int'(bus_total_r) <= AXI_MAX_WRITES);
`endif

`ifdef HNL_FV_MATCH
  // A client is answered only for a request it made
  p_write_answer_open :
  assert property (@(posedge i_clk) !rst_n || (answer & ~open_clients()) == '0);

  // A followed write that is not refused is answered after all its bursts, with their errors
  p_write_answer_after_bursts :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && answer[client])
      || resp[client].out_of_bounds || (seen_r == beats_r && answered_r == bursts_r));
  p_write_answer_error :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && answer[client])
      || resp[client].out_of_bounds || resp[client].error == error_r);
`endif

`ifdef HNL_FV_BOUNDS
  // A followed write is refused exactly when it leaves its buffer, its bursts stay
  // inside its own beats, and a refused one gets no burst
  p_write_refused_outside :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && answer[client])
      || resp[client].out_of_bounds == !inside_r);
  p_write_burst_inside :
  assert property (@(posedge i_clk) !rst_n || !tracked_aw
      || ({1'b0, awaddr} >= {1'b0, first_r} && aw_end <= span_end));
  p_write_no_burst_refused :
  assert property (@(posedge i_clk) !rst_n
      || !(armed_r && !inside_r && aw_fire && awid == client_id && req_open_r[client] == 1));
`endif

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  localparam int AW_DEPTH = 2;
  localparam int AW_PTR_W = $clog2(AW_DEPTH);

  // View the address buffer as a list, oldest first
  hnl_axi_addr_t [AW_DEPTH-1:0] aw_list;
  logic [AW_DEPTH-1:0] aw_held;

  for (genvar k = 0; k < AW_DEPTH; k++) begin : g_aw_list
    assign aw_list[k] = u_wr.u_aw_fifo.entries_r[u_wr.u_aw_fifo.rd_ptr_r + AW_PTR_W'(k)];
    assign aw_held[k] = k < int'(u_wr.u_aw_fifo.count_r);
  end

  // The address buffer's write pointer is its read pointer plus its count
  a_inv_aw_fifo :
  assert property (@(posedge i_clk) !rst_n || (int'(u_wr.u_aw_fifo.count_r) <= AW_DEPTH
      && u_wr.u_aw_fifo.wr_ptr_r == AW_PTR_W'(u_wr.u_aw_fifo.rd_ptr_r + u_wr.u_aw_fifo.count_r)));

`ifdef HNL_FV_SPLIT
  localparam int SPLIT_PTR_W = $clog2(WR_META_DEPTH);

  for (genvar c = 0; c < NUM_WR_ENGINE; c++) begin : g_split_client
    hnl_wr_split_t [WR_META_DEPTH-1:0] split_list;
    logic [WR_META_DEPTH-1:0] split_held;
    int stages;

    // View the checked requests as a list, oldest first
    for (genvar k = 0; k < WR_META_DEPTH; k++) begin : g_split_list
      assign split_list[k] = u_wr.g_client[c].u_client.u_split_meta_fifo.entries_r[
          u_wr.g_client[c].u_client.u_split_meta_fifo.rd_ptr_r + SPLIT_PTR_W'(k)];
      assign split_held[k] = k < int'(u_wr.g_client[c].u_client.u_split_meta_fifo.count_r);
    end

    a_inv_split_fifo :
    assert property (@(posedge i_clk) !rst_n
        || (int'(u_wr.g_client[c].u_client.u_split_meta_fifo.count_r) <= WR_META_DEPTH
            && u_wr.g_client[c].u_client.u_split_meta_fifo.wr_ptr_r
               == SPLIT_PTR_W'(u_wr.g_client[c].u_client.u_split_meta_fifo.rd_ptr_r
                               + u_wr.g_client[c].u_client.u_split_meta_fifo.count_r)));

    // Bounds checks of this client in the checker's pipeline
    assign stages = int'(u_wr.u_bounds.c1_valid_r && u_wr.u_bounds.c1_client_r == 2'(c))
        + int'(u_wr.u_bounds.c2_valid_r && u_wr.u_bounds.c2_client_r == 2'(c))
        + int'(u_wr.u_bounds.c3_valid_r && u_wr.u_bounds.c3_client_r == 2'(c))
        + int'(u_wr.u_bounds.c4_valid_r && u_wr.u_bounds.c4_client_r == 2'(c))
        + int'(u_wr.u_bounds.result_valid_r && u_wr.u_bounds.result_client_r == 2'(c));

    // A request under check is held, and is the only check of its client in the pipeline
    a_inv_check :
    assert property (@(posedge i_clk) !rst_n
        || (stages == int'(u_wr.g_client[c].u_client.req_checking_r)
            && (!u_wr.g_client[c].u_client.req_checking_r || u_wr.g_client[c].u_client.req_valid_r)));

    // A held request has beats, as has every checked request, and its unsent bursts start on a beat
    a_inv_request_beats :
    assert property (@(posedge i_clk) !rst_n || !u_wr.g_client[c].u_client.req_valid_r
        || u_wr.g_client[c].u_client.req_bus_beats_r != '0);

    for (genvar k = 0; k < WR_META_DEPTH; k++) begin : g_split_check
      a_inv_split_entry :
      assert property (@(posedge i_clk) !rst_n || !split_held[k]
          || (split_list[k].addr[BEAT_LSB-1:0] == '0 && split_list[k].beats != '0));
    end

    a_inv_split_aligned :
    assert property (@(posedge i_clk) !rst_n || !u_wr.g_client[c].u_client.split_valid_r
        || (u_wr.g_client[c].u_client.split_addr_r[BEAT_LSB-1:0] == '0
            && u_wr.g_client[c].u_client.split_left_r != '0));
  end
`endif

`ifdef HNL_FV_PAGE
  for (genvar k = 0; k < AW_DEPTH; k++) begin : g_page_aw
    a_inv_aw_entry :
    assert property (@(posedge i_clk) !rst_n || !aw_held[k]
        || (aw_list[k].addr[BEAT_LSB-1:0] == '0 && int'(aw_list[k].len) < AXI_MAX_BEATS
            && int'(aw_list[k].addr[11:0]) + (int'(aw_list[k].len) + 1) * BEAT_BYTES
               <= PAGE_BYTES));
  end
`endif

`ifdef HNL_FV_LIMIT
  // The engine counts the bus writes, the addresses not yet sent and a registered response
  a_inv_outstanding :
  assert property (@(posedge i_clk) !rst_n || int'(u_wr.outstanding_r) == int'(bus_total_r)
      + int'(u_wr.u_aw_fifo.count_r) + int'(u_wr.b_valid_r));
  a_inv_outstanding_range :
  assert property (@(posedge i_clk) !rst_n || int'(u_wr.outstanding_r) <= AXI_MAX_WRITES);
  a_inv_bus_total :
  assert property (@(posedge i_clk) !rst_n || int'(bus_total_r) == bus_sum());

  function automatic int bus_sum();
    int sum;
    sum = 0;
    for (int id = 0; id < IDS; id++) begin
      sum += int'(bus_open_r[id]);
    end
    return sum;
  endfunction
`endif

  function automatic logic [NUM_WR_ENGINE-1:0] open_clients();
    for (int c = 0; c < NUM_WR_ENGINE; c++) begin
      open_clients[c] = req_open_r[c] != '0;
    end
  endfunction

endmodule
