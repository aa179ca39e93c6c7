// Parity store and engine parity feed

module hnl_core_par
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mem_en,

    // Parity words of each issued call
    input  logic           i_fetch_valid,
    input  hnl_par_fetch_t i_fetch,
    output logic           o_fetch_ready,

    // Engine parity beats
    output logic         o_par_valid,
    output hnl_eng_par_t o_par,
    input  logic         i_par_ready,

    // Front end writes
    input  logic           i_wr_valid,
    input  hnl_par_write_t i_wr,
    output logic           o_wr_ready,
    output logic           o_wr_idle,

    // RAM port enable and address, for the access counts
    output logic                  o_ram_en,
    output logic [PAR_ADDR_W-1:0] o_ram_addr
);

  localparam int PENDING_W = $clog2(PAR_FIFO_DEPTH + 1);

  // Fetch queue
  logic queue_valid;
  hnl_par_fetch_t queue_head;
  logic queue_pop;

  // Current fetch
  logic active_r;
  logic [PAR_ADDR_W-1:0] addr_r;
  logic [PAR_WORDS_W-1:0] remaining_r;
  logic [PENDING_W-1:0] pending_r;
  logic read;
  logic read_r;
  logic read_last_r;
  logic engine_pop;
  logic fifo_ready;

  // Front-end writes after the register slice
  logic wr_valid;
  hnl_par_write_t wr;

  logic enable;
  logic [PAR_ADDR_W-1:0] address;
  logic [PAR_WORD_W-1:0] rd_data;
  hnl_eng_par_t beat;

  hnl_sync_fifo #(
      .DEPTH(CALL_FIFO_DEPTH),
      .WIDTH($bits(hnl_par_fetch_t))
  ) u_fetch_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_fetch_valid),
      .o_ready(o_fetch_ready),
      .i_data (i_fetch),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head)
  );

  // Take front-end writes into a register slice, so that the ready seen by the
  // front end comes from a flop and not from this memory's arbitration.
  hnl_sync_fifo #(
      .DEPTH(PAR_WRITE_SLICE_DEPTH),
      .WIDTH($bits(hnl_par_write_t))
  ) u_write_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wr_valid),
      .o_ready(o_wr_ready),
      .i_data (i_wr),
      .o_valid(wr_valid),
      .i_ready(!read),
      .o_data (wr)
  );

  // Read a word whenever the beat FIFO has room, and let writes use the rest
  assign queue_pop = !active_r && queue_valid;
  assign read = active_r && (pending_r < PENDING_W'(PAR_FIFO_DEPTH));
  assign engine_pop = o_par_valid && i_par_ready;
  assign o_wr_idle = !wr_valid && !i_wr_valid;
  assign enable = (read || wr_valid) && i_mem_en;
  assign address = read ? addr_r : wr.addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      addr_r <= '0;
      remaining_r <= '0;
      pending_r <= '0;
      read_r <= 1'b0;
      read_last_r <= 1'b0;
    end else begin
      if (queue_pop) begin
        active_r <= 1'b1;
        addr_r <= queue_head.base;
        remaining_r <= queue_head.words;
      end else if (read) begin
        addr_r <= addr_r + 1'b1;
        remaining_r <= remaining_r - 1'b1;
        if (remaining_r == PAR_WORDS_W'(1)) begin
          active_r <= 1'b0;
        end
      end
      read_r <= read;
      read_last_r <= read && (remaining_r == PAR_WORDS_W'(1));
      pending_r <= pending_r + PENDING_W'(read) - PENDING_W'(engine_pop);
    end
  end

  hnl_ram_1rw #(
      .DEPTH(PAR_WORDS_PER_CORE),
      .WIDTH(PAR_WORD_W)
  ) u_ram (
      .i_clk(i_clk),
      .i_en(enable),
      .i_we(!read),
      .i_addr(address),
      .i_wr_data(wr.data),
      .o_rd_data(rd_data)
  );

  assign o_ram_en   = enable;
  assign o_ram_addr = address;

  assign beat.llr   = rd_data;
  assign beat.last  = read_last_r;

  hnl_sync_fifo #(
      .DEPTH(PAR_FIFO_DEPTH),
      .WIDTH($bits(hnl_eng_par_t))
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_r),
      .o_ready(fifo_ready),
      .i_data (beat),
      .o_valid(o_par_valid),
      .i_ready(i_par_ready),
      .o_data (o_par)
  );

  // Assertions
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> fifo_ready)
  else $error("%m: parity beat FIFO overflow");

  a_fetch_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> queue_head.words != '0)
  else $error("%m: call without parity words");

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr
  ))
  else $error("%m: parity write dropped before it was taken");

  a_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read || wr_valid) |-> int'(address) < PAR_WORDS_PER_CORE)
  else $error("%m: parity word %0d past the store", address);

  a_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read || wr_valid) |-> i_mem_en)
  else $error("%m: access while memories are disabled");

endmodule
