// DMA read engine proof harness

`ifdef HNL_FV_PAGE
`define HNL_FV_SPLIT
`endif
`ifdef HNL_FV_MATCH
`define HNL_FV_SPLIT
`endif
`ifdef HNL_FV_INSIDE
`define HNL_FV_SPLIT
`endif

module hnl_fv_dma_rd
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
  import hnl_fv_dma_pkg::*;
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
  localparam int OPEN_W = 10;
  localparam int END_W = AXI_ADDR_W + 1;
  localparam int AR_DEPTH = ADDR_DEPTH;
  localparam int AR_PTR_W = $clog2(AR_DEPTH);
  localparam int META_PTR_W = $clog2(RD_META_DEPTH);

  logic rst_n;
  logic enable;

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
  logic [NUM_RD_CLIENTS-1:0] idle_clients;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_view
    assign req_valid[c]  = i_req_valid[c];
    assign req[c]        = i_req[c];
    assign data_ready[c] = i_data_ready[c];
    assign req_fire[c]   = i_req_valid[c] && req_ready[c];
    assign last_fire[c]  = data_valid[c] && i_data_ready[c] && data[c].last;
    assign idle_clients[c] = u_rd.g_client[c].u_client.o_idle;
  end

  hnl_dma_rd u_rd (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_enable(enable),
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
  logic r_fire;
  logic r_end;
  logic [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] bus_open;
  logic [NUM_RD_CLIENTS-1:0][OPEN_W-1:0] beats_open_r;
  logic [COUNT_W-1:0] bus_total;
  int bus_sum;
  logic [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] req_open;

  assign ar_fire = arvalid && i_arready;
  assign r_fire = i_rvalid && rready;
  assign r_end = r_fire && i_rlast;

  // Count each client's beats between the address and the data
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      beats_open_r <= '0;
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        beats_open_r[c] <= beats_open_r[c]
            + ((ar_fire && arid == AXI_ID_W'(c)) ? OPEN_W'(arlen) + 1'b1 : '0)
            - OPEN_W'(r_fire && i_rid == AXI_ID_W'(c));
      end
    end
  end

  // Memory sends a beat only for an ID with beats still to come, and a last
  // beat only for an ID with a burst open. Where the last beat falls inside
  // the ID's beats is left free.
  a_env_read_issued :
  assume property (@(posedge i_clk) !rst_n || !i_rvalid
      || (int'(i_rid) < NUM_RD_CLIENTS && beats_open_r[i_rid[RD_CLIENT_W-1:0]] != '0
          && (!i_rlast || bus_open[i_rid[RD_CLIENT_W-1:0]] != '0)));

  // View the address buffer as a list, oldest first
  addr_list_t ar_list;
  logic [AR_DEPTH-1:0] ar_held;

  for (genvar k = 0; k < AR_DEPTH; k++) begin : g_ar_list
    assign ar_list[k] = u_rd.u_ar_fifo.entries_r[u_rd.u_ar_fifo.rd_ptr_r + AR_PTR_W'(k)];
    assign ar_held[k] = k < int'(u_rd.u_ar_fifo.count_r);
  end

  // ---------------------------------------------------------------------------
  // Followed request: one client, picked while it is idle
  // ---------------------------------------------------------------------------

  logic [RD_CLIENT_W-1:0] client;
  logic pick;
  logic armed_r;
  logic [AXI_ADDR_W-1:0] span_first;
  logic [BEATS_W-1:0] span_beats;
  logic [BEATS_W-1:0] seen_r;
  logic [BEATS_W-1:0] got_r;
  logic tracked_ar;
  logic [END_W-1:0] ar_end;
  logic [END_W-1:0] span_end;

  // No reset and no initial value, so the solver picks the client once
  always_ff @(posedge i_clk) client <= client;

  // Reset, legal requests and the followed request's beats
  hnl_fv_dma_track #(
      .CLIENTS(NUM_RD_CLIENTS),
      .COUNT_W(COUNT_W),
      .REQ_T  (hnl_dma_req_t)
  ) u_track (
      .i_clk(i_clk),
      .o_rst_n(rst_n),
      .o_enable(enable),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .i_req_fire(req_fire),
      .i_req_done(last_fire),
      .o_req_open(req_open),
      .i_pick(pick),
      .i_pick_client(client),
      .o_pick_end(),
      .o_span_first(span_first),
      .o_span_beats(span_beats),
      .o_span_end(span_end),
      .i_burst_fire(ar_fire),
      .i_burst_id(arid),
      .i_burst_addr(araddr),
      .i_burst_len(arlen),
      .o_burst_end(ar_end),
      .i_end_fire(r_end),
      .i_end_id(i_rid),
      .o_bus_open(bus_open),
      .o_bus_total(bus_total),
      .o_bus_sum(bus_sum)
  );

  // An idle client has nothing open, nothing on the bus and no burst in the
  // address buffer. The last three follow from the first, and are named here
  // so that the proof of the bursts need not show it.
  assign pick = i_pick && !armed_r && req_fire[client] && req_open[client] == '0
      && bus_open[client] == '0 && beats_open_r[client] == '0 && idle_clients[client]
      && addr_beats(ar_list, ar_held, AXI_ID_W'(client), AR_DEPTH) == 0;
  assign tracked_ar = armed_r && ar_fire && arid == AXI_ID_W'(client) && seen_r < span_beats;

  // Count the request's own beats as their bursts are sent and as they
  // arrive. Beats of one ID arrive in burst order, so its beats are the
  // first of its client after the pick.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      armed_r <= 1'b0;
      seen_r <= '0;
      got_r <= '0;
    end else begin
      if (pick) begin
        armed_r <= 1'b1;
        seen_r <= '0;
        got_r <= '0;
      end else begin
        if (armed_r && last_fire[client]) begin
          armed_r <= 1'b0;
        end
        if (tracked_ar) begin
          seen_r <= BEATS_W'(least(int'(seen_r) + int'(arlen) + 1, int'(span_beats)));
        end
        if (armed_r && r_fire && i_rid == AXI_ID_W'(client) && got_r < span_beats) begin
          got_r <= got_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef HNL_FV_PAGE
  // Every burst is beat aligned, at most 16 beats long and inside one 4 KB page
  p_ar_page :
  assert property (@(posedge i_clk) !rst_n || !arvalid || burst_in_page(araddr, arlen));
`endif

