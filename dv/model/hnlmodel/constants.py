"""Package constants"""

# Fixed-point widths and limits
LLR_W = 6
LLR_MAX = 31
EXT_W = 7
EXT_MAX = 63
REL_W = 8
MAG_W = 7
MAG_INF = 127
MSG_W = 8
SUM_W = 11
VOTE_W = 11
OFFSET_W = 4
SCALE_W = 5
SCALE_FRAC = 4
PROD_W = 16
INPUT_LLR_W = 8
STEPS_PER_ROW = 8

# Profile limits
K_MAX = 4
M_MAX = 63
J_MAX = 6
MSC_MAX = 2
W_MAX = 6
T_MAX = 1024
WT_MAX = 4096
IV_MAX = 4
IH_MAX = 8
PUNCT_PERIOD_MAX = 32
L_MAX = 65535
LANES = 16
BANKS = 16
STORE_ROWS_PER_SLOT = 448
BUF_ROW_ALIGN = 8
CALL_COUNT_W = 9
PERM_W = 10

# Commit error codes
COMMIT_ERRORS = {
    "COMMIT_OK": 0,
    "COMMIT_ERR_K": 1,
    "COMMIT_ERR_M": 2,
    "COMMIT_ERR_J": 3,
    "COMMIT_ERR_MSC": 4,
    "COMMIT_ERR_W": 5,
    "COMMIT_ERR_T": 6,
    "COMMIT_ERR_WT": 7,
    "COMMIT_ERR_T_SUBBLOCK": 8,
    "COMMIT_ERR_IV": 9,
    "COMMIT_ERR_IH": 10,
    "COMMIT_ERR_MIN_SWEEPS": 11,
    "COMMIT_ERR_PUNCT_PERIOD": 12,
    "COMMIT_ERR_CRC_LEN": 13,
    "COMMIT_ERR_TAP_RANGE": 14,
    "COMMIT_ERR_TAP_REPEAT": 15,
    "COMMIT_ERR_PERM_RANGE": 16,
    "COMMIT_ERR_PERM_BANK": 17,
    "COMMIT_ERR_PERM_BIJECTION": 18,
}

# Block status word
BLK_CRC_NONE = 0
BLK_CRC_PASS = 1
BLK_CRC_FAIL = 2
BLK_STOP_ALL_SWEEPS = 0
BLK_STOP_CRC = 1
BLK_STOP_NO_CHANGE = 2
BLK_CRC_LSB = 0
BLK_STOP_LSB = 2
BLK_SWEEPS_LSB = 8
BLK_SWEEPS_W = 4
BLK_CALLS_LSB = 16
BLK_CALLS_W = CALL_COUNT_W

# Engine components
COMP_UPPER = 0
COMP_LOWER = 1


def status_word(crc, stop, sweeps, calls):
    return ((crc & 3) << BLK_CRC_LSB) | ((stop & 3) << BLK_STOP_LSB) \
        | ((sweeps & ((1 << BLK_SWEEPS_W) - 1)) << BLK_SWEEPS_LSB) \
        | ((calls & ((1 << BLK_CALLS_W) - 1)) << BLK_CALLS_LSB)


def status_fields(word):
    return {
        "crc": (word >> BLK_CRC_LSB) & 3,
        "stop": (word >> BLK_STOP_LSB) & 3,
        "sweeps": (word >> BLK_SWEEPS_LSB) & ((1 << BLK_SWEEPS_W) - 1),
        "calls": (word >> BLK_CALLS_LSB) & ((1 << BLK_CALLS_W) - 1),
    }
