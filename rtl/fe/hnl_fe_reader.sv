// Front-end byte stream reader

module hnl_fe_reader
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Read data from the DMA
    input  logic           i_data_valid,
    output logic           o_data_ready,
    input  hnl_dma_rdata_t i_data,

    // The next sixteen bytes of the stream
    output logic [LANES-1:0][7:0] o_window,
    output logic [BEAT_BYTE_W-1:0] o_count,
    input logic [LANE_COUNT_W-1:0] i_consume,

    // One error flag per request, in order
    output logic o_error_valid,
    output logic o_error,
    input  logic i_error_pop
);

  logic errors_room;
  logic errors_held;

  localparam int BUFFER_BYTES = 48;
  localparam int BEAT_LANE_W = $clog2(BEAT_BYTES);
  localparam int SHIFT_W = $clog2(BUFFER_BYTES + LANES);

  logic [BUFFER_BYTES-1:0][7:0] buffer_r;
  logic [BUFFER_BYTES-1:0][7:0] merged;
  logic [BUFFER_BYTES+LANES-1:0][7:0] padded;
  logic [BEAT_BYTE_W-1:0] count_r;
  logic [BEAT_BYTE_W-1:0] count_nxt;
  logic room_r;
  logic accept;
  logic error_acc_r;
  logic error_empty;
  logic error_full;
  logic error_push;

  // Append a beat behind the bytes held, then drop the bytes consumed. Room for a beat is
  // registered so that the ready to the DMA starts at a flop.
  assign o_data_ready = i_enable && room_r && !error_full;
  assign accept = i_data_valid && o_data_ready;

  always_comb begin
    for (int index = 0; index < BUFFER_BYTES; index++) begin
      logic [BEAT_LANE_W-1:0] lane;
      lane = BEAT_LANE_W'(index) - BEAT_LANE_W'(count_r);
      if (index < int'(count_r)) begin
        merged[index] = buffer_r[index];
      end else if (accept && (index - int'(count_r) < BEAT_BYTES)) begin
        merged[index] = i_data.data[lane*8+:8];
      end else begin
        merged[index] = 8'h00;
      end
    end
  end

  // Pad with zeros so every shifted index stays inside the vector
  assign padded = {{LANES{8'h00}}, merged};

  // Bytes above the count are zero after every load, so an idle cycle changes nothing
  always_ff @(posedge i_clk) begin
    if (accept || (i_consume != '0)) begin
      for (int index = 0; index < BUFFER_BYTES; index++) begin
        buffer_r[index] <= padded[SHIFT_W'(index)+SHIFT_W'(i_consume)];
      end
    end
  end

  assign count_nxt = count_r + (accept ? i_data.bytes : '0) - BEAT_BYTE_W'(i_consume);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      room_r  <= 1'b1;
    end else begin
      count_r <= count_nxt;
      room_r  <= count_nxt <= BEAT_BYTE_W'(LANES);
    end
  end

  assign o_window = buffer_r[LANES-1:0];
  assign o_count = count_r;

  // Keep the error flag of each request until its load finishes
  assign error_push = accept && i_data.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_acc_r <= 1'b0;
    end else if (accept) begin
      error_acc_r <= !i_data.last && (error_acc_r || i_data.error);
    end
  end

  hnl_sync_fifo #(
      .DEPTH(FE_ERROR_DEPTH),
      .WIDTH(1)
  ) u_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(error_push),
      .o_ready(errors_room),
      .i_data (error_acc_r || i_data.error),
      .o_valid(errors_held),
      .i_ready(i_error_pop),
      .o_data (o_error)
  );

  assign error_full = !errors_room;
  assign error_empty = !errors_held;

  assign o_error_valid = !error_empty;

  // Assertions
  a_room_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r == (count_r <= BEAT_BYTE_W'(LANES)))
  else $error("%m: registered room disagrees with the count");

  a_consume_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_consume) <= int'(count_r))
  else $error("%m: consumed %0d bytes with %0d held", i_consume, count_r);

  a_consume_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_consume) <= LANES)
  else $error("%m: consumed more than a window");

endmodule
