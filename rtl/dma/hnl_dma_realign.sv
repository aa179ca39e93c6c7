// Byte-lane realigner

module hnl_dma_realign
  import hnl_pkg::*;
  import hnl_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // One descriptor per request, in order
    input  logic              i_meta_valid,
    output logic              o_meta_ready,
    input  hnl_realign_meta_t i_meta,
    output logic              o_meta_done,
    output logic              o_meta_done_drop,

    // Beats as they arrive
    input  logic                  i_in_valid,
    output logic                  o_in_ready,
    input  logic [AXI_DATA_W-1:0] i_in_data,
    input  logic                  i_in_error,

    // Beats realigned
    output logic                   o_out_valid,
    input  logic                   i_out_ready,
    output logic [ AXI_DATA_W-1:0] o_out_data,
    output logic                   o_out_error,
    output logic                   o_out_first,
    output logic                   o_out_last,
    output logic [ LANE_IDX_W-1:0] o_out_head,
    output logic [BEAT_BYTE_W-1:0] o_out_tail,

    output logic o_idle
);

  typedef logic [BEAT_BYTES-1:0][7:0] beat_t;

  // Input side
  logic meta_valid_r;
  hnl_realign_meta_t meta_r;
  logic [BEATS_W-1:0] in_count_r;
  logic in_fire;
  logic in_last;

  // Rotated beat
  logic rot_valid_r;
  beat_t rot_data_r;
  logic rot_error_r;
  logic rot_first_r;
  logic rot_last_r;
  logic [LANE_IDX_W-1:0] rot_amount_r;
  logic rot_skip_r;
  logic rot_flush_r;
  logic rot_drop_r;
  logic [LANE_IDX_W-1:0] rot_head_r;
  logic [BEAT_BYTE_W-1:0] rot_tail_r;
  logic rot_take;
  logic rot_emit;

  // Merge state
  beat_t hold_r;
  logic hold_error_r;
  logic flush_r;
  logic [LANE_IDX_W-1:0] flush_rot_r;
  logic [LANE_IDX_W-1:0] flush_head_r;
  logic [BEAT_BYTE_W-1:0] flush_tail_r;
  logic started_r;
  logic out_free;
  logic flush_emit;
  beat_t merged_rot;
  beat_t merged_flush;
  logic hold_used;

  // Output register
  logic out_valid_r;
  beat_t out_data_r;
  logic out_error_r;
  logic out_first_r;
  logic out_last_r;
  logic [LANE_IDX_W-1:0] out_head_r;
  logic [BEAT_BYTE_W-1:0] out_tail_r;

  // Rotate right by whole bytes in five stages
  function automatic beat_t rotate_right(beat_t beat, logic [LANE_IDX_W-1:0] amount);
    beat_t stage;
    stage = beat;
    for (int bit_index = 0; bit_index < LANE_IDX_W; bit_index++) begin
      if (amount[bit_index]) begin
        stage = beat_t'({stage, stage} >> (8 * (1 << bit_index)));
      end
    end
    return stage;
  endfunction

  // Lanes below the seam come from the held beat
  function automatic logic held_lane(logic [LANE_IDX_W-1:0] amount, int lane);
    return (amount != '0) && (lane < (BEAT_BYTES - int'(amount)));
  endfunction

  // Accept descriptors and beats
  assign in_last = (in_count_r == meta_r.in_beats - 1'b1);
  assign o_in_ready = meta_valid_r && (!rot_valid_r || rot_take);
  assign in_fire = i_in_valid && o_in_ready;
  assign o_meta_ready = !meta_valid_r || (in_fire && in_last);
  assign o_meta_done = in_fire && in_last;
  assign o_meta_done_drop = meta_r.drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= 1'b0;
      in_count_r   <= '0;
    end else begin
      if (i_meta_valid && o_meta_ready) begin
        meta_valid_r <= 1'b1;
      end else if (in_fire && in_last) begin
        meta_valid_r <= 1'b0;
      end
      if (in_fire) begin
        in_count_r <= in_last ? '0 : in_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_meta_valid && o_meta_ready) begin
      meta_r <= i_meta;
    end
  end

  // Rotate the beat into its output lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_valid_r <= 1'b0;
    end else if (in_fire) begin
      rot_valid_r <= 1'b1;
    end else if (rot_take) begin
      rot_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      rot_data_r   <= rotate_right(beat_t'(i_in_data), meta_r.rot);
      rot_error_r  <= i_in_error;
      rot_first_r  <= (in_count_r == '0);
      rot_last_r   <= in_last;
      rot_amount_r <= meta_r.rot;
      rot_skip_r   <= meta_r.skip_first;
      rot_flush_r  <= meta_r.flush;
      rot_drop_r   <= meta_r.drop;
      rot_head_r   <= meta_r.head;
      rot_tail_r   <= meta_r.tail;
    end
  end

  // Merge with the held beat
  assign out_free   = !out_valid_r || i_out_ready;
  assign rot_emit   = !rot_drop_r && !(rot_first_r && rot_skip_r);
  assign rot_take   = rot_valid_r && !flush_r && (!rot_emit || out_free);
  assign flush_emit = flush_r && out_free;
  assign hold_used  = !rot_first_r && (rot_amount_r != '0);

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (held_lane(rot_amount_r, lane)) begin
        merged_rot[lane] = rot_first_r ? 8'h00 : hold_r[lane];
      end else begin
        merged_rot[lane] = rot_data_r[lane];
      end
      merged_flush[lane] = held_lane(flush_rot_r, lane) ? hold_r[lane] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
      started_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (flush_emit) begin
        flush_r <= 1'b0;
        started_r <= 1'b0;
        out_valid_r <= 1'b1;
      end else begin
        if (rot_take && rot_last_r && rot_flush_r) begin
          flush_r <= 1'b1;
        end
        if (rot_take && rot_emit) begin
          started_r   <= !(rot_last_r && !rot_flush_r);
          out_valid_r <= 1'b1;
        end else if (i_out_ready) begin
          out_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rot_take) begin
      hold_r <= rot_data_r;
      hold_error_r <= rot_error_r;
    end
    if (rot_take && rot_last_r) begin
      flush_rot_r  <= rot_amount_r;
      flush_head_r <= rot_head_r;
      flush_tail_r <= rot_tail_r;
    end
    if (flush_emit) begin
      out_data_r  <= merged_flush;
      out_error_r <= hold_error_r;
      out_first_r <= !started_r;
      out_last_r  <= 1'b1;
      out_head_r  <= flush_head_r;
      out_tail_r  <= flush_tail_r;
    end else if (rot_take && rot_emit) begin
      out_data_r  <= merged_rot;
      out_error_r <= rot_error_r || (hold_used && hold_error_r);
      out_first_r <= !started_r;
      out_last_r  <= rot_last_r && !rot_flush_r;
      out_head_r  <= rot_head_r;
      out_tail_r  <= rot_tail_r;
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out_data = out_data_r;
  assign o_out_error = out_error_r;
  assign o_out_first = out_first_r;
  assign o_out_last = out_last_r;
  assign o_out_head = out_head_r;
  assign o_out_tail = out_tail_r;
  assign o_idle = !meta_valid_r && !rot_valid_r && !flush_r && !out_valid_r;

  // Assertions
  a_meta_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta_valid && o_meta_ready) |-> (i_meta.in_beats != '0))
  else $error("%m: request without beats");

  a_drop_without_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta_valid && o_meta_ready && i_meta.drop) |-> !i_meta.flush)
  else $error("%m: dropped request asks for a flush");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out_data
  ) && $stable(
      o_out_last
  )))
  else $error("%m: output beat changed before it was taken");

endmodule
