// Front-end lane group sequencer

module hnl_fe_groups
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Memory loads and admitted stream loads, each queue in order
    input  logic         i_mem_valid,
    output logic         o_mem_ready,
    input  hnl_fe_load_t i_mem,
    input  logic         i_stream_valid,
    output logic         o_stream_ready,
    input  hnl_fe_load_t i_stream,

    // Queue of each issued HARQ read and HARQ write request, 1 for a stream load
    input  logic i_read_order_valid,
    input  logic i_read_order_stream,
    output logic o_read_order_pop,
    input  logic i_write_order_valid,
    input  logic i_write_order_stream,
    output logic o_write_order_pop,

    // Bytes held for the loads, and the bytes the datapath takes
    input logic [ BEAT_BYTE_W-1:0] i_in_count,
    input logic [LANE_COUNT_W-1:0] i_in_consume,
    input logic [ BEAT_BYTE_W-1:0] i_harq_count,
    input logic [LANE_COUNT_W-1:0] i_harq_consume,

    // Sixteen lanes a cycle
    output logic          o_group_valid,
    input  logic          i_group_ready,
    output hnl_fe_group_t o_group,

    // A memory load at the head waits for its first bytes
    output logic o_mem_waits,

    output logic o_idle
);

  localparam int PREFIX_W = LANE_COUNT_W;

  // Load selection
  logic rec_ready;
  logic in_ahead;
  logic harq_ahead;
  logic mem_ok;
  logic stream_ok;
  logic pick_stream;
  logic take_rec;
  logic prefer_stream_r;
  logic [FE_BYTES_W-1:0] in_owed_r;
  logic [FE_BYTES_W-1:0] harq_owed_r;
  logic [FE_BYTES_W-1:0] in_taken;
  logic [FE_BYTES_W-1:0] harq_taken;
  logic [2:0][FE_BYTES_W-1:0] in_start_bytes;
  logic [2:0][FE_BYTES_W-1:0] harq_start_bytes;
  logic [1:0][2:0][FE_BYTES_W-1:0] in_sum;
  logic [1:0][2:0][FE_BYTES_W-1:0] harq_sum;
  logic [1:0] start_pick;
  hnl_fe_load_t next_rec;
  logic [FE_BYTES_W-1:0] consumed_r;

  logic active_r;
  hnl_fe_load_t rec_r;
  hnl_fe_section_e section_r;
  logic [GROUP_W-1:0] group_r;
  logic [STEP_W-1:0] left_r;
  logic [PHASE_W-1:0] phase_r;

  logic out_free;
  logic emit;
  logic section_last;
  logic load_last;
  logic [LANE_COUNT_W-1:0] lanes;
  logic [LANES-1:0] valid;
  logic [LANES-1:0] keep;
  logic [KEEP_EXT_W-1:0] pattern;
  logic [LANES:0][PREFIX_W-1:0] prefix;
  logic [PHASE_W:0] phase_sum;
  hnl_fe_group_t group;

  // Two groups held for the datapath, the next one in entry 0
  hnl_fe_group_t held_r[2];
  logic [1:0] held_count_r;
  logic [1:0] held_count_nxt;
  logic held_room_r;
  logic held_valid_r;
  logic take;
  logic unused_fields;

  // The systematic flag, T and the byte counts are taken from the record as it is loaded
  assign unused_fields = rec_r.has_systematic ^ (^rec_r.t_len) ^ (^rec_r.harq_bytes);

  // Follow the bytes that started loads still owe to the input and HARQ streams
  assign in_ahead = (FE_BYTES_W'(i_in_count) > in_owed_r);
  assign harq_ahead = (FE_BYTES_W'(i_harq_count) > harq_owed_r);

  // Sum the owed bytes for each outcome of the head group's take and of a load's
  // start ahead of both, because the take and the start come late in the cycle and
  // only select among the sums
  assign in_taken = held_r[0].stream ? '0 : FE_BYTES_W'(held_r[0].input_bytes);
  assign harq_taken = held_r[0].harq_combine ? FE_BYTES_W'(held_r[0].lanes) : '0;
  assign in_start_bytes[0] = '0;
  assign in_start_bytes[1] = (!i_mem.stream && i_mem.has_input) ? i_mem.in_bytes : '0;
  assign in_start_bytes[2] = (!i_stream.stream && i_stream.has_input) ? i_stream.in_bytes : '0;
  assign harq_start_bytes[0] = '0;
  assign harq_start_bytes[1] = i_mem.harq_combine ? i_mem.harq_bytes : '0;
  assign harq_start_bytes[2] = i_stream.harq_combine ? i_stream.harq_bytes : '0;

  always_comb begin
    for (int taken = 0; taken < 2; taken++) begin
      for (int start = 0; start < 3; start++) begin
        in_sum[taken][start] = in_owed_r - ((taken == 1) ? in_taken : '0) + in_start_bytes[start];
        harq_sum[taken][start] = harq_owed_r - ((taken == 1) ? harq_taken : '0)
            + harq_start_bytes[start];
      end
    end
  end

  assign start_pick = !take_rec ? 2'd0 : (pick_stream ? 2'd2 : 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_owed_r   <= '0;
      harq_owed_r <= '0;
    end else begin
      in_owed_r   <= in_sum[take][start_pick];
      harq_owed_r <= harq_sum[take][start_pick];
    end
  end

  // A load starts only with its first input and HARQ bytes at hand, so a started
  // load never holds the loads behind it until a read returns. A combining or storing
  // load also waits for its turn in the order its HARQ requests were issued.
  assign mem_ok = i_mem_valid && (!i_mem.has_input || in_ahead) && (!i_mem.harq_combine || (harq_ahead
      && i_read_order_valid && !i_read_order_stream)) && (!i_mem.harq_store || (i_write_order_valid
      && !i_write_order_stream));
  assign stream_ok = i_stream_valid && (!i_stream.harq_combine || (harq_ahead && i_read_order_valid
      && i_read_order_stream)) && (!i_stream.harq_store || (i_write_order_valid && i_write_order_stream));

  // Alternate between the queues when both can go
  assign pick_stream = stream_ok && (!mem_ok || prefer_stream_r);
  assign take_rec = rec_ready && (mem_ok || stream_ok);
  assign next_rec = pick_stream ? i_stream : i_mem;
  assign o_mem_ready = rec_ready && mem_ok && !pick_stream;
  assign o_stream_ready = rec_ready && pick_stream;
  assign o_read_order_pop = take_rec && next_rec.harq_combine;
  assign o_write_order_pop = take_rec && next_rec.harq_store;
  assign o_mem_waits = i_mem_valid && i_mem.has_input && !in_ahead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_stream_r <= 1'b0;
    end else if (take_rec) begin
      prefer_stream_r <= !pick_stream;
    end
  end

  // Build the current group
  assign section_last = (left_r <= STEP_W'(LANES));
  assign load_last = (section_r == SECTION_LOWER) && section_last;
  assign lanes = section_last ? LANE_COUNT_W'(left_r) : LANE_COUNT_W'(LANES);
  assign pattern = (section_r == SECTION_LOWER) ? rec_r.keep[1] : rec_r.keep[0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      valid[lane] = (lane < int'(lanes));
      if (section_r == SECTION_SYS) begin
        keep[lane] = rec_r.has_input;
      end else begin
        keep[lane] = rec_r.has_input && valid[lane] && pattern[int'(phase_r)+lane];
      end
    end
  end

  // Each kept lane takes the next input byte. The counts are a four-level
  // parallel prefix, so they do not ripple through sixteen lanes.
  always_comb begin
    logic [LANES-1:0][PREFIX_W-1:0] sums;
    for (int lane = 0; lane < LANES; lane++) begin
      sums[lane] = PREFIX_W'(keep[lane]);
    end
    for (int level = 1; level < LANES; level = level * 2) begin
      for (int lane = LANES - 1; lane >= level; lane--) begin
        sums[lane] = sums[lane] + sums[lane-level];
      end
    end
    prefix[0] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      prefix[lane+1] = sums[lane];
    end
  end

  always_comb begin
    group = '0;
    group.slot_id = rec_r.slot_id;
    group.stream = rec_r.stream;
    group.skip = rec_r.skip;
    group.stream_error = rec_r.stream_error;
    group.section = section_r;
    group.keep = keep;
    group.valid = valid;
    for (int lane = 0; lane < LANES; lane++) begin
      group.source[lane] = LANE_W'(prefix[lane]);
    end
    group.input_bytes = prefix[LANES];
    group.lanes = lanes;
    group.harq_combine = rec_r.harq_combine;
    group.harq_store = rec_r.harq_store;
    group.sys_row = rec_r.sys_row_base + STORE_ROW_W'(group_r);
    group.xhat_row = rec_r.xhat_row_base + XHAT_ROW_W'(group_r);
    group.par_addr = ((section_r == SECTION_LOWER) ? rec_r.par_lower_base : rec_r.par_upper_base)
        + PAR_ADDR_W'(group_r >> 1);
    group.par_high = group_r[0];
    group.par_write = group_r[0] || section_last;
    group.load_last = load_last;
    group.has_input = rec_r.has_input;
  end

  // Step through the sections of the load. A group is built while one of the two entries is free,
  // so that the datapath's take reaches neither the record FIFO nor the wide load registers.
  assign out_free = held_room_r;
  assign emit = active_r && out_free;
  assign rec_ready = !active_r || (emit && load_last);
  assign phase_sum = {1'b0, phase_r} + {1'b0, rec_r.phase_step};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (take_rec) begin
      active_r <= 1'b1;
    end else if (emit && load_last) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_rec) begin
      rec_r   <= next_rec;
      group_r <= '0;
      phase_r <= '0;
      if (next_rec.skip) begin
        section_r <= SECTION_LOWER;
        left_r <= STEP_W'(1);
      end else if (next_rec.has_systematic) begin
        section_r <= SECTION_SYS;
        left_r <= STEP_W'(next_rec.t_len);
      end else begin
        section_r <= SECTION_UPPER;
        left_r <= next_rec.n_par;
      end
    end else if (emit) begin
      if (section_last) begin
        section_r <= (section_r == SECTION_SYS) ? SECTION_UPPER : SECTION_LOWER;
        group_r <= '0;
        left_r <= rec_r.n_par;
        phase_r <= '0;
      end else begin
        group_r <= group_r + 1'b1;
        left_r <= left_r - STEP_W'(LANES);
        phase_r <= (phase_sum >= (PHASE_W + 1)'(rec_r.period)) ? PHASE_W'(phase_sum - (PHASE_W + 1)'(rec_r.period))
                                                               : PHASE_W'(phase_sum);
      end
    end
  end

  // Count the held groups
  assign take = held_valid_r && i_group_ready;
  assign held_count_nxt = held_count_r + 2'(emit) - 2'(take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_count_r <= '0;
      held_room_r  <= 1'b1;
      held_valid_r <= 1'b0;
    end else begin
      held_count_r <= held_count_nxt;
      held_room_r  <= (held_count_nxt != 2'd2);
      held_valid_r <= (held_count_nxt != '0);
    end
  end

  // Count the input bytes of the current load
  always_ff @(posedge i_clk) begin
    if (take_rec) begin
      consumed_r <= '0;
    end else if (emit) begin
      consumed_r <= consumed_r + FE_BYTES_W'(group.input_bytes);
    end
  end

  // Shift the second group forward on a take, so that the datapath reads its
  // group straight from flops rather than through a read pointer's select
  always_ff @(posedge i_clk) begin
    if (take && (held_count_r == 2'd2)) begin
      held_r[0] <= held_r[1];
    end else if (emit && (held_count_r == 2'(take))) begin
      held_r[0] <= group;
    end
    if (emit && (held_count_r - 2'(take) == 2'd1)) begin
      held_r[1] <= group;
    end
  end

  assign o_group_valid = held_valid_r;
  assign o_group = held_r[0];
  assign o_idle = !active_r && !held_valid_r;

  // Assertions
  a_phase_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (active_r && (section_r != SECTION_SYS)) |-> (PUNCT_PERIOD_W'(phase_r) < rec_r.period))
  else $error("%m: phase %0d past period %0d", phase_r, rec_r.period);

  a_held_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_count_r <= 2'd2 && held_room_r == (held_count_r != 2'd2)
      && held_valid_r == (held_count_r != '0))
  else $error("%m: held group count %0d disagrees with its flags", held_count_r);

`ifndef SYNTHESIS
  // Keep the emitted groups in order for the head check
  hnl_fe_group_t order_r[2];
  logic order_wr_r;
  logic order_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_wr_r <= 1'b0;
      order_rd_r <= 1'b0;
    end else begin
      order_wr_r <= order_wr_r ^ emit;
      order_rd_r <= order_rd_r ^ take;
    end
    if (emit) begin
      order_r[order_wr_r] <= group;
    end
  end

  a_head_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r |-> (o_group == order_r[order_rd_r]))
  else $error("%m: held head is not the oldest group");
`endif

  a_load_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (emit && load_last) |-> ((consumed_r + FE_BYTES_W'(group.input_bytes))
      == (rec_r.has_input ? rec_r.in_bytes : '0)))
  else
    $error(
        "%m: load of slot %0d took %0d input bytes, not %0d",
        rec_r.slot_id,
        consumed_r + FE_BYTES_W'(group.input_bytes),
        rec_r.in_bytes
    );

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_rec && next_rec.harq_combine) |-> (i_read_order_valid && (i_read_order_stream == pick_stream)))
  else $error("%m: combining load taken out of its HARQ read order");

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_rec && next_rec.harq_store) |-> (i_write_order_valid && (i_write_order_stream == pick_stream)))
  else $error("%m: storing load taken out of its HARQ write order");

  a_owed_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(i_in_consume) <= int'(in_owed_r)) && (int'(i_harq_consume) <= int'(harq_owed_r)))
  else $error("%m: datapath took bytes that no started load owes");

  a_taken_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (FE_BYTES_W'(i_in_consume) == (take ? in_taken : '0))
      && (FE_BYTES_W'(i_harq_consume) == (take ? harq_taken : '0)))
  else
    $error(
        "%m: datapath took %0d input and %0d HARQ bytes, not those of the head group",
        i_in_consume,
        i_harq_consume
    );

  a_skip_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_rec && next_rec.skip) |-> !(next_rec.has_input || next_rec.harq_combine || next_rec.harq_store))
  else $error("%m: skipped load with input or HARQ bytes");

  a_section_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> (left_r != '0))
  else $error("%m: empty section");

endmodule
