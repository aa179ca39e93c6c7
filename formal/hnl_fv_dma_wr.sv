// DMA write engine proof harness

`ifdef HNL_FV_PAGE
`define HNL_FV_SPLIT
`endif
`ifdef HNL_FV_BOUNDS
`define HNL_FV_SPLIT
`endif
`ifdef HNL_FV_MATCH
`define HNL_FV_ROOM
`endif

module hnl_fv_dma_wr
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
  import hnl_fv_dma_pkg::*;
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
  logic enable;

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
`ifdef HNL_FV_ROOM_STEER
    // Narrow the search for the overflow to the first client, short requests
    // in the first page and data of zeros, so that the bounded run reaches
    // the trace's depth sooner
`ifdef HNL_FV_ROOM_DIRECT
    // Every request is two beats across a burst block boundary, so two bursts
    assign req_valid[c] = c == 0;
    assign req[c] = '{
            addr: AXI_ADDR_W'({i_req[c].addr[11:8], 3'b111, 5'b0}),
            bytes: XFER_LEN_W'(2 * BEAT_BYTES),
            job_id: '0,
            buffer: hnl_wbuf_e'(0)
        };
    assign data_valid[c] = c == 0;
`else
    assign req_valid[c] = c == 0 && i_req_valid[c];
    assign req[c] = '{
            addr: AXI_ADDR_W'(i_req[c].addr[11:0]),
            bytes: XFER_LEN_W'(i_req[c].bytes[6:0]),
            job_id: '0,
            buffer: hnl_wbuf_e'(0)
        };
    assign data_valid[c] = c == 0 && i_data_valid[c];
`endif
    assign data[c] = '{data: '0, last: i_data[c].last};
`else
    assign req_valid[c]  = i_req_valid[c];
    assign req[c]        = i_req[c];
    assign data_valid[c] = i_data_valid[c];
    assign data[c]       = i_data[c];
`endif
    assign req_fire[c]   = req_valid[c] && req_ready[c];
    assign answer[c]     = resp_valid[c];
  end

  hnl_dma_wr u_wr (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_enable(enable),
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
  logic [IDS-1:0][COUNT_W-1:0] bus_open;
  logic [COUNT_W-1:0] bus_total;
  int bus_sum;
  logic [NUM_WR_ENGINE-1:0][COUNT_W-1:0] req_open;

  assign aw_fire = awvalid && i_awready;
  assign b_fire = i_bvalid && bready;

  // Memory answers only an ID with a burst open. The write data channel is
  // left free, so a response may come before the burst's data.
  a_env_write_issued :
  assume property (@(posedge i_clk) !rst_n || !i_bvalid || bus_open[i_bid] != '0);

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
  logic disarm;
  logic armed_r;
  logic inside_r;
  logic checked_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [XFER_LEN_W-1:0] bytes_r;
  logic [BEATS_W-1:0] granted_r;
  logic [AXI_ADDR_W-1:0] span_first;
  logic [BEATS_W-1:0] span_beats;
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

  // Reset, legal requests and the followed request's beats
  hnl_fv_dma_track #(
      .CLIENTS(NUM_WR_ENGINE),
      .IDS    (IDS),
      .COUNT_W(COUNT_W),
      .REQ_T  (hnl_dma_wreq_t)
  ) u_track (
      .i_clk(i_clk),
      .o_rst_n(rst_n),
      .o_enable(enable),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .i_req_fire(req_fire),
      .i_req_done(answer),
      .o_req_open(req_open),
      .i_pick(pick),
      .i_pick_client(client),
      .o_pick_end(pick_end),
      .o_span_first(span_first),
      .o_span_beats(span_beats),
      .o_span_end(span_end),
      .i_burst_fire(aw_fire),
      .i_burst_id(awid),
      .i_burst_addr(awaddr),
      .i_burst_len(awlen),
      .o_burst_end(aw_end),
      .i_end_fire(b_fire),
      .i_end_id(i_bid),
      .o_bus_open(bus_open),
      .o_bus_total(bus_total),
      .o_bus_sum(bus_sum)
  );

  assign pick = i_pick && !armed_r && req_fire[client] && req_open[client] == '0
      && bus_open[client_id] == '0 && !bounds_hit && u_wr.client_idle[client]
      && i_req[client].job_id == job && i_req[client].buffer == buffer;
  assign shadow_limit = {1'b0, shadow_base_r} + {{(END_W - 32) {1'b0}}, shadow_bytes_r};

  // Where the bounds table is cut out, every burst of the ID after the pick counts
`ifdef HNL_FV_BOUNDS
  assign follow = inside_r;
`else
  assign follow = 1'b1;
`endif

`ifndef HNL_FV_STROBE
  assign disarm = answer[client];
`endif

  assign tracked_aw = armed_r && aw_fire && awid == client_id && follow && seen_r < span_beats;
  assign tracked_b = armed_r && b_fire && i_bid == client_id && answered_r < bursts_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      armed_r <= 1'b0;
      inside_r <= 1'b0;
      checked_r <= 1'b0;
      addr_r <= '0;
      bytes_r <= '0;
      granted_r <= '0;
      seen_r <= '0;
      bursts_r <= '0;
      answered_r <= '0;
      error_r <= 1'b0;
    end else begin
      if (pick) begin
        armed_r <= 1'b1;
        inside_r <= shadow_valid_r && i_req[client].addr >= shadow_base_r
            && pick_end <= shadow_limit;
        checked_r <= 1'b0;
        addr_r <= i_req[client].addr;
        bytes_r <= i_req[client].bytes;
        granted_r <= '0;
        seen_r <= '0;
        bursts_r <= '0;
        answered_r <= '0;
        error_r <= 1'b0;
      end else if (armed_r && disarm) begin
        armed_r <= 1'b0;
      end
      if (armed_r && u_wr.result_valid[client]) begin
        checked_r <= 1'b1;
      end
      if (armed_r && inside_r && u_wr.burst_grant[client] && granted_r < span_beats) begin
        granted_r <= granted_r + BEATS_W'(u_wr.burst_beats[client]);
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
  assert property (@(posedge i_clk) !rst_n || !awvalid || burst_in_page(awaddr, awlen));
