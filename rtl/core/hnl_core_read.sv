// Call read path

module hnl_core_read
  import hnl_pkg::*;
  import hnl_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Issued calls
    input  logic           i_call_valid,
    input  hnl_read_call_t i_call,
    output logic           o_call_ready,

    // Permutation rows
    output logic            [NUM_SLOTS-1:0] o_perm_rd_valid,
    output logic            [  GROUP_W-1:0] o_perm_rd_row,
    input  hnl_perm_group_t [NUM_SLOTS-1:0] i_perm_rd_data,

    // Store reads, one word per bank
    output logic [BANKS-1:0]                  o_sys_rd_en,
    output logic [BANKS-1:0]                  o_e1_rd_en,
    output logic [BANKS-1:0]                  o_e2_rd_en,
    output logic [BANKS-1:0][WORD_ADDR_W-1:0] o_rd_addr,
    input  logic [BANKS-1:0][ SYS_WORD_W-1:0] i_sys_rd_data,
    input  logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e1_rd_data,
    input  logic [BANKS-1:0][ EXT_WORD_W-1:0] i_e2_rd_data,

    // Engine input beats
    output logic        o_in_valid,
    output hnl_eng_in_t o_in,
    input  logic        i_in_ready,

    // Write addresses for the write path
    output logic           o_tag_valid,
    output hnl_write_tag_t o_tag,
    input  logic           i_tag_pop
);

  localparam int IN_COUNT_W = $clog2(IN_FIFO_DEPTH + 1);
  localparam int TAG_COUNT_W = $clog2(DELAY_DEPTH + 1);

  // Group sequencer
  logic busy_r;
  hnl_read_call_t call_r;
  logic [GROUP_W-1:0] group_r;
  logic [SUBBLOCK_IDX_W-1:0] sub_r;
  logic [IN_COUNT_W-1:0] in_pending_r;
  logic [TAG_COUNT_W-1:0] tag_pending_r;
  logic issue;
  logic last_group;
  logic group_known_zero;
  logic perm_needed;
  logic [SUBBLOCK_SLOTS-1:0] known_zero_padded;
  logic [SUBBLOCK_SLOTS-1:0][WORD_ADDR_W-1:0] word_base_padded;
  logic [SUBBLOCK_SLOTS-1:0][XHAT_ROW_W-1:0] xhat_base_padded;
  logic [SUBBLOCK_SLOTS-1:0] xhat_enable_padded;
  logic [SUBBLOCK_SLOTS-1:0] target_padded;
  logic [SUBBLOCK_SLOTS-1:0][GROUP_W-1:0] sub_start_padded;

  // Permutation stage
  logic s1_valid_r;
  logic s1_slot_r;
  hnl_comp_e s1_comp_r;
  logic s1_perm_r;
  logic s1_known_zero_r;
  logic s1_last_r;
  logic [GROUP_W-1:0] s1_group_r;
  logic [WORD_ADDR_W-1:0] s1_word_base_r;
  logic [XHAT_ROW_W-1:0] s1_xhat_base_r;
  logic s1_xhat_enable_r;
  logic s1_target_r;
  hnl_perm_group_t s1_perm;

  // Bank address stage
  logic s2_valid_r;
  hnl_comp_e s2_comp_r;
  logic s2_known_zero_r;
  logic s2_last_r;
  logic [BANKS-1:0][WORD_ADDR_W-1:0] s2_addr_r;
  logic [BANKS-1:0][ENTRY_W-1:0] s2_entry_r;
  logic [LANES-1:0][LANE_W-1:0] s2_bank_r;

  // Crossbar stage
  logic s3_valid_r;
  hnl_comp_e s3_comp_r;
  logic s3_known_zero_r;
  logic s3_last_r;
  logic [BANKS-1:0][ENTRY_W-1:0] s3_entry_r;
  logic [LANES-1:0][LANE_W-1:0] s3_bank_r;
  hnl_eng_in_t s3_beat;

  logic fifo_ready;
  logic engine_pop;

  // Widen the sub-block fields to every value of the sub-block index
  assign known_zero_padded = {1'b1, call_r.known_zero};
  assign word_base_padded = {WORD_ADDR_W'(0), call_r.word_base};
  assign xhat_base_padded = {XHAT_ROW_W'(0), call_r.xhat_base};
  assign xhat_enable_padded = {1'b0, call_r.xhat_enable};
  assign target_padded = {1'b0, call_r.target};
  assign sub_start_padded = {call_r.groups, call_r.sub_start, call_r.groups};

  // Issue a group when the input FIFO and the delay line have room for it
  assign last_group = (group_r == call_r.groups - GROUP_W'(1));
  assign issue = busy_r && (in_pending_r < IN_COUNT_W'(IN_FIFO_DEPTH))
      && (tag_pending_r < TAG_COUNT_W'(DELAY_DEPTH));
  assign group_known_zero = known_zero_padded[sub_r];
  assign perm_needed = (call_r.comp == COMP_LOWER) && !group_known_zero;
  assign o_call_ready = !busy_r;
  assign engine_pop = o_in_valid && i_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      call_r <= '0;
      group_r <= '0;
      sub_r <= '0;
      in_pending_r <= '0;
      tag_pending_r <= '0;
    end else begin
      // Step through the groups of the call
      if (i_call_valid && o_call_ready) begin
        busy_r  <= 1'b1;
        call_r  <= i_call;
        group_r <= '0;
        sub_r   <= '0;
      end else if (issue) begin
        group_r <= group_r + 1'b1;
        if ((int'(sub_r) < MSC_MAX) && (group_r + 1'b1 == sub_start_padded[sub_r+1'b1])) begin
          sub_r <= sub_r + 1'b1;
        end
        if (last_group) begin
          busy_r <= 1'b0;
        end
      end

      // Count groups between issue and their consumers
      in_pending_r  <= in_pending_r + IN_COUNT_W'(issue) - IN_COUNT_W'(engine_pop);
      tag_pending_r <= tag_pending_r + TAG_COUNT_W'(issue) - TAG_COUNT_W'(i_tag_pop);
    end
  end

  // Read the permutation row of a lower call
  always_comb begin
    o_perm_rd_valid = '0;
    o_perm_rd_valid[call_r.slot] = issue && perm_needed;
  end
  assign o_perm_rd_row = group_r | (GROUP_W'(call_r.perm_half) << $clog2(PERM_HALF_ROWS));

  // Register the group for the permutation stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_slot_r <= 1'b0;
      s1_comp_r <= COMP_UPPER;
      s1_perm_r <= 1'b0;
      s1_known_zero_r <= 1'b0;
      s1_last_r <= 1'b0;
      s1_group_r <= '0;
      s1_word_base_r <= '0;
      s1_xhat_base_r <= '0;
      s1_xhat_enable_r <= 1'b0;
      s1_target_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      if (issue) begin
        s1_slot_r <= call_r.slot;
        s1_comp_r <= call_r.comp;
        s1_perm_r <= perm_needed;
        s1_known_zero_r <= group_known_zero;
        s1_last_r <= last_group;
        s1_group_r <= group_r;
        s1_word_base_r <= word_base_padded[sub_r];
        s1_xhat_base_r <= xhat_base_padded[sub_r];
        s1_xhat_enable_r <= xhat_enable_padded[sub_r];
        s1_target_r <= target_padded[sub_r];
      end
    end
  end

  // Use natural order for upper calls and zero blocks
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s1_perm[lane] = PERM_W'({s1_group_r, LANE_W'(lane)});
    end
    if (s1_perm_r) begin
      s1_perm = i_perm_rd_data[s1_slot_r];
    end
  end

  // Form each bank's word address from the lane that maps to it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_comp_r <= COMP_UPPER;
      s2_known_zero_r <= 1'b0;
      s2_last_r <= 1'b0;
      s2_addr_r <= '0;
      s2_entry_r <= '0;
      s2_bank_r <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      if (s1_valid_r) begin
        s2_comp_r <= s1_comp_r;
        s2_known_zero_r <= s1_known_zero_r;
        s2_last_r <= s1_last_r;
        for (int bank = 0; bank < BANKS; bank++) begin
          logic [ROW_OFFSET_W-1:0] offset;
          offset = '0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (s1_perm[lane][LANE_W-1:0] == LANE_W'(bank)) begin
              offset = offset | s1_perm[lane][PERM_W-1:LANE_W];
            end
          end
          s2_addr_r[bank]  <= s1_word_base_r + WORD_ADDR_W'(offset[ROW_OFFSET_W-1:ENTRY_W]);
          s2_entry_r[bank] <= offset[ENTRY_W-1:0];
        end
        for (int lane = 0; lane < LANES; lane++) begin
          s2_bank_r[lane] <= s1_perm[lane][LANE_W-1:0];
        end
      end
    end
  end

  // Push the write addresses in group order
  assign o_tag_valid = s1_valid_r;
  assign o_tag.slot = s1_slot_r;
  assign o_tag.comp = s1_comp_r;
  assign o_tag.perm = s1_perm;
  assign o_tag.word_base = s1_word_base_r;
  assign o_tag.xhat_base = s1_xhat_base_r;
  assign o_tag.xhat_enable = s1_xhat_enable_r;
  assign o_tag.target = s1_target_r;

  // Read the stores
  assign o_rd_addr = s2_addr_r;
  assign o_sys_rd_en = {BANKS{s2_valid_r && !s2_known_zero_r}};
  assign o_e1_rd_en = {BANKS{s2_valid_r && !s2_known_zero_r && (s2_comp_r == COMP_LOWER)}};
  assign o_e2_rd_en = {BANKS{s2_valid_r && !s2_known_zero_r && (s2_comp_r == COMP_UPPER)}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_comp_r <= COMP_UPPER;
      s3_known_zero_r <= 1'b0;
      s3_last_r <= 1'b0;
      s3_entry_r <= '0;
      s3_bank_r <= '0;
    end else begin
      s3_valid_r <= s2_valid_r;
      if (s2_valid_r) begin
        s3_comp_r <= s2_comp_r;
        s3_known_zero_r <= s2_known_zero_r;
        s3_last_r <= s2_last_r;
        s3_entry_r <= s2_entry_r;
        s3_bank_r <= s2_bank_r;
      end
    end
  end

  // Pick each bank's entry and route banks to lanes
  always_comb begin
    logic [BANKS-1:0][LLR_W-1:0] bank_llr;
    logic [BANKS-1:0][EXT_W-1:0] bank_ext;
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_llr[bank] = i_sys_rd_data[bank][s3_entry_r[bank]*LLR_W+:LLR_W];
      if (s3_comp_r == COMP_LOWER) begin
        bank_ext[bank] = i_e1_rd_data[bank][s3_entry_r[bank]*EXT_W+:EXT_W];
      end else begin
        bank_ext[bank] = i_e2_rd_data[bank][s3_entry_r[bank]*EXT_W+:EXT_W];
      end
    end
    s3_beat = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!s3_known_zero_r) begin
        s3_beat.llr[lane] = bank_llr[s3_bank_r[lane]];
        s3_beat.apriori[lane] = bank_ext[s3_bank_r[lane]];
      end
    end
    s3_beat.known_zero = {LANES{s3_known_zero_r}};
    s3_beat.last = s3_last_r;
  end

  // Queue beats for the engine
  hnl_sync_fifo #(
      .DEPTH(IN_FIFO_DEPTH),
      .WIDTH($bits(hnl_eng_in_t))
  ) u_in_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_valid_r),
      .o_ready(fifo_ready),
      .i_data (s3_beat),
      .o_valid(o_in_valid),
      .i_ready(i_in_ready),
      .o_data (o_in)
  );

  // Find the banks a permutation group covers
  function automatic logic [BANKS-1:0] perm_banks(hnl_perm_group_t perm);
    logic [BANKS-1:0] seen;
    seen = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      seen[perm[lane][LANE_W-1:0]] = 1'b1;
    end
    return seen;
  endfunction

  // Assertions
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> fifo_ready)
  else $error("%m: engine input FIFO overflow");

  a_call_between_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_call_valid && o_call_ready |-> i_call.groups != '0)
  else $error("%m: call without groups");

  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(in_pending_r) <= IN_FIFO_DEPTH && int'(tag_pending_r) <= DELAY_DEPTH)
  else $error("%m: more groups in flight than the queues hold");

  a_lanes_distinct_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> (perm_banks(
      s1_perm
  ) == '1))
  else $error("%m: permutation group does not cover every bank");

endmodule
