// Front-end depuncture and combine datapath

module hnl_fe_datapath
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane groups
    input  logic          i_group_valid,
    output logic          o_group_ready,
    input  hnl_fe_group_t i_group,

    // Input, stream and HARQ byte streams
    input logic [LANES-1:0][7:0] i_in_window,
    input logic [BEAT_BYTE_W-1:0] i_in_count,
    output logic [LANE_COUNT_W-1:0] o_in_consume,
    input logic [LANES-1:0][7:0] i_stream_window,
    input logic [LANE_COUNT_W-1:0] i_stream_count,
    output logic [LANE_COUNT_W-1:0] o_stream_consume,
    input logic [LANES-1:0][7:0] i_harq_window,
    input logic [BEAT_BYTE_W-1:0] i_harq_count,
    output logic [LANE_COUNT_W-1:0] o_harq_consume,

    // Combined bytes for the HARQ output
    output logic                         o_append_valid,
    input  logic                         i_append_ready,
    output logic [       LANES-1:0][7:0] o_append_bytes,
    output logic [LANE_COUNT_W-1:0]      o_append_count,
    output logic                         o_append_end,

    // Store writes of the requesting core
    output logic                           o_sys_valid,
    output logic           [SLOT_ID_W-2:0] o_sys_core,
    output hnl_sys_write_t                 o_sys,
    output logic                           o_par_valid,
    input  logic                           i_par_ready,
    output logic           [SLOT_ID_W-2:0] o_par_core,
    output hnl_par_write_t                 o_par,

    // Finished loads
    output logic         o_done_valid,
    input  logic         i_done_ready,
    output hnl_fe_done_t o_done,

    output logic o_idle
);

  typedef logic signed [7:0] byte_t;
  typedef logic signed [8:0] sum_t;
  typedef logic [LANES-1:0][LLR_W-1:0] llr_lanes_t;

  localparam sum_t HARQ_HIGH = sum_t'(HARQ_MAX);
  localparam sum_t HARQ_LOW = -sum_t'(HARQ_MAX);
  localparam byte_t LLR_HIGH = byte_t'(LLR_MAX);
  localparam byte_t LLR_LOW = -byte_t'(LLR_MAX);

  // Stage 1: bytes taken from the streams
  logic s1_valid_r;
  hnl_fe_group_t s1_group_r;
  logic [LANES-1:0][7:0] s1_in_r;
  logic [LANES-1:0][7:0] s1_harq_r;
  logic s1_move;
  logic s1_free;
  logic go;
  logic [BEAT_BYTE_W-1:0] input_count;
  logic [LANE_COUNT_W-1:0] harq_needed;

  // Stage 2: combined bytes, with a spare entry
  logic spare_valid_r;
  hnl_fe_group_t spare_group_r;
  logic [LANES-1:0][7:0] spare_combined_r;
  llr_lanes_t spare_llr_r;
  logic s2_valid_r;
  hnl_fe_group_t s2_group_r;
  logic [LANES-1:0][7:0] s2_combined_r;
  llr_lanes_t s2_llr_r;
  logic [LANES-1:0][7:0] combined;
  llr_lanes_t llr;
  logic s2_free;
  logic s2_retire;
  logic need_par;
  logic need_append;
  logic par_ok;
  logic append_ok;
  logic done_ok;

  // Outputs
  llr_lanes_t par_low_r;
  logic sys_valid_r;
  logic [SLOT_ID_W-2:0] sys_core_r;
  hnl_sys_write_t sys_r;
  logic par_valid_r;
  logic [SLOT_ID_W-2:0] par_core_r;
  hnl_par_write_t par_r;
  logic par_free;
  logic unused_fields;

  function automatic logic has_minimum(llr_lanes_t lanes);
    logic found;
    found = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      found |= (lanes[lane] == LLR_W'(1 << (LLR_W - 1)));
    end
    return found;
  endfunction

  // Take a group once its byte source and the HARQ stream hold its bytes
  assign input_count = i_group.stream ? BEAT_BYTE_W'(i_stream_count) : i_in_count;
  assign harq_needed = i_group.harq_combine ? i_group.lanes : '0;
  assign go = i_group_valid && s1_free && (input_count >= BEAT_BYTE_W'(i_group.input_bytes))
      && (i_harq_count >= BEAT_BYTE_W'(harq_needed));
  assign o_group_ready = go;
  assign o_in_consume = (go && !i_group.stream) ? i_group.input_bytes : '0;
  assign o_stream_consume = (go && i_group.stream) ? i_group.input_bytes : '0;
  assign o_harq_consume = go ? harq_needed : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (go) begin
      s1_valid_r <= 1'b1;
    end else if (s1_move) begin
      s1_valid_r <= 1'b0;
    end
  end

  // Load the stage whenever it is free, so that its 400 flops do not wait for the byte counts
  always_ff @(posedge i_clk) begin
    if (s1_free) begin
      s1_group_r <= i_group;
      s1_in_r <= i_group.stream ? i_stream_window : i_in_window;
      s1_harq_r <= i_harq_window;
    end
  end

  // Depuncture, add the stored byte, saturate the sum and then to 6 bits
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      byte_t received;
      byte_t stored;
      sum_t  sum;
      byte_t clipped;
      received = s1_group_r.keep[lane] ? byte_t'(s1_in_r[s1_group_r.source[lane]]) : byte_t'(0);
      stored = (s1_group_r.harq_combine && s1_group_r.valid[lane]) ? byte_t'(s1_harq_r[lane]) : byte_t'(0);
      sum = sum_t'(received) + sum_t'(stored);

      // Only a sum saturates: without combine the received byte is stored as it came
      if (s1_group_r.harq_combine && sum > HARQ_HIGH) begin
        clipped = byte_t'(HARQ_HIGH);
      end else if (s1_group_r.harq_combine && sum < HARQ_LOW) begin
        clipped = byte_t'(HARQ_LOW);
      end else begin
        clipped = byte_t'(sum);
      end
      combined[lane] = clipped;
      if (clipped > LLR_HIGH) begin
        llr[lane] = LLR_W'(LLR_HIGH);
      end else if (clipped < LLR_LOW) begin
        llr[lane] = LLR_W'(LLR_LOW);
      end else begin
        llr[lane] = LLR_W'(clipped);
      end
    end
  end

  // Stage 1 moves while the spare entry is empty, so its free flag and the take of a group
  // start at flops and not at the store and output readies
  assign s1_free = !s1_valid_r || !spare_valid_r;
  assign s1_move = s1_valid_r && !spare_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (s2_free) begin
        s2_valid_r <= spare_valid_r || s1_move;
      end
      if (spare_valid_r) begin
        spare_valid_r <= !s2_free;
      end else begin
        spare_valid_r <= s1_move && !s2_free;
      end
    end
  end

  // Park a moving group in the spare entry while stage 2 is held
  always_ff @(posedge i_clk) begin
    if (!spare_valid_r) begin
      spare_group_r <= s1_group_r;
      spare_combined_r <= combined;
      spare_llr_r <= llr;
    end
  end

  // Stage 2 takes the spare entry first
  always_ff @(posedge i_clk) begin
    if (s2_free) begin
      if (spare_valid_r) begin
        s2_group_r <= spare_group_r;
        s2_combined_r <= spare_combined_r;
        s2_llr_r <= spare_llr_r;
      end else begin
        s2_group_r <= s1_group_r;
        s2_combined_r <= combined;
        s2_llr_r <= llr;
      end
    end
  end

  // Stage 2 keeps the whole group, and synthesis drops the lane selects it no longer needs
  assign unused_fields = ^{s2_group_r.keep, s2_group_r.valid, s2_group_r.source, s2_group_r.input_bytes,
                           s2_group_r.harq_combine};

  // Retire into the stores, the HARQ output and the done queue together. A skipped load
  // has one empty group and writes nothing.
  assign need_par = (s2_group_r.section != SECTION_SYS) && s2_group_r.par_write && !s2_group_r.skip;
  assign need_append = s2_group_r.harq_store;
  assign par_free = !par_valid_r || i_par_ready;
  assign par_ok = !need_par || par_free;
  assign append_ok = !need_append || i_append_ready;
  assign done_ok = !s2_group_r.load_last || i_done_ready;
  assign s2_retire = s2_valid_r && par_ok && append_ok && done_ok;
  assign s2_free = !s2_valid_r || s2_retire;

  assign o_append_valid = s2_retire && need_append;
  assign o_append_bytes = s2_combined_r;
  assign o_append_count = s2_group_r.lanes;
  assign o_append_end = s2_group_r.load_last;

  assign o_done_valid = s2_retire && s2_group_r.load_last;
  assign o_done.slot_id = s2_group_r.slot_id;
  assign o_done.in_read = s2_group_r.has_input && !s2_group_r.stream;
  assign o_done.harq_combine = s2_group_r.harq_combine;
  assign o_done.harq_store = s2_group_r.harq_store;
  assign o_done.stream_error = s2_group_r.stream_error;

  // Keep the first half of a parity word
  always_ff @(posedge i_clk) begin
    if (s2_retire && (s2_group_r.section != SECTION_SYS) && !s2_group_r.par_high && !s2_group_r.skip) begin
      par_low_r <= s2_llr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sys_valid_r <= 1'b0;
      par_valid_r <= 1'b0;
    end else begin
      sys_valid_r <= s2_retire && (s2_group_r.section == SECTION_SYS);
      if (s2_retire && need_par) begin
        par_valid_r <= 1'b1;
      end else if (i_par_ready) begin
        par_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_retire && (s2_group_r.section == SECTION_SYS)) begin
      sys_core_r <= s2_group_r.slot_id[SLOT_ID_W-1:1];
      sys_r.slot <= s2_group_r.slot_id[0];
      sys_r.row <= s2_group_r.sys_row;
      sys_r.llr <= s2_llr_r;
      sys_r.xhat_row <= s2_group_r.xhat_row;
    end
    if (s2_retire && need_par) begin
      par_core_r <= s2_group_r.slot_id[SLOT_ID_W-1:1];
      par_r.addr <= s2_group_r.par_addr;
      par_r.data <= s2_group_r.par_high ? {s2_llr_r, par_low_r} : {llr_lanes_t'(0), s2_llr_r};
    end
  end

  assign o_sys_valid = sys_valid_r;
  assign o_sys_core = sys_core_r;
  assign o_sys = sys_r;
  assign o_par_valid = par_valid_r;
  assign o_par_core = par_core_r;
  assign o_par = par_r;
  assign o_idle = !s1_valid_r && !spare_valid_r && !s2_valid_r && !sys_valid_r && !par_valid_r;

  // Assertions
  a_par_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_par_valid && !i_par_ready) |=> (o_par_valid && $stable(
      o_par
  )))
  else $error("%m: parity write changed before it was taken");

  a_spare_behind_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> s2_valid_r)
  else $error("%m: spare entry held with stage 2 empty");

  a_skip_writes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && s2_group_r.skip) |-> (s2_group_r.load_last && (s2_group_r.section == SECTION_LOWER)
      && !s2_group_r.harq_combine && !s2_group_r.harq_store))
  else $error("%m: skipped load of slot %0d would write", s2_group_r.slot_id);

  a_stream_consume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_stream_consume) <= int'(i_stream_count))
  else $error("%m: consumed %0d stream bytes with %0d in the window", o_stream_consume, i_stream_count);

  a_llr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> !has_minimum(s2_llr_r))
  else $error("%m: LLR of -32 entered the stores");

endmodule
