// Control plane definitions

package hnl_ctrl_pkg;

  // verilator lint_off UNUSEDPARAM

  import hnl_pkg::*;

  // ---------------------------------------------------------------------------
  // Register bus between the AXI4-Lite slave and the units
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic write;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] wdata;
    logic [3:0] wstrb;
  } hnl_reg_req_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0] rdata;
    logic error;
  } hnl_reg_rsp_t;

  // Address ranges
  localparam logic [7:0] RANGE_GLOBAL_PAGE = 8'h00;
  localparam logic [7:0] RANGE_PROFILE_PAGE = 8'h01;
  localparam logic [5:0] RANGE_QUEUE_BLOCK = 6'b000100;

  // Merge a bytewise write into a register value
  function automatic logic [31:0] apply_strobes(logic [31:0] old_value, logic [31:0] wdata,
                                                logic [3:0] wstrb);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = wstrb[i] ? wdata[8*i+:8] : old_value[8*i+:8];
    end
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------

  localparam int CONFIG_FIELD_W = 8;
  localparam int SLOT_UNITS = NUM_CORES * NUM_SLOTS;

  // ---------------------------------------------------------------------------
  // Profile store
  // ---------------------------------------------------------------------------

  localparam int PERM_INDEX_W = 10;
  localparam int PERM_ROW_W = 6;
  localparam int PROFILE_RAM_DEPTH = NUM_PROFILES * PERM_ROWS;
  localparam int PROFILE_RAM_ADDR_W = PROFILE_IDX_W + PERM_ROW_W;
  localparam int PERM_GROUP_W = LANES * PERM_W;
  localparam int DIV_STEPS = STEP_W;
  localparam int POP_W = 6;

  // Multiplier and shift that give floor(x/3) for every x below 2048
  localparam int THIRD_MUL = 683;
  localparam int THIRD_SHIFT = 11;

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_CHECK,
    COMMIT_DERIVE,
    COMMIT_SCAN,
    COMMIT_WAIT,
    COMMIT_WRITE,
    COMMIT_POST
  } hnl_commit_state_e;

  // One arbiter per profile slot
  typedef enum logic [1:0] {
    ARB_OPEN,
    ARB_COMMIT_WAIT,
    ARB_COMMIT_RUN
  } hnl_arb_state_e;

  // ---------------------------------------------------------------------------
  // Job manager
  // ---------------------------------------------------------------------------

  // Decode slots are units 0..15 (slot id), the encoder is unit 16
  localparam int NUM_UNITS = SLOT_UNITS + 1;
  localparam int ENC_UNIT = SLOT_UNITS;
  localparam int UNIT_W = 5;
  localparam int CORE_ID_W = 3;

  localparam int STAGE_DEPTH = 2;
  localparam int STAGE_CNT_W = 2;
  localparam int FETCH_MAX = 4;
  localparam int FETCH_CNT_W = 3;
  localparam int CPL_WR_MAX = 4;
  localparam int CPL_WR_CNT_W = 3;
  localparam int PENDING_W = 6;
  localparam int RING_SIZE_W = 4;
  localparam int CPL_ADDR_LSB = 5;

  // Written flags per queue, from the head on
  localparam int CPL_FLAGS = 128;
  localparam int CPL_FLAG_W = 7;
  localparam int POS_CMP_W = CPL_FLAG_W + 1;
  localparam int RING_ROOM_W = RING_IDX_W + 1;
  localparam int DESC_BEATS = DESC_BYTES / BEAT_BYTES;
  localparam int CPL_COUNTS_W = 4 * COUNT_W;
  localparam int IRQ_COUNT_W = 16;
  localparam int IRQ_TIMER_W = 32;
  localparam int BASE_HI_W = AXI_ADDR_W - 32;

  typedef enum logic [2:0] {
    ENT_FREE,
    ENT_FETCH,
    ENT_STAGED,
    ENT_RUN,
    ENT_DONE,
    ENT_WRITE
  } hnl_entry_state_e;

  // What a descriptor read turned into
  typedef enum logic [1:0] {
    FETCH_STAGED,
    FETCH_COMPLETE,
    FETCH_DISCARD
  } hnl_fetch_outcome_e;

  // Per-queue state that the fetch, dispatch and completion paths read
  typedef struct packed {
    logic enabled;
    logic high_priority;
    logic aborting;
    logic halted;
    logic failed;
    logic desc_stop;
    logic bounds_pending;
    logic [AXI_ADDR_W-1:0] desc_base;
    logic [RING_IDX_W-1:0] desc_mask;
    logic [RING_IDX_W-1:0] desc_tail;
    logic [RING_IDX_W-1:0] fetch_ptr;
    logic [AXI_ADDR_W-1:0] cpl_base;
    logic [RING_SIZE_W-1:0] cpl_size;
    logic [RING_IDX_W-1:0] cpl_mask;
    logic [RING_IDX_W-1:0] cpl_tail;
    logic [RING_IDX_W-1:0] cpl_head;
    logic [RING_IDX_W-1:0] cpl_alloc;
    logic [RING_IDX_W-1:0] fail_pos;
    logic [AXI_ADDR_W-1:0] cpl_next_addr;
  } hnl_queue_view_t;

  // Queue register writes waiting for their check, one flag per register but
  // the two tails
  typedef struct packed {
    logic ctrl;
    logic desc_base_lo;
    logic desc_base_hi;
    logic desc_size;
    logic cpl_base_lo;
    logic cpl_base_hi;
    logic cpl_size;
    logic irq_count;
    logic irq_timeout;
  } hnl_queue_write_t;

  // Per-queue events reported to the queue registers
  typedef struct packed {
    logic fetch_issue;
    logic desc_consumed;
    logic desc_error;
    logic cpl_take;
    logic [RING_IDX_W-1:0] desc_pos;
    logic head_step;
    logic cpl_fail;
    logic [RING_IDX_W-1:0] cpl_fail_pos;
    logic bounds_done;
  } hnl_queue_event_t;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_BOUNDS_OUTPUT,
    SEQ_BOUNDS_STATUS,
    SEQ_BOUNDS_HARQ,
    SEQ_DISPATCH
  } hnl_dispatch_seq_e;

  typedef enum logic [1:0] {
    CPLW_IDLE,
    CPLW_READ,
    CPLW_REQ,
    CPLW_DATA
  } hnl_cpl_writer_state_e;

  // Order of two record positions of one queue, which lie within CPL_FLAGS of each other
  function automatic logic pos_before(logic [POS_CMP_W-1:0] first, logic [POS_CMP_W-1:0] second);
    logic [POS_CMP_W-1:0] diff;
    diff = first - second;
    return diff[POS_CMP_W-1];
  endfunction

  // Round-robin pick over a request mask, starting after the last grant
  function automatic logic [NUM_QUEUES-1:0] rr_pick_queue(logic [NUM_QUEUES-1:0] request,
                                                          logic [QUEUE_W-1:0] last);
    logic [NUM_QUEUES-1:0] grant;
    logic found;
    logic [QUEUE_W-1:0] index;
    grant = '0;
    found = 1'b0;
    for (int offset = 1; offset <= NUM_QUEUES; offset++) begin
      index = QUEUE_W'((int'(last) + offset) % NUM_QUEUES);
      if (!found && request[index]) begin
        grant[index] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  // Round-robin pick over the units, starting after the last grant; every
  // index is a constant so no read can pass the end of an odd-sized vector
  function automatic logic [NUM_UNITS-1:0] rr_pick_unit(logic [NUM_UNITS-1:0] request,
                                                        logic [UNIT_W-1:0] last);
    logic [NUM_UNITS-1:0] grant;
    logic found;
    grant = '0;
    found = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!found && request[u] && UNIT_W'(u) > last) begin
        grant[u] = 1'b1;
        found = 1'b1;
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!found && request[u]) begin
        grant[u] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [UNIT_W-1:0] unit_index(logic [NUM_UNITS-1:0] onehot);
    logic [UNIT_W-1:0] index;
    index = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (onehot[u]) begin
        index = UNIT_W'(u);
      end
    end
    return index;
  endfunction

  // Two priority classes with round robin inside each
  function automatic logic [NUM_QUEUES-1:0] class_pick(
      logic [NUM_QUEUES-1:0] request, logic [NUM_QUEUES-1:0] high, logic [QUEUE_W-1:0] last_high,
      logic [QUEUE_W-1:0] last_low);
    if ((request & high) != '0) begin
      return rr_pick_queue(request & high, last_high);
    end
    return rr_pick_queue(request & ~high, last_low);
  endfunction

  function automatic logic [QUEUE_W-1:0] queue_index(logic [NUM_QUEUES-1:0] onehot);
    logic [QUEUE_W-1:0] index;
    index = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (onehot[q]) begin
        index = QUEUE_W'(q);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Power controller
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CORE_ASLEEP,
    CORE_WAKING,
    CORE_AWAKE
  } hnl_core_power_e;

  localparam int WAKE_CYCLES = 2;
  localparam int SLEEP_DELAY = 16;
  localparam int POWER_COUNT_W = 5;

  // verilator lint_on UNUSEDPARAM

endpackage
