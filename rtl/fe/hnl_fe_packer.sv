// Front-end HARQ output packer

module hnl_fe_packer
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Up to sixteen bytes a cycle, the last append ending the request
    input  logic                         i_append_valid,
    output logic                         o_append_ready,
    input  logic [       LANES-1:0][7:0] i_append_bytes,
    input  logic [LANE_COUNT_W-1:0]      i_append_count,
    input  logic                         i_append_end,

    // Write data to the DMA
    output logic           o_data_valid,
    input  logic           i_data_ready,
    output hnl_dma_wdata_t o_data,

    output logic o_idle
);

  localparam int BUFFER_BYTES = 48;

  logic [BUFFER_BYTES-1:0][7:0] buffer_r;
  logic [BUFFER_BYTES-1:0][7:0] merged;
  logic [BEAT_BYTE_W-1:0] count_r;
  logic [BEAT_BYTE_W-1:0] popped;
  logic flushing_r;
  logic append;
  logic pop;

  // Append behind the bytes held while a full beat still leaves room
  assign o_append_ready = !flushing_r && (count_r <= BEAT_BYTE_W'(BEAT_BYTES));
  assign append = i_append_valid && o_append_ready;

  assign o_data_valid = (count_r >= BEAT_BYTE_W'(BEAT_BYTES)) || (flushing_r && (count_r != '0));
  assign pop = o_data_valid && i_data_ready;
  assign popped = pop ? ((count_r > BEAT_BYTE_W'(BEAT_BYTES)) ? BEAT_BYTE_W'(BEAT_BYTES) : count_r) : '0;

  always_comb begin
    for (int index = 0; index < BUFFER_BYTES; index++) begin
      logic [LANE_W-1:0] lane;
      lane = LANE_W'(index) - LANE_W'(count_r);
      if (index < int'(count_r)) begin
        merged[index] = buffer_r[index];
      end else if (append && (index - int'(count_r) < LANES)) begin
        merged[index] = i_append_bytes[lane];
      end else begin
        merged[index] = 8'h00;
      end
    end
  end

  // Drop a whole beat once it is taken. Bytes above the count are zero after every load, so
  // the buffer loads only on an append or a pop.
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < BUFFER_BYTES; index++) begin
      if (pop) begin
        buffer_r[index] <= (index + BEAT_BYTES < BUFFER_BYTES) ? merged[index+BEAT_BYTES] : 8'h00;
      end else if (append) begin
        buffer_r[index] <= merged[index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      flushing_r <= 1'b0;
    end else begin
      count_r <= count_r + (append ? BEAT_BYTE_W'(i_append_count) : '0) - popped;
      if (append && i_append_end) begin
        flushing_r <= 1'b1;
      end else if (pop && o_data.last) begin
        flushing_r <= 1'b0;
      end
    end
  end

  always_comb begin
    o_data.data = buffer_r[BEAT_BYTES-1:0];
    o_data.last = flushing_r && (count_r <= BEAT_BYTE_W'(BEAT_BYTES));
  end

  assign o_idle = (count_r == '0) && !flushing_r;

  // Assertions
  a_append_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      append |-> ((i_append_count != '0) && (int'(i_append_count) <= LANES)))
  else $error("%m: append of %0d bytes", i_append_count);

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_data_valid && !i_data_ready) |=> (o_data_valid && $stable(
      o_data
  )))
  else $error("%m: write beat changed before it was taken");

endmodule