`endif

`ifdef HNL_FV_LIMIT
  // At most 8 writes between the address and the response
  p_write_limit :
  assert property (@(posedge i_clk) !rst_n || int'(bus_total) <= AXI_MAX_WRITES);
`endif

`ifdef HNL_FV_MATCH
  // A client is answered only for a request it made
  p_write_answer_open :
  assert property (@(posedge i_clk) !rst_n || (answer & ~open_clients()) == '0);

  // A followed write that is not refused is answered after all its bursts, with their errors
  p_write_answer_after_bursts :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && answer[client])
      || resp[client].out_of_bounds || (seen_r == span_beats && answered_r == bursts_r));
  p_write_answer_error :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && answer[client])
      || resp[client].out_of_bounds || resp[client].error == error_r);
`endif

`ifdef HNL_FV_ROOM
  localparam int ROOM_PTR_W = $clog2(WR_RESP_DEPTH);

  // A bus response never meets a full response queue, where it would be lost
  for (genvar c = 0; c < NUM_WR_ENGINE; c++) begin : g_room
    logic here;
    int expected;
    int waiting;
    hnl_wr_pending_t [WR_RESP_DEPTH-1:0] pending_list;

    assign here = client == WR_CLIENT_W'(c);

    for (genvar k = 0; k < WR_RESP_DEPTH; k++) begin : g_pending_list
      assign pending_list[k] = u_wr.g_client[c].u_client.u_pending_fifo.entries_r[
          u_wr.g_client[c].u_client.u_pending_fifo.rd_ptr_r + ROOM_PTR_W'(k)];
    end

    p_write_response_room :
    assert property (@(posedge i_clk) !rst_n || !here
        || !(u_wr.b_valid[c] && !u_wr.g_client[c].u_client.b_fifo_room));

    // Count the expected responses of bursts, and the bursts on their way to a response
    always_comb begin
      expected = 0;
      for (int k = 0; k < WR_RESP_DEPTH; k++) begin
        if (k < int'(u_wr.g_client[c].u_client.u_pending_fifo.count_r) && !pending_list[k].oob) begin
          expected++;
        end
      end
    end

    assign waiting = aw_beats_count(client_id) + int'(bus_open[client_id])
        + int'(u_wr.b_valid_r && u_wr.b_id_r == client_id)
        + int'(u_wr.g_client[c].u_client.u_b_fifo.count_r);

    // Every burst has its expected response queued until both leave together
    a_inv_room_queues :
    assert property (@(posedge i_clk) !rst_n || !here
        || (int'(u_wr.g_client[c].u_client.u_pending_fifo.count_r) <= WR_RESP_DEPTH
            && u_wr.g_client[c].u_client.u_pending_fifo.wr_ptr_r
               == ROOM_PTR_W'(u_wr.g_client[c].u_client.u_pending_fifo.rd_ptr_r
                              + u_wr.g_client[c].u_client.u_pending_fifo.count_r)
            && waiting == expected));
  end
`endif

`ifdef HNL_FV_ROOM_STEER
  a_env_steer_short :
  assume property (@(posedge i_clk) !rst_n || !req_valid[0] || int'(req[0].bytes) <= 2 * BEAT_BYTES);
  a_env_steer_quiet :
  assume property (@(posedge i_clk) !rst_n || !i_pick);
`ifdef HNL_FV_ROOM_DIRECT
  logic [4:0] results_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      results_r <= '0;
    end else if (u_wr.result_valid[0] && results_r != '1) begin
      results_r <= results_r + 1'b1;
    end
  end

  // One accepted request, seven refused ones and then accepted ones, with
  // every response held back until thirteen requests have their verdicts
  a_env_steer_ready :
  assume property (@(posedge i_clk) !rst_n || (i_awready && i_wready));
  a_env_steer_verdicts :
  assume property (@(posedge i_clk) !rst_n || !u_wr.result_valid[0]
      || u_wr.result_oob[0] == (results_r >= 1 && results_r <= 7));
  a_env_steer_responses :
  assume property (@(posedge i_clk) !rst_n || !i_bvalid || results_r >= 13);
`endif
`endif

`ifdef HNL_FV_MATCH_COVER
  // Answers of a followed write, to see that the match proof's depth reaches them
  c_answer_bursts :
  cover property (@(posedge i_clk) rst_n && armed_r && answer[client]
      && !resp[client].out_of_bounds && bursts_r >= 2);
  c_answer_error :
  cover property (@(posedge i_clk) rst_n && armed_r && answer[client]
      && !resp[client].out_of_bounds && resp[client].error);
  c_answer_refused :
  cover property (@(posedge i_clk) rst_n && armed_r && answer[client] && resp[client].out_of_bounds);
`endif

`ifdef HNL_FV_BOUNDS
  // A followed write is refused exactly when it leaves its buffer, its bursts stay
  // inside its own beats, and a refused one gets no burst
  p_write_refused_outside :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && answer[client])
      || resp[client].out_of_bounds == !inside_r);
  p_write_burst_inside :
  assert property (@(posedge i_clk) !rst_n || !tracked_aw
      || ({1'b0, awaddr} >= {1'b0, span_first} && aw_end <= span_end));
  p_write_no_burst_refused :
  assert property (@(posedge i_clk) !rst_n
      || !(armed_r && !inside_r && aw_fire && awid == client_id && req_open[client] == 1));
`endif

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  localparam int AW_DEPTH = ADDR_DEPTH;
  localparam int AW_PTR_W = $clog2(AW_DEPTH);

  // View the address buffer as a list, oldest first
  addr_list_t aw_list;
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

    // The next burst's size is registered with the split
    a_inv_split_size :
    assert property (@(posedge i_clk) !rst_n || !u_wr.g_client[c].u_client.split_valid_r
        || int'(u_wr.g_client[c].u_client.burst_beats_r)
           == least(int'(u_wr.g_client[c].u_client.split_left_r),
                    int'(u_wr.g_client[c].u_client.to_block)));
  end
`endif

