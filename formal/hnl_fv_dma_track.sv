// DMA proof harness common tracking

module hnl_fv_dma_track
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
#(
    parameter  int CLIENTS = 1,
    localparam int END_W   = AXI_ADDR_W + 1
) (
    input  logic i_clk,
    output logic o_rst_n,
    output logic o_enable,

    // Client requests
    input logic [CLIENTS-1:0]                 i_req_valid,
    input logic [CLIENTS-1:0][AXI_ADDR_W-1:0] i_req_addr,
    input logic [CLIENTS-1:0][XFER_LEN_W-1:0] i_req_bytes,

    // Followed request
    input  logic                  i_pick,
    input  logic [AXI_ADDR_W-1:0] i_pick_addr,
    input  logic [XFER_LEN_W-1:0] i_pick_bytes,
    output logic [     END_W-1:0] o_pick_end,
    output logic [AXI_ADDR_W-1:0] o_span_first,
    output logic [   BEATS_W-1:0] o_span_beats,
    output logic [     END_W-1:0] o_span_end,

    // Burst on the bus
    input  logic [AXI_ADDR_W-1:0] i_burst_addr,
    input  logic [ AXI_LEN_W-1:0] i_burst_len,
    output logic [     END_W-1:0] o_burst_end
);

  logic started_r = 1'b0;
  logic enable_r;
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

  // Clients ask for at least one byte, inside the 40-bit address space
  a_env_request_legal :
  assume property (@(posedge i_clk) !o_rst_n || requests_legal());

  function automatic logic requests_legal();
    for (int c = 0; c < CLIENTS; c++) begin
      logic [END_W-1:0] last_end;
      last_end = {1'b0, i_req_addr[c]} + {{(END_W - XFER_LEN_W) {1'b0}}, i_req_bytes[c]};
      if (i_req_valid[c] && (i_req_bytes[c] == '0
          || (last_end[AXI_ADDR_W] && last_end[AXI_ADDR_W-1:0] != '0))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Hold the followed request's beats from its pick
  assign o_pick_end = {1'b0, i_pick_addr} + {{(END_W - XFER_LEN_W) {1'b0}}, i_pick_bytes};
  assign pick_first = {i_pick_addr[AXI_ADDR_W-1:BEAT_LSB], {BEAT_LSB{1'b0}}};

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
