// Threshold engine output gearbox

module hnl_engine_outbox
  import hnl_pkg::*;
  import hnl_engine_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic                                   i_first,
    input  logic                                   i_last,
    input  logic                [         K_W-1:0] i_k,
    input  logic                [CALL_UNITS_W-1:0] i_units,
    input  logic                                   i_slot,
    input  hnl_comp_e                              i_comp,
    input  hnl_eng_result_row_t                    i_results,
    output logic                                   o_out_valid,
    output hnl_eng_out_t                           o_out,
    output logic                                   o_empty
);

  localparam int GROUP_LANES = 4;
  localparam int UNIT_GROUPS = UNIT_LANES / GROUP_LANES;
  localparam int OUT_GROUPS = OUT_UNITS * UNIT_GROUPS;
  localparam int ROW_GROUPS = ROW_LANES / GROUP_LANES;

  typedef hnl_eng_result_t [UNIT_LANES-1:0] unit_t;

  unit_t [OUT_UNITS-1:0] units_r;
  hnl_eng_unit_tag_t [OUT_UNITS-1:0] tags_r;
  logic [UNIT_W-1:0] fill_r;
  logic [CALL_UNITS_W-1:0] left_r;

  // The arriving row is held for a cycle and read in place from there, so that no register
  // of the vote stage selects across the buffer
  hnl_eng_result_row_t held_results_r;
  hnl_eng_unit_tag_t [K_MAX-1:0] held_tags_r;

  // One copy of the held row's k, of the unit places and of the emit flag per group of four
  // lanes. Synthesis would join equal registers and put the whole buffer back on one select
  // net, so the copies are kept.
  (* keep *) logic [ROW_GROUPS-1:0][K_MAX-1:0] held_k_r;
  (* keep *) logic [OUT_GROUPS-1:0][K_MAX-1:0] place_r;
  (* keep *) logic [OUT_GROUPS-1:0] emit_r;
  (* keep *) logic out_valid_r;

  unit_t [K_MAX-1:0] held_units;
  unit_t [OUT_UNITS-1:0] buffer;
  hnl_eng_unit_tag_t [OUT_UNITS-1:0] buffer_tags;
  hnl_eng_unit_tag_t [K_MAX-1:0] row_tags;
  unit_t [OUT_UNITS-1:0] units_nxt;
  hnl_eng_unit_tag_t [OUT_UNITS-1:0] tags_nxt;
  logic [K_MAX-1:0] row_k;
  logic [OUT_GROUPS-1:0][K_MAX-1:0] place_nxt;
  logic [CALL_UNITS_W-1:0] call_left;
  logic [UNIT_W-1:0] append;
  logic emit;
  logic [UNIT_W-1:0] base;
  logic [UNIT_W-1:0] fill_nxt;

  // Put the held row back in position order
  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      held_units[lane/UNIT_LANES][lane%UNIT_LANES] = '0;
      for (int k = 1; k <= K_MAX; k++) begin
        if (held_k_r[lane/GROUP_LANES][k-1] && lane < k * ROW_STEPS) begin
          held_units[lane/UNIT_LANES][lane%UNIT_LANES] = held_results_r[lane/k][lane%k];
        end
      end
    end
  end

  // Read the buffer with the held units in their places
  always_comb begin
    for (int unit = 0; unit < OUT_UNITS; unit++) begin
      for (int lane = 0; lane < UNIT_LANES; lane++) begin
        buffer[unit][lane] = units_r[unit][lane];
        for (int row_unit = 0; row_unit < K_MAX; row_unit++) begin
          if (place_r[(unit*UNIT_LANES+lane)/GROUP_LANES][row_unit]) begin
            buffer[unit][lane] = held_units[row_unit][lane];
          end
        end
      end
      buffer_tags[unit] = tags_r[unit];
      for (int row_unit = 0; row_unit < K_MAX; row_unit++) begin
        if (place_r[unit*UNIT_GROUPS][row_unit]) begin
          buffer_tags[unit] = held_tags_r[row_unit];
        end
      end
    end
  end

  // Append the units that fall inside the block
  assign call_left = i_first ? i_units : left_r;

  always_comb begin
    append = '0;
    if (i_valid) begin
      append = (CALL_UNITS_W'(i_k) < call_left) ? UNIT_W'(i_k) : UNIT_W'(call_left);
    end
  end

  always_comb begin
    for (int unit = 0; unit < K_MAX; unit++) begin
      row_tags[unit].slot = i_slot;
      row_tags[unit].comp = i_comp;
      row_tags[unit].last = (call_left == CALL_UNITS_W'(append)) && (unit + 1 == int'(append));
      row_k[unit] = i_valid && (i_k == K_W'(unit + 1));
    end
  end

  // Emit a beat whenever two units are ready
  assign emit = (fill_r >= UNIT_W'(BEAT_UNITS));
  assign base = fill_r - (emit ? UNIT_W'(BEAT_UNITS) : '0);
  assign fill_nxt = base + append;

  // Place the arriving units behind those that stay
  always_comb begin
    for (int group = 0; group < OUT_GROUPS; group++) begin
      for (int row_unit = 0; row_unit < K_MAX; row_unit++) begin
        place_nxt[group][row_unit] = (row_unit < int'(append)) && (group / UNIT_GROUPS >= row_unit)
            && (base == UNIT_W'(group / UNIT_GROUPS - row_unit));
      end
    end
  end

  // Drop the emitted beat
  always_comb begin
    for (int unit = 0; unit < OUT_UNITS; unit++) begin
      for (int lane = 0; lane < UNIT_LANES; lane++) begin
        units_nxt[unit][lane] = buffer[unit][lane];
        if (emit_r[(unit*UNIT_LANES+lane)/GROUP_LANES]) begin
          units_nxt[unit][lane] = (unit + BEAT_UNITS < OUT_UNITS) ? buffer[unit+BEAT_UNITS][lane] : '0;
        end
      end
      tags_nxt[unit] = buffer_tags[unit];
      if (emit_r[unit*UNIT_GROUPS]) begin
        tags_nxt[unit] = (unit + BEAT_UNITS < OUT_UNITS) ? buffer_tags[unit+BEAT_UNITS] : '0;
      end
    end
  end

  // Take every row without an enable, because an enable would put the vote's row valid on all
  // of the held row's flops
  always_ff @(posedge i_clk) begin
    held_results_r <= i_results;
    for (int unit = 0; unit < OUT_UNITS; unit++) begin
      for (int lane = 0; lane < UNIT_LANES; lane++) begin
        if (emit_r[(unit*UNIT_LANES+lane)/GROUP_LANES]
            || (place_r[(unit*UNIT_LANES+lane)/GROUP_LANES] != '0)) begin
          units_r[unit][lane] <= units_nxt[unit][lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tags_r <= '0;
      fill_r <= '0;
      left_r <= '0;
      held_tags_r <= '0;
      held_k_r <= '0;
      place_r <= '0;
      emit_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      for (int unit = 0; unit < OUT_UNITS; unit++) begin
        if (emit_r[unit*UNIT_GROUPS] || (place_r[unit*UNIT_GROUPS] != '0)) begin
          tags_r[unit] <= tags_nxt[unit];
        end
      end
      if (emit || append != '0) begin
        fill_r <= fill_nxt;
      end
      held_tags_r <= row_tags;
      held_k_r <= {ROW_GROUPS{row_k}};
      place_r <= place_nxt;
      emit_r <= {OUT_GROUPS{fill_nxt >= UNIT_W'(BEAT_UNITS)}};
      out_valid_r <= (fill_nxt >= UNIT_W'(BEAT_UNITS));
      if (i_valid) begin
        left_r <= call_left - CALL_UNITS_W'(append);
      end
    end
  end

  // Drive the beat from the two front units
  always_comb begin
    o_out = '0;
    o_out.slot = buffer_tags[0].slot;
    o_out.comp = buffer_tags[0].comp;
    o_out.last = buffer_tags[1].last;
    for (int lane = 0; lane < LANES; lane++) begin
      o_out.ext[lane] = buffer[lane/UNIT_LANES][lane%UNIT_LANES].ext;
      o_out.xhat[lane] = buffer[lane/UNIT_LANES][lane%UNIT_LANES].xhat;
      o_out.written[lane] = buffer[lane/UNIT_LANES][lane%UNIT_LANES].written;
    end
  end

  // Hold the output quiet from the first cycle of a reset
  assign o_out_valid = i_rst_n && out_valid_r;
  assign o_empty = (fill_r == '0);

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(base) + int'(append) <= OUT_UNITS)
  else $error("%m: output buffer overflow");

  a_call_units_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> left_r != '0)
  else $error("%m: vote row past the end of its block");

  a_last_row_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_last |-> call_left == CALL_UNITS_W'(append))
  else $error("%m: call ended with %0d units unwritten", call_left - CALL_UNITS_W'(append));

  a_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> left_r == '0)
  else $error("%m: call started before the previous one ended");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_out_valid)
  else $error("%m: output beat in reset");

  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> !$isunknown(o_out))
  else $error("%m: output beat is X");

  a_beat_one_call :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid |-> !buffer_tags[0].last && buffer_tags[0].slot == buffer_tags[1].slot
      && buffer_tags[0].comp == buffer_tags[1].comp)
  else $error("%m: beat mixes two calls");

  a_emit_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_r == {OUT_GROUPS{emit}} && out_valid_r == emit)
  else $error("%m: emit copies disagree with the fill level");

  a_k_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_k_r == {ROW_GROUPS{held_k_r[0]}} && $onehot0(
      held_k_r[0]
  ))
  else $error("%m: copies of the held row's k disagree");

  for (genvar unit = 0; unit < OUT_UNITS; unit++) begin : g_place_checks
    a_unit_places :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        place_r[unit*UNIT_GROUPS+:UNIT_GROUPS] == {UNIT_GROUPS{place_r[unit*UNIT_GROUPS]}}
        && $onehot0(
        place_r[unit*UNIT_GROUPS]
    ))
    else $error("%m: unit %0d has two places", unit);
  end

endmodule
