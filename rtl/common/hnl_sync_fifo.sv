// Synchronous FIFO

module hnl_sync_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter bit REGISTER_HEAD = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] entries_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [WIDTH-1:0] head_entry;
  logic push;
  logic pop;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Read the head entry, guarding the pointer of an odd depth
  always_comb begin
    head_entry = '0;
    if (32'(rd_ptr_r) < DEPTH) begin
      head_entry = entries_r[rd_ptr_r];
    end
  end

  if (REGISTER_HEAD) begin : g_head
    // The head entry and both flags come straight from flops, so that the
    // reader's logic starts at a register and not behind the pointer's mux
    logic [WIDTH-1:0] head_r;
    logic valid_r;
    logic ready_r;
    logic [PTR_W-1:0] behind_ptr;
    logic [WIDTH-1:0] behind_entry;

    assign behind_ptr = next_ptr(rd_ptr_r);

    always_comb begin
      behind_entry = '0;
      if (32'(behind_ptr) < DEPTH) begin
        behind_entry = entries_r[behind_ptr];
      end
    end

    // Step the flags with the count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
        ready_r <= 1'b1;
      end else begin
        valid_r <= push || (valid_r && !(pop && (count_r == COUNT_W'(1))));
        ready_r <= pop || (ready_r && !(push && (count_r == COUNT_W'(DEPTH - 1))));
      end
    end

    // Refill the head from the entry behind it, or from the input while that entry is written
    always_ff @(posedge i_clk) begin
      if (pop) begin
        head_r <= (push && (wr_ptr_r == behind_ptr)) ? i_data : behind_entry;
      end else if (push && !valid_r) begin
        head_r <= i_data;
      end
    end

    assign o_valid = valid_r;
    assign o_ready = ready_r;
    assign o_data  = head_r;
  end else begin : g_head
    assign o_valid = (count_r != '0);
    assign o_ready = (count_r != COUNT_W'(DEPTH));
    assign o_data  = head_entry;
  end

  // Store the pushed entry
  always_ff @(posedge i_clk) begin
    if (push) begin
      entries_r[wr_ptr_r] <= i_data;
    end
  end

  // Advance pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // Assertions
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH)
  else $error("%m: count %0d is past depth %0d", count_r, DEPTH);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == COUNT_W'(DEPTH) && !pop |=> count_r == COUNT_W'(DEPTH))
  else $error("%m: overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == '0 && !push |=> count_r == '0)
  else $error("%m: underflow");

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == '0 || count_r == COUNT_W'(DEPTH)) |-> wr_ptr_r == rd_ptr_r)
  else $error("%m: pointers disagree with the count");

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ))
  else $error("%m: input dropped while the FIFO is full");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("%m: output changed while stalled");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}))
  else $error("%m: valid or ready is X");

  if (REGISTER_HEAD) begin : g_head_check
    a_flags_match_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid == (count_r != '0) && o_ready == (count_r != COUNT_W'(DEPTH)))
    else $error("%m: registered flags disagree with the count");

    a_head_matches_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == head_entry)
    else $error("%m: registered head differs from the head entry");
  end

endmodule
