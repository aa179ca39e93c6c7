// Call write path and buffer clears

module hnl_core_write
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Engine output and the matching write addresses
    input  logic           i_out_valid,
    input  hnl_eng_out_t   i_out,
    input  logic           i_tag_valid,
    input  hnl_write_tag_t i_tag,
    output logic           o_tag_pop,

    // Buffer clears requested by the slots
    input logic [NUM_SLOTS-1:0] i_clear_valid,
    input hnl_clear_t [NUM_SLOTS-1:0] i_clear,
    output logic [NUM_SLOTS-1:0] o_clear_done,

    // Extrinsic stores
    output logic [BANKS-1:0]                  o_e1_wr_en,
    output logic [BANKS-1:0][WORD_ADDR_W-1:0] o_e1_wr_addr,
    output logic [BANKS-1:0][ EXT_WORD_W-1:0] o_e1_wr_data,
    output logic [BANKS-1:0][ EXT_WORD_W-1:0] o_e1_wr_mask,
    output logic [BANKS-1:0]                  o_e2_wr_en,
    output logic [BANKS-1:0][WORD_ADDR_W-1:0] o_e2_wr_addr,
    output logic [BANKS-1:0][ EXT_WORD_W-1:0] o_e2_wr_data,
    output logic [BANKS-1:0][ EXT_WORD_W-1:0] o_e2_wr_mask,

    // Decision stores
    output logic                                 o_e1_wr_slot,
    output logic                                 o_e2_wr_slot,
    output logic                                 o_e1_wr_clear,
    output logic                                 o_e2_wr_clear,
    output logic [NUM_SLOTS-1:0][     BANKS-1:0] o_xhat_wr_en,
    output logic [    BANKS-1:0][XHAT_ROW_W-1:0] o_xhat_wr_row,
    output logic [    BANKS-1:0]                 o_xhat_wr_bit,
    input  logic [NUM_SLOTS-1:0][     BANKS-1:0] i_xhat_old,

    // Call progress per slot
    output logic [NUM_SLOTS-1:0] o_call_done,
    output logic [NUM_SLOTS-1:0] o_changed
);

  // Crossbar stage
  logic w1_valid_r;
  logic w1_slot_r;
  hnl_comp_e w1_comp_r;
  logic w1_last_r;
  logic w1_xhat_enable_r;
  logic w1_target_r;
  logic [BANKS-1:0] w1_written_r;
  logic [BANKS-1:0][WORD_ADDR_W-1:0] w1_addr_r;
  logic [BANKS-1:0][ENTRY_W-1:0] w1_entry_r;
  logic [BANKS-1:0][EXT_W-1:0] w1_ext_r;
  logic [BANKS-1:0] w1_xhat_r;
  logic [BANKS-1:0][XHAT_ROW_W-1:0] w1_xhat_row_r;

  // Clear engine
  logic clear_active_r;
  logic clear_slot_r;
  logic clear_turn_r;
  hnl_clear_t clear_r;
  logic [BUF_WORDS_W-1:0] e1_cleared_r;
  logic [BUF_WORDS_W-1:0] e2_cleared_r;
  logic e1_clear;
  logic e2_clear;
  logic clear_finish;
  logic clear_pick;
  logic clear_pick_slot;

  logic engine_e1;
  logic engine_e2;
  logic [BANKS-1:0] xhat_write;

  assign o_tag_pop = i_out_valid;

  // Route each lane to the bank its position lives in. The bank words load in every cycle,
  // because only a valid beat reads them, and an enable would put the engine's output valid
  // on every one of their flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w1_slot_r <= 1'b0;
      w1_comp_r <= COMP_UPPER;
      w1_last_r <= 1'b0;
      w1_xhat_enable_r <= 1'b0;
      w1_target_r <= 1'b0;
    end else begin
      w1_valid_r <= i_out_valid;
      if (i_out_valid) begin
        w1_slot_r <= i_out.slot;
        w1_comp_r <= i_out.comp;
        w1_last_r <= i_out.last;
        w1_xhat_enable_r <= i_tag.xhat_enable;
        w1_target_r <= i_tag.target;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_written_r <= '0;
      w1_addr_r <= '0;
      w1_entry_r <= '0;
      w1_ext_r <= '0;
      w1_xhat_r <= '0;
      w1_xhat_row_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [ROW_OFFSET_W-1:0] offset;
        logic [EXT_W-1:0] ext;
        logic written;
        logic xhat;
        offset = '0;
        ext = '0;
        written = 1'b0;
        xhat = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_tag.perm[lane][LANE_W-1:0] == LANE_W'(bank)) begin
            offset = offset | i_tag.perm[lane][PERM_W-1:LANE_W];
            ext = ext | i_out.ext[lane];
            written = written | i_out.written[lane];
            xhat = xhat | i_out.xhat[lane];
          end
        end
        w1_written_r[bank] <= written;
        w1_addr_r[bank] <= i_tag.word_base + WORD_ADDR_W'(offset[ROW_OFFSET_W-1:ENTRY_W]);
        w1_entry_r[bank] <= offset[ENTRY_W-1:0];
        w1_ext_r[bank] <= ext;
        w1_xhat_r[bank] <= xhat;
        w1_xhat_row_r[bank] <= i_tag.xhat_base + XHAT_ROW_W'(offset);
      end
    end
  end

  // Engine writes own the port of the memory they target
  assign engine_e1 = w1_valid_r && (w1_comp_r == COMP_UPPER);
  assign engine_e2 = w1_valid_r && (w1_comp_r == COMP_LOWER);
  assign e1_clear  = clear_active_r && !engine_e1 && (e1_cleared_r != clear_r.words);
  assign e2_clear  = clear_active_r && !engine_e2 && (e2_cleared_r != clear_r.words);

  // Write extrinsics, or clear words in idle cycles
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [EXT_WORD_W-1:0] data;
      logic [EXT_WORD_W-1:0] mask;
      data = EXT_WORD_W'(w1_ext_r[bank]) << (w1_entry_r[bank] * EXT_W);
      mask = EXT_WORD_W'({EXT_W{1'b1}}) << (w1_entry_r[bank] * EXT_W);

      o_e1_wr_en[bank] = (engine_e1 && w1_written_r[bank]) || e1_clear;
      o_e1_wr_addr[bank] = engine_e1 ? w1_addr_r[bank] : clear_r.base + WORD_ADDR_W'(e1_cleared_r);
      o_e1_wr_data[bank] = engine_e1 ? data : '0;
      o_e1_wr_mask[bank] = engine_e1 ? mask : '1;

      o_e2_wr_en[bank] = (engine_e2 && w1_written_r[bank]) || e2_clear;
      o_e2_wr_addr[bank] = engine_e2 ? w1_addr_r[bank] : clear_r.base + WORD_ADDR_W'(e2_cleared_r);
      o_e2_wr_data[bank] = engine_e2 ? data : '0;
      o_e2_wr_mask[bank] = engine_e2 ? mask : '1;
    end
  end

  // Name the slot of each write for the access counts
  assign o_e1_wr_slot = engine_e1 ? w1_slot_r : clear_slot_r;
  assign o_e2_wr_slot = engine_e2 ? w1_slot_r : clear_slot_r;
  assign o_e1_wr_clear = !engine_e1;
  assign o_e2_wr_clear = !engine_e2;

  // Write the decisions of lower calls
  assign xhat_write = {BANKS{engine_e2 && w1_xhat_enable_r}} & w1_written_r;
  always_comb begin
    o_xhat_wr_en = '0;
    o_xhat_wr_en[w1_slot_r] = xhat_write;
  end
  assign o_xhat_wr_row = w1_xhat_row_r;
  assign o_xhat_wr_bit = w1_xhat_r;

  // Report the last write of a call and changed watched decisions
  always_comb begin
    o_call_done = '0;
    o_changed = '0;
    o_call_done[w1_slot_r] = w1_valid_r && w1_last_r;
    o_changed[w1_slot_r] = w1_target_r
        && ((xhat_write & (w1_xhat_r ^ i_xhat_old[w1_slot_r])) != '0);
  end

  // Take one clear request at a time, alternating between the slots
  assign clear_pick = !clear_active_r && (i_clear_valid != '0);
  assign clear_pick_slot = (i_clear_valid[0] && i_clear_valid[1]) ? clear_turn_r : i_clear_valid[1];
  assign clear_finish = clear_active_r && (e1_cleared_r == clear_r.words)
      && (e2_cleared_r == clear_r.words);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_active_r <= 1'b0;
      clear_slot_r <= 1'b0;
      clear_turn_r <= 1'b0;
      clear_r <= '0;
      e1_cleared_r <= '0;
      e2_cleared_r <= '0;
    end else begin
      if (clear_pick) begin
        clear_active_r <= 1'b1;
        clear_slot_r <= clear_pick_slot;
        clear_turn_r <= !clear_pick_slot;
        clear_r <= i_clear[clear_pick_slot];
        e1_cleared_r <= '0;
        e2_cleared_r <= '0;
      end else if (clear_finish) begin
        clear_active_r <= 1'b0;
      end else begin
        if (e1_clear) begin
          e1_cleared_r <= e1_cleared_r + 1'b1;
        end
        if (e2_clear) begin
          e2_cleared_r <= e2_cleared_r + 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_clear_done = '0;
    o_clear_done[clear_slot_r] = clear_finish;
  end

  // Assertions
  a_tag_for_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> i_tag_valid)
  else $error("%m: engine output beat without write addresses");

  a_tag_matches_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid |-> (i_tag.slot == i_out.slot) && (i_tag.comp == i_out.comp))
  else $error("%m: engine output beat out of order with its addresses");

  a_clear_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_active_r |-> i_clear_valid[clear_slot_r])
  else $error("%m: clear request withdrawn while it runs");

  a_clear_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_pick |-> i_clear[clear_pick_slot].words != '0)
  else $error("%m: clear of an empty buffer");

endmodule
