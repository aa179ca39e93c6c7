// Write bounds table and checker

module hnl_dma_bounds
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
#(
    parameter int N = NUM_WR_ENGINE,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Table writes from the job manager
    input logic                       i_bounds_wr_valid,
    input logic        [JOB_ID_W-1:0] i_bounds_wr_job,
    input hnl_wbuf_e                  i_bounds_wr_buf,
    input hnl_bounds_t                i_bounds_wr,

    // Checks, at most one in flight per client
    input  logic          i_check_valid [N],
    input  hnl_dma_wreq_t i_check_req   [N],
    output logic          o_check_take  [N],
    output logic          o_result_valid[N],
    output logic          o_result_oob  [N]
);

  localparam int END_W = AXI_ADDR_W + 1;
  localparam int LOW_W = 20;
  localparam int HIGH_W = END_W - LOW_W;

  // A table entry holds the first byte and the byte after the last
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [END_W-1:0] limit;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  logic [BOUNDS_ENTRIES-1:0] entry_valid_r;
  logic [BOUNDS_IDX_W-1:0] in_index;

  // Table write pipeline: input register, low half of the limit, then the write
  logic w1_valid_r;
  logic [BOUNDS_IDX_W-1:0] w1_index_r;
  hnl_bounds_t w1_bounds_r;
  logic w2_valid_r;
  logic [BOUNDS_IDX_W-1:0] w2_index_r;
  logic [AXI_ADDR_W-1:0] w2_base_r;
  logic [31-LOW_W:0] w2_bytes_high_r;
  logic [LOW_W:0] w2_limit_low_r;
  entry_t w2_entry;

  // Selection
  logic [N-1:0] request;
  logic [N-1:0] blocked;
  logic arb_valid;
  logic [IDX_W-1:0] arb_index;
  logic [N-1:0] arb_grant;
  hnl_dma_wreq_t selected;
  logic [BOUNDS_IDX_W-1:0] rd_index;
  entry_t rd_data;

  // Check pipeline
  logic c1_valid_r;
  logic [IDX_W-1:0] c1_client_r;
  logic [AXI_ADDR_W-1:0] c1_addr_r;
  logic [XFER_LEN_W-1:0] c1_bytes_r;
  logic [BOUNDS_IDX_W-1:0] c1_index_r;
  logic c1_empty_r;
  logic c2_valid_r;
  logic [IDX_W-1:0] c2_client_r;
  logic [AXI_ADDR_W-1:0] c2_addr_r;
  logic [XFER_LEN_W-1:LOW_W] c2_bytes_high_r;
  logic [LOW_W:0] c2_end_low_r;
  entry_t c2_entry_r;
  logic c2_refuse_r;
  logic c3_valid_r;
  logic [IDX_W-1:0] c3_client_r;
  logic [END_W-1:0] c3_end_r;
  logic [END_W-1:0] c3_limit_r;
  logic c3_below_base_r;
  logic c3_refuse_r;
  logic c4_valid_r;
  logic [IDX_W-1:0] c4_client_r;
  logic c4_outside_r;
  logic result_valid_r;
  logic [IDX_W-1:0] result_client_r;
  logic result_oob_r;

  assign in_index = {i_bounds_wr_job, i_bounds_wr_buf};

  // Register the write, then add the length in two halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= i_bounds_wr_valid;
      w2_valid_r <= w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bounds_wr_valid) begin
      w1_index_r  <= in_index;
      w1_bounds_r <= i_bounds_wr;
    end
    if (w1_valid_r) begin
      w2_index_r <= w1_index_r;
      w2_base_r <= w1_bounds_r.base;
      w2_bytes_high_r <= w1_bounds_r.bytes[31:LOW_W];
      w2_limit_low_r <= (LOW_W + 1)'(w1_bounds_r.base[LOW_W-1:0]) + (LOW_W + 1)'(w1_bounds_r.bytes[LOW_W-1:0]);
    end
  end

  always_comb begin
    w2_entry.base = w2_base_r;
    w2_entry.limit[LOW_W-1:0] = w2_limit_low_r[LOW_W-1:0];
    w2_entry.limit[END_W-1:LOW_W] = HIGH_W'(w2_base_r[AXI_ADDR_W-1:LOW_W]) + HIGH_W'(w2_bytes_high_r)
        + HIGH_W'(w2_limit_low_r[LOW_W]);
  end

  // An entry never written refuses every write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else if (w2_valid_r) begin
      entry_valid_r[w2_index_r] <= 1'b1;
    end
  end

  // Hold back a check whose entry is still being written, so a read never meets the write.
  // A write still at the input is taken to come after the check.
  for (genvar client = 0; client < N; client++) begin : g_request
    logic [BOUNDS_IDX_W-1:0] index;
    assign index = {i_check_req[client].job_id, i_check_req[client].buffer};
    assign blocked[client] = (w1_valid_r && (w1_index_r == index)) || (w2_valid_r && (w2_index_r == index));
    assign request[client] = i_check_valid[client] && !blocked[client];
    assign o_check_take[client] = arb_valid && arb_grant[client];
  end

  hnl_dma_arbiter #(
      .N(N)
  ) u_arbiter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(request),
      .i_advance(arb_valid),
      .o_valid(arb_valid),
      .o_index(arb_index),
      .o_grant(arb_grant)
  );

  assign selected = i_check_req[arb_index];
  assign rd_index = {selected.job_id, selected.buffer};

  hnl_ram_1r1w #(
      .DEPTH(BOUNDS_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_table (
      .i_clk(i_clk),
      .i_rd_en(i_rst_n && arb_valid),
      .i_rd_addr(rd_index),
      .o_rd_data(rd_data),
      .i_wr_en(i_rst_n && w2_valid_r),
      .i_wr_addr(w2_index_r),
      .i_wr_data(w2_entry),
      .i_wr_mask({ENTRY_W{1'b1}})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
      c3_valid_r <= 1'b0;
      c4_valid_r <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= arb_valid;
      c2_valid_r <= c1_valid_r;
      c3_valid_r <= c2_valid_r;
      c4_valid_r <= c3_valid_r;
      result_valid_r <= c4_valid_r;
    end
  end

  // Stage 1: table read
  always_ff @(posedge i_clk) begin
    if (arb_valid) begin
      c1_client_r <= arb_index;
      c1_addr_r   <= selected.addr;
      c1_bytes_r  <= selected.bytes;
      c1_index_r  <= rd_index;
      c1_empty_r  <= (selected.bytes == '0);
    end
  end

  // Stage 2: low half of the request's end
  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_client_r <= c1_client_r;
      c2_addr_r <= c1_addr_r;
      c2_bytes_high_r <= c1_bytes_r[XFER_LEN_W-1:LOW_W];
      c2_end_low_r <= (LOW_W + 1)'(c1_addr_r[LOW_W-1:0]) + (LOW_W + 1)'(c1_bytes_r[LOW_W-1:0]);
      c2_entry_r <= rd_data;
      c2_refuse_r <= c1_empty_r || !entry_valid_r[c1_index_r];
    end
  end

  // Stage 3: high half of the end, and the start against the base
  always_ff @(posedge i_clk) begin
    if (c2_valid_r) begin
      c3_client_r <= c2_client_r;
      c3_end_r[LOW_W-1:0] <= c2_end_low_r[LOW_W-1:0];
      c3_end_r[END_W-1:LOW_W] <= HIGH_W'(c2_addr_r[AXI_ADDR_W-1:LOW_W]) + HIGH_W'(c2_bytes_high_r)
          + HIGH_W'(c2_end_low_r[LOW_W]);
      c3_limit_r <= c2_entry_r.limit;
      c3_below_base_r <= (c2_addr_r[AXI_ADDR_W-1:LOW_W] < c2_entry_r.base[AXI_ADDR_W-1:LOW_W])
          || ((c2_addr_r[AXI_ADDR_W-1:LOW_W] == c2_entry_r.base[AXI_ADDR_W-1:LOW_W])
              && (c2_addr_r[LOW_W-1:0] < c2_entry_r.base[LOW_W-1:0]));
      c3_refuse_r <= c2_refuse_r;
    end
  end

  // Stage 4: the end against the limit
  always_ff @(posedge i_clk) begin
    if (c3_valid_r) begin
      c4_client_r <= c3_client_r;
      c4_outside_r <= c3_refuse_r || c3_below_base_r
          || (c3_end_r[END_W-1:LOW_W] > c3_limit_r[END_W-1:LOW_W])
          || ((c3_end_r[END_W-1:LOW_W] == c3_limit_r[END_W-1:LOW_W])
              && (c3_end_r[LOW_W-1:0] > c3_limit_r[LOW_W-1:0]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (c4_valid_r) begin
      result_client_r <= c4_client_r;
      result_oob_r <= c4_outside_r;
    end
  end

  for (genvar client = 0; client < N; client++) begin : g_result
    assign o_result_valid[client] = result_valid_r && (result_client_r == IDX_W'(client));
    assign o_result_oob[client]   = result_oob_r;
  end

  // Assertions
  a_bounds_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bounds_wr_valid |-> !$isunknown(
      {i_bounds_wr_job, i_bounds_wr_buf, i_bounds_wr}
  ))
  else $error("%m: bounds write with unknown fields");

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r |-> !$isunknown(
      result_oob_r
  ))
  else $error("%m: bounds result unknown");

  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arb_valid |-> !(w2_valid_r && (w2_index_r == rd_index)))
  else $error("%m: bounds entry read while it is written");

endmodule
