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
    input  logic              [ CHAIN_W-1:0] i_target,
    input  logic              [COLUMN_W-1:0] i_drained,
    output logic              [COLUMN_W-1:0] o_loaded,
    output logic                             o_outstanding,
    output logic                             o_error,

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

  typedef enum logic [1:0] {
    L_IDLE,
    L_NEXT,
    L_CLEAR,
    L_REQUEST
  } hnl_load_state_e;

  hnl_load_state_e state_r;

  logic [COLUMN_W-1:0] next_r;
  logic [COLUMN_W-1:0] loaded_r;
  logic [BUF_IDX_W-1:0] sys_idx_r;
  logic [BUF_IDX_W-1:0] ring_idx_r;

  logic [WIN_W-1:0] w;
  logic [MSC_W-1:0] msc;
  logic [BUF_IDX_W-1:0] sys_ring;
  logic [BUF_IDX_W-1:0] ring;
  logic [BUF_WORDS_W-1:0] buf_words;
  logic [COLUMN_W-1:0] transmissions;
  logic has_block;
  logic sys_free;
  logic xhat_free;
  logic free;
  logic [WORD_ADDR_W-1:0] word_base;

  assign w = i_profile.fields.w;
  assign msc = i_profile.fields.msc;
  assign sys_ring = BUF_IDX_W'(w) + BUF_IDX_W'(msc) + BUF_IDX_W'(1);
  assign ring = BUF_IDX_W'(w) + BUF_IDX_W'(1);
  assign buf_words = BUF_WORDS_W'(i_profile.derived.buf_rows >> $clog2(BUF_ROW_ALIGN));
  assign transmissions = COLUMN_W'(i_chain_len) + COLUMN_W'(msc);

  // Buffers free for the next transmission
  assign has_block = next_r < COLUMN_W'(i_chain_len);
  assign sys_free = next_r <= COLUMN_W'(i_target) + COLUMN_W'(w);
  assign xhat_free = !has_block || (next_r < i_drained + COLUMN_W'(w) + COLUMN_W'(1));
  assign free = sys_free && xhat_free;
  assign word_base = WORD_ADDR_W'(SLOT * SLOT_WORDS) + WORD_ADDR_W'(sys_idx_r * buf_words);

  // Step through the transmissions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= L_IDLE;
      next_r <= '0;
      loaded_r <= '0;
      sys_idx_r <= '0;
      ring_idx_r <= '0;
    end else begin
      if (i_load_done) begin
        loaded_r <= loaded_r + 1'b1;
      end
      case (state_r)
        L_IDLE: begin
          if (i_start) begin
            state_r <= L_NEXT;
            next_r <= '0;
            loaded_r <= '0;
            sys_idx_r <= '0;
            ring_idx_r <= '0;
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
      (o_clear_valid || o_load_valid) |-> next_r <= COLUMN_W'(i_target) + COLUMN_W'(w))
  else $error("%m: transmission %0d loaded into a buffer the window still holds", next_r);

endmodule
