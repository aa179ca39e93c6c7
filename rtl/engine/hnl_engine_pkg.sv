// Threshold engine definitions

package hnl_engine_pkg;

  import hnl_pkg::*;

  // Members of one check
  localparam int NUM_TAPS = K_MAX * J_MAX;
  localparam int MEMBER_W = 5;
  localparam int PARITY_MEMBER = NUM_TAPS;
  localparam int GROUP_TAPS = 4;
  localparam int NUM_TAP_GROUPS = NUM_TAPS / GROUP_TAPS;
  localparam int NUM_GROUPS = NUM_TAP_GROUPS + 1;

  // Rows of eight time steps
  localparam int ROW_STEPS = STEPS_PER_ROW;
  localparam int ROT_W = 3;
  localparam int ROW_LANES = ROW_STEPS * K_MAX;
  localparam int ROW_W = 8;

  // A delay of up to 8*ceil(M_MAX/8) = 64 steps reaches eight rows back
  localparam int HIST_ROWS = (M_MAX + ROW_STEPS) / ROW_STEPS;
  localparam int HIST_SEL_W = 4;
  localparam int DELAY_W = 7;

  // Register copies of each window select, each driving two steps of its window
  localparam int SEL_COPIES = 4;

  // Check window selects drive wider lanes, so each copy drives one step
  localparam int CHECK_SEL_COPIES = 8;

  // Feedback syndrome register of m+8 check positions, read through a window of two rows
  localparam int FB_POSITIONS = M_MAX + ROW_STEPS;
  localparam int FB_PADDED = ROW_STEPS * (ROW_STEPS + 1);
  localparam int FB_WINDOW = 2 * ROW_STEPS;

  // Gearbox units of eight positions
  localparam int UNIT_LANES = 8;
  localparam int UNIT_W = 4;
  localparam int IN_UNITS = 6;
  localparam int BEAT_UNITS = LANES / UNIT_LANES;
  localparam int OUT_UNITS = 8;
  localparam int PAR_FIFO_DEPTH = 2;
  localparam int CREDIT_W = 3;
  localparam int CREDIT_MAX = BEAT_UNITS;

  // Call counters
  localparam int BEAT_W = GROUP_W + 1;
  localparam int PAR_COUNT_W = 6;
  localparam int CALL_UNITS_W = T_W - 2;

  // One input position
  typedef struct packed {
    logic known_zero;
    logic signed [LLR_W-1:0] llr;
    logic signed [EXT_W-1:0] apriori;
  } hnl_eng_lane_t;

  // One check member in the error domain
  typedef struct packed {
    logic known_zero;
    logic hard;
    logic sign;
    logic [MAG_W-1:0] mag;
  } hnl_eng_member_t;

  localparam int MEMBER_BITS = $bits(hnl_eng_member_t);

  typedef hnl_eng_member_t [ROW_STEPS-1:0][K_MAX-1:0] hnl_eng_member_row_t;

  localparam int MEMBER_ROW_BITS = $bits(hnl_eng_member_row_t);
  typedef hnl_eng_member_t [ROW_STEPS-1:0] hnl_eng_parity_row_t;

  // Two smallest magnitudes and the holder of the smallest
  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [MEMBER_W-1:0] index;
  } hnl_eng_min_t;

  // Check summary: minima and the sign product including the syndrome
  typedef struct packed {
    hnl_eng_min_t minima;
    logic parity;
  } hnl_eng_check_t;

  localparam int CHECK_BITS = $bits(hnl_eng_check_t);

  typedef hnl_eng_check_t [ROW_STEPS-1:0] hnl_eng_check_row_t;

  localparam int CHECK_ROW_BITS = $bits(hnl_eng_check_row_t);

  // Row position in its call
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic vote;
    logic vote_first;
    logic [ROW_W-1:0] index;
  } hnl_eng_row_t;

  // One-hot ring select of one tap: the slot of the older of its two rows, whether the
  // newer is the incoming row, and the rotation
  typedef struct packed {
    logic                 incoming;
    logic [HIST_ROWS-1:0] slot;
    logic [ROW_STEPS-1:0] rotate;
  } hnl_eng_window_sel_t;

  // Call context, loaded at call start and carried with the first row
  typedef struct packed {
    logic slot;
    hnl_comp_e comp;
    logic [K_W-1:0] k;
    logic feedback;
    logic [OFFSET_W-1:0] offset;
    logic [SCALE_W-1:0] scale;
    logic [T_W-1:0] t_len;
    logic [STEP_W-1:0] n_par;
    logic [CALL_UNITS_W-1:0] unit_count;
    logic [BEAT_W-1:0] beats;
    logic [PAR_COUNT_W-1:0] par_words;
    logic [ROW_W-1:0] rows;
    logic [ROW_W-1:0] info_rows;
    logic [ROW_W-1:0] par_rows;
    logic [HIST_SEL_W-1:0] vote_delay;
    logic [NUM_TAPS-1:0] tap_valid;
    logic [NUM_TAPS-1:0][TAP_W-1:0] tap_delay;
    logic [NUM_TAPS-1:0][DELAY_W-1:0] check_delay;
  } hnl_eng_ctx_t;

  // Vote result of one position
  typedef struct packed {
    logic written;
    logic xhat;
    logic signed [EXT_W-1:0] ext;
  } hnl_eng_result_t;

  typedef hnl_eng_result_t [ROW_STEPS-1:0][K_MAX-1:0] hnl_eng_result_row_t;

  // One-hot feedback select of one tap: the row and rotation of its delay, all zero on an
  // unused tap or in a definite call
  typedef struct packed {
    logic [ROW_STEPS-1:0] row;
    logic [ROW_STEPS-1:0] rotate;
  } hnl_eng_fb_sel_t;

  typedef hnl_eng_fb_sel_t [NUM_TAPS-1:0] hnl_eng_fb_sels_t;

  // Register copies of the feedback selects, each driving half of every tap's read
  localparam int FB_SEL_COPIES = 2;

  // Copies of the feedback register, one for the taps of each stream, and of the row valid
  // that enables each half of them
  localparam int FB_COPIES = K_MAX;
  localparam int FB_ENABLES = 2 * FB_COPIES;
  localparam int FB_HALF = (FB_POSITIONS + 1) / 2;

  typedef hnl_eng_fb_sels_t [FB_SEL_COPIES-1:0] hnl_eng_fb_sel_copies_t;

  // Tap delays of each stream as a set of delays 0 to M_MAX, empty in a definite call
  typedef logic [K_MAX-1:0][M_MAX:0] hnl_eng_fb_taps_t;

  // Vote of one position after feedback
  typedef struct packed {
    logic known_zero;
    logic hard;
    logic error;
    logic signed [SUM_W-1:0] sum;
  } hnl_eng_vote_t;

  typedef hnl_eng_vote_t [ROW_STEPS-1:0][K_MAX-1:0] hnl_eng_vote_row_t;

  // Output unit tag
  typedef struct packed {
    logic slot;
    hnl_comp_e comp;
    logic last;
  } hnl_eng_unit_tag_t;

  localparam hnl_eng_member_t KNOWN_ZERO_MEMBER = '{
      known_zero: 1'b1,
      hard: 1'b0,
      sign: 1'b0,
      mag: MAG_W'(MAG_INF)
  };

  // Find the slot of a row some rows older than a call's first row
  function automatic logic [HIST_ROWS-1:0] ring_slot(logic [DELAY_W-ROT_W-1:0] age);
    logic [HIST_ROWS-1:0] slot;
    slot = '0;
    for (int row = 0; row <= HIST_ROWS + 1; row++) begin
      for (int index = 0; index < HIST_ROWS; index++) begin
        if (age == (DELAY_W - ROT_W)'(row) && (index + row) % HIST_ROWS == 0) begin
          slot[index] = 1'b1;
        end
      end
    end
    return slot;
  endfunction

  // Decode a delay in steps into the window select of a call's first row. The ring
  // writes that row to slot 0, so a row r rows older sits in slot -r modulo the depth.
  function automatic hnl_eng_window_sel_t window_select(logic [DELAY_W-1:0] delay);
    hnl_eng_window_sel_t select;
    select.incoming = (delay[DELAY_W-1:ROT_W] == '0);
    select.slot = ring_slot(delay[DELAY_W-1:ROT_W] + 1'b1);
    for (int rotate = 0; rotate < ROW_STEPS; rotate++) begin
      select.rotate[rotate] = (delay[ROT_W-1:0] == ROT_W'(rotate));
    end
    return select;
  endfunction

  // Step a slot select with the ring's write pointer
  function automatic logic [HIST_ROWS-1:0] ring_advance(logic [HIST_ROWS-1:0] slot);
    return {slot[HIST_ROWS-2:0], slot[HIST_ROWS-1]};
  endfunction

  // Member from a channel LLR and a bit-domain a-priori
  function automatic hnl_eng_member_t info_member(logic signed [LLR_W-1:0] llr,
                                                  logic signed [EXT_W-1:0] apriori);
    hnl_eng_member_t member;
    logic hard;
    logic [LLR_W-1:0] llr_mag;
    logic signed [REL_W-1:0] apriori_err;
    logic signed [REL_W-1:0] rel;
    hard = llr[LLR_W-1];
    llr_mag = hard ? LLR_W'(-llr) : LLR_W'(llr);
    apriori_err = hard ? -REL_W'(apriori) : REL_W'(apriori);
    rel = REL_W'(llr_mag) + apriori_err;
    member.known_zero = 1'b0;
    member.hard = hard;
    member.sign = rel[REL_W-1];
    member.mag = rel[REL_W-1] ? MAG_W'(-rel) : MAG_W'(rel);
    return member;
  endfunction

  // Member from a parity LLR, whose reliability is never negative
  function automatic hnl_eng_member_t parity_member(logic signed [LLR_W-1:0] llr);
    hnl_eng_member_t member;
    member.known_zero = 1'b0;
    member.hard = llr[LLR_W-1];
    member.sign = 1'b0;
    member.mag = llr[LLR_W-1] ? MAG_W'(-llr) : MAG_W'(llr);
    return member;
  endfunction

  // Leaf of a min tree
  function automatic hnl_eng_min_t min_leaf(logic [MAG_W-1:0] mag, logic excluded,
                                            logic [MEMBER_W-1:0] index);
    hnl_eng_min_t leaf;
    leaf.min1  = excluded ? MAG_W'(MAG_INF) : mag;
    leaf.min2  = MAG_W'(MAG_INF);
    leaf.index = index;
    return leaf;
  endfunction

  // Merge two min pairs
  function automatic hnl_eng_min_t min_merge(hnl_eng_min_t a, hnl_eng_min_t b);
    hnl_eng_min_t merged;
    logic a_first;
    a_first = (a.min1 <= b.min1);
    merged.min1 = a_first ? a.min1 : b.min1;
    merged.index = a_first ? a.index : b.index;
    if (a_first) begin
      merged.min2 = (a.min2 <= b.min1) ? a.min2 : b.min1;
    end else begin
      merged.min2 = (b.min2 <= a.min1) ? b.min2 : a.min1;
    end
    return merged;
  endfunction

  // Decode the call's tap delays into feedback selects
  function automatic hnl_eng_fb_sels_t feedback_selects(
      logic feedback, logic [NUM_TAPS-1:0] tap_valid, logic [NUM_TAPS-1:0][TAP_W-1:0] tap_delay);
    hnl_eng_fb_sels_t selects;
    selects = '0;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      if (feedback && tap_valid[tap]) begin
        selects[tap].row[tap_delay[tap][TAP_W-1:ROT_W]] = 1'b1;
        selects[tap].rotate[tap_delay[tap][ROT_W-1:0]]  = 1'b1;
      end
    end
    return selects;
  endfunction

  // Mark the delays of each stream's taps for the feedback update
  function automatic hnl_eng_fb_taps_t feedback_tap_set(
      logic feedback, logic [NUM_TAPS-1:0] tap_valid, logic [NUM_TAPS-1:0][TAP_W-1:0] tap_delay);
    hnl_eng_fb_taps_t taps;
    taps = '0;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      if (feedback && tap_valid[tap]) begin
        taps[tap/J_MAX][tap_delay[tap]] = 1'b1;
      end
    end
    return taps;
  endfunction

endpackage
