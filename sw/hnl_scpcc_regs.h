/* Heinola-SCPCC register map */

#ifndef HNL_SCPCC_REGS_H
#define HNL_SCPCC_REGS_H

/* Global registers */
#define HNL_REG_ID         0x0000U
#define HNL_REG_CONFIG     0x0004U
#define HNL_REG_CTRL       0x0008U
#define HNL_REG_STATUS     0x000CU
#define HNL_REG_CORE_AWAKE 0x0010U
#define HNL_REG_IRQ_STATUS 0x0014U
#define HNL_REG_SLOT_BUSY  0x0018U
#define HNL_ID_VALUE       0x484E4C01U

/* CONFIG fields */
#define HNL_CONFIG_CORES_LSB    0U
#define HNL_CONFIG_QUEUES_LSB   8U
#define HNL_CONFIG_PROFILES_LSB 16U

/* CTRL fields */
#define HNL_CTRL_ENABLE_BIT  0U
#define HNL_CTRL_ENABLE_MASK 0x00000001U

/* STATUS fields */
#define HNL_STATUS_BUSY_BIT          0U
#define HNL_STATUS_BUSY_MASK         0x00000001U
#define HNL_STATUS_ENCODER_BUSY_BIT  1U
#define HNL_STATUS_ENCODER_BUSY_MASK 0x00000002U

/* Shadow profile registers */
#define HNL_REG_SH_CODE        0x0100U
#define HNL_REG_SH_BLOCK       0x0104U
#define HNL_REG_SH_SCHED       0x0108U
#define HNL_REG_SH_PUNCT       0x010CU
#define HNL_REG_SH_PUNCT_MASK0 0x0110U
#define HNL_REG_SH_PUNCT_MASK1 0x0114U
#define HNL_REG_SH_CRC_POLY    0x0118U
#define HNL_REG_SH_CRC_INIT    0x011CU
#define HNL_REG_SH_TAPS_BASE   0x0120U
#define HNL_SH_TAPS_STRIDE     8U
#define HNL_SH_TAPS_HI_OFFSET  4U
#define HNL_REG_SH_PERM_INDEX  0x0140U
#define HNL_REG_SH_PERM_DATA   0x0144U
#define HNL_REG_COMMIT         0x0150U
#define HNL_REG_COMMIT_STATUS  0x0154U
#define HNL_REG_PROFILE_VALID  0x0158U
#define HNL_SH_TAP_STRIDE_BITS 8U

/* SH_CODE fields */
#define HNL_SH_CODE_K_LSB   0U
#define HNL_SH_CODE_M_LSB   8U
#define HNL_SH_CODE_J_LSB   16U
#define HNL_SH_CODE_MSC_LSB 20U
#define HNL_SH_CODE_W_LSB   24U

/* SH_BLOCK fields */
#define HNL_SH_BLOCK_T_LSB       0U
#define HNL_SH_BLOCK_CRC_SEL_LSB 16U

/* CRC selection in SH_BLOCK */
#define HNL_CRC_NONE 0U
#define HNL_CRC_16   1U
#define HNL_CRC_24   2U
#define HNL_CRC_32   3U

/* SH_SCHED fields */
#define HNL_SH_SCHED_IV_LSB         0U
#define HNL_SH_SCHED_IH_LSB         4U
#define HNL_SH_SCHED_MIN_SWEEPS_LSB 8U
#define HNL_SH_SCHED_OFFSET_LSB     16U
#define HNL_SH_SCHED_SCALE_LSB      24U

/* SH_PUNCT fields */
#define HNL_SH_PUNCT_PERIOD_LSB 0U

/* COMMIT and COMMIT_STATUS fields */
#define HNL_COMMIT_SLOT_LSB        0U
#define HNL_COMMIT_BUSY_BIT        0U
#define HNL_COMMIT_BUSY_MASK       0x00000001U
#define HNL_COMMIT_DONE_BIT        1U
#define HNL_COMMIT_DONE_MASK       0x00000002U
#define HNL_COMMIT_ERROR_LSB       8U
#define HNL_COMMIT_SLOT_STATUS_LSB 16U
#define HNL_COMMIT_DETAIL_LSB      20U
#define HNL_COMMIT_DETAIL_MASK     0xFFF00000U
#define HNL_COMMIT_DETAIL_W        12U