`ifdef HNL_FV_PAGE
  for (genvar k = 0; k < AW_DEPTH; k++) begin : g_page_aw
    a_inv_aw_entry :
    assert property (@(posedge i_clk) !rst_n || !aw_held[k]
        || burst_in_page(aw_list[k].addr, aw_list[k].len));
  end
`endif

`ifdef HNL_FV_LIMIT
  // The engine counts the bus writes, the addresses not yet sent and a registered response
  a_inv_outstanding :
  assert property (@(posedge i_clk) !rst_n || int'(u_wr.outstanding_r) == int'(bus_total)
      + int'(u_wr.u_aw_fifo.count_r) + int'(u_wr.b_valid_r));
  a_inv_outstanding_range :
  assert property (@(posedge i_clk) !rst_n || int'(u_wr.outstanding_r) <= AXI_MAX_WRITES);
  a_inv_bus_total :
  assert property (@(posedge i_clk) !rst_n || int'(bus_total) == bus_sum);
`endif

`ifdef HNL_FV_BOUNDS
  localparam int PENDING_PTR_W = $clog2(WR_RESP_DEPTH);
  localparam int LOW_W = 20;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [END_W-1:0] limit;
  } entry_t;

  logic [BOUNDS_IDX_W-1:0] index;
  logic write_first;
  logic write_second;
  entry_t shadow_entry;
  entry_t table_word;
  logic [END_W-1:0] request_end;
  logic [END_W-1:0] follow_ahead;

  assign index = {job, buffer};
  assign write_first = u_wr.u_bounds.w1_valid_r && u_wr.u_bounds.w1_index_r == index;
  assign write_second = u_wr.u_bounds.w2_valid_r && u_wr.u_bounds.w2_index_r == index;
  assign shadow_entry = '{base: shadow_base_r, limit: shadow_limit};
  assign table_word = u_wr.u_bounds.u_table.g_registers.memory_r[index];
  assign request_end = {1'b0, addr_r} + END_W'(bytes_r);

  // The followed entry holds what was last written to it, or is still on its way into the table
  a_inv_table_unwritten :
  assert property (@(posedge i_clk) !rst_n || shadow_valid_r
      || (!u_wr.u_bounds.entry_valid_r[index] && !write_first && !write_second));
  a_inv_table_first :
  assert property (@(posedge i_clk) !rst_n || !(shadow_valid_r && write_first)
      || (u_wr.u_bounds.w1_bounds_r.base == shadow_base_r
          && u_wr.u_bounds.w1_bounds_r.bytes == shadow_bytes_r));
  a_inv_table_second :
  assert property (@(posedge i_clk) !rst_n || !(shadow_valid_r && write_second && !write_first)
      || (u_wr.u_bounds.w2_base_r == shadow_base_r
          && u_wr.u_bounds.w2_bytes_high_r == shadow_bytes_r[31:LOW_W]
          && u_wr.u_bounds.w2_limit_low_r
             == (LOW_W + 1)'(shadow_base_r[LOW_W-1:0]) + (LOW_W + 1)'(shadow_bytes_r[LOW_W-1:0])));
  a_inv_table_word :
  assert property (@(posedge i_clk) !rst_n || !(shadow_valid_r && !write_first && !write_second)
      || (u_wr.u_bounds.entry_valid_r[index] && table_word == shadow_entry));

  // The followed request's own figures, and the verdict it must get
  a_inv_follow_request :
  assert property (@(posedge i_clk) !rst_n || !armed_r
      || (bytes_r != '0 && (!request_end[AXI_ADDR_W] || request_end[AXI_ADDR_W-1:0] == '0)
          && span_first == {addr_r[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}}
          && span_end == ((request_end + END_W'(BEAT_BYTES - 1)) & ~END_W'(BEAT_BYTES - 1))
          && inside_r == (shadow_valid_r && addr_r >= shadow_base_r && request_end <= shadow_limit)
          && granted_r <= span_beats && seen_r <= granted_r
          && (checked_r || granted_r == '0) && (inside_r || (granted_r == '0 && seen_r == '0))));

  for (genvar c = 0; c < NUM_WR_ENGINE; c++) begin : g_bounds_client
    logic here;
    logic follow_here;
    hnl_wr_pending_t [WR_RESP_DEPTH-1:0] pending_list;
    logic [WR_RESP_DEPTH-1:0] pending_held;
    int pending_count;
    int aw_count;

    assign here = client == WR_CLIENT_W'(c);
    assign follow_here = armed_r && here;
    assign pending_count = int'(u_wr.g_client[c].u_client.u_pending_fifo.count_r);

    // View the expected responses as a list, oldest first
    for (genvar k = 0; k < WR_RESP_DEPTH; k++) begin : g_pending_list
      assign pending_list[k] = u_wr.g_client[c].u_client.u_pending_fifo.entries_r[
          u_wr.g_client[c].u_client.u_pending_fifo.rd_ptr_r + PENDING_PTR_W'(k)];
      assign pending_held[k] = k < pending_count;
    end

    a_inv_pending_fifo :
    assert property (@(posedge i_clk) !rst_n || !here
        || (pending_count <= WR_RESP_DEPTH
            && u_wr.g_client[c].u_client.u_pending_fifo.wr_ptr_r
               == PENDING_PTR_W'(u_wr.g_client[c].u_client.u_pending_fifo.rd_ptr_r
                                 + u_wr.g_client[c].u_client.u_pending_fifo.count_r)));

    // Every burst of the client on its way to a response still has its
    // expected response queued. A response queue that overflows only makes
    // the left side smaller, so this holds with one.
    a_inv_bursts_expected :
    assert property (@(posedge i_clk) !rst_n || !here
        || aw_beats_count(client_id) + int'(bus_open[client_id])
           + int'(u_wr.b_valid_r && u_wr.b_id_r == client_id)
           + int'(u_wr.g_client[c].u_client.u_b_fifo.count_r)
           <= nonoob_count(pending_list, pending_held));

    // Until its verdict, the followed request is its client's only one, held for the check
    a_inv_follow_held :
    assert property (@(posedge i_clk) !rst_n || !follow_here || checked_r
        || (u_wr.g_client[c].u_client.req_valid_r
            && u_wr.g_client[c].u_client.req_r.addr == addr_r
            && u_wr.g_client[c].u_client.req_r.bytes == bytes_r
            && u_wr.g_client[c].u_client.req_r.job_id == job
            && u_wr.g_client[c].u_client.req_r.buffer == buffer
            && u_wr.g_client[c].u_client.req_bus_beats_r == span_beats
            && int'(u_wr.g_client[c].u_client.u_split_meta_fifo.count_r) == 0 && !u_wr.g_client[c].u_client.split_valid_r
            && pending_count == 0 && !u_wr.g_client[c].u_client.resp_valid_r));

    // Its check in the checker's pipeline, stage by stage
    a_inv_follow_stage1 :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && !checked_r && u_wr.u_bounds.c1_valid_r
        && u_wr.u_bounds.c1_client_r == 2'(c))
        || (u_wr.u_bounds.c1_addr_r == addr_r && u_wr.u_bounds.c1_bytes_r == bytes_r
            && u_wr.u_bounds.c1_index_r == index && !u_wr.u_bounds.c1_empty_r
            && !write_first && !write_second
            && (!shadow_valid_r || u_wr.u_bounds.u_table.g_registers.rd_data_r == shadow_entry)));
    a_inv_follow_stage2 :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && !checked_r && u_wr.u_bounds.c2_valid_r
        && u_wr.u_bounds.c2_client_r == 2'(c))
        || (u_wr.u_bounds.c2_addr_r == addr_r
            && u_wr.u_bounds.c2_bytes_high_r == bytes_r[XFER_LEN_W-1:LOW_W]
            && u_wr.u_bounds.c2_end_low_r
               == (LOW_W + 1)'(addr_r[LOW_W-1:0]) + (LOW_W + 1)'(bytes_r[LOW_W-1:0])
            && u_wr.u_bounds.c2_refuse_r == !shadow_valid_r
            && (!shadow_valid_r || u_wr.u_bounds.c2_entry_r == shadow_entry)));
    a_inv_follow_stage3 :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && !checked_r && u_wr.u_bounds.c3_valid_r
        && u_wr.u_bounds.c3_client_r == 2'(c))
        || (u_wr.u_bounds.c3_end_r == request_end
            && u_wr.u_bounds.c3_refuse_r == !shadow_valid_r
            && (!shadow_valid_r || (u_wr.u_bounds.c3_limit_r == shadow_limit
                && u_wr.u_bounds.c3_below_base_r == (addr_r < shadow_base_r)))));
    a_inv_follow_stage4 :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && !checked_r && u_wr.u_bounds.c4_valid_r
        && u_wr.u_bounds.c4_client_r == 2'(c))
        || u_wr.u_bounds.c4_outside_r == !inside_r);
    a_inv_follow_result :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && !checked_r && u_wr.u_bounds.result_valid_r
        && u_wr.u_bounds.result_client_r == 2'(c))
        || u_wr.u_bounds.result_oob_r == !inside_r);

    // After its verdict it is the oldest checked request until all of its
    // bursts are granted, or until it is retired when refused
    a_inv_follow_split :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && checked_r
        && (inside_r ? granted_r < span_beats
                     : pending_count == 0 && !u_wr.g_client[c].u_client.resp_valid_r))
        || (u_wr.g_client[c].u_client.split_valid_r
            ? (u_wr.g_client[c].u_client.split_oob_r == !inside_r
               && int'(u_wr.g_client[c].u_client.split_left_r) == int'(span_beats) - int'(granted_r)
               && {1'b0, u_wr.g_client[c].u_client.split_addr_r}
                  == {1'b0, span_first} + END_W'({granted_r, {BEAT_LSB{1'b0}}}))
            : (int'(u_wr.g_client[c].u_client.u_split_meta_fifo.count_r) != 0 && granted_r == '0
               && g_split_client[c].split_list[0].oob == !inside_r
               && g_split_client[c].split_list[0].addr == span_first
               && g_split_client[c].split_list[0].beats == span_beats)));

    // Its expected responses come first, with its verdict, and the last of
    // them only once all of its bursts are granted
    for (genvar k = 0; k < WR_RESP_DEPTH; k++) begin : g_follow_pending
      a_inv_follow_pending :
      assert property (@(posedge i_clk) !rst_n || !(follow_here && pending_held[k]
          && !u_wr.g_client[c].u_client.resp_valid_r
          && lasts_before(pending_list, pending_held, k) == 0)
          || (pending_list[k].oob == !inside_r
              && (!pending_list[k].last || !inside_r || granted_r == span_beats)
              && (inside_r || k == 0 && pending_list[k].last)));
    end
    a_inv_follow_last :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && inside_r && granted_r == span_beats
        && !u_wr.g_client[c].u_client.resp_valid_r)
        || lasts_before(pending_list, pending_held, WR_RESP_DEPTH) != 0);
    a_inv_follow_answer :
    assert property (@(posedge i_clk) !rst_n || !(follow_here
        && u_wr.g_client[c].u_client.resp_valid_r)
        || u_wr.g_client[c].u_client.resp_r.out_of_bounds == !inside_r);

    // Its bursts in the address buffer lie inside it and come first;
    // a refused request has none while it is its client's only one
    assign aw_count = addr_beats(aw_list, aw_held, client_id, AW_DEPTH);

    // A refused request has a single expected response, and only the request being
    // split can have its last burst still to come
    for (genvar k = 0; k < WR_RESP_DEPTH; k++) begin : g_pending_check
      a_inv_pending_entry :
      assert property (@(posedge i_clk) !rst_n || !here || !pending_held[k]
          || ((!pending_list[k].oob || pending_list[k].last)
              && (k != pending_count - 1 || pending_list[k].last
                  || (u_wr.g_client[c].u_client.split_valid_r
                      && !u_wr.g_client[c].u_client.split_oob_r))));
    end

    // Every open request of the client is held, checked, being split, waiting for the
    // response of its last burst or being answered
    a_inv_requests :
    assert property (@(posedge i_clk) !rst_n || !here
        || (int'(req_open[c]) == int'(u_wr.g_client[c].u_client.req_valid_r)
            + int'(u_wr.g_client[c].u_client.u_split_meta_fifo.count_r)
            + int'(u_wr.g_client[c].u_client.split_valid_r)
            + lasts_before(pending_list, pending_held, WR_RESP_DEPTH)
            + int'(u_wr.g_client[c].u_client.resp_valid_r)
            && (!u_wr.g_client[c].u_client.req_checking_r
                || int'(u_wr.g_client[c].u_client.u_split_meta_fifo.count_r) < WR_META_DEPTH)));

    a_inv_follow_open :
    assert property (@(posedge i_clk) !rst_n || !follow_here || req_open[c] != '0);
    a_inv_follow_granted :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && inside_r)
        || (granted_r < span_beats ? int'(seen_r) + aw_count == int'(granted_r)
                                : int'(seen_r) + aw_count >= int'(span_beats)));
    a_inv_follow_refused :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && !inside_r && req_open[c] == 1)
        || (aw_count == 0 && bus_open[client_id] == '0
            && !(u_wr.g_client[c].u_client.split_valid_r && !u_wr.g_client[c].u_client.split_oob_r)
            && (!checked_r || (!u_wr.g_client[c].u_client.req_valid_r
                && int'(u_wr.g_client[c].u_client.u_split_meta_fifo.count_r)
                   + int'(u_wr.g_client[c].u_client.split_valid_r) + int'(pending_count != 0)
                   + int'(u_wr.g_client[c].u_client.resp_valid_r) == 1))));

    for (genvar k = 0; k < AW_DEPTH; k++) begin : g_follow_aw
      int start;

      assign start = int'(seen_r) + addr_beats(aw_list, aw_held, client_id, k);

      a_inv_follow_aw :
      assert property (@(posedge i_clk) !rst_n || !(follow_here && inside_r && aw_held[k]
          && aw_list[k].id == client_id && start < int'(span_beats))
          || (start + int'(aw_list[k].len) + 1 <= int'(span_beats)
              && {1'b0, aw_list[k].addr} == {1'b0, span_first} + END_W'(start << BEAT_LSB)));
    end
  end

  function automatic int nonoob_count(hnl_wr_pending_t [WR_RESP_DEPTH-1:0] list,
                                      logic [WR_RESP_DEPTH-1:0] held);
    int count;
    count = 0;
    for (int k = 0; k < WR_RESP_DEPTH; k++) begin
      if (held[k] && !list[k].oob) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int lasts_before(hnl_wr_pending_t [WR_RESP_DEPTH-1:0] list,
                                      logic [WR_RESP_DEPTH-1:0] held, int upto);
    int count;
    count = 0;
    for (int k = 0; k < WR_RESP_DEPTH; k++) begin
      if (k < upto && held[k] && list[k].last) begin
        count++;
      end
    end
    return count;
  endfunction
`endif

  // Bursts an ID has waiting in the address buffer
  function automatic int aw_beats_count(logic [AXI_ID_W-1:0] id);
    int count;
    count = 0;
    for (int k = 0; k < AW_DEPTH; k++) begin
      if (aw_held[k] && aw_list[k].id == id) begin
        count++;
      end
    end
    return count;
  endfunction

