// Window scheduler of one job slot

module hnl_core_window
  import hnl_pkg::*;
  import hnl_core_pkg::*;
#(
    parameter int SLOT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chain
    input  logic                              i_start,
    input  logic                              i_release,
    input  hnl_profile_full_t                 i_profile,
    input  logic              [  CHAIN_W-1:0] i_chain_len,
    input  logic                              i_flag_et,
    input  logic              [BUF_IDX_W-1:0] i_origin_sys,
    input  logic              [BUF_IDX_W-1:0] i_origin_ring,
    input  logic                              i_perm_half,
    input  logic                              i_stop,
    output logic                              o_finished,
    output logic                              o_stopped,
    output logic                              o_call_busy,
    output logic              [  CHAIN_W-1:0] o_target,

    // Calls
    output logic      o_call_valid,
    output hnl_call_t o_call,
    input  logic      i_call_grant,
    input  logic      i_call_done,
    input  logic      i_changed,

    // Load scoreboard
    input logic [COLUMN_W-1:0] i_loaded,

    // Verdict CRC check of the target and block t+1
    output logic                                    o_check_start,
    output logic                                    o_check_next,
    output logic [CHECK_BLOCKS-1:0][XHAT_ROW_W-1:0] o_check_base,
    input  logic                                    i_check_done,
    input  logic [CHECK_BLOCKS-1:0]                 i_check_pass,

    // Finished target block
    output logic           o_block_valid,
    output hnl_out_block_t o_block,
    input  logic           i_block_ready
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_PREP,
    W_READY,
    W_SWEEP_END,
    W_CHECK,
    W_DECIDE,
    W_HANDOFF,
    W_SHIFT,
    W_FINISHED,
    W_STOPPED
  } hnl_window_state_e;

  localparam int SYS_RING_MAX = W_MAX + MSC_MAX + 1;
  localparam int XHAT_RING_MAX = W_MAX + 1;

  hnl_window_state_e state_r;
  hnl_window_state_e state_nxt;

  // Window position
  logic [CHAIN_W-1:0] target_r;
  logic [WIN_W-1:0] ncols_r;
  logic [IH_W-1:0] sweep_r;
  logic [WIN_W-1:0] col_pos_r;
  logic [IV_W-1:0] exchange_r;
  hnl_comp_e comp_r;
  logic call_busy_r;
  logic changed_r;
  logic crc_pass_r;
  logic evaluate_r;
  hnl_blk_stop_e stop_reason_r;
  logic [CALL_COUNT_W-1:0] block_calls_r;

  // Ring positions of the target block
  logic [BUF_IDX_W-1:0] sys_idx_r;
  logic [BUF_IDX_W-1:0] xhat_idx_r;
  logic [BUF_IDX_W-1:0] par_idx_r;

  // Base address of each ring entry
  logic [SYS_RING_MAX-1:0][WORD_ADDR_W-1:0] sys_base_r;
  logic [XHAT_RING_MAX-1:0][XHAT_ROW_W-1:0] xhat_base_r;
  logic [XHAT_RING_MAX-1:0][PAR_ADDR_W-1:0] par_base_r;

  // Call candidate
  hnl_call_t cand_r;
  hnl_call_t cand_nxt;
  logic [COLUMN_W-1:0] cand_column_r;
  logic [COLUMN_W-1:0] column_nxt;

  // Profile views
  logic [WIN_W-1:0] w;
  logic [MSC_W-1:0] msc;
  logic [BUF_IDX_W-1:0] sys_ring;
  logic [BUF_IDX_W-1:0] xhat_ring;
  logic [BUF_WORDS_W-1:0] buf_words;
  logic [5:0] crc_len;
  logic first_reverse;
  logic forward;
  logic next_present;
  logic check_next;
  logic [BUF_IDX_W-1:0] next_idx;
  logic last_call;
  logic column_ready;
  logic evaluate_now;
  logic stop_now;
  logic [COLUMN_W-1:0] remaining_nxt;
  logic [WIN_W-1:0] ncols_nxt;

  assign w = i_profile.fields.w;
  assign msc = i_profile.fields.msc;
  assign sys_ring = BUF_IDX_W'(w) + BUF_IDX_W'(msc) + BUF_IDX_W'(1);
  assign xhat_ring = BUF_IDX_W'(w) + BUF_IDX_W'(1);
  assign buf_words = BUF_WORDS_W'(i_profile.derived.buf_rows >> $clog2(BUF_ROW_ALIGN));
  assign crc_len = i_profile.derived.crc_len;

  // Sweep direction
  assign first_reverse = i_flag_et && i_profile.fields.first_reverse;
  assign forward = sweep_r[0] ^ first_reverse;

  // Select the decision-store base of a ring entry
  function automatic logic [XHAT_ROW_W-1:0] xhat_base(logic [BUF_IDX_W-1:0] index);
    logic [XHAT_ROW_W-1:0] base;
    base = '0;
    for (int entry = 0; entry < XHAT_RING_MAX; entry++) begin
      if (index == BUF_IDX_W'(entry)) begin
        base = xhat_base_r[entry];
      end
    end
    return base;
  endfunction

  // Step a ring index by a small signed offset
  function automatic logic [BUF_IDX_W-1:0] ring_add(
      logic [BUF_IDX_W-1:0] index, logic signed [BUF_IDX_W+1:0] offset, logic [BUF_IDX_W-1:0] size);
    logic signed [BUF_IDX_W+1:0] sum;
    sum = $signed({2'b00, index}) + offset;
    if (sum < 0) begin
      sum = sum + $signed({2'b00, size});
    end else if (sum >= $signed({2'b00, size})) begin
      sum = sum - $signed({2'b00, size});
    end
    return BUF_IDX_W'(sum);
  endfunction

  // Columns of the window at a target
  function automatic logic [WIN_W-1:0] window_columns(logic [COLUMN_W-1:0] remaining,
                                                      logic [WIN_W-1:0] width);
    return (remaining < COLUMN_W'(width)) ? WIN_W'(remaining) : width;
  endfunction

  // Build the call at the current window position
  always_comb begin
    logic [WIN_W-1:0] offset;
    logic signed [BLOCK_W-1:0] block;
    logic [BUF_IDX_W-1:0] sys_idx;
    logic [BUF_IDX_W-1:0] xhat_idx;
    logic [BUF_IDX_W-1:0] par_idx;
    logic signed [BUF_IDX_W+1:0] block_offset;

    offset = forward ? col_pos_r : ncols_r - WIN_W'(1) - col_pos_r;
    column_nxt = COLUMN_W'(target_r) + COLUMN_W'(offset);
    cand_nxt = '0;

    // Engine fields
    cand_nxt.engine.slot = 1'(SLOT);
    cand_nxt.engine.comp = comp_r;
    cand_nxt.engine.k = i_profile.fields.k;
    cand_nxt.engine.m = i_profile.fields.m;
    cand_nxt.engine.j = i_profile.fields.j;
    cand_nxt.engine.taps = i_profile.fields.taps;
    cand_nxt.engine.feedback = i_profile.fields.feedback;
    cand_nxt.engine.offset = i_profile.fields.offset;
    cand_nxt.engine.scale = i_profile.fields.scale;
    cand_nxt.engine.t_len = i_profile.fields.t_len;
    cand_nxt.engine.steps = i_profile.derived.steps;
    cand_nxt.engine.n_par = i_profile.derived.n_par;

    // Group layout
    cand_nxt.read.slot = 1'(SLOT);
    cand_nxt.read.comp = comp_r;
    cand_nxt.read.groups = i_profile.derived.groups;
    cand_nxt.read.perm_half = i_perm_half;
    for (int sub = 1; sub <= MSC_MAX; sub++) begin
      cand_nxt.read.sub_start[sub] = (sub <= int'(msc)) ? i_profile.derived.sub_start[sub]
                                                   : i_profile.derived.groups;
    end

    // Block buffers of each sub-block
    for (int sub = 0; sub <= MSC_MAX; sub++) begin
      block_offset = $signed({3'b000, offset}) - (BUF_IDX_W + 2)'(sub);
      block = $signed(BLOCK_W'(target_r)) + BLOCK_W'(block_offset);
      sys_idx = ring_add(sys_idx_r, block_offset, sys_ring);
      xhat_idx = ring_add(xhat_idx_r, (block_offset < 0) ? '0 : block_offset, xhat_ring);
      cand_nxt.read.known_zero[sub] = (sub > int'(msc)) || (block < 0) ||
          (block >= $signed(BLOCK_W'(i_chain_len)));
      for (int entry = 0; entry < SYS_RING_MAX; entry++) begin
        if (sys_idx == BUF_IDX_W'(entry)) begin
          cand_nxt.read.word_base[sub] = sys_base_r[entry];
        end
      end
      cand_nxt.read.xhat_base[sub] = xhat_base(xhat_idx);
      cand_nxt.read.xhat_enable[sub] = (comp_r == COMP_LOWER) && (block_offset >= 0)
          && !cand_nxt.read.known_zero[sub];
      cand_nxt.read.target[sub] = i_profile.fields.change_window ? cand_nxt.read.xhat_enable[sub]
                                                                 : (block_offset == 0);
    end

    // Parity of the column
    par_idx = ring_add(par_idx_r, $signed({3'b000, offset}), xhat_ring);
    for (int entry = 0; entry < XHAT_RING_MAX; entry++) begin
      if (par_idx == BUF_IDX_W'(entry)) begin
        cand_nxt.par.base = par_base_r[entry];
      end
    end
    cand_nxt.par.base = cand_nxt.par.base
        + PAR_ADDR_W'(PAR_REGION_WORDS * (2 * SLOT + int'(comp_r)));
    cand_nxt.par.words = i_profile.derived.par_words;
  end

  // Decide the sweep end
  assign last_call = (comp_r == COMP_LOWER) && (exchange_r == i_profile.fields.iv - IV_W'(1))
      && (col_pos_r == ncols_r - WIN_W'(1));
  assign column_ready = i_loaded > cand_column_r;
  assign evaluate_now = i_flag_et && (sweep_r >= i_profile.fields.min_sweeps);
  assign stop_now = evaluate_r && (((crc_len != '0) && crc_pass_r) || !changed_r);
  assign next_present = (CHAIN_W'(target_r + 1'b1) != i_chain_len);
  assign check_next = i_profile.fields.crc_next && next_present;
  assign next_idx = ring_add(xhat_idx_r, 6'sd1, xhat_ring);
  assign remaining_nxt = COLUMN_W'(i_chain_len) + COLUMN_W'(msc) - COLUMN_W'(target_r)
      - COLUMN_W'(1);
  assign ncols_nxt = window_columns(remaining_nxt, w);

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      W_IDLE: begin
        if (i_start) begin
          state_nxt = W_PREP;
        end
      end
      W_PREP: begin
        state_nxt = W_READY;
      end
      W_READY: begin
        if (i_call_grant) begin
          state_nxt = last_call ? W_SWEEP_END : W_PREP;
        end else if (i_stop) begin
          state_nxt = W_STOPPED;
        end
      end
      W_SWEEP_END: begin
        if (!call_busy_r) begin
          state_nxt = (evaluate_now && (crc_len != '0)) ? W_CHECK : W_DECIDE;
        end
      end
      W_CHECK: begin
        if (i_check_done) begin
          state_nxt = W_DECIDE;
        end
      end
      W_DECIDE: begin
        state_nxt = (stop_now || (sweep_r == i_profile.fields.ih)) ? W_HANDOFF : W_PREP;
      end
      W_HANDOFF: begin
        if (i_block_ready) begin
          state_nxt = W_SHIFT;
        end
      end
      W_SHIFT: begin
        state_nxt = (CHAIN_W'(target_r + 1'b1) == i_chain_len) ? W_FINISHED : W_PREP;
      end
      W_FINISHED, W_STOPPED: begin
        if (i_release) begin
          state_nxt = W_IDLE;
        end
      end
      default: state_nxt = W_IDLE;
    endcase
  end

  // Update the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
      target_r <= '0;
      ncols_r <= '0;
      sweep_r <= '0;
      col_pos_r <= '0;
      exchange_r <= '0;
      comp_r <= COMP_UPPER;
      call_busy_r <= 1'b0;
      changed_r <= 1'b0;
      crc_pass_r <= 1'b0;
      evaluate_r <= 1'b0;
      stop_reason_r <= BLK_STOP_ALL_SWEEPS;
      block_calls_r <= '0;
      sys_idx_r <= '0;
      xhat_idx_r <= '0;
      par_idx_r <= '0;
      sys_base_r <= '0;
      xhat_base_r <= '0;
      par_base_r <= '0;
      cand_r <= '0;
      cand_column_r <= '0;
    end else begin
      state_r <= state_nxt;

      // Track the call in flight
      if (i_call_grant) begin
        call_busy_r <= 1'b1;
      end else if (i_call_done) begin
        call_busy_r <= 1'b0;
      end

      // Collect target-block changes of the sweep
      if (i_changed) begin
        changed_r <= 1'b1;
      end

      case (state_r)
        W_IDLE: begin
          if (i_start) begin
            target_r <= '0;
            ncols_r <= window_columns(COLUMN_W'(i_chain_len) + COLUMN_W'(msc), w);
            sweep_r <= IH_W'(1);
            col_pos_r <= '0;
            exchange_r <= '0;
            comp_r <= COMP_UPPER;
            changed_r <= 1'b0;
            block_calls_r <= '0;
            sys_idx_r <= i_origin_sys;
            xhat_idx_r <= i_origin_ring;
            par_idx_r <= i_origin_ring;

            // Fill the base tables. Calls only select an entry, which keeps the
            // multiplies off the path into the candidate.
            for (int entry = 0; entry < SYS_RING_MAX; entry++) begin
              sys_base_r[entry] <= WORD_ADDR_W'(SLOT * SLOT_WORDS)
                  + WORD_ADDR_W'(entry) * WORD_ADDR_W'(buf_words);
            end
            for (int entry = 0; entry < XHAT_RING_MAX; entry++) begin
              xhat_base_r[entry] <= XHAT_ROW_W'(entry) * XHAT_ROW_W'(i_profile.derived.groups);
              par_base_r[entry]  <= PAR_ADDR_W'(entry) * PAR_ADDR_W'(i_profile.derived.par_words);
            end
          end
        end
        W_PREP: begin
          cand_r <= cand_nxt;
          cand_column_r <= column_nxt;
        end
        W_READY: begin
          if (i_call_grant) begin
            block_calls_r <= block_calls_r + 1'b1;
            if (comp_r == COMP_UPPER) begin
              comp_r <= COMP_LOWER;
            end else begin
              comp_r <= COMP_UPPER;
              if (exchange_r != i_profile.fields.iv - IV_W'(1)) begin
                exchange_r <= exchange_r + 1'b1;
              end else begin
                exchange_r <= '0;
                col_pos_r  <= (col_pos_r == ncols_r - WIN_W'(1)) ? '0 : col_pos_r + 1'b1;
              end
            end
          end
        end
        W_SWEEP_END: begin
          evaluate_r <= evaluate_now;
          crc_pass_r <= 1'b0;
        end
        W_CHECK: begin
          // Pass only on the target, and on block t+1 as well when it was read
          if (i_check_done) begin
            crc_pass_r <= i_check_pass[0] && (i_check_pass[1] || !check_next);
          end
        end
        W_DECIDE: begin
          if (stop_now) begin
            stop_reason_r <= ((crc_len != '0) && crc_pass_r) ? BLK_STOP_CRC : BLK_STOP_NO_CHANGE;
          end else begin
            stop_reason_r <= BLK_STOP_ALL_SWEEPS;
          end
          if (!stop_now && (sweep_r != i_profile.fields.ih)) begin
            sweep_r   <= sweep_r + 1'b1;
            changed_r <= 1'b0;
          end
        end
        W_SHIFT: begin
          target_r <= target_r + 1'b1;
          ncols_r <= ncols_nxt;
          sweep_r <= IH_W'(1);
          col_pos_r <= '0;
          exchange_r <= '0;
          comp_r <= COMP_UPPER;
          changed_r <= 1'b0;
          block_calls_r <= '0;
          sys_idx_r <= ring_add(sys_idx_r, 6'sd1, sys_ring);
          xhat_idx_r <= ring_add(xhat_idx_r, 6'sd1, xhat_ring);
          par_idx_r <= ring_add(par_idx_r, 6'sd1, xhat_ring);
        end
        default: ;
      endcase
    end
  end

  // Outputs
  assign o_call_valid = (state_r == W_READY) && !call_busy_r && column_ready && !i_stop;
  assign o_call = cand_r;
  assign o_finished = (state_r == W_FINISHED);
  assign o_stopped = (state_r == W_STOPPED) && !call_busy_r;
  assign o_call_busy = call_busy_r;
  assign o_target = target_r;

  // Check the target and block t+1 in one pass
  assign o_check_start = (state_r == W_SWEEP_END) && !call_busy_r && evaluate_now
      && (crc_len != '0);
  assign o_check_next = check_next;
  assign o_check_base[0] = xhat_base(xhat_idx_r);
  assign o_check_base[1] = xhat_base(next_idx);

  always_comb begin
    o_block = '0;
    o_block.xhat_base = xhat_base(xhat_idx_r);
    o_block.groups = i_profile.derived.groups;
    o_block.payload_bits = i_profile.derived.payload_bits;
    o_block.crc_len = crc_len;
    o_block.crc_poly = crc_align(i_profile.fields.crc_poly, crc_len);
    o_block.crc_init = crc_align(i_profile.fields.crc_init, crc_len);
    o_block.stop = stop_reason_r;
    o_block.sweeps = BLK_SWEEPS_W'(sweep_r);
    o_block.calls = block_calls_r;
  end
  assign o_block_valid = (state_r == W_HANDOFF);

  // Assertions
  a_grant_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_call_grant |-> o_call_valid)
  else $error("%m: call granted without a request");

  a_no_call_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_call_grant |-> !call_busy_r)
  else $error("%m: call issued before the previous call's last write");

  a_column_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_call_grant |-> i_loaded > cand_column_r)
  else $error("%m: call on column %0d before its load and clear", cand_column_r);

  a_done_after_call :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_call_done |-> call_busy_r)
  else $error("%m: last write without a call in flight");

  a_changed_in_call :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_changed |-> call_busy_r)
  else $error("%m: decision change outside a call");

  a_check_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check_done |-> state_r == W_CHECK)
  else $error("%m: CRC result while no check runs");

  a_next_in_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_check_start && o_check_next |-> i_profile.fields.crc_next
      && (32'(target_r) + 1 < 32'(i_chain_len)))
  else $error("%m: block t+1 checked without CRC next or past the chain end");

  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == W_CHECK) && i_check_done |=> state_r == W_DECIDE)
  else $error("%m: verdict took a second CRC pass");

  a_verdict_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == W_CHECK) && !i_check_done |=> $stable(
      check_next
  ) && $stable(
      target_r
  ))
  else $error("%m: verdict inputs changed during the CRC pass");

  a_stop_after_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {W_SWEEP_END, W_CHECK, W_DECIDE} |=> state_r != W_STOPPED)
  else $error("%m: window dropped during a verdict");

  a_block_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_block_valid && !i_block_ready |=> o_block_valid && $stable(
      o_block
  ))
  else $error("%m: finished block dropped before the output took it");

  a_ring_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == W_PREP) |-> (sys_ring <= BUF_IDX_W'(SYS_RING_MAX))
      && (xhat_ring <= BUF_IDX_W'(XHAT_RING_MAX)))
  else $error("%m: ring of %0d entries beyond its base table", sys_ring);

  a_call_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_call_valid && !i_call_grant |=> $stable(
      o_call
  ))
  else $error("%m: call changed while waiting for issue");

endmodule
