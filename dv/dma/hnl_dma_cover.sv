// DMA split, alignment and response cover points

module hnl_dma_cover
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
#(
    parameter int NUM_CORES_P = NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_rd_req_valid[NUM_RD_CLIENTS],
    input logic          o_rd_req_ready[NUM_RD_CLIENTS],
    input hnl_dma_req_t  i_rd_req      [NUM_RD_CLIENTS],
    input logic          i_wr_req_valid[NUM_WR_DIRECT],
    input logic          o_wr_req_ready[NUM_WR_DIRECT],
    input hnl_dma_wreq_t i_wr_req      [NUM_WR_DIRECT],
    input logic          o_wr_resp_valid[NUM_WR_DIRECT],
    input hnl_dma_wresp_t o_wr_resp    [NUM_WR_DIRECT],
    input logic          i_blk_req_valid[NUM_CORES_P],
    input logic          o_blk_req_ready[NUM_CORES_P],
    input hnl_dma_wreq_t i_blk_req      [NUM_CORES_P],
    input logic          o_blk_resp_valid[NUM_CORES_P],
    input hnl_dma_wresp_t o_blk_resp    [NUM_CORES_P],

    input logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] o_m_axi_awlen,
    input logic                  o_m_axi_awvalid,
    input logic                  i_m_axi_awready,
    input logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    input logic                  o_m_axi_wvalid,
    input logic                  i_m_axi_wready,
    input logic [           1:0] i_m_axi_bresp,
    input logic                  i_m_axi_bvalid,
    input logic                  o_m_axi_bready,
    input logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] o_m_axi_arlen,
    input logic                  o_m_axi_arvalid,
    input logic                  i_m_axi_arready,
    input logic [           1:0] i_m_axi_rresp,
    input logic                  i_m_axi_rvalid,
    input logic                  o_m_axi_rready
);

  // Shape of one client request: start and end offsets in the beat, 4 KB crossing
  typedef struct packed {
    logic start_unaligned;
    logic end_unaligned;
    logic sub_beat;
    logic page_cross;
    logic many_bursts;
  } request_shape_t;

  function automatic request_shape_t shape(logic [AXI_ADDR_W-1:0] addr, logic [XFER_LEN_W-1:0] bytes);
    logic [AXI_ADDR_W-1:0] last;
    shape.start_unaligned = addr[BEAT_BYTE_W-2:0] != '0;
    last = addr + AXI_ADDR_W'(bytes);
    shape.end_unaligned = last[BEAT_BYTE_W-2:0] != '0;
    shape.sub_beat = bytes < XFER_LEN_W'(BEAT_BYTES);
    shape.page_cross = (32'(addr[11:0]) + 32'(bytes)) > 32'(PAGE_BYTES);
    shape.many_bursts = bytes > XFER_LEN_W'(AXI_MAX_BEATS * BEAT_BYTES);
  endfunction

  request_shape_t rd_shape;
  request_shape_t wr_shape;
  logic wr_out_of_bounds;
  logic ar_fire;
  logic aw_fire;

  // Merge the clients' accepted requests of each cycle
  always_comb begin
    rd_shape = '0;
    wr_shape = '0;
    wr_out_of_bounds = 1'b0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (i_rd_req_valid[c] && o_rd_req_ready[c]) begin
        rd_shape |= shape(i_rd_req[c].addr, i_rd_req[c].bytes);
      end
    end
    for (int c = 0; c < NUM_WR_DIRECT; c++) begin
      if (i_wr_req_valid[c] && o_wr_req_ready[c]) begin
        wr_shape |= shape(i_wr_req[c].addr, i_wr_req[c].bytes);
      end
      wr_out_of_bounds |= o_wr_resp_valid[c] && o_wr_resp[c].out_of_bounds;
    end
    for (int c = 0; c < NUM_CORES_P; c++) begin
      if (i_blk_req_valid[c] && o_blk_req_ready[c]) begin
        wr_shape |= shape(i_blk_req[c].addr, i_blk_req[c].bytes);
      end
      wr_out_of_bounds |= o_blk_resp_valid[c] && o_blk_resp[c].out_of_bounds;
    end
  end

  assign ar_fire = o_m_axi_arvalid && i_m_axi_arready;
  assign aw_fire = o_m_axi_awvalid && i_m_axi_awready;

  // Client requests
  c_read_start_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_shape.start_unaligned);
  c_read_end_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_shape.end_unaligned);
  c_read_sub_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_shape.sub_beat);
  c_read_page_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_shape.page_cross);
  c_read_many_bursts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_shape.many_bursts);
  c_write_start_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_shape.start_unaligned);
  c_write_end_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_shape.end_unaligned);
  c_write_sub_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_shape.sub_beat);
  c_write_page_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_shape.page_cross);
  c_write_many_bursts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_shape.many_bursts);

  // Bursts on the bus
  c_read_burst_to_page_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_fire && (32'(o_m_axi_araddr[11:0]) + (32'(o_m_axi_arlen) + 1) * BEAT_BYTES) == PAGE_BYTES);
  c_read_burst_longest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_fire && o_m_axi_arlen == AXI_LEN_W'(AXI_MAX_BEATS - 1));
  c_write_burst_to_page_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire && (32'(o_m_axi_awaddr[11:0]) + (32'(o_m_axi_awlen) + 1) * BEAT_BYTES) == PAGE_BYTES);
  c_write_burst_longest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire && o_m_axi_awlen == AXI_LEN_W'(AXI_MAX_BEATS - 1));
  c_write_partial_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_wvalid && i_m_axi_wready && o_m_axi_wstrb != '1 && o_m_axi_wstrb != '0);

  // Error responses and refused writes
  c_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_axi_rvalid && o_m_axi_rready && i_m_axi_rresp == AXI_RESP_SLVERR);
  c_read_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_axi_rvalid && o_m_axi_rready && i_m_axi_rresp == AXI_RESP_DECERR);
  c_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_axi_bvalid && o_m_axi_bready && i_m_axi_bresp == AXI_RESP_SLVERR);
  c_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_axi_bvalid && o_m_axi_bready && i_m_axi_bresp == AXI_RESP_DECERR);
  c_write_out_of_bounds :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_out_of_bounds);

endmodule

bind hnl_dma hnl_dma_cover #(.NUM_CORES_P(NUM_CORES_P)) u_dma_cover (.*);