`ifdef HNL_FV_STROBE
  // ---------------------------------------------------------------------------
  // Byte strobes of the followed request's first and last beats
  // ---------------------------------------------------------------------------

  localparam int LANES = BEAT_BYTES;
  localparam int W_PTR_W = 1;

  logic w_fire;
  logic accepted_r;
  logic [BEATS_W-1:0] popped_r;
  logic first_w_r;
  logic first_pos_r;
  logic last_w_r;
  logic last_pos_r;
  logic follow_pop;
  logic [LANE_IDX_W-1:0] head_lane;
  logic [BEAT_BYTE_W-1:0] tail_lane;
  logic [END_W-1:0] end_addr;
  logic [BEATS_W-1:0] client_beats;
  int last_index;
  logic [AXI_STRB_W-1:0] below_head;
  logic [AXI_STRB_W-1:0] from_tail;
  logic entry_pos;

  assign w_fire = wvalid && i_wready;
  assign end_addr = {1'b0, addr_r} + END_W'(bytes_r);
  assign head_lane = addr_r[LANE_IDX_W-1:0];
  assign tail_lane = (end_addr[LANE_IDX_W-1:0] == '0) ? BEAT_BYTE_W'(BEAT_BYTES)
                                                      : BEAT_BYTE_W'(end_addr[LANE_IDX_W-1:0]);
  assign client_beats = BEATS_W'((END_W'(bytes_r) + END_W'(BEAT_BYTES - 1)) >> BEAT_LSB);
  assign last_index = int'(span_beats) - 1;
  assign follow_pop = armed_r && accepted_r && u_wr.w_pop[client] && popped_r < span_beats;
  assign entry_pos = 1'(int'(u_wr.u_w_fifo.count_r) - int'(w_fire));

  // Follow an accepted request until its last beat has left, which may be after its answer
  assign disarm = (answer[client] && !accepted_r) || (w_fire && last_w_r && !last_pos_r);

  // Lanes a first beat must not write, and lanes a last beat must not write
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      below_head[lane] = lane < int'(head_lane);
      from_tail[lane] = lane >= int'(tail_lane);
    end
  end

  // Count the client's beats taken for the W channel since the pick, and
  // follow the request's first and last beat through the W buffer
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      accepted_r <= 1'b0;
      popped_r <= '0;
      first_w_r <= 1'b0;
      first_pos_r <= 1'b0;
      last_w_r <= 1'b0;
      last_pos_r <= 1'b0;
    end else if (pick) begin
      accepted_r <= 1'b0;
      popped_r <= '0;
      first_w_r <= 1'b0;
      last_w_r <= 1'b0;
    end else begin
      if (armed_r && !checked_r && u_wr.result_valid[client]) begin
        accepted_r <= !u_wr.result_oob[client];
      end
      if (follow_pop) begin
        popped_r <= popped_r + 1'b1;
      end
      if (follow_pop && popped_r == '0) begin
        first_w_r <= 1'b1;
        first_pos_r <= entry_pos;
      end else if (first_w_r && w_fire) begin
        first_w_r <= first_pos_r;
        first_pos_r <= 1'b0;
      end
      if (follow_pop && popped_r == span_beats - 1'b1) begin
        last_w_r <= 1'b1;
        last_pos_r <= entry_pos;
      end else if (last_w_r && w_fire) begin
        last_w_r <= last_pos_r;
        last_pos_r <= 1'b0;
      end
    end
  end

  // A followed request's first beat writes no lane below its first byte, and
  // its last beat no lane from its end on
  p_write_first_strobes :
  assert property (@(posedge i_clk) !rst_n || !(w_fire && first_w_r && !first_pos_r)
      || (wstrb & below_head) == '0);
  p_write_last_strobes :
  assert property (@(posedge i_clk) !rst_n || !(w_fire && last_w_r && !last_pos_r)
      || (wstrb & from_tail) == '0);

  // Invariants: the W buffer
  hnl_axi_w_t [1:0] w_list;
  logic [1:0] w_held;

  for (genvar k = 0; k < 2; k++) begin : g_w_list
    assign w_list[k] = u_wr.u_w_fifo.entries_r[u_wr.u_w_fifo.rd_ptr_r + W_PTR_W'(k)];
    assign w_held[k] = k < int'(u_wr.u_w_fifo.count_r);
  end

  a_inv_w_fifo :
  assert property (@(posedge i_clk) !rst_n || (int'(u_wr.u_w_fifo.count_r) <= 2
      && u_wr.u_w_fifo.wr_ptr_r == W_PTR_W'(u_wr.u_w_fifo.rd_ptr_r + u_wr.u_w_fifo.count_r)));
  a_inv_w_first :
  assert property (@(posedge i_clk) !rst_n || !first_w_r
      || (armed_r && accepted_r && popped_r != '0 && w_held[first_pos_r]
          && (w_list[first_pos_r].strb & below_head) == '0));
  a_inv_w_last :
  assert property (@(posedge i_clk) !rst_n || !last_w_r
      || (armed_r && accepted_r && popped_r == span_beats && w_held[last_pos_r]
          && (w_list[last_pos_r].strb & from_tail) == '0));
  a_inv_w_order :
  assert property (@(posedge i_clk) !rst_n || !(first_w_r && last_w_r) || first_pos_r <= last_pos_r);

  // The followed request, accepted or not, and its beats
  a_inv_strobe_follow :
  assert property (@(posedge i_clk) !rst_n || !armed_r
      || (bytes_r != '0 && (!end_addr[AXI_ADDR_W] || end_addr[AXI_ADDR_W-1:0] == '0)
          && span_first == {addr_r[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}}
          && span_end == ((end_addr + END_W'(BEAT_BYTES - 1)) & ~END_W'(BEAT_BYTES - 1))
          && popped_r <= span_beats && (checked_r || (!accepted_r && popped_r == '0))
          && (accepted_r || popped_r == '0) && (popped_r == span_beats || !last_w_r)
          && (popped_r != '0 || !first_w_r)));

  // The realigner is cut out of this proof. Its outputs are free but for the
  // rules that its own proof asserts, which are assumed here for the
  // followed client's realigner, and the descriptors it takes are asserted
  // to be those that its proof assumes.
  logic [NUM_WR_ENGINE-1:0] realign_meta_valid;
  logic [NUM_WR_ENGINE-1:0] realign_meta_ready;
  hnl_realign_meta_t [NUM_WR_ENGINE-1:0] realign_meta;
  logic [NUM_WR_ENGINE-1:0] realign_out_valid;
  logic [NUM_WR_ENGINE-1:0] realign_out_ready;
  logic [NUM_WR_ENGINE-1:0] realign_out_first;
  logic [NUM_WR_ENGINE-1:0] realign_out_last;
  logic [NUM_WR_ENGINE-1:0][LANE_IDX_W-1:0] realign_out_head;
  logic [NUM_WR_ENGINE-1:0][BEAT_BYTE_W-1:0] realign_out_tail;
  logic [NUM_WR_ENGINE-1:0] realign_idle;

  for (genvar c = 0; c < NUM_WR_ENGINE; c++) begin : g_realign_ports
    assign realign_meta_valid[c] = !u_wr.g_client[c].u_client.data_meta_empty;
    assign realign_meta_ready[c] = u_wr.g_client[c].u_client.data_meta_ready;
    assign realign_meta[c] = u_wr.g_client[c].u_client.data_meta_head;
    assign realign_out_valid[c] = u_wr.g_client[c].u_client.out_valid;
    assign realign_out_ready[c] = u_wr.g_client[c].u_client.out_ready;
    assign realign_out_first[c] = u_wr.g_client[c].u_client.out_first;
    assign realign_out_last[c] = u_wr.g_client[c].u_client.out_last;
    assign realign_out_head[c] = u_wr.g_client[c].u_client.out_head;
    assign realign_out_tail[c] = u_wr.g_client[c].u_client.out_tail;
    assign realign_idle[c] = u_wr.g_client[c].u_client.realign_idle;
  end

  logic taken_r;
  logic rules_pick;
  logic [hnl_realign_rules_pkg::OWED_W-1:0] rules_owed;
  logic rules_armed;
  hnl_realign_meta_t rules_meta;
  logic [hnl_realign_rules_pkg::OWED_W-1:0] rules_ahead;
  logic [hnl_realign_rules_pkg::INDEX_W-1:0] rules_index;
  logic [hnl_realign_rules_pkg::INDEX_W-1:0] rules_beats;

  // Follow the accepted request's descriptor into the realigner
  assign rules_pick = armed_r && accepted_r && !taken_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || pick) begin
      taken_r <= 1'b0;
    end else if (rules_pick && realign_meta_valid[client] && realign_meta_ready[client]) begin
      taken_r <= 1'b1;
    end
  end

  hnl_fv_realign_rules u_rules (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_meta_valid(realign_meta_valid[client]),
      .i_meta_ready(realign_meta_ready[client]),
      .i_meta(realign_meta[client]),
      .i_out_valid(realign_out_valid[client]),
      .i_out_ready(realign_out_ready[client]),
      .i_out_first(realign_out_first[client]),
      .i_out_last(realign_out_last[client]),
      .i_out_head(realign_out_head[client]),
      .i_out_tail(realign_out_tail[client]),
      .i_idle(realign_idle[client]),
      .i_pick(rules_pick),
      .o_owed(rules_owed),
      .o_armed(rules_armed),
      .o_meta(rules_meta),
      .o_ahead(rules_ahead),
      .o_index(rules_index),
      .o_beats(rules_beats)
  );

  for (genvar c = 0; c < NUM_WR_ENGINE; c++) begin : g_strobe_client
    localparam int DEPTH = wr_buffer_beats(c);
    localparam int PTR_W = $clog2(DEPTH);
    localparam int META_PTR_W = $clog2(WR_META_DEPTH);

    logic here;
    logic follow_here;
    int out_count;
    int read_valid;
    int stored;
    int occupancy;
    int emitted;
    hnl_realign_meta_t meta_head;
    hnl_realign_meta_t want_meta;

    assign here = client == WR_CLIENT_W'(c);
    assign follow_here = armed_r && here && accepted_r;
    assign out_count = int'(u_wr.g_client[c].u_client.u_beat_fifo.out_count_r);
    assign read_valid = int'(u_wr.g_client[c].u_client.u_beat_fifo.read_valid_r);
    assign stored = int'(u_wr.g_client[c].u_client.u_beat_fifo.stored_r);
    assign occupancy = out_count + read_valid + stored;

    // Beats pushed into the beat buffer since the pick
    assign emitted = int'(popped_r) + occupancy;
    assign meta_head = u_wr.g_client[c].u_client.u_data_meta_fifo.entries_r[
        u_wr.g_client[c].u_client.u_data_meta_fifo.rd_ptr_r];

    always_comb begin
      want_meta = '0;
      want_meta.rot = LANE_IDX_W'(0) - head_lane;
      want_meta.flush = span_beats != client_beats;
      want_meta.in_beats = client_beats;
      want_meta.head = head_lane;
      want_meta.tail = tail_lane;
    end

    // The beat buffer's counts and pointers agree, and its output queue is a ring of two
    a_inv_beat_fifo :
    assert property (@(posedge i_clk) !rst_n || !here
        || (stored <= DEPTH && out_count + read_valid <= 2
            && u_wr.g_client[c].u_client.u_beat_fifo.wr_ptr_r
               == PTR_W'(u_wr.g_client[c].u_client.u_beat_fifo.rd_ptr_r
                         + u_wr.g_client[c].u_client.u_beat_fifo.stored_r)
            && u_wr.g_client[c].u_client.u_beat_fifo.out_tail_r
               == 1'(u_wr.g_client[c].u_client.u_beat_fifo.out_head_r
                     + u_wr.g_client[c].u_client.u_beat_fifo.out_count_r)));

    // Every beat of the request in the beat buffer has its byte run: in the
    // output stage, in the read register and in the RAM, which keeps the run
    // in its narrow side array
    for (genvar k = 0; k < 2; k++) begin : g_out_stage
      hnl_wr_buffered_t word;

      assign word = u_wr.g_client[c].u_client.u_beat_fifo.out_data_r[
          1'(u_wr.g_client[c].u_client.u_beat_fifo.out_head_r + 1'(k))];

      a_inv_beat_out :
      assert property (@(posedge i_clk) !rst_n || !(follow_here && k < out_count)
          || beat_ok({word.strb_end, word.strb_start}, int'(popped_r) + k));
    end

    a_inv_beat_read :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && read_valid != 0)
        || beat_ok(u_wr.g_client[c].u_client.u_beat_fifo.g_side.u_side.g_registers.rd_data_r,
                   int'(popped_r) + out_count));

    // Only the request's first and last beats are checked, so the RAM is
    // read where they lie rather than at every entry: the first beat at the
    // head, the last one where its place in the stream puts it
    int ram_last;
    logic [STRB_RUN_W-1:0] ram_head_run;
    logic [STRB_RUN_W-1:0] ram_last_run;

    assign ram_last = last_index - int'(popped_r) - out_count - read_valid;
    assign ram_head_run = u_wr.g_client[c].u_client.u_beat_fifo.g_side.u_side.g_registers.memory_r[
        u_wr.g_client[c].u_client.u_beat_fifo.rd_ptr_r];
    assign ram_last_run = u_wr.g_client[c].u_client.u_beat_fifo.g_side.u_side.g_registers.memory_r[
        PTR_W'(u_wr.g_client[c].u_client.u_beat_fifo.rd_ptr_r + PTR_W'(ram_last))];

    a_inv_beat_ram_first :
    assert property (@(posedge i_clk) !rst_n
        || !(follow_here && popped_r == '0 && out_count + read_valid == 0 && stored != 0)
        || beat_ok(ram_head_run, 0));
    a_inv_beat_ram_last :
    assert property (@(posedge i_clk) !rst_n || !(follow_here && ram_last >= 0 && ram_last < stored)
        || beat_ok(ram_last_run, last_index));

    // Until its check result, the client holds the request as it was picked
    a_inv_request_held :
    assert property (@(posedge i_clk) !rst_n || !(armed_r && here && !checked_r)
        || (u_wr.g_client[c].u_client.req_valid_r
            && u_wr.g_client[c].u_client.req_r.addr == addr_r
            && u_wr.g_client[c].u_client.req_r.bytes == bytes_r
            && u_wr.g_client[c].u_client.req_offset_r == head_lane
            && u_wr.g_client[c].u_client.req_tail_r == tail_lane
            && u_wr.g_client[c].u_client.req_client_beats_r == client_beats
            && u_wr.g_client[c].u_client.req_bus_beats_r == span_beats));

    // From the pick until the realigner takes the request's descriptor,
    // nothing is owed or buffered, and the descriptor is the only one filed
    a_inv_strobe_wait :
    assert property (@(posedge i_clk) !rst_n
        || !(armed_r && here && !taken_r && (!checked_r || accepted_r))
        || (rules_owed == '0 && occupancy == 0 && popped_r == '0
            && (checked_r ? (u_wr.g_client[c].u_client.u_data_meta_fifo.count_r != '0
                             && meta_head == want_meta)
                          : u_wr.g_client[c].u_client.u_data_meta_fifo.count_r == '0)));

    // Once taken, its beats are the first the realigner owes, and each one
    // out is in the beat buffer or gone to the W channel
    a_inv_strobe_taken :
    assert property (@(posedge i_clk) !rst_n || !(armed_r && here && taken_r)
        || (accepted_r && checked_r && rules_armed && rules_meta == want_meta
            && rules_ahead == '0 && int'(rules_beats) == int'(span_beats)
            && int'(rules_index) <= int'(span_beats)
            && (int'(rules_index) < int'(span_beats) ? emitted == int'(rules_index)
                                                     : emitted >= int'(span_beats))));

    // A check result comes only for the request under check, and a held
    // request keeps the figures worked out when it was taken
    a_inv_strobe_check :
    assert property (@(posedge i_clk) !rst_n || !here
        || (checks_of(c) == int'(u_wr.g_client[c].u_client.req_checking_r)
            && (!u_wr.g_client[c].u_client.req_checking_r || u_wr.g_client[c].u_client.req_valid_r)
            && (!u_wr.g_client[c].u_client.req_valid_r
                || request_figures(u_wr.g_client[c].u_client.req_r,
                                   u_wr.g_client[c].u_client.req_offset_r,
                                   u_wr.g_client[c].u_client.req_client_beats_r,
                                   u_wr.g_client[c].u_client.req_bus_beats_r,
                                   u_wr.g_client[c].u_client.req_tail_r))));

    // Every descriptor waiting for the realigner is one that its proof allows
    for (genvar k = 0; k < WR_META_DEPTH; k++) begin : g_data_meta
      hnl_realign_meta_t meta;

      assign meta = u_wr.g_client[c].u_client.u_data_meta_fifo.entries_r[
          u_wr.g_client[c].u_client.u_data_meta_fifo.rd_ptr_r + META_PTR_W'(k)];

      a_inv_data_meta_entry :
      assert property (@(posedge i_clk) !rst_n || !here
          || k >= int'(u_wr.g_client[c].u_client.u_data_meta_fifo.count_r)
          || hnl_realign_rules_pkg::meta_legal(meta));
    end

    a_inv_data_meta_fifo :
    assert property (@(posedge i_clk) !rst_n || !here
        || (int'(u_wr.g_client[c].u_client.u_data_meta_fifo.count_r) <= WR_META_DEPTH
            && u_wr.g_client[c].u_client.u_data_meta_fifo.wr_ptr_r
               == META_PTR_W'(u_wr.g_client[c].u_client.u_data_meta_fifo.rd_ptr_r
                              + u_wr.g_client[c].u_client.u_data_meta_fifo.count_r)));
  end

  // Checks of a client in the checker's pipeline
  function automatic int checks_of(int c);
    return int'(u_wr.u_bounds.c1_valid_r && int'(u_wr.u_bounds.c1_client_r) == c)
        + int'(u_wr.u_bounds.c2_valid_r && int'(u_wr.u_bounds.c2_client_r) == c)
        + int'(u_wr.u_bounds.c3_valid_r && int'(u_wr.u_bounds.c3_client_r) == c)
        + int'(u_wr.u_bounds.c4_valid_r && int'(u_wr.u_bounds.c4_client_r) == c)
        + int'(u_wr.u_bounds.result_valid_r && int'(u_wr.u_bounds.result_client_r) == c);
  endfunction

  // A held request's start lane, beats and end lane, as the client works them out
  function automatic logic request_figures(hnl_dma_wreq_t req, logic [LANE_IDX_W-1:0] offset,
                                           logic [BEATS_W-1:0] in_beats,
                                           logic [BEATS_W-1:0] bus_beats,
                                           logic [BEAT_BYTE_W-1:0] tail);
    logic [XFER_LEN_W:0] end_offset;
    end_offset = {1'b0, req.bytes} + (XFER_LEN_W + 1)'(req.addr[LANE_IDX_W-1:0]);
    return req.bytes != '0 && offset == req.addr[LANE_IDX_W-1:0]
        && in_beats == BEATS_W'(({1'b0, req.bytes} + (XFER_LEN_W + 1)'(BEAT_BYTES - 1)) >> BEAT_LSB)
        && bus_beats == BEATS_W'((end_offset + (XFER_LEN_W + 1)'(BEAT_BYTES - 1)) >> BEAT_LSB)
        && tail == ((end_offset[LANE_IDX_W-1:0] == '0) ? BEAT_BYTE_W'(BEAT_BYTES)
                                                       : BEAT_BYTE_W'(end_offset[LANE_IDX_W-1:0]));
  endfunction

  // A beat of the request at its place in the stream strobes its bytes alone.
  // The run's ends are compared with the request's lanes directly, which is
  // the same as masking its strobes but far smaller for the solver: the run
  // strobes lanes from its start up to its end, and never lane 32 or above.
  function automatic logic beat_ok(logic [STRB_RUN_W-1:0] run, int index);
    logic [LANE_IDX_W-1:0] start;
    logic [BEAT_BYTE_W-1:0] stop;
    start = run[LANE_IDX_W-1:0];
    stop = run[STRB_RUN_W-1:LANE_IDX_W];
    return (index != 0 || start >= head_lane || BEAT_BYTE_W'(start) >= stop)
        && (index != last_index || BEAT_BYTE_W'(start) >= stop || tail_lane >= stop
            || tail_lane == BEAT_BYTE_W'(BEAT_BYTES));
  endfunction
`endif

  function automatic logic [NUM_WR_ENGINE-1:0] open_clients();
    for (int c = 0; c < NUM_WR_ENGINE; c++) begin
      open_clients[c] = req_open[c] != '0;
    end
  endfunction

endmodule
