// Front-end lane group sequencer

module hnl_fe_groups
  import hnl_pkg::*;
  import hnl_fe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Loads in order
    input  logic         i_rec_valid,
    output logic         o_rec_ready,
    input  hnl_fe_load_t i_rec,

    // Sixteen lanes a cycle
    output logic          o_group_valid,
    input  logic          i_group_ready,
    output hnl_fe_group_t o_group,

    output logic o_idle
);

  localparam int PREFIX_W = LANE_COUNT_W;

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

  // Two groups held for the datapath
  hnl_fe_group_t held_r[2];
  logic held_wr_r;
  logic held_rd_r;
  logic [1:0] held_count_r;
  logic [1:0] held_count_nxt;
  logic held_room_r;
  logic held_valid_r;
  logic take;
  logic unused_fields;

  // The systematic flag and T are taken from the record as it is loaded
  assign unused_fields = rec_r.has_systematic ^ (^rec_r.t_len);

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
  assign o_rec_ready = !active_r || (emit && load_last);
  assign phase_sum = {1'b0, phase_r} + {1'b0, rec_r.phase_step};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_rec_valid && o_rec_ready) begin
      active_r <= 1'b1;
    end else if (emit && load_last) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid && o_rec_ready) begin
      rec_r <= i_rec;
      section_r <= i_rec.has_systematic ? SECTION_SYS : SECTION_UPPER;
      group_r <= '0;
      left_r <= i_rec.has_systematic ? STEP_W'(i_rec.t_len) : i_rec.n_par;
      phase_r <= '0;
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

  // Hold the groups for the datapath in turn
  assign take = held_valid_r && i_group_ready;
  assign held_count_nxt = held_count_r + 2'(emit) - 2'(take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_wr_r <= 1'b0;
      held_rd_r <= 1'b0;
      held_count_r <= '0;
      held_room_r <= 1'b1;
      held_valid_r <= 1'b0;
    end else begin
      held_wr_r <= held_wr_r ^ emit;
      held_rd_r <= held_rd_r ^ take;
      held_count_r <= held_count_nxt;
      held_room_r <= (held_count_nxt != 2'd2);
      held_valid_r <= (held_count_nxt != '0);
    end
  end

  for (genvar entry = 0; entry < 2; entry++) begin : g_held
    always_ff @(posedge i_clk) begin
      if (emit && (held_wr_r == 1'(entry))) begin
        held_r[entry] <= group;
      end
    end
  end

  assign o_group_valid = held_valid_r;
  assign o_group = held_r[held_rd_r];
  assign o_idle = !active_r && !held_valid_r;

  // Assertions
  a_phase_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (active_r && (section_r != SECTION_SYS)) |-> (PUNCT_PERIOD_W'(phase_r) < rec_r.period))
  else $error("%m: phase %0d past period %0d", phase_r, rec_r.period);

  a_held_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_count_r <= 2'd2 && held_room_r == (held_count_r != 2'd2)
      && held_valid_r == (held_count_r != '0)
      && (held_wr_r == held_rd_r) == (held_count_r != 2'd1))
  else $error("%m: held group count %0d disagrees with its flags", held_count_r);

  a_section_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> (left_r != '0))
  else $error("%m: empty section");

endmodule