`ifdef HNL_FV_LIMIT
  // At most 16 reads between the address and the last beat
  p_read_limit :
  assert property (@(posedge i_clk) !rst_n || int'(bus_total) <= AXI_MAX_READS);
`endif

`ifdef HNL_FV_MATCH
  // A client gets a last beat only for a request it made
  p_read_answer_open :
  assert property (@(posedge i_clk) !rst_n || !last_fire[client] || req_open[client] != '0);

  // A followed read's last beat waits for bursts over all of its beats and
  // for all of their data
  p_read_last_after_bursts :
  assert property (@(posedge i_clk) !rst_n || !(armed_r && last_fire[client])
      || (seen_r == span_beats && got_r == span_beats));
`endif

`ifdef HNL_FV_INSIDE
  // A followed read's bursts stay inside its beats
  p_read_burst_inside :
  assert property (@(posedge i_clk) !rst_n || !tracked_ar
      || ({1'b0, araddr} >= {1'b0, span_first} && ar_end <= span_end));
`endif

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  // The address buffer's write pointer is its read pointer plus its count
  a_inv_ar_fifo :
  assert property (@(posedge i_clk) !rst_n || (int'(u_rd.u_ar_fifo.count_r) <= AR_DEPTH
      && u_rd.u_ar_fifo.wr_ptr_r == AR_PTR_W'(u_rd.u_ar_fifo.rd_ptr_r + u_rd.u_ar_fifo.count_r)));

`ifdef HNL_FV_SPLIT
  // A client's unsent bursts start on a beat, and there is one at least
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_split_client
    a_inv_split_aligned :
    assert property (@(posedge i_clk) !rst_n || !u_rd.g_client[c].u_client.split_valid_r
        || (u_rd.g_client[c].u_client.split_addr_r[BEAT_LSB-1:0] == '0
            && u_rd.g_client[c].u_client.split_left_r != '0));

    // The next burst's size is registered with the split
    a_inv_split_size :
    assert property (@(posedge i_clk) !rst_n || !u_rd.g_client[c].u_client.split_valid_r
        || int'(u_rd.g_client[c].u_client.burst_beats_r)
           == least(int'(u_rd.g_client[c].u_client.split_left_r),
                    int'(u_rd.g_client[c].u_client.to_block)));
  end
`endif

`ifdef HNL_FV_PAGE
  for (genvar k = 0; k < AR_DEPTH; k++) begin : g_page_ar
    a_inv_ar_entry :
    assert property (@(posedge i_clk) !rst_n || !ar_held[k]
        || burst_in_page(ar_list[k].addr, ar_list[k].len));
  end
`endif

`ifdef HNL_FV_LIMIT
  for (genvar k = 0; k < AR_DEPTH; k++) begin : g_limit_ar
    a_inv_ar_id :
    assert property (@(posedge i_clk) !rst_n || !ar_held[k] || int'(ar_list[k].id) < NUM_RD_CLIENTS);
  end

  // The engine counts the bus reads, the addresses not yet sent and a registered last beat
  a_inv_outstanding :
  assert property (@(posedge i_clk) !rst_n || int'(u_rd.outstanding_r) == int'(bus_total)
      + int'(u_rd.u_ar_fifo.count_r) + int'(u_rd.r_valid_r && u_rd.r_last_r));
  a_inv_outstanding_range :
  assert property (@(posedge i_clk) !rst_n || int'(u_rd.outstanding_r) <= AXI_MAX_READS);
  a_inv_bus_total :
  assert property (@(posedge i_clk) !rst_n || int'(bus_total) == bus_sum);
`endif

`ifdef HNL_FV_MATCH
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_match_client
    localparam int BUFFER = rd_buffer_beats(c);
    localparam int BUFFER_PTR_W = $clog2(BUFFER);

    logic here;
    hnl_realign_meta_t [RD_META_DEPTH-1:0] meta_list;
    logic [RD_META_DEPTH-1:0] meta_held;
    int meta_count;
    int tail;
    int occupancy;
    int registered;
    int waiting;

    // View the descriptor FIFO as a list, oldest first
    for (genvar k = 0; k < RD_META_DEPTH; k++) begin : g_meta_list
      assign meta_list[k] = u_rd.g_client[c].u_client.u_meta_fifo.entries_r[
          u_rd.g_client[c].u_client.u_meta_fifo.rd_ptr_r + META_PTR_W'(k)];
      assign meta_held[k] = k < int'(u_rd.g_client[c].u_client.u_meta_fifo.count_r);
    end

    assign here = client == RD_CLIENT_W'(c);

    always_comb begin
      meta_count = int'(u_rd.g_client[c].u_client.u_meta_fifo.count_r);

      // Requests whose beats are all in, with their last output still to go
      tail = int'(u_rd.g_client[c].u_client.u_realign.rot_valid_r
                  && u_rd.g_client[c].u_client.u_realign.rot_last_r)
          + int'(u_rd.g_client[c].u_client.u_realign.flush_r)
          + int'(u_rd.g_client[c].u_client.u_realign.out_valid_r
                 && u_rd.g_client[c].u_client.u_realign.out_last_r);

      occupancy = int'(u_rd.g_client[c].u_client.u_data_fifo.stored_r)
          + int'(u_rd.g_client[c].u_client.u_data_fifo.read_valid_r)
          + int'(u_rd.g_client[c].u_client.u_data_fifo.out_count_r);
      registered = int'(u_rd.r_valid_r && u_rd.r_id_r == AXI_ID_W'(c));

      // Beats granted and not yet taken by the realigner
      waiting = occupancy + registered + int'(beats_open_r[c])
          + addr_beats(ar_list, ar_held, AXI_ID_W'(c), AR_DEPTH);
    end

    // Every open request is in the descriptor FIFO, in the realigner, or has its last output pending
    a_inv_requests :
    assert property (@(posedge i_clk) !rst_n || !here || int'(req_open[c]) == meta_count
        + int'(u_rd.g_client[c].u_client.u_realign.meta_valid_r) + tail);

    // Credits and beats on their way add up to the buffer
    a_inv_credit :
    assert property (@(posedge i_clk) !rst_n || !here
        || int'(u_rd.g_client[c].u_client.credit_r) + waiting == BUFFER);

    // The data FIFO's output stage holds two beats at most
    a_inv_data_fifo :
    assert property (@(posedge i_clk) !rst_n || !here
        || int'(u_rd.g_client[c].u_client.u_data_fifo.out_count_r)
           + int'(u_rd.g_client[c].u_client.u_data_fifo.read_valid_r) <= 2);

    // The descriptor FIFO's write pointer is its read pointer plus its count
    a_inv_meta_fifo :
    assert property (@(posedge i_clk) !rst_n || !here
        || (int'(u_rd.g_client[c].u_client.u_meta_fifo.count_r) <= RD_META_DEPTH
            && u_rd.g_client[c].u_client.u_meta_fifo.wr_ptr_r
               == META_PTR_W'(u_rd.g_client[c].u_client.u_meta_fifo.rd_ptr_r
                              + u_rd.g_client[c].u_client.u_meta_fifo.count_r)));

    a_inv_input_count :
    assert property (@(posedge i_clk) !rst_n || !here
        || (u_rd.g_client[c].u_client.u_realign.meta_valid_r
            ? u_rd.g_client[c].u_client.u_realign.in_count_r
              < u_rd.g_client[c].u_client.u_realign.meta_r.in_beats
            : u_rd.g_client[c].u_client.u_realign.in_count_r == '0));

    // Every request has beats, and a last beat that is skipped is followed by a flush
    for (genvar k = 0; k < RD_META_DEPTH; k++) begin : g_meta_check
      a_inv_meta_entry :
      assert property (@(posedge i_clk) !rst_n || !here || !meta_held[k] || meta_legal(meta_list[k]));
    end

    a_inv_meta_current :
    assert property (@(posedge i_clk) !rst_n || !here || !u_rd.g_client[c].u_client.u_realign.meta_valid_r
        || meta_legal(u_rd.g_client[c].u_client.u_realign.meta_r));

    a_inv_rotated :
    assert property (@(posedge i_clk) !rst_n || !here || !u_rd.g_client[c].u_client.u_realign.rot_valid_r
        || (!u_rd.g_client[c].u_client.u_realign.rot_drop_r
            && (!(u_rd.g_client[c].u_client.u_realign.rot_last_r
                  && u_rd.g_client[c].u_client.u_realign.rot_first_r
                  && u_rd.g_client[c].u_client.u_realign.rot_skip_r)
                || u_rd.g_client[c].u_client.u_realign.rot_flush_r)));

    // The followed request is its client's oldest: at the head of the
    // descriptor FIFO, in the realigner, or done with its input
    logic follow;

    assign follow = armed_r && here;

    a_inv_follow_queued :
    assert property (@(posedge i_clk) !rst_n || !(follow && tail == 0
        && !u_rd.g_client[c].u_client.u_realign.meta_valid_r)
        || (meta_count != 0 && meta_list[0].in_beats == span_beats
            && int'(got_r) == least(int'(span_beats), occupancy + registered)));
    a_inv_follow_current :
    assert property (@(posedge i_clk) !rst_n || !(follow && tail == 0
        && u_rd.g_client[c].u_client.u_realign.meta_valid_r)
        || (u_rd.g_client[c].u_client.u_realign.meta_r.in_beats == span_beats
            && int'(got_r) == least(int'(span_beats),
                int'(u_rd.g_client[c].u_client.u_realign.in_count_r) + occupancy + registered)));
    a_inv_follow_input_done :
    assert property (@(posedge i_clk) !rst_n || !(follow && tail != 0) || got_r == span_beats);

    // The request's beats still on the bus come first among its client's
    a_inv_follow_bus :
    assert property (@(posedge i_clk) !rst_n || !follow
        || (got_r <= seen_r && seen_r <= span_beats && int'(beats_open_r[c]) >= int'(seen_r) - int'(got_r)
            && (int'(beats_open_r[c]) == int'(seen_r) - int'(got_r) || seen_r == span_beats)));
  end


  function automatic logic meta_legal(hnl_realign_meta_t meta);
    return meta.in_beats != '0 && !meta.drop
        && (!(meta.skip_first && meta.in_beats == BEATS_W'(1)) || meta.flush);
  endfunction
`endif

`ifdef HNL_FV_INSIDE
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_inside_client
    logic follow;
    int ahead;

    assign follow = armed_r && client == RD_CLIENT_W'(c);
    assign ahead = int'(seen_r) + addr_beats(ar_list, ar_held, AXI_ID_W'(c), AR_DEPTH);

    // Until all of its bursts are granted, the request owns the client's split
    a_inv_follow_split :
    assert property (@(posedge i_clk) !rst_n || !follow || ahead >= int'(span_beats)
        || (u_rd.g_client[c].u_client.split_valid_r
            && int'(u_rd.g_client[c].u_client.split_left_r) == int'(span_beats) - ahead
            && u_rd.g_client[c].u_client.split_addr_r >= span_first
            && {1'b0, u_rd.g_client[c].u_client.split_addr_r}
               + END_W'({u_rd.g_client[c].u_client.split_left_r, {BEAT_LSB{1'b0}}}) == span_end));

    // Its bursts in the address buffer lie inside it, and come ahead of later requests' bursts
    for (genvar k = 0; k < AR_DEPTH; k++) begin : g_follow_ar
      int start;

      assign start = int'(seen_r) + addr_beats(ar_list, ar_held, AXI_ID_W'(c), k);

      a_inv_follow_ar :
      assert property (@(posedge i_clk) !rst_n || !(follow && ar_held[k]
          && int'(ar_list[k].id) == c && start < int'(span_beats))
          || (start + int'(ar_list[k].len) + 1 <= int'(span_beats)
              && ar_list[k].addr >= span_first
              && {1'b0, ar_list[k].addr} + END_W'({ar_list[k].len, {BEAT_LSB{1'b0}}})
                 + END_W'(BEAT_BYTES) <= span_end));
    end
  end

  a_inv_follow_seen :
  assert property (@(posedge i_clk) !rst_n || !armed_r || seen_r <= span_beats);

  // The followed request's beats end inside the address space
  a_inv_follow_span :
  assert property (@(posedge i_clk) !rst_n || !armed_r
      || (span_beats != '0 && (!span_end[AXI_ADDR_W] || span_end[AXI_ADDR_W-1:0] == '0)));
`endif

endmodule
