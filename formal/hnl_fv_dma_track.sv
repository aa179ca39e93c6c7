// DMA proof harness common tracking

package hnl_fv_dma_pkg;

  import hnl_pkg::*;
  import hnl_dma_pkg::*;

  localparam int ADDR_DEPTH = 2;

  typedef hnl_axi_addr_t [ADDR_DEPTH-1:0] addr_list_t;

  function automatic int least(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // A burst is beat aligned, at most 16 beats long and inside one 4 KB page
  function automatic logic burst_in_page(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len);
    return addr[BEAT_LSB-1:0] == '0 && int'(len) < AXI_MAX_BEATS
        && int'(addr[11:0]) + (int'(len) + 1) * BEAT_BYTES <= PAGE_BYTES;
  endfunction

  // Beats an ID has waiting in the address buffer, ahead of entry upto
  function automatic int addr_beats(addr_list_t list, logic [ADDR_DEPTH-1:0] held,
                                    logic [AXI_ID_W-1:0] id, int upto);
    int sum;
    sum = 0;
    for (int k = 0; k < ADDR_DEPTH; k++) begin
      if (k < upto && held[k] && list[k].id == id) begin
        sum += int'(list[k].len) + 1;
      end
    end
    return sum;
  endfunction

endpackage

module hnl_fv_dma_track
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
#(
    parameter  int  CLIENTS  = 1,
    parameter  int  IDS      = CLIENTS,
    parameter  int  COUNT_W  = 6,
    parameter  type REQ_T    = hnl_dma_req_t,
    localparam int  CLIENT_W = $clog2(CLIENTS),
    localparam int  END_W    = AXI_ADDR_W + 1
) (
    input  logic i_clk,
    output logic o_rst_n,
    output logic o_enable,

    // Client requests
    input  logic [CLIENTS-1:0]              i_req_valid,
    input  REQ_T [CLIENTS-1:0]              i_req,
    input  logic [CLIENTS-1:0]              i_req_fire,
    input  logic [CLIENTS-1:0]              i_req_done,
    output logic [CLIENTS-1:0][COUNT_W-1:0] o_req_open,

    // Followed request
    input  logic                  i_pick,
    input  logic [  CLIENT_W-1:0] i_pick_client,
    output logic [     END_W-1:0] o_pick_end,
    output logic [AXI_ADDR_W-1:0] o_span_first,
    output logic [   BEATS_W-1:0] o_span_beats,
    output logic [     END_W-1:0] o_span_end,

    // Bursts on the bus, open from the address to the last beat or the response
    input  logic                               i_burst_fire,
    input  logic [  AXI_ID_W-1:0]              i_burst_id,
    input  logic [AXI_ADDR_W-1:0]              i_burst_addr,
    input  logic [ AXI_LEN_W-1:0]              i_burst_len,
    output logic [     END_W-1:0]              o_burst_end,
    input  logic                               i_end_fire,
    input  logic [  AXI_ID_W-1:0]              i_end_id,
    output logic [       IDS-1:0][COUNT_W-1:0] o_bus_open,
    output logic [   COUNT_W-1:0]              o_bus_total,
    output int                                 o_bus_sum
);

  logic started_r = 1'b0;
  logic enable_r;
  logic [CLIENTS-1:0][COUNT_W-1:0] req_open_r;
  logic [IDS-1:0][COUNT_W-1:0] bus_open_r;
  logic [COUNT_W-1:0] bus_total_r;
  logic [AXI_ADDR_W-1:0] span_first_r;
  logic [BEATS_W-1:0] span_beats_r;
  logic [AXI_ADDR_W-1:0] pick_first;

  // Reset in the first cycle only, and enable a cycle later as the DMA top does
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign o_rst_n = started_r;

  always_ff @(posedge i_clk) begin
    if (!o_rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= 1'b1;
    end
  end

  assign o_enable = enable_r;

  // Count open requests of each client and open bursts of each ID
  always_ff @(posedge i_clk) begin
    if (!o_rst_n) begin
      req_open_r  <= '0;
      bus_open_r  <= '0;
      bus_total_r <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        req_open_r[c] <= req_open_r[c] + COUNT_W'(i_req_fire[c]) - COUNT_W'(i_req_done[c]);
      end
      for (int id = 0; id < IDS; id++) begin
        bus_open_r[id] <= bus_open_r[id] + COUNT_W'(i_burst_fire && i_burst_id == AXI_ID_W'(id))
            - COUNT_W'(i_end_fire && i_end_id == AXI_ID_W'(id));
      end
      bus_total_r <= bus_total_r + COUNT_W'(i_burst_fire) - COUNT_W'(i_end_fire);
    end
  end

  always_comb begin
    o_bus_sum = 0;
    for (int id = 0; id < IDS; id++) begin
      o_bus_sum += int'(bus_open_r[id]);
    end
  end

  assign o_req_open  = req_open_r;
  assign o_bus_open  = bus_open_r;
  assign o_bus_total = bus_total_r;

  // Clients ask for at least one byte, inside the 40-bit address space
  a_env_request_legal :
  assume property (@(posedge i_clk) !o_rst_n || requests_legal());

  function automatic logic requests_legal();
    for (int c = 0; c < CLIENTS; c++) begin
      logic [END_W-1:0] last_end;
      last_end = {1'b0, i_req[c].addr} + {{(END_W - XFER_LEN_W) {1'b0}}, i_req[c].bytes};
      if (i_req_valid[c] && (i_req[c].bytes == '0
          || (last_end[AXI_ADDR_W] && last_end[AXI_ADDR_W-1:0] != '0))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Hold the followed request's beats from its pick
  assign o_pick_end = {1'b0, i_req[i_pick_client].addr}
      + {{(END_W - XFER_LEN_W) {1'b0}}, i_req[i_pick_client].bytes};
  assign pick_first = {i_req[i_pick_client].addr[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}};

  always_ff @(posedge i_clk) begin
    if (!o_rst_n) begin
      span_first_r <= '0;
      span_beats_r <= '0;
    end else if (i_pick) begin
      span_first_r <= pick_first;
      span_beats_r <= BEATS_W'((o_pick_end - {1'b0, pick_first} + END_W'(BEAT_BYTES - 1)) >> BEAT_LSB);
    end
  end

  assign o_span_first = span_first_r;
  assign o_span_beats = span_beats_r;
  assign o_span_end = {1'b0, span_first_r} + ({{(END_W - BEATS_W) {1'b0}}, span_beats_r} << BEAT_LSB);

  // End of a burst on the bus
  assign o_burst_end = {1'b0, i_burst_addr}
      + (({{(END_W - AXI_LEN_W) {1'b0}}, i_burst_len} + 1'b1) << BEAT_LSB);

endmodule
