// FIFO in a two-port RAM with a show-ahead output

module hnl_dma_ram_fifo #(
    parameter  int DEPTH   = 16,
    parameter  int WIDTH   = 8,
    parameter  int SIDE_W  = 0,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty
);

  localparam int OUT_DEPTH = 2;
  localparam int MAIN_W = WIDTH - SIDE_W;

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic read_valid_r;
  logic [1:0] out_count_r;
  logic out_head_r;
  logic out_tail_r;
  logic [OUT_DEPTH-1:0][WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] read_data;
  logic [1:0] out_after_pop;
  logic queue_room;
  logic read_issue;
  logic [COUNT_W-1:0] stored_kept;
  logic [COUNT_W-1:0] stored_taken;
  logic ram_rd_en;
  logic ram_wr_en;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Read ahead while the output queue has room for the word. The RAM does
  // not hold its read data, so every word read is taken in the next cycle.
  // The queue never holds more words than it has room for, so a pop always
  // makes room. The pop, which comes late from the consumer, then only enters
  // the last gate of the issue and selects between precomputed counts.
  assign out_after_pop = out_count_r - 2'(i_pop);
  assign queue_room = (out_count_r + 2'(read_valid_r)) < 2'(OUT_DEPTH);
  assign read_issue = (stored_r != '0) && (i_pop || queue_room);
  assign stored_kept = stored_r + COUNT_W'(i_push);
  assign stored_taken = stored_kept - 1'b1;

  // Keep the RAM idle in reset, when the pointers are not yet known
  assign ram_rd_en = i_rst_n && read_issue;
  assign ram_wr_en = i_rst_n && i_push;

  // Keep the top SIDE_W bits of each entry in a narrow array of their own,
  // so that the rest fills whole macros.
  hnl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(MAIN_W)
  ) u_ram (
      .i_clk(i_clk),
      .i_rd_en(ram_rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(read_data[MAIN_W-1:0]),
      .i_wr_en(ram_wr_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_data[MAIN_W-1:0]),
      .i_wr_mask({MAIN_W{1'b1}})
  );

  if (SIDE_W > 0) begin : g_side
    hnl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(SIDE_W)
    ) u_side (
        .i_clk(i_clk),
        .i_rd_en(ram_rd_en),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(read_data[WIDTH-1:MAIN_W]),
        .i_wr_en(ram_wr_en),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_push_data[WIDTH-1:MAIN_W]),
        .i_wr_mask({SIDE_W{1'b1}})
    );
  end

  // Track the entries held in the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      read_valid_r <= 1'b0;
      out_count_r <= '0;
      out_head_r <= 1'b0;
      out_tail_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (read_issue) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      stored_r <= read_issue ? stored_taken : stored_kept;
      read_valid_r <= read_issue;
      out_count_r <= out_after_pop + 2'(read_valid_r);
      if (i_pop) begin
        out_head_r <= !out_head_r;
      end
      if (read_valid_r) begin
        out_tail_r <= !out_tail_r;
      end
    end
  end

  // Keep the output queue as a ring of two words. A pop only moves the head,
  // so the consumer's ready does not fan out to every bit of the queue.
  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      out_data_r[out_tail_r] <= read_data;
    end
  end

  assign o_full  = (stored_r == COUNT_W'(DEPTH));
  assign o_valid = (out_count_r != '0);
  assign o_data  = out_data_r[out_head_r];
  assign o_empty = (stored_r == '0) && !read_valid_r && (out_count_r == '0);

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("%m: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("%m: pop from an empty FIFO");

  a_output_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(out_count_r) + int'(read_valid_r) <= OUT_DEPTH)
  else $error("%m: output queue overflow");

  a_output_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_head_r == out_tail_r) == ((out_count_r == '0) || (out_count_r == 2'(OUT_DEPTH))))
  else $error("%m: output queue pointers disagree with its count %0d", out_count_r);

endmodule
