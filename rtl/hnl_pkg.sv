// Heinola-SCPCC shared definitions

package hnl_pkg;

  // Instance counts
  localparam int NUM_CORES = 8;
  localparam int NUM_SLOTS = 2;
  localparam int NUM_QUEUES = 4;
  localparam int NUM_PROFILES = 8;
  localparam int NUM_STREAM_CHANNELS = 16;

  // Profile limits
  localparam int K_MAX = 4;
  localparam int M_MAX = 63;
  localparam int J_MAX = 6;
  localparam int MSC_MAX = 2;
  localparam int W_MAX = 6;
  localparam int T_MAX = 1024;
  localparam int WT_MAX = 4096;
  localparam int IV_MAX = 4;
  localparam int IH_MAX = 8;
  localparam int PUNCT_PERIOD_MAX = 32;
  localparam int L_MAX = 65535;

  // Field widths of a profile
  localparam int K_W = 3;
  localparam int M_W = 6;
  localparam int J_W = 3;
  localparam int TAP_W = 6;
  localparam int MSC_W = 2;
  localparam int WIN_W = 3;
  localparam int T_W = 11;
  localparam int IV_W = 3;
  localparam int IH_W = 4;
  localparam int PUNCT_PERIOD_W = 6;
  localparam int CRC_SEL_W = 2;
  localparam int CRC_W = 32;
  localparam int PERM_W = 10;
  localparam int PROFILE_IDX_W = 3;
  localparam int CHAIN_W = 16;

  // Derived sizes
  localparam int LANES = 16;
  localparam int BANKS = 16;
  localparam int LANE_W = 4;
  localparam int STEPS_PER_ROW = 8;
  localparam int GROUPS_MAX = T_MAX / LANES;
  localparam int GROUP_W = 7;
  localparam int STEP_W = 11;
  localparam int N_MAX = T_MAX + M_MAX;
  localparam int PAR_STEPS_PER_WORD = 32;
  localparam int PAR_WORDS_MAX = (N_MAX + PAR_STEPS_PER_WORD - 1) / PAR_STEPS_PER_WORD;
  localparam int SUBBLOCKS_MAX = MSC_MAX + 1;

  // Decoder fixed point
  localparam int LLR_W = 6;
  localparam int LLR_MAX = 31;
  localparam int EXT_W = 7;
  localparam int EXT_MAX = 63;
  localparam int REL_W = 8;
  localparam int MAG_W = 7;
  localparam int MAG_INF = 127;
  localparam int MSG_W = 8;
  localparam int SUM_W = 11;
  localparam int VOTE_W = 11;
  localparam int OFFSET_W = 4;
  localparam int SCALE_W = 5;
  localparam int SCALE_FRAC = 4;
  localparam int PROD_W = 16;
  localparam int INPUT_LLR_W = 8;

  // Stores
  localparam int STORE_ROWS_PER_SLOT = 448;
  localparam int STORE_ROWS = STORE_ROWS_PER_SLOT * NUM_SLOTS;
  localparam int STORE_ROW_W = 10;
  localparam int SYS_PER_WORD = 8;
  localparam int EXT_PER_WORD = 8;
  localparam int BUF_ROW_ALIGN = 8;
  localparam int XHAT_ROWS = (WT_MAX + T_MAX) / LANES;
  localparam int XHAT_ROW_W = 9;
  localparam int PAR_WORDS_PER_CORE = 680;
  localparam int PAR_ADDR_W = 10;
  localparam int PAR_WORD_W = PAR_STEPS_PER_WORD * LLR_W;
  localparam int PERM_ROWS = T_MAX / LANES;

  // Calls and counters
  localparam int CALLS_PER_BLOCK_MAX = 2 * W_MAX * IV_MAX * IH_MAX;
  localparam int CALL_COUNT_W = 9;
  localparam int COUNT_W = 32;

  // Bus widths
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_MAX_BEATS = 16;
  localparam int AXI_MAX_READS = 16;
  localparam int AXI_MAX_WRITES = 8;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_BYTE_W = 6;
  localparam int XFER_LEN_W = 24;

  // AXI responses
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  // DMA client identifiers (also the AXI IDs)
  typedef enum logic [AXI_ID_W-1:0] {
    RD_CLIENT_DESC = 4'd0,
    RD_CLIENT_FE_INPUT = 4'd1,
    RD_CLIENT_FE_HARQ = 4'd2,
    RD_CLIENT_ENC_INPUT = 4'd3
  } hnl_rd_client_e;
  localparam int NUM_RD_CLIENTS = 4;

  typedef enum logic [AXI_ID_W-1:0] {
    WR_CLIENT_CPL = 4'd8,
    WR_CLIENT_FE_HARQ = 4'd9,
    WR_CLIENT_ENC_OUTPUT = 4'd10,
    WR_CLIENT_BLOCK_OUTPUT = 4'd11
  } hnl_wr_client_e;
  localparam int NUM_WR_CLIENTS = 4;

  // ---------------------------------------------------------------------------
  // Profile
  // ---------------------------------------------------------------------------

  typedef enum logic [CRC_SEL_W-1:0] {
    CRC_NONE = 2'd0,
    CRC_16 = 2'd1,
    CRC_24 = 2'd2,
    CRC_32 = 2'd3
  } hnl_crc_sel_e;

  typedef logic [K_MAX-1:0][J_MAX-1:0][TAP_W-1:0] hnl_taps_t;

  // Fields written by software
  typedef struct packed {
    logic [K_W-1:0] k;
    logic [M_W-1:0] m;
    logic [J_W-1:0] j;
    hnl_taps_t taps;
    logic [MSC_W-1:0] msc;
    logic [WIN_W-1:0] w;
    logic [T_W-1:0] t_len;
    logic [IV_W-1:0] iv;
    logic [IH_W-1:0] ih;
    logic [IH_W-1:0] min_sweeps;
    logic change_window;
    logic crc_next;
    logic first_reverse;
    logic feedback;
    logic [OFFSET_W-1:0] offset;
    logic [SCALE_W-1:0] scale;
    logic [PUNCT_PERIOD_W-1:0] punct_period;
    logic [1:0][31:0] punct_mask;
    hnl_crc_sel_e crc_sel;
    logic [CRC_W-1:0] crc_poly;
    logic [CRC_W-1:0] crc_init;
  } hnl_profile_t;

  // Values computed once at commit
  typedef struct packed {
    logic [STEP_W-1:0] steps;
    logic [STEP_W-1:0] n_par;
    logic [GROUP_W-1:0] groups;
    logic [SUBBLOCKS_MAX:0][GROUP_W-1:0] sub_start;
    logic [GROUP_W:0] buf_rows;
    logic [5:0] crc_len;
    logic [T_W-1:0] payload_bits;
    logic [1:0][STEP_W-1:0] kept;
    logic [5:0] par_words;
  } hnl_profile_derived_t;

  typedef struct packed {
    hnl_profile_t fields;
    hnl_profile_derived_t derived;
  } hnl_profile_full_t;

  // One group of permutation entries, positions 16*group .. 16*group+15
  typedef logic [LANES-1:0][PERM_W-1:0] hnl_perm_group_t;

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OP_NONE = 2'd0,
    OP_ENCODE = 2'd1,
    OP_DECODE = 2'd2
  } hnl_op_e;

  localparam int JOB_ID_W = 5;
  localparam int CPL_ENTRIES = 32;
  localparam int CPL_QUEUE_RESERVE = 4;
  localparam int CPL_QUEUE_CAP = CPL_ENTRIES - (NUM_QUEUES - 1) * CPL_QUEUE_RESERVE;
  localparam int QUEUE_W = 2;
  localparam int RING_IDX_W = 16;
  localparam int RING_LOG2_MAX = 15;

  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic [QUEUE_W-1:0] queue;
    logic [RING_IDX_W-1:0] ring_idx;
    hnl_op_e op;
    logic [PROFILE_IDX_W-1:0] profile;
    logic flag_et;
    logic flag_harq_combine;
    logic flag_harq_store;
    logic flag_stream;
    logic [$clog2(NUM_STREAM_CHANNELS)-1:0] channel;
    logic [CHAIN_W-1:0] chain_len;
    logic [31:0] tag;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] status_addr;
    logic [AXI_ADDR_W-1:0] harq_in_addr;
    logic [AXI_ADDR_W-1:0] harq_out_addr;
    logic [31:0] in_len;
    logic [31:0] out_len;
    logic [31:0] status_len;
    logic [31:0] harq_len;
  } hnl_job_t;

  typedef enum logic [7:0] {
    JOB_OK = 8'd0,
    JOB_PROFILE_EMPTY = 8'd1,
    JOB_LENGTH_ERROR = 8'd2,
    JOB_BUS_ERROR = 8'd3,
    JOB_ABORTED = 8'd4,
    JOB_DESC_ERROR = 8'd5,
    JOB_BAD_DESCRIPTOR = 8'd6,
    JOB_STREAM_ERROR = 8'd7
  } hnl_job_status_e;

  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    hnl_job_status_e status;
    logic [COUNT_W-1:0] blocks;
    logic [COUNT_W-1:0] crc_passes;
    logic [COUNT_W-1:0] calls;
    logic [COUNT_W-1:0] mem_accesses;
  } hnl_job_result_t;

  // Why a running job must stop at its next call boundary
  typedef enum logic [1:0] {
    STOP_NONE = 2'd0,
    STOP_ABORT = 2'd1,
    STOP_BUS_ERROR = 2'd2
  } hnl_stop_e;

  // ---------------------------------------------------------------------------
  // Block status word
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    BLK_CRC_NONE = 2'd0,
    BLK_CRC_PASS = 2'd1,
    BLK_CRC_FAIL = 2'd2
  } hnl_blk_crc_e;

  typedef enum logic [1:0] {
    BLK_STOP_ALL_SWEEPS = 2'd0,
    BLK_STOP_CRC = 2'd1,
    BLK_STOP_NO_CHANGE = 2'd2
  } hnl_blk_stop_e;

  localparam int BLK_CRC_LSB = 0;
  localparam int BLK_STOP_LSB = 2;
  localparam int BLK_SWEEPS_LSB = 8;
  localparam int BLK_SWEEPS_W = 4;
  localparam int BLK_CALLS_LSB = 16;
  localparam int BLK_CALLS_W = CALL_COUNT_W;

  function automatic logic [31:0] blk_status_word(hnl_blk_crc_e crc, hnl_blk_stop_e stop,
                                                   logic [BLK_SWEEPS_W-1:0] sweeps,
                                                   logic [BLK_CALLS_W-1:0] calls);
    logic [31:0] word;
    word = '0;
    word[BLK_CRC_LSB+:2] = crc;
    word[BLK_STOP_LSB+:2] = stop;
    word[BLK_SWEEPS_LSB+:BLK_SWEEPS_W] = sweeps;
    word[BLK_CALLS_LSB+:BLK_CALLS_W] = calls;
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor (64 bytes, little-endian, byte offsets)
  // ---------------------------------------------------------------------------

  localparam int DESC_BYTES = 64;
  localparam int DESC_CONTROL = 'h00;
  localparam int DESC_TAG = 'h04;
  localparam int DESC_IN_ADDR = 'h08;
  localparam int DESC_OUT_ADDR = 'h10;
  localparam int DESC_STATUS_ADDR = 'h18;
  localparam int DESC_HARQ_IN_ADDR = 'h20;
  localparam int DESC_HARQ_OUT_ADDR = 'h28;
  localparam int DESC_IN_LEN = 'h30;
  localparam int DESC_OUT_LEN = 'h34;
  localparam int DESC_STATUS_LEN = 'h38;
  localparam int DESC_HARQ_LEN = 'h3C;

  // CONTROL word fields
  localparam int DESC_OP_LSB = 0;
  localparam int DESC_OP_W = 2;
  localparam int DESC_PROFILE_LSB = 4;
  localparam int DESC_PROFILE_W = PROFILE_IDX_W;
  localparam int DESC_FLAG_ET_BIT = 8;
  localparam int DESC_FLAG_HARQ_COMBINE_BIT = 9;
  localparam int DESC_FLAG_HARQ_STORE_BIT = 10;
  localparam int DESC_FLAG_STREAM_BIT = 11;
  localparam int DESC_CHANNEL_LSB = 12;
  localparam int DESC_CHANNEL_W = 4;
  localparam int DESC_CHAIN_LSB = 16;
  localparam int DESC_CHAIN_W = CHAIN_W;

  // ---------------------------------------------------------------------------
  // Completion record (32 bytes)
  // ---------------------------------------------------------------------------

  localparam int CPL_BYTES = 32;
  localparam int CPL_TAG = 'h00;
  localparam int CPL_STATUS = 'h04;
  localparam int CPL_BLOCKS = 'h08;
  localparam int CPL_CRC_PASSES = 'h0C;
  localparam int CPL_CALLS = 'h10;
  localparam int CPL_MEM_ACCESSES = 'h14;
  localparam int CPL_RESERVED0 = 'h18;
  localparam int CPL_RESERVED1 = 'h1C;

  // STATUS word fields
  localparam int CPL_STATUS_CODE_LSB = 0;
  localparam int CPL_STATUS_CODE_W = 8;
  localparam int CPL_STATUS_OP_LSB = 8;
  localparam int CPL_STATUS_OP_W = 2;
  localparam int CPL_STATUS_RING_IDX_LSB = 16;
  localparam int CPL_STATUS_RING_IDX_W = RING_IDX_W;

  // ---------------------------------------------------------------------------
  // Register map (AXI4-Lite, 32-bit registers, byte offsets)
  // ---------------------------------------------------------------------------

  // Global
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CORE_AWAKE = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_BUSY = 16'h0018;

  // ID fields: block code "HNL" in ASCII, then the release as major and minor
  localparam int ID_RELEASE_MINOR_LSB = 0;
  localparam int ID_RELEASE_MINOR_W = 4;
  localparam int ID_RELEASE_MAJOR_LSB = 4;
  localparam int ID_RELEASE_MAJOR_W = 4;
  localparam int ID_BLOCK_LSB = 8;
  localparam int ID_BLOCK_W = 24;
  localparam int ID_BLOCK = 'h48_4E4C;

  // Release 1.0
  localparam int ID_RELEASE_MAJOR = 1;
  localparam int ID_RELEASE_MINOR = 3;

  localparam logic [31:0] ID_VALUE = (ID_BLOCK << ID_BLOCK_LSB)
      | (ID_RELEASE_MAJOR << ID_RELEASE_MAJOR_LSB) | (ID_RELEASE_MINOR << ID_RELEASE_MINOR_LSB);

  // CONFIG fields (read only)
  localparam int CONFIG_CORES_LSB = 0;
  localparam int CONFIG_CORES_W = 8;
  localparam int CONFIG_QUEUES_LSB = 8;
  localparam int CONFIG_QUEUES_W = 8;
  localparam int CONFIG_PROFILES_LSB = 16;
  localparam int CONFIG_PROFILES_W = 8;

  // CTRL fields
  localparam int CTRL_ENABLE_BIT = 0;

  // STATUS fields
  localparam int STATUS_BUSY_BIT = 0;
  localparam int STATUS_ENCODER_BUSY_BIT = 1;

  // Stream input, STREAM_DROPPED<c> at REG_STREAM_DROPPED_BASE + c * STREAM_DROPPED_STRIDE
  localparam logic [AXIL_ADDR_W-1:0] REG_STREAM_STATUS = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_STREAM_DROPPED_BASE = 16'h0040;
  localparam int STREAM_DROPPED_STRIDE = 4;

  // STREAM_STATUS fields
  localparam int STREAM_STATUS_BOUND_LSB = 0;
  localparam int STREAM_STATUS_BOUND_W = NUM_STREAM_CHANNELS;
  localparam int STREAM_STATUS_REQUEST_LSB = 16;
  localparam int STREAM_STATUS_REQUEST_W = NUM_STREAM_CHANNELS;

  // Shadow profile
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_CODE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_BLOCK = 16'h0104;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_SCHED = 16'h0108;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_PUNCT = 16'h010C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_PUNCT_MASK0 = 16'h0110;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_PUNCT_MASK1 = 16'h0114;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_CRC_POLY = 16'h0118;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_CRC_INIT = 16'h011C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_TAPS_BASE = 16'h0120;
  localparam int SH_TAPS_STRIDE = 8;
  localparam int SH_TAPS_HI_OFFSET = 4;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_PERM_INDEX = 16'h0140;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_PERM_DATA = 16'h0144;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT = 16'h0150;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT_STATUS = 16'h0154;
  localparam logic [AXIL_ADDR_W-1:0] REG_PROFILE_VALID = 16'h0158;

  // SH_CODE fields
  localparam int SH_CODE_K_LSB = 0;
  localparam int SH_CODE_K_W = K_W;
  localparam int SH_CODE_M_LSB = 8;
  localparam int SH_CODE_M_W = M_W;
  localparam int SH_CODE_J_LSB = 16;
  localparam int SH_CODE_J_W = J_W;
  localparam int SH_CODE_MSC_LSB = 20;
  localparam int SH_CODE_MSC_W = MSC_W;
  localparam int SH_CODE_W_LSB = 24;
  localparam int SH_CODE_W_W = WIN_W;

  // SH_BLOCK fields
  localparam int SH_BLOCK_T_LSB = 0;
  localparam int SH_BLOCK_T_W = T_W;
  localparam int SH_BLOCK_CRC_SEL_LSB = 16;
  localparam int SH_BLOCK_CRC_SEL_W = CRC_SEL_W;

  // SH_SCHED fields
  localparam int SH_SCHED_IV_LSB = 0;
  localparam int SH_SCHED_IV_W = IV_W;
  localparam int SH_SCHED_IH_LSB = 4;
  localparam int SH_SCHED_IH_W = IH_W;
  localparam int SH_SCHED_MIN_SWEEPS_LSB = 8;
  localparam int SH_SCHED_MIN_SWEEPS_W = IH_W;
  localparam int SH_SCHED_CHANGE_WINDOW_BIT = 12;
  localparam int SH_SCHED_CRC_NEXT_BIT = 13;
  localparam int SH_SCHED_FIRST_REVERSE_BIT = 14;
  localparam int SH_SCHED_FEEDBACK_BIT = 15;
  localparam int SH_SCHED_OFFSET_LSB = 16;
  localparam int SH_SCHED_OFFSET_W = OFFSET_W;
  localparam int SH_SCHED_SCALE_LSB = 24;
  localparam int SH_SCHED_SCALE_W = SCALE_W;

  // SH_PUNCT fields
  localparam int SH_PUNCT_PERIOD_LSB = 0;
  localparam int SH_PUNCT_PERIOD_W = PUNCT_PERIOD_W;

  // SH_TAPS_G<i>_LO holds taps 0..3 and SH_TAPS_G<i>_HI taps 4..5, one per byte
  localparam int SH_TAP_STRIDE_BITS = 8;

  // COMMIT fields (write)
  localparam int COMMIT_SLOT_LSB = 0;
  localparam int COMMIT_SLOT_W = PROFILE_IDX_W;

  // COMMIT_STATUS fields (read only)
  localparam int COMMIT_BUSY_BIT = 0;
  localparam int COMMIT_DONE_BIT = 1;
  localparam int COMMIT_ERROR_LSB = 8;
  localparam int COMMIT_ERROR_W = 8;
  localparam int COMMIT_SLOT_STATUS_LSB = 16;
  localparam int COMMIT_SLOT_STATUS_W = PROFILE_IDX_W;
  localparam int COMMIT_DETAIL_LSB = 20;
  localparam int COMMIT_DETAIL_W = 12;

  typedef enum logic [7:0] {
    COMMIT_OK = 8'd0,
    COMMIT_ERR_K = 8'd1,
    COMMIT_ERR_M = 8'd2,
    COMMIT_ERR_J = 8'd3,
    COMMIT_ERR_MSC = 8'd4,
    COMMIT_ERR_W = 8'd5,
    COMMIT_ERR_T = 8'd6,
    COMMIT_ERR_WT = 8'd7,
    COMMIT_ERR_T_SUBBLOCK = 8'd8,
    COMMIT_ERR_IV = 8'd9,
    COMMIT_ERR_IH = 8'd10,
    COMMIT_ERR_MIN_SWEEPS = 8'd11,
    COMMIT_ERR_PUNCT_PERIOD = 8'd12,
    COMMIT_ERR_CRC_LEN = 8'd13,
    COMMIT_ERR_TAP_RANGE = 8'd14,
    COMMIT_ERR_TAP_REPEAT = 8'd15,
    COMMIT_ERR_PERM_RANGE = 8'd16,
    COMMIT_ERR_PERM_BANK = 8'd17,
    COMMIT_ERR_PERM_BIJECTION = 8'd18
  } hnl_commit_err_e;

  // Queues: QUEUE_BASE + q * QUEUE_STRIDE + offset
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE_BASE = 16'h1000;
  localparam int QUEUE_STRIDE = 'h100;
  localparam logic [7:0] Q_CTRL = 8'h00;
  localparam logic [7:0] Q_STATUS = 8'h04;
  localparam logic [7:0] Q_DESC_BASE_LO = 8'h08;
  localparam logic [7:0] Q_DESC_BASE_HI = 8'h0C;
  localparam logic [7:0] Q_DESC_SIZE = 8'h10;
  localparam logic [7:0] Q_DESC_TAIL = 8'h14;
  localparam logic [7:0] Q_DESC_HEAD = 8'h18;
  localparam logic [7:0] Q_CPL_BASE_LO = 8'h20;
  localparam logic [7:0] Q_CPL_BASE_HI = 8'h24;
  localparam logic [7:0] Q_CPL_SIZE = 8'h28;
  localparam logic [7:0] Q_CPL_HEAD = 8'h2C;
  localparam logic [7:0] Q_CPL_TAIL = 8'h30;
  localparam logic [7:0] Q_IRQ_COUNT = 8'h34;
  localparam logic [7:0] Q_IRQ_TIMEOUT = 8'h38;
  localparam logic [7:0] Q_DROPPED = 8'h3C;
  localparam logic [7:0] Q_ABORT_FIRST = 8'h40;
  localparam logic [7:0] Q_ABORT_COUNT = 8'h44;

  // Q_CTRL fields
  localparam int Q_CTRL_ENABLE_BIT = 0;
  localparam int Q_CTRL_HIGH_PRIORITY_BIT = 1;
  localparam int Q_CTRL_ABORT_BIT = 2;
  localparam int Q_CTRL_IRQ_ENABLE_BIT = 3;

  // Q_STATUS fields (read only)
  localparam int Q_STATUS_ENABLED_BIT = 0;
  localparam int Q_STATUS_HALTED_BIT = 1;
  localparam int Q_STATUS_ABORTING_BIT = 2;
  localparam int Q_STATUS_ABORT_DONE_BIT = 3;
  localparam int Q_STATUS_IRQ_BIT = 4;
  localparam int Q_STATUS_CAUSE_LSB = 8;
  localparam int Q_STATUS_CAUSE_W = 4;

  typedef enum logic [3:0] {
    Q_CAUSE_NONE = 4'd0,
    Q_CAUSE_DESC_ERROR = 4'd1,
    Q_CAUSE_CPL_WRITE_ERROR = 4'd2
  } hnl_queue_cause_e;

  function automatic logic [AXIL_ADDR_W-1:0] queue_reg(int unsigned queue, logic [7:0] offset);
    return REG_QUEUE_BASE + AXIL_ADDR_W'(queue * QUEUE_STRIDE) + AXIL_ADDR_W'(offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Internal interfaces
  // ---------------------------------------------------------------------------

  // Profile copy: profile store to a slot or the encoder
  localparam int NUM_COPY_CLIENTS = NUM_CORES * NUM_SLOTS + 1;
  localparam int COPY_CLIENT_W = 5;

  // With half set, the copy may write only the first half of the permutation region,
  // so the store grants it only for an empty profile or one of PERM_HALF_ROWS groups or fewer
  localparam int PERM_HALF_ROWS = PERM_ROWS / 2;

  typedef struct packed {
    logic [PROFILE_IDX_W-1:0] profile;
    logic half;
  } hnl_copy_req_t;

  typedef struct packed {
    logic empty;
    hnl_profile_full_t profile;
  } hnl_copy_head_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    hnl_perm_group_t entries;
    logic last;
  } hnl_copy_perm_t;

  // DMA read client request and data
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [XFER_LEN_W-1:0] bytes;
    logic [JOB_ID_W-1:0] job_id;
  } hnl_dma_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAT_BYTE_W-1:0] bytes;
    logic last;
    logic error;
  } hnl_dma_rdata_t;

  // Write buffers checked against a job's bounds
  typedef enum logic [1:0] {
    WBUF_OUTPUT = 2'd0,
    WBUF_STATUS = 2'd1,
    WBUF_HARQ = 2'd2,
    WBUF_CPL_RING = 2'd3
  } hnl_wbuf_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [XFER_LEN_W-1:0] bytes;
    logic [JOB_ID_W-1:0] job_id;
    hnl_wbuf_e buffer;
  } hnl_dma_wreq_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } hnl_dma_wdata_t;

  typedef struct packed {
    logic error;
    logic out_of_bounds;
  } hnl_dma_wresp_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [31:0] bytes;
  } hnl_bounds_t;

  // Front end: a slot asks for one transmission to be loaded
  localparam int SLOT_ID_W = 4;
  localparam int BUF_IDX_W = 4;

  typedef struct packed {
    logic [SLOT_ID_W-1:0] slot_id;
    logic [CHAIN_W:0] transmission;
    logic has_systematic;
    logic [STORE_ROW_W-1:0] sys_row_base;
    logic [XHAT_ROW_W-1:0] xhat_row_base;
    logic [PAR_ADDR_W-1:0] par_upper_base;
    logic [PAR_ADDR_W-1:0] par_lower_base;
  } hnl_load_req_t;

  // Per-slot job context the front end keeps while a decode runs
  typedef struct packed {
    hnl_job_t job;
    hnl_profile_full_t profile;
  } hnl_fe_context_t;

  // Front end writes into a core's stores
  typedef struct packed {
    logic slot;
    logic [STORE_ROW_W-1:0] row;
    logic [LANES-1:0][LLR_W-1:0] llr;
    logic [XHAT_ROW_W-1:0] xhat_row;
  } hnl_sys_write_t;

  typedef struct packed {
    logic [PAR_ADDR_W-1:0] addr;
    logic [PAR_WORD_W-1:0] data;
  } hnl_par_write_t;

  // Threshold engine call, one per call, ahead of its first input beat
  typedef enum logic {
    COMP_UPPER = 1'b0,
    COMP_LOWER = 1'b1
  } hnl_comp_e;

  typedef struct packed {
    logic slot;
    hnl_comp_e comp;
    logic [K_W-1:0] k;
    logic [M_W-1:0] m;
    logic [J_W-1:0] j;
    hnl_taps_t taps;
    logic feedback;
    logic [OFFSET_W-1:0] offset;
    logic [SCALE_W-1:0] scale;
    logic [T_W-1:0] t_len;
    logic [STEP_W-1:0] steps;
    logic [STEP_W-1:0] n_par;
  } hnl_eng_call_t;

  // Engine input beat: column positions 16*g .. 16*g+15 in order
  typedef struct packed {
    logic [LANES-1:0][LLR_W-1:0] llr;
    logic [LANES-1:0][EXT_W-1:0] apriori;
    logic [LANES-1:0] known_zero;
    logic last;
  } hnl_eng_in_t;

  // Engine parity beat: parity steps 32*w .. 32*w+31
  typedef struct packed {
    logic [PAR_STEPS_PER_WORD-1:0][LLR_W-1:0] llr;
    logic last;
  } hnl_eng_par_t;

  // Engine output beat: same positions and order as the input beats
  typedef struct packed {
    logic slot;
    hnl_comp_e comp;
    logic [LANES-1:0][EXT_W-1:0] ext;
    logic [LANES-1:0] xhat;
    logic [LANES-1:0] written;
    logic last;
  } hnl_eng_out_t;

  // Core output to the block output DMA client
  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic [CHAIN_W-1:0] block;
  } hnl_block_tag_t;

endpackage
