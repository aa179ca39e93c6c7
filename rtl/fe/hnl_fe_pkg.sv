// Front-end definitions

package hnl_fe_pkg;

  import hnl_pkg::*;

  // Stored HARQ bytes saturate symmetrically, as the channel quantizer does
  localparam int HARQ_MAX = 127;
  localparam int PHASE_W = 5;
  localparam int KEEP_EXT_W = 48;
  localparam int KEPT_SUM_W = STEP_W + 1;
  localparam int PERIODS = 1 << PUNCT_PERIOD_W;
  localparam int REPEAT_SHIFT_W = 5;
  localparam int LANE_COUNT_W = 5;
  localparam int FE_LOAD_DEPTH = 8;
  localparam int FE_DONE_DEPTH = 4;
  localparam int FE_ERROR_DEPTH = 16;
  localparam int FE_STREAM_DEPTH = 2;
  localparam int FE_ORDER_DEPTH = 16;
  localparam int FE_BYTES_W = 12;
  localparam int CHANNEL_W = $clog2(NUM_STREAM_CHANNELS);

  // What the front end keeps of a slot's job and profile. The keep masks are
  // repeated over 32 positions only, which keeps the 16 slots within 4,096 bits.
  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic stream;
    logic [CHANNEL_W-1:0] channel;
    logic [MSC_W-1:0] msc;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [AXI_ADDR_W-1:0] harq_in_addr;
    logic [AXI_ADDR_W-1:0] harq_out_addr;
    logic [CHAIN_W-1:0] chain_len;
    logic harq_combine;
    logic harq_store;
    logic [T_W-1:0] t_len;
    logic [STEP_W-1:0] n_par;
    logic [KEPT_SUM_W-1:0] kept_sum;
    logic [PUNCT_PERIOD_W-1:0] period;
    logic [1:0][PUNCT_PERIOD_MAX-1:0] keep;
  } hnl_fe_slot_t;

  typedef logic [PERIODS-1:0][PHASE_W-1:0] hnl_fe_phase_table_t;
  typedef logic [PERIODS-1:0][REPEAT_SHIFT_W-1:0] hnl_fe_shift_table_t;

  // Phase advance of one group of sixteen lanes, for each puncture period
  function automatic hnl_fe_phase_table_t phase_step_table();
    hnl_fe_phase_table_t steps;
    for (int period = 0; period < PERIODS; period++) begin
      steps[period] = (period == 0 || period > PUNCT_PERIOD_MAX) ? PHASE_W'(0) : PHASE_W'(LANES % period);
    end
    return steps;
  endfunction

  // Position 32+j of a repeated mask equals position 32+j-q, where q is the
  // least multiple of the period that is at least 16. The table gives 32-q.
  function automatic hnl_fe_shift_table_t repeat_shift_table();
    hnl_fe_shift_table_t shifts;
    int multiple;
    for (int period = 0; period < PERIODS; period++) begin
      multiple = PUNCT_PERIOD_MAX;
      if (period > 0 && period <= PUNCT_PERIOD_MAX) begin
        multiple = period * ((LANES + period - 1) / period);
      end
      shifts[period] = REPEAT_SHIFT_W'(PUNCT_PERIOD_MAX - multiple);
    end
    return shifts;
  endfunction

  localparam hnl_fe_phase_table_t PHASE_STEPS = phase_step_table();
  localparam hnl_fe_shift_table_t REPEAT_SHIFTS = repeat_shift_table();

  // One load, from address setup to the datapath
  typedef struct packed {
    logic [SLOT_ID_W-1:0] slot_id;
    logic stream;
    logic skip;
    logic stream_error;
    logic has_systematic;
    logic has_input;
    logic harq_combine;
    logic harq_store;
    logic [FE_BYTES_W-1:0] in_bytes;
    logic [FE_BYTES_W-1:0] harq_bytes;
    logic [STORE_ROW_W-1:0] sys_row_base;
    logic [XHAT_ROW_W-1:0] xhat_row_base;
    logic [PAR_ADDR_W-1:0] par_upper_base;
    logic [PAR_ADDR_W-1:0] par_lower_base;
    logic [T_W-1:0] t_len;
    logic [STEP_W-1:0] n_par;
    logic [PUNCT_PERIOD_W-1:0] period;
    logic [PHASE_W-1:0] phase_step;
    logic [1:0][KEEP_EXT_W-1:0] keep;
  } hnl_fe_load_t;

  // A stream load as the stream unit holds it until admission
  typedef struct packed {
    hnl_fe_load_t load;
    logic [AXI_ADDR_W-1:0] harq_rd_addr;
    logic [AXI_ADDR_W-1:0] harq_wr_addr;
  } hnl_fe_stream_rec_t;

  typedef enum logic [1:0] {
    SECTION_SYS   = 2'd0,
    SECTION_UPPER = 2'd1,
    SECTION_LOWER = 2'd2
  } hnl_fe_section_e;

  // Sixteen lanes of one load, as the datapath consumes them
  typedef struct packed {
    logic [SLOT_ID_W-1:0] slot_id;
    logic stream;
    logic skip;
    logic stream_error;
    hnl_fe_section_e section;
    logic [LANES-1:0] keep;
    logic [LANES-1:0] valid;
    logic [LANES-1:0][LANE_W-1:0] source;
    logic [LANE_COUNT_W-1:0] input_bytes;
    logic [LANE_COUNT_W-1:0] lanes;
    logic harq_combine;
    logic harq_store;
    logic [STORE_ROW_W-1:0] sys_row;
    logic [XHAT_ROW_W-1:0] xhat_row;
    logic [PAR_ADDR_W-1:0] par_addr;
    logic par_high;
    logic par_write;
    logic load_last;
    logic has_input;
  } hnl_fe_group_t;

  // A finished load waiting for its error flags and HARQ write response
  typedef struct packed {
    logic [SLOT_ID_W-1:0] slot_id;
    logic in_read;
    logic harq_combine;
    logic harq_store;
    logic stream_error;
  } hnl_fe_done_t;

endpackage
