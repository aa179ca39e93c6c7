// Transmission stream packer

module hnl_enc_packer
  import hnl_pkg::*;
  import hnl_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // Stream pieces
    input  logic           i_chunk_valid,
    input  hnl_enc_chunk_t i_chunk,
    output logic           o_chunk_ready,

    // DMA write data
    output logic           o_wr_data_valid,
    output hnl_dma_wdata_t o_wr_data,
    input  logic           i_wr_data_ready,

    output logic o_idle
);

  localparam int BYTES_LEFT_W = ENC_FILL_W - 2;
  localparam int SEND_FILL = AXI_DATA_W + 8;
  localparam int PLACE_BITS = 8;
  localparam int PLACE_BYTES = SEND_FILL / 8;
  localparam int SHIFTED_W = ENC_WORD_W + PLACE_BITS - 1;

  logic [ENC_PACK_W-1:0] acc_r;
  logic [ENC_FILL_W-1:0] fill_r;
  logic end_r;
  logic stream_end_r;
  logic ready_r;
  logic [PLACE_BITS-1:0] place_bit_r;
  logic [PLACE_BYTES-1:0] place_byte_r;

  logic [ENC_PACK_W-1:0] acc_nxt;
  logic [ENC_FILL_W-1:0] fill_nxt;
  logic end_nxt;
  logic stream_end_nxt;
  logic update;

  logic [BYTES_LEFT_W-1:0] bytes_left;
  logic beat_valid;
  logic beat_last;
  logic take;
  logic fire;
  logic [ENC_WORD_W-1:0] data_mask;
  logic [SHIFTED_W-1:0] shifted;
  logic [ENC_PACK_W-1:0] placed;
  logic [7:0] carry_byte;

  // Close a column with its whole bytes and the stream with its partial last byte
  assign bytes_left = stream_end_r ? BYTES_LEFT_W'((fill_r + ENC_FILL_W'(7)) >> 3)
      : BYTES_LEFT_W'(fill_r >> 3);
  assign beat_last = end_r && (bytes_left <= BYTES_LEFT_W'(BEAT_BYTES));

  // Hold a full beat until a byte follows it or the column closes. A column that ends on a
  // beat boundary would otherwise send its last beat before the end marker arrives, unmarked.
  assign beat_valid = fill_r >= ENC_FILL_W'(SEND_FILL) || (end_r && (bytes_left != '0));
  assign o_chunk_ready = ready_r;
  assign take = i_chunk_valid && ready_r;
  assign fire = beat_valid && i_wr_data_ready;

  // Append the piece at the fill level, by one-hot bit and byte offsets so that no fill bit
  // steers the whole accumulator
  always_comb begin
    for (int i = 0; i < ENC_WORD_W; i++) begin
      data_mask[i] = ENC_WORD_COUNT_W'(i) < i_chunk.count;
    end
  end

  always_comb begin
    shifted = '0;
    for (int offset = 0; offset < PLACE_BITS; offset++) begin
      if (place_bit_r[offset]) begin
        shifted = shifted | (SHIFTED_W'(i_chunk.data & data_mask) << offset);
      end
    end
    placed = '0;
    for (int offset = 0; offset < PLACE_BYTES; offset++) begin
      if (place_byte_r[offset]) begin
        placed = placed | (ENC_PACK_W'(shifted) << (8 * offset));
      end
    end
  end

  // Keep the carried partial byte
  always_comb begin
    carry_byte = '0;
    for (int b = 0; b < PLACE_BYTES; b++) begin
      if (place_byte_r[b]) begin
        carry_byte = carry_byte | acc_r[8*b+:8];
      end
    end
  end

  // Next state, which changes only on a piece, a beat, a start or a column end
  assign update = i_start || take || fire || (end_r && (bytes_left == '0));

  always_comb begin
    acc_nxt = acc_r;
    fill_nxt = fill_r;
    end_nxt = end_r;
    stream_end_nxt = stream_end_r;
    if (i_start) begin
      acc_nxt = '0;
      fill_nxt = '0;
      end_nxt = 1'b0;
      stream_end_nxt = 1'b0;
    end else if (take) begin
      acc_nxt = acc_r | placed;
      fill_nxt = fill_r + ENC_FILL_W'(i_chunk.count);
      end_nxt = i_chunk.column_end;
      stream_end_nxt = i_chunk.stream_end;
    end else if (fire) begin
      if (beat_last) begin
        acc_nxt  = stream_end_r ? '0 : ENC_PACK_W'(carry_byte);
        fill_nxt = stream_end_r ? '0 : ENC_FILL_W'(fill_r[2:0]);
        end_nxt  = 1'b0;
      end else begin
        acc_nxt  = acc_r >> AXI_DATA_W;
        fill_nxt = fill_r - ENC_FILL_W'(AXI_DATA_W);
      end
    end else if (end_r && (bytes_left == '0)) begin
      end_nxt = 1'b0;
      if (stream_end_r) begin
        acc_nxt  = '0;
        fill_nxt = '0;
      end
    end
  end

  // Register the state, the ready flag and the one-hot offsets of the next fill level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      fill_r <= '0;
      end_r <= 1'b0;
      stream_end_r <= 1'b0;
      ready_r <= 1'b1;
      place_bit_r <= PLACE_BITS'(1);
      place_byte_r <= PLACE_BYTES'(1);
    end else if (update) begin
      acc_r <= acc_nxt;
      fill_r <= fill_nxt;
      end_r <= end_nxt;
      stream_end_r <= stream_end_nxt;
      ready_r <= !end_nxt && (fill_nxt < ENC_FILL_W'(SEND_FILL));
      place_bit_r <= PLACE_BITS'(1) << fill_nxt[2:0];
      place_byte_r <= PLACE_BYTES'(1) << fill_nxt[ENC_FILL_W-1:3];
    end
  end

  assign o_wr_data_valid = beat_valid;
  assign o_wr_data.data = acc_r[AXI_DATA_W-1:0];
  assign o_wr_data.last = beat_last;
  assign o_idle = (fill_r == '0) && !end_r;

  // Assertions
`ifndef SYNTHESIS
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ))
  else $error("%m: write data changed before it was taken");

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= ENC_FILL_W'(ENC_PACK_W))
  else $error("%m: packer holds %0d bits", fill_r);

  a_clean_above_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (acc_r >> fill_r) == '0)
  else $error("%m: bits above the fill level");

  a_ready_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r == (!end_r && (fill_r < ENC_FILL_W'(SEND_FILL))))
  else $error("%m: registered ready disagrees with the fill level");

  a_place_offsets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_bit_r == PLACE_BITS'(1) << fill_r[2:0]
      && place_byte_r == PLACE_BYTES'(1) << fill_r[ENC_FILL_W-1:3])
  else $error("%m: placement offsets disagree with the fill level");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid |-> i_chunk.count <= ENC_WORD_COUNT_W'(ENC_WORD_W))
  else $error("%m: piece of %0d bits", i_chunk.count);
`endif

endmodule
