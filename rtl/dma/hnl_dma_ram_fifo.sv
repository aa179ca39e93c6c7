// FIFO in a two-port RAM with a show-ahead output

module hnl_dma_ram_fifo #(
    parameter  int DEPTH   = 16,
    parameter  int WIDTH   = 8,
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

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic read_valid_r;
  logic out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] read_data;
  logic out_free;
  logic read_move;
  logic read_issue;
  logic ram_rd_en;
  logic ram_wr_en;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Read ahead while the two output stages have room
  assign out_free   = !out_valid_r || i_pop;
  assign read_move  = read_valid_r && out_free;
  assign read_issue = (stored_r != '0) && (!read_valid_r || read_move);

  // Keep the RAM idle in reset, when the pointers are not yet known
  assign ram_rd_en  = i_rst_n && read_issue;
  assign ram_wr_en  = i_rst_n && i_push;

  hnl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_rd_en(ram_rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(read_data),
      .i_wr_en(ram_wr_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_data),
      .i_wr_mask({WIDTH{1'b1}})
  );

  // Track the entries held in the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      read_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (read_issue) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      stored_r <= stored_r + COUNT_W'(i_push) - COUNT_W'(read_issue);
      if (read_issue) begin
        read_valid_r <= 1'b1;
      end else if (read_move) begin
        read_valid_r <= 1'b0;
      end
      if (read_move) begin
        out_valid_r <= 1'b1;
      end else if (i_pop) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  // Capture the read word
  always_ff @(posedge i_clk) begin
    if (read_move) begin
      out_data_r <= read_data;
    end
  end

  assign o_full  = (stored_r == COUNT_W'(DEPTH));
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_empty = (stored_r == '0) && !read_valid_r && !out_valid_r;

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("%m: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> out_valid_r)
  else $error("%m: pop from an empty FIFO");

endmodule