/* Commit results in COMMIT_STATUS */
#define HNL_COMMIT_OK                 0U
#define HNL_COMMIT_ERR_K              1U
#define HNL_COMMIT_ERR_M              2U
#define HNL_COMMIT_ERR_J              3U
#define HNL_COMMIT_ERR_MSC            4U
#define HNL_COMMIT_ERR_W              5U
#define HNL_COMMIT_ERR_T              6U
#define HNL_COMMIT_ERR_WT             7U
#define HNL_COMMIT_ERR_T_SUBBLOCK     8U
#define HNL_COMMIT_ERR_IV             9U
#define HNL_COMMIT_ERR_IH             10U
#define HNL_COMMIT_ERR_MIN_SWEEPS     11U
#define HNL_COMMIT_ERR_PUNCT_PERIOD   12U
#define HNL_COMMIT_ERR_CRC_LEN        13U
#define HNL_COMMIT_ERR_TAP_RANGE      14U
#define HNL_COMMIT_ERR_TAP_REPEAT     15U
#define HNL_COMMIT_ERR_PERM_RANGE     16U
#define HNL_COMMIT_ERR_PERM_BANK      17U
#define HNL_COMMIT_ERR_PERM_BIJECTION 18U

/* Queue registers, at REG_QUEUE_BASE + queue * QUEUE_STRIDE + offset */
#define HNL_REG_QUEUE_BASE 0x1000U
#define HNL_QUEUE_STRIDE   0x100U
#define HNL_Q_CTRL         0x00U
#define HNL_Q_STATUS       0x04U
#define HNL_Q_DESC_BASE_LO 0x08U
#define HNL_Q_DESC_BASE_HI 0x0CU
#define HNL_Q_DESC_SIZE    0x10U
#define HNL_Q_DESC_TAIL    0x14U
#define HNL_Q_DESC_HEAD    0x18U
#define HNL_Q_CPL_BASE_LO  0x20U
#define HNL_Q_CPL_BASE_HI  0x24U
#define HNL_Q_CPL_SIZE     0x28U
#define HNL_Q_CPL_HEAD     0x2CU
#define HNL_Q_CPL_TAIL     0x30U
#define HNL_Q_IRQ_COUNT    0x34U
#define HNL_Q_IRQ_TIMEOUT  0x38U
#define HNL_Q_DROPPED      0x3CU
#define HNL_Q_ABORT_FIRST  0x40U
#define HNL_Q_ABORT_COUNT  0x44U

/* Q_CTRL fields */
#define HNL_Q_CTRL_ENABLE_BIT         0U
#define HNL_Q_CTRL_ENABLE_MASK        0x00000001U
#define HNL_Q_CTRL_HIGH_PRIORITY_BIT  1U
#define HNL_Q_CTRL_HIGH_PRIORITY_MASK 0x00000002U
#define HNL_Q_CTRL_ABORT_BIT          2U
#define HNL_Q_CTRL_ABORT_MASK         0x00000004U
#define HNL_Q_CTRL_IRQ_ENABLE_BIT     3U
#define HNL_Q_CTRL_IRQ_ENABLE_MASK    0x00000008U

/* Q_STATUS fields */
#define HNL_Q_STATUS_ENABLED_BIT     0U
#define HNL_Q_STATUS_ENABLED_MASK    0x00000001U
#define HNL_Q_STATUS_HALTED_BIT      1U
#define HNL_Q_STATUS_HALTED_MASK     0x00000002U
#define HNL_Q_STATUS_ABORTING_BIT    2U
#define HNL_Q_STATUS_ABORTING_MASK   0x00000004U
#define HNL_Q_STATUS_ABORT_DONE_BIT  3U
#define HNL_Q_STATUS_ABORT_DONE_MASK 0x00000008U
#define HNL_Q_STATUS_IRQ_BIT         4U
#define HNL_Q_STATUS_IRQ_MASK        0x00000010U
#define HNL_Q_STATUS_CAUSE_LSB       8U

