// Transmission loads of one job slot

module hnl_core_loader
  import hnl_pkg::*;
  import hnl_core_pkg::*;
#(
    parameter int CORE_ID = 0,
    parameter int SLOT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chain
    input  logic                             i_start,
    input  hnl_profile_full_t                i_profile,
    input  logic              [ CHAIN_W-1:0] i_chain_len,
    input  logic                             i_stop,
    output logic              [COLUMN_W-1:0] o_loaded,
    output logic                             o_outstanding,
    output logic                             o_error,

    // Ring entries left by the slot's older job
    input  logic                 i_continue,
    input  logic                 i_ring_free,
    output logic                 o_origin_valid,
    output logic [BUF_IDX_W-1:0] o_origin_sys,
    output logic [BUF_IDX_W-1:0] o_origin_ring,

    // Window and output progress that free ring entries
    input logic                i_target_valid,
    input logic                i_target_older,
    input logic [ CHAIN_W-1:0] i_target,
    input logic                i_drained_older,
    input logic                i_drained_own,
    input logic [COLUMN_W-1:0] i_drained,

    // Buffer clear
    output logic       o_clear_valid,
    output hnl_clear_t o_clear,
    input  logic       i_clear_done,

    // Load request to the front end
    output logic          o_load_valid,
    output hnl_load_req_t o_load,
    input  logic          i_load_ready,

    // Load completion
    input logic i_load_done,
    input logic i_load_error
);

  typedef enum logic [2:0] {
    L_IDLE,
    L_WAIT,
    L_NEXT,
    L_CLEAR,
    L_REQUEST
  } hnl_load_state_e;

  hnl_load_state_e state_r;

  logic [COLUMN_W-1:0] next_r;
  logic [COLUMN_W-1:0] loaded_r;
  logic [BUF_IDX_W-1:0] sys_idx_r;
  logic [BUF_IDX_W-1:0] ring_idx_r;
  logic [COLUMN_W-1:0] carry_r;
  logic origin_valid_r;
  logic [BUF_IDX_W-1:0] origin_sys_r;
  logic [BUF_IDX_W-1:0] origin_ring_r;
  logic [COLUMN_W-1:0] sys_limit_r;
  logic [COLUMN_W-1:0] xhat_limit_r;
  logic [COLUMN_W:0] sys_reach_r;
  logic [COLUMN_W:0] xhat_reach_r;
  logic sys_older_r;
  logic xhat_older_r;
  logic [COLUMN_W-1:0] sys_limit_nxt_r;
  logic [COLUMN_W-1:0] xhat_limit_nxt_r;

  // Cycles from a job's start until its limits are reckoned from its own carry
  localparam logic [1:0] WARM_CYCLES = 2'd3;
  logic [1:0] warm_r;

  logic [WIN_W-1:0] w;
  logic [MSC_W-1:0] msc;
  logic [BUF_IDX_W-1:0] sys_ring;
  logic [BUF_IDX_W-1:0] ring;
  logic [BUF_WORDS_W-1:0] buf_words;
  logic [COLUMN_W-1:0] transmissions;
  logic has_block;
  logic free;
  logic [WORD_ADDR_W-1:0] word_base;

  assign w = i_profile.fields.w;
  assign msc = i_profile.fields.msc;
  assign sys_ring = BUF_IDX_W'(w) + BUF_IDX_W'(msc) + BUF_IDX_W'(1);
  assign ring = BUF_IDX_W'(w) + BUF_IDX_W'(1);
  assign buf_words = BUF_WORDS_W'(i_profile.derived.buf_rows >> $clog2(BUF_ROW_ALIGN));
  assign transmissions = COLUMN_W'(i_chain_len) + COLUMN_W'(msc);

  // Count transmissions the window and the decision store leave room for. While the
  // older job holds entries, its progress counts past the transmissions it loaded.
  // Each input arrives registered, and the limit takes three more stages, each no
  // more than one add or compare. A late limit only holds a load back a few cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sys_reach_r <= '0;
      xhat_reach_r <= '0;
      sys_older_r <= 1'b0;
      xhat_older_r <= 1'b0;
      sys_limit_nxt_r <= '0;
      xhat_limit_nxt_r <= '0;
    end else begin
      sys_reach_r <= (COLUMN_W + 1)'(w) + (COLUMN_W + 1)'(1)
          + (i_target_valid ? (COLUMN_W + 1)'(i_target) : '0);
      xhat_reach_r <= (COLUMN_W + 1)'(w) + (COLUMN_W + 1)'(1)
          + ((i_drained_older || i_drained_own) ? (COLUMN_W + 1)'(i_drained) : '0);
      sys_older_r <= i_target_valid && i_target_older;
      xhat_older_r <= i_drained_older;

      sys_limit_nxt_r <= COLUMN_W'(sys_reach_r);
      if (sys_older_r) begin
        sys_limit_nxt_r <= (sys_reach_r > (COLUMN_W + 1)'(carry_r)) ?
            COLUMN_W'(sys_reach_r - (COLUMN_W + 1)'(carry_r)) : '0;
      end
      xhat_limit_nxt_r <= COLUMN_W'(xhat_reach_r);
      if (xhat_older_r) begin
        xhat_limit_nxt_r <= (xhat_reach_r > (COLUMN_W + 1)'(carry_r)) ?
            COLUMN_W'(xhat_reach_r - (COLUMN_W + 1)'(carry_r)) : '0;
      end
    end
  end

  // Register the limits, which only rise while a job loads. They hold at zero until the
  // stages have seen the job's carry, because the limits reckoned at its start still
  // come from the carry of the job before. When the job's own window leaves the slot
  // early the reckoning falls back to a target of 0, but none of its entries are read
  // any more, so the limit is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
      sys_limit_r <= '0;
      xhat_limit_r <= '0;
    end else if ((state_r == L_IDLE) || (state_r == L_WAIT)) begin
      warm_r <= '0;
      sys_limit_r <= '0;
      xhat_limit_r <= '0;
    end else if (warm_r != WARM_CYCLES) begin
      warm_r <= warm_r + 1'b1;
    end else begin
      if (sys_limit_nxt_r > sys_limit_r) begin
        sys_limit_r <= sys_limit_nxt_r;
      end
      if (xhat_limit_nxt_r > xhat_limit_r) begin
        xhat_limit_r <= xhat_limit_nxt_r;
      end
    end
  end

  // Buffers free for the next transmission
  assign has_block = next_r < COLUMN_W'(i_chain_len);
  assign free = (next_r < sys_limit_r) && (!has_block || (next_r < xhat_limit_r));
  assign word_base = WORD_ADDR_W'(SLOT * SLOT_WORDS) + WORD_ADDR_W'(sys_idx_r * buf_words);

  // Step through the transmissions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= L_IDLE;
      next_r <= '0;
      loaded_r <= '0;
      sys_idx_r <= '0;
      ring_idx_r <= '0;
      carry_r <= '0;
      origin_valid_r <= 1'b0;
      origin_sys_r <= '0;
      origin_ring_r <= '0;
    end else begin
      if (i_load_done) begin
        loaded_r <= loaded_r + 1'b1;
      end
      case (state_r)
        L_IDLE: begin
          // Go on from the older job's ring entries when the geometry allows it
          if (i_start) begin
            state_r <= i_continue ? L_NEXT : L_WAIT;
            next_r <= '0;
            loaded_r <= '0;
            carry_r <= next_r;
            origin_valid_r <= i_continue;
            origin_sys_r <= sys_idx_r;
            origin_ring_r <= ring_idx_r;
          end
        end
        L_WAIT: begin
          // A job stopped here loads nothing, so its window reads no entry
          if (i_stop) begin
            state_r <= L_IDLE;
            sys_idx_r <= '0;
            ring_idx_r <= '0;
            carry_r <= '0;
            origin_valid_r <= 1'b1;
            origin_sys_r <= '0;
            origin_ring_r <= '0;
          end else if (i_ring_free) begin
            state_r <= L_NEXT;
            sys_idx_r <= '0;
            ring_idx_r <= '0;
            carry_r <= '0;
            origin_valid_r <= 1'b1;
            origin_sys_r <= '0;
            origin_ring_r <= '0;
          end
        end
        L_NEXT: begin
          if ((next_r == transmissions) || i_stop) begin
            state_r <= L_IDLE;
          end else if (free) begin
            state_r <= has_block ? L_CLEAR : L_REQUEST;
          end
        end
        L_CLEAR: begin
          if (i_clear_done) begin
            state_r <= i_stop ? L_IDLE : L_REQUEST;
          end
        end
        L_REQUEST: begin
          if (i_load_ready) begin
            state_r <= L_NEXT;
            next_r <= next_r + 1'b1;
            sys_idx_r <= (sys_idx_r == sys_ring - BUF_IDX_W'(1)) ? '0 : sys_idx_r + 1'b1;
            ring_idx_r <= (ring_idx_r == ring - BUF_IDX_W'(1)) ? '0 : ring_idx_r + 1'b1;
          end
        end
        default: state_r <= L_IDLE;
      endcase
    end
  end

  // Clear the E1 and E2 words of the next block buffer
  assign o_clear_valid = (state_r == L_CLEAR);
  assign o_clear.base  = word_base;
  assign o_clear.words = buf_words;

  // Ask the front end for the transmission
  assign o_load_valid  = (state_r == L_REQUEST);
  always_comb begin
    o_load = '0;
    o_load.slot_id = SLOT_ID_W'(CORE_ID * NUM_SLOTS + SLOT);
    o_load.transmission = next_r;
    o_load.has_systematic = has_block;
    o_load.sys_row_base = STORE_ROW_W'(word_base) << $clog2(BUF_ROW_ALIGN);
    o_load.xhat_row_base = XHAT_ROW_W'(ring_idx_r * i_profile.derived.groups);
    o_load.par_upper_base = PAR_ADDR_W'(PAR_REGION_WORDS * 2 * SLOT)
        + PAR_ADDR_W'(ring_idx_r * i_profile.derived.par_words);
    o_load.par_lower_base = PAR_ADDR_W'(PAR_REGION_WORDS * (2 * SLOT + 1))
        + PAR_ADDR_W'(ring_idx_r * i_profile.derived.par_words);
  end

  assign o_loaded = loaded_r;
  assign o_outstanding = (state_r != L_IDLE) || (loaded_r != next_r);
  assign o_error = i_load_done && i_load_error;
  assign o_origin_valid = origin_valid_r;
  assign o_origin_sys = origin_sys_r;
  assign o_origin_ring = origin_ring_r;

  // Assertions
  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load
  ))
  else $error("%m: load request dropped before it was taken");

  a_clear_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_clear_valid && !i_clear_done |=> o_clear_valid && $stable(
      o_clear
  ))
  else $error("%m: clear request dropped before it finished");

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done |-> loaded_r != next_r)
  else $error("%m: load done without a load outstanding");

  a_recycled_buffer_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_clear_valid || o_load_valid) |-> next_r < sys_limit_r)
  else $error("%m: transmission %0d loaded into a buffer a window still holds", next_r);

  a_decisions_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_clear_valid || o_load_valid) && has_block |-> next_r < xhat_limit_r)
  else $error("%m: transmission %0d loaded over decisions not yet drained", next_r);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_outstanding)
  else $error("%m: next job started while loads are outstanding");

  a_origin_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == L_NEXT) |-> (origin_sys_r < sys_ring) && (origin_ring_r < ring))
  else $error("%m: ring origin %0d past the ring of the job", origin_sys_r);

endmodule
