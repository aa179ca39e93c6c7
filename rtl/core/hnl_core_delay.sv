// Ordered delay line of write addresses

module hnl_core_delay
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mem_en,

    // Tags in group order, room reserved by the read path
    input logic           i_push,
    input hnl_write_tag_t i_push_tag,

    // Head tag, taken with each engine output beat
    output logic           o_head_valid,
    output hnl_write_tag_t o_head,
    input  logic           i_pop
);

  localparam int ADDR_W = $clog2(DELAY_DEPTH);
  localparam int STORED_W = $clog2(DELAY_DEPTH + 1);
  localparam int TAG_W = $bits(hnl_write_tag_t);
  localparam int OUT_DEPTH = 2;

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [STORED_W-1:0] stored_r;
  logic read_r;
  logic [1:0] out_count_r;
  hnl_write_tag_t [OUT_DEPTH-1:0] out_r;
  logic [TAG_W-1:0] rd_data;
  logic read;
  logic [1:0] out_after_pop;

  // Fetch the next stored tag while the output queue has room for it
  assign out_after_pop = out_count_r - 2'(i_pop);
  assign read = (stored_r != '0) && ((out_after_pop + 2'(read_r)) < 2'(OUT_DEPTH));

  hnl_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(TAG_W)
  ) u_ram (
      .i_clk(i_clk),
      .i_rd_en(read && i_mem_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data),
      .i_wr_en(i_push && i_mem_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_tag),
      .i_wr_mask({TAG_W{1'b1}})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      read_r <= 1'b0;
      out_count_r <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      stored_r <= stored_r + STORED_W'(i_push) - STORED_W'(read);
      read_r <= read;
      out_count_r <= out_after_pop + 2'(read_r);
    end
  end

  // Keep the output queue in order, head at index 0
  always_ff @(posedge i_clk) begin
    if (i_pop) begin
      out_r[0] <= out_r[1];
    end
    if (read_r) begin
      out_r[out_after_pop[0]] <= rd_data;
    end
  end

  assign o_head_valid = (out_count_r != '0);
  assign o_head = out_r[0];

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> int'(stored_r) + int'(out_count_r) + int'(read_r) < DELAY_DEPTH)
  else $error("%m: delay line overflow");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("%m: write beat without a write address");

  a_no_same_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_push && read && (wr_ptr_r == rd_ptr_r)))
  else $error("%m: delay line word read while written");

endmodule