/* Queue halt causes in Q_STATUS */
#define HNL_Q_CAUSE_NONE            0U
#define HNL_Q_CAUSE_DESC_ERROR      1U
#define HNL_Q_CAUSE_CPL_WRITE_ERROR 2U

/* Descriptor, byte offsets */
#define HNL_DESC_BYTES         0x40U
#define HNL_DESC_CONTROL       0x00U
#define HNL_DESC_TAG           0x04U
#define HNL_DESC_IN_ADDR       0x08U
#define HNL_DESC_OUT_ADDR      0x10U
#define HNL_DESC_STATUS_ADDR   0x18U
#define HNL_DESC_HARQ_IN_ADDR  0x20U
#define HNL_DESC_HARQ_OUT_ADDR 0x28U
#define HNL_DESC_IN_LEN        0x30U
#define HNL_DESC_OUT_LEN       0x34U
#define HNL_DESC_STATUS_LEN    0x38U
#define HNL_DESC_HARQ_LEN      0x3CU

/* Descriptor CONTROL fields */
#define HNL_DESC_OP_LSB                 0U
#define HNL_DESC_OP_MASK                0x00000003U
#define HNL_DESC_OP_W                   2U
#define HNL_DESC_PROFILE_LSB            4U
#define HNL_DESC_FLAG_ET_BIT            8U
#define HNL_DESC_FLAG_ET_MASK           0x00000100U
#define HNL_DESC_FLAG_HARQ_COMBINE_BIT  9U
#define HNL_DESC_FLAG_HARQ_COMBINE_MASK 0x00000200U
#define HNL_DESC_FLAG_HARQ_STORE_BIT    10U
#define HNL_DESC_FLAG_HARQ_STORE_MASK   0x00000400U
#define HNL_DESC_CHAIN_LSB              16U

/* Operations in the descriptor */
#define HNL_OP_NONE   0U
#define HNL_OP_ENCODE 1U
#define HNL_OP_DECODE 2U

/* Completion record, byte offsets */
#define HNL_CPL_BYTES        0x20U
#define HNL_CPL_TAG          0x00U
#define HNL_CPL_STATUS       0x04U
#define HNL_CPL_BLOCKS       0x08U
#define HNL_CPL_CRC_PASSES   0x0CU
#define HNL_CPL_CALLS        0x10U
#define HNL_CPL_MEM_ACCESSES 0x14U
#define HNL_CPL_RESERVED0    0x18U
#define HNL_CPL_RESERVED1    0x1CU

/* Completion STATUS fields */
#define HNL_CPL_STATUS_CODE_LSB     0U
#define HNL_CPL_STATUS_OP_LSB       8U
#define HNL_CPL_STATUS_RING_IDX_LSB 16U

/* Job status codes in the completion */
#define HNL_JOB_OK             0U
#define HNL_JOB_PROFILE_EMPTY  1U
#define HNL_JOB_LENGTH_ERROR   2U
#define HNL_JOB_BUS_ERROR      3U
#define HNL_JOB_ABORTED        4U
#define HNL_JOB_DESC_ERROR     5U
#define HNL_JOB_BAD_DESCRIPTOR 6U

/* Completion buffer entries */
#define HNL_CPL_ENTRIES       32U
#define HNL_CPL_QUEUE_RESERVE 4U
#define HNL_CPL_QUEUE_CAP     20U

/* Block status word fields */
#define HNL_BLK_CRC_LSB     0U
#define HNL_BLK_STOP_LSB    2U
#define HNL_BLK_SWEEPS_LSB  8U
#define HNL_BLK_SWEEPS_MASK 0x00000F00U
#define HNL_BLK_SWEEPS_W    4U
#define HNL_BLK_CALLS_LSB   16U
#define HNL_BLK_CALLS_MASK  0x01FF0000U
#define HNL_BLK_CALLS_W     9U

/* Block CRC results */
#define HNL_BLK_CRC_NONE 0U
#define HNL_BLK_CRC_PASS 1U
#define HNL_BLK_CRC_FAIL 2U

/* Block stop reasons */
#define HNL_BLK_STOP_ALL_SWEEPS 0U
#define HNL_BLK_STOP_CRC        1U
#define HNL_BLK_STOP_NO_CHANGE  2U

#endif /* HNL_SCPCC_REGS_H */
