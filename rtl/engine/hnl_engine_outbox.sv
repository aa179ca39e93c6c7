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

  typedef hnl_eng_result_t [UNIT_LANES-1:0] unit_t;

  unit_t [OUT_UNITS-1:0] units_r;
  hnl_eng_unit_tag_t [OUT_UNITS-1:0] tags_r;
  logic [UNIT_W-1:0] fill_r;
  logic [CALL_UNITS_W-1:0] left_r;

  unit_t [K_MAX-1:0] row_units;
  hnl_eng_unit_tag_t [K_MAX-1:0] row_tags;
  unit_t [OUT_UNITS-1:0] units_nxt;
  hnl_eng_unit_tag_t [OUT_UNITS-1:0] tags_nxt;
  logic [CALL_UNITS_W-1:0] call_left;
  logic [UNIT_W-1:0] append;
  logic emit;
  logic [UNIT_W-1:0] base;

  // Put the row back in position order
  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      row_units[lane/UNIT_LANES][lane%UNIT_LANES] = '0;
      for (int k = 1; k <= K_MAX; k++) begin
        if (i_k == K_W'(k) && lane < k * ROW_STEPS) begin
          row_units[lane/UNIT_LANES][lane%UNIT_LANES] = i_results[lane/k][lane%k];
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
    end
  end

  // Emit a beat whenever two units are ready
  assign emit = (fill_r >= UNIT_W'(BEAT_UNITS));
  assign base = fill_r - (emit ? UNIT_W'(BEAT_UNITS) : '0);

  always_comb begin
    for (int unit = 0; unit < OUT_UNITS; unit++) begin
      units_nxt[unit] = '0;
      tags_nxt[unit]  = '0;
      if (!emit) begin
        units_nxt[unit] = units_r[unit];
        tags_nxt[unit]  = tags_r[unit];
      end else if (unit + BEAT_UNITS < OUT_UNITS) begin
        units_nxt[unit] = units_r[unit+BEAT_UNITS];
        tags_nxt[unit]  = tags_r[unit+BEAT_UNITS];
      end
      for (int row_unit = 0; row_unit < K_MAX; row_unit++) begin
        if (row_unit < int'(append) && unit >= row_unit && base == UNIT_W'(unit - row_unit)) begin
          units_nxt[unit] = row_units[row_unit];
          tags_nxt[unit]  = row_tags[row_unit];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit || append != '0) begin
      units_r <= units_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tags_r <= '0;
      fill_r <= '0;
      left_r <= '0;
    end else begin
      if (emit || append != '0) begin
        tags_r <= tags_nxt;
        fill_r <= base + append;
      end
      if (i_valid) begin
        left_r <= call_left - CALL_UNITS_W'(append);
      end
    end
  end

  // Drive the beat from the two front units
  always_comb begin
    o_out = '0;
    o_out.slot = tags_r[0].slot;
    o_out.comp = tags_r[0].comp;
    o_out.last = tags_r[1].last;
    for (int lane = 0; lane < LANES; lane++) begin
      o_out.ext[lane] = units_r[lane/UNIT_LANES][lane%UNIT_LANES].ext;
      o_out.xhat[lane] = units_r[lane/UNIT_LANES][lane%UNIT_LANES].xhat;
      o_out.written[lane] = units_r[lane/UNIT_LANES][lane%UNIT_LANES].written;
    end
  end

  // Hold the output quiet from the first cycle of a reset
  assign o_out_valid = i_rst_n && emit;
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
      o_out_valid |-> !tags_r[0].last && tags_r[0].slot == tags_r[1].slot
      && tags_r[0].comp == tags_r[1].comp)
  else $error("%m: beat mixes two calls");

endmodule
