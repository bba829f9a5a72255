/* Cochin-PHY register map, step-table and mode-register-table encodings */

#ifndef COC_REGS_H
#define COC_REGS_H

/* Address map */
#define COC_GLB_BASE              0x0000u
#define COC_PAGE_BASE(s)          (0x1000u + (unsigned)(s) * 0x100u)
#define COC_STEP_BASE             0x2000u
#define COC_STEP_KIND_STRIDE      0x100u
#define COC_STEP_ENTRY_STRIDE     0x8u
#define COC_STEP_ENTRY_LO(k, e)   (COC_STEP_BASE + (unsigned)(k) * COC_STEP_KIND_STRIDE + \
                                   (unsigned)(e) * COC_STEP_ENTRY_STRIDE)
#define COC_STEP_ENTRY_HI(k, e)   (COC_STEP_ENTRY_LO(k, e) + 0x4u)
#define COC_STEP_ENTRIES_PER_KIND 32u
#define COC_MR_BASE               0x3000u
#define COC_MR_ENTRY(i)           (COC_MR_BASE + (unsigned)(i) * 0x4u)
#define COC_MR_ENTRIES            32u
#define COC_SHADOW_BASE           0x8000u
#define COC_SHADOW_ADDR(s, r, n, f) (COC_SHADOW_BASE + (unsigned)(s) * 0x1000u + \
                                     (unsigned)(r) * 0x400u + (unsigned)(n) * 0x40u + \
                                     (unsigned)(f) * 0x4u)

/* Global page */
#define COC_GLB_ID                0x00u
#define COC_GLB_PARAMS            0x04u
#define COC_GLB_CTRL              0x08u
#define COC_GLB_STATUS            0x0Cu
#define COC_GLB_QUANTUM           0x10u
#define COC_GLB_BUDGET_WINDOW     0x14u
#define COC_GLB_SLICE_MIN         0x18u
#define COC_GLB_RELEASE_ALLOW     0x1Cu
#define COC_GLB_IRQ_SUMMARY       0x20u
#define COC_GLB_PORT_STALL        0x24u

#define COC_ID_VALUE              0x434F4331u

#define COC_PARAMS_SUBCH_SHIFT    0u
#define COC_PARAMS_SUBCH_MASK     0x0000000Fu
#define COC_PARAMS_NIBBLES_SHIFT  8u
#define COC_PARAMS_NIBBLES_MASK   0x00000F00u
#define COC_PARAMS_RANKS_SHIFT    16u
#define COC_PARAMS_RANKS_MASK     0x000F0000u
#define COC_PARAMS_CODE_WIDTH_SHIFT 24u
#define COC_PARAMS_CODE_WIDTH_MASK  0x0F000000u

#define COC_GLB_CTRL_ENGINE_ENABLE_SHIFT 0u
#define COC_GLB_CTRL_ENGINE_ENABLE_MASK  0x00000001u

#define COC_GLB_STATUS_INIT_DONE_SHIFT   0u
#define COC_GLB_STATUS_INIT_DONE_MASK    0x00000001u
#define COC_GLB_STATUS_ENGINE_IDLE_SHIFT 1u
#define COC_GLB_STATUS_ENGINE_IDLE_MASK  0x00000002u
#define COC_GLB_STATUS_OWNER_VALID_SHIFT 4u
#define COC_GLB_STATUS_OWNER_VALID_MASK  0x00000010u
#define COC_GLB_STATUS_OWNER_SHIFT       8u
#define COC_GLB_STATUS_OWNER_MASK        0x00000700u

#define COC_GLB_QUANTUM_UNIT_SHIFT       0u
#define COC_GLB_QUANTUM_UNIT_MASK        0x00000FFFu
#define COC_GLB_BUDGET_WINDOW_SHIFT      0u
#define COC_GLB_BUDGET_WINDOW_MASK       0x000FFFFFu
#define COC_GLB_SLICE_MIN_SHIFT          0u
#define COC_GLB_SLICE_MIN_MASK           0x00000FFFu
#define COC_GLB_RELEASE_ALLOW_SHIFT      0u
#define COC_GLB_RELEASE_ALLOW_MASK       0x000003FFu
#define COC_GLB_IRQ_SUMMARY_SHIFT        0u
#define COC_GLB_IRQ_SUMMARY_MASK         0x000000FFu
#define COC_GLB_PORT_STALL_SHIFT         0u
#define COC_GLB_PORT_STALL_MASK          0x000003FFu

/* Subchannel page */
#define COC_PAGE_CTRL             0x00u
#define COC_PAGE_JOB_INITIAL      0x04u
#define COC_PAGE_JOB_FIRMWARE     0x08u
#define COC_PAGE_JOB_PERIODIC     0x0Cu
#define COC_PAGE_WEIGHT           0x10u
#define COC_PAGE_BUDGET           0x14u
#define COC_PAGE_SLICE_MAX        0x18u
#define COC_PAGE_MSTR_TIMEOUT     0x1Cu
#define COC_PAGE_UPD_TIMEOUT      0x20u
#define COC_PAGE_RECOVER_TIME     0x24u
#define COC_PAGE_DATA_TIMEOUT     0x28u
#define COC_PAGE_PERIODIC_TIMER   0x2Cu
#define COC_PAGE_MSTR_CFG         0x30u
#define COC_PAGE_TRACK_GAIN       0x34u
#define COC_PAGE_TRACK_CTRL       0x38u
#define COC_PAGE_WR_DRIFT_GAIN    0x3Cu
#define COC_PAGE_STATUS           0x40u
#define COC_PAGE_ERROR            0x44u
#define COC_PAGE_ERROR_INFO       0x48u
#define COC_PAGE_IRQ_ENABLE       0x4Cu
#define COC_PAGE_IRQ_STATUS       0x50u
#define COC_PAGE_HOST_VREF        0x54u
#define COC_PAGE_FENCE_COUNT      0x60u
#define COC_PAGE_REFUSAL_COUNT    0x64u
#define COC_PAGE_UPDATE_COUNT     0x68u
#define COC_PAGE_JOB_COUNT        0x6Cu
#define COC_PAGE_MISSED_COUNT     0x70u
#define COC_PAGE_DROPPED_COUNT    0x74u

#define COC_CTRL_ENABLE_SHIFT         0u
#define COC_CTRL_ENABLE_MASK          0x00000001u
#define COC_CTRL_TRACK_ENABLE_SHIFT   1u
#define COC_CTRL_TRACK_ENABLE_MASK    0x00000002u
#define COC_CTRL_RECOVER_SHIFT        8u
#define COC_CTRL_RECOVER_MASK         0x00000100u

/* JOB_INITIAL, JOB_FIRMWARE and JOB_PERIODIC */
#define COC_JOB_KINDS_SHIFT           0u
#define COC_JOB_KINDS_MASK            0x0000007Fu
#define COC_JOB_RANKS_SHIFT           8u
#define COC_JOB_RANKS_MASK            0x00000F00u

#define COC_WEIGHT_SHIFT              0u
#define COC_WEIGHT_MASK               0x000000FFu
#define COC_BUDGET_SHIFT              0u
#define COC_BUDGET_MASK               0x000FFFFFu
#define COC_SLICE_MAX_SHIFT           0u
#define COC_SLICE_MAX_MASK            0x00001FFFu
#define COC_SLICE_MAX_LIMIT           4096u

#define COC_MSTR_ACK_TIMEOUT_SHIFT    0u
#define COC_MSTR_ACK_TIMEOUT_MASK     0x00000FFFu
#define COC_MSTR_RELEASE_TIMEOUT_SHIFT 16u
#define COC_MSTR_RELEASE_TIMEOUT_MASK  0x0FFF0000u
#define COC_TIMEOUT_LIMIT             2000u

#define COC_UPD_ACK_TIMEOUT_SHIFT     0u
#define COC_UPD_ACK_TIMEOUT_MASK      0x00000FFFu
#define COC_UPD_BACKOFF_SHIFT         16u
#define COC_UPD_BACKOFF_MASK          0x00FF0000u
#define COC_UPD_RESPONSE_WINDOW_SHIFT 24u
#define COC_UPD_RESPONSE_WINDOW_MASK  0xFF000000u

#define COC_RECOVER_TIME_SHIFT        0u
#define COC_RECOVER_TIME_MASK         0x00000FFFu
#define COC_DATA_TIMEOUT_SHIFT        0u
#define COC_DATA_TIMEOUT_MASK         0x0000FFFFu
#define COC_PERIODIC_TIMER_SHIFT      0u
#define COC_PERIODIC_TIMER_MASK       0x00FFFFFFu

#define COC_MSTR_CFG_MSTR_TYPE_SHIFT  0u
#define COC_MSTR_CFG_MSTR_TYPE_MASK   0x00000003u
#define COC_MSTR_CFG_UPD_TYPE_SHIFT   4u
#define COC_MSTR_CFG_UPD_TYPE_MASK    0x00000030u

#define COC_TRACK_GAIN_KP_SHIFT       0u
#define COC_TRACK_GAIN_KP_MASK        0x000000FFu
#define COC_TRACK_GAIN_KI_SHIFT       8u
#define COC_TRACK_GAIN_KI_MASK        0x0000FF00u

#define COC_TRACK_CTRL_DEAD_BAND_SHIFT 0u
#define COC_TRACK_CTRL_DEAD_BAND_MASK  0x0000000Fu
#define COC_TRACK_CTRL_STEP_SHIFT      4u
#define COC_TRACK_CTRL_STEP_MASK       0x000000F0u
#define COC_TRACK_CTRL_INTERVAL_SHIFT  16u
#define COC_TRACK_CTRL_INTERVAL_MASK   0xFFFF0000u

#define COC_WR_DRIFT_GAIN_SHIFT       0u
#define COC_WR_DRIFT_GAIN_MASK        0x0000FFFFu

#define COC_HOST_VREF_SHIFT           0u
#define COC_HOST_VREF_MASK            0x000000FFu

#define COC_STATUS_FENCED_SHIFT         0u
#define COC_STATUS_FENCED_MASK          0x00000001u
#define COC_STATUS_BUSY_SHIFT           1u
#define COC_STATUS_BUSY_MASK            0x00000002u
#define COC_STATUS_TRAINED_SHIFT        2u
#define COC_STATUS_TRAINED_MASK         0x00000004u
#define COC_STATUS_TRACKING_SHIFT       3u
#define COC_STATUS_TRACKING_MASK        0x00000008u
#define COC_STATUS_DIRTY_SHIFT          4u
#define COC_STATUS_DIRTY_MASK           0x00000010u
#define COC_STATUS_QUANTUM_CLAMPED_SHIFT 5u
#define COC_STATUS_QUANTUM_CLAMPED_MASK  0x00000020u
#define COC_STATUS_RECOVERING_SHIFT     6u
#define COC_STATUS_RECOVERING_MASK      0x00000040u
#define COC_STATUS_FAIRNESS_UNMET_SHIFT 7u
#define COC_STATUS_FAIRNESS_UNMET_MASK  0x00000080u
#define COC_STATUS_INITIAL_LEVEL_SHIFT  8u
#define COC_STATUS_INITIAL_LEVEL_MASK   0x00000300u
#define COC_STATUS_FIRMWARE_LEVEL_SHIFT 10u
#define COC_STATUS_FIRMWARE_LEVEL_MASK  0x00000C00u
#define COC_STATUS_PERIODIC_LEVEL_SHIFT 12u
#define COC_STATUS_PERIODIC_LEVEL_MASK  0x00003000u

/* ERROR: bit c for error cause c, plus the scheduler's two flags */
#define COC_ERROR_CAUSE_MASK          0x00000FFEu
#define COC_ERROR_CAUSE_BIT(c)        (1u << (c))
#define COC_ERROR_SUBMIT_DROPPED_SHIFT 16u
#define COC_ERROR_SUBMIT_DROPPED_MASK  0x00010000u
#define COC_ERROR_PERIODIC_MISSED_SHIFT 17u
#define COC_ERROR_PERIODIC_MISSED_MASK  0x00020000u

#define COC_ERROR_INFO_CAUSE_SHIFT    0u
#define COC_ERROR_INFO_CAUSE_MASK     0x0000000Fu
#define COC_ERROR_INFO_KIND_SHIFT     4u
#define COC_ERROR_INFO_KIND_MASK      0x00000070u
#define COC_ERROR_INFO_RANK_SHIFT     8u
#define COC_ERROR_INFO_RANK_MASK      0x00000300u
#define COC_ERROR_INFO_NIBBLE_SHIFT   12u
#define COC_ERROR_INFO_NIBBLE_MASK    0x0000F000u
#define COC_ERROR_INFO_BIT_SHIFT      16u
#define COC_ERROR_INFO_BIT_MASK       0x00030000u

/* IRQ_ENABLE and IRQ_STATUS */
#define COC_IRQ_FENCE_SHIFT           0u
#define COC_IRQ_FENCE_MASK            0x00000001u
#define COC_IRQ_JOB_DONE_SHIFT        1u
#define COC_IRQ_JOB_DONE_MASK         0x00000002u
#define COC_IRQ_ERROR_SHIFT           2u
#define COC_IRQ_ERROR_MASK            0x00000004u
#define COC_IRQ_RECOVERED_SHIFT       3u
#define COC_IRQ_RECOVERED_MASK        0x00000008u

#define COC_COUNT_SHIFT               0u
#define COC_COUNT_MASK                0x0000FFFFu

/* Error causes */
#define COC_ERR_NONE                  0u
#define COC_ERR_MSTR_ACK_TIMEOUT      1u
#define COC_ERR_MSTR_ACK_STUCK        2u
#define COC_ERR_MSTR_ACK_DROP         3u
#define COC_ERR_ACK_UNEXPECTED        4u
#define COC_ERR_UPD_ACK_DROP          5u
#define COC_ERR_UPD_ACK_STUCK         6u
#define COC_ERR_WATCHDOG              7u
#define COC_ERR_DATA_TIMEOUT          8u
#define COC_ERR_EMPTY_EYE             9u
#define COC_ERR_DEAD_LANE             10u
#define COC_ERR_PORT_STALL            11u

/* Training kinds, also the step-table kind index */
#define COC_KIND_WR_LEVEL             0u
#define COC_KIND_RD_GATE              1u
#define COC_KIND_RD_CENTER            2u
#define COC_KIND_WR_CENTER            3u
#define COC_KIND_RD_VREF              4u
#define COC_KIND_WR_VREF              5u
#define COC_KIND_WR_DRIFT             6u

/* Delay fields */
#define COC_DLY_RD_DQ                 0u
#define COC_DLY_RD_DQS                1u
#define COC_DLY_GATE_COARSE           2u
#define COC_DLY_GATE_FINE             3u
#define COC_DLY_WR_DQS                4u
#define COC_DLY_WR_DQ                 5u
#define COC_DLY_HOST_VREF             6u

/* Shadow readback slots and word */
#define COC_SLOT_RD_DQ(b)             (0u + (unsigned)(b))
#define COC_SLOT_WR_DQ(b)             (4u + (unsigned)(b))
#define COC_SLOT_RD_DQS               8u
#define COC_SLOT_GATE_COARSE          9u
#define COC_SLOT_GATE_FINE            10u
#define COC_SLOT_WR_DQS               11u
#define COC_SLOT_HOST_VREF            12u
#define COC_SHADOW_CODE_SHIFT         0u
#define COC_SHADOW_CODE_MASK          0x000000FFu
#define COC_SHADOW_COMMITTED_SHIFT    8u
#define COC_SHADOW_COMMITTED_MASK     0x00000100u

/* Mode-register table entry */
#define COC_MR_ADDR_SHIFT             0u
#define COC_MR_ADDR_MASK              0x000000FFu
#define COC_MR_DATA_SHIFT             8u
#define COC_MR_DATA_MASK              0x0000FF00u

/* Step-table entry, 64 bits */
#define COC_STEP_OP_SHIFT             60u
#define COC_STEP_OP_MASK              0xF000000000000000ull
#define COC_OP_END                    0u
#define COC_OP_MRW                    1u
#define COC_OP_MRR                    2u
#define COC_OP_CMD                    3u
#define COC_OP_WAIT                   4u
#define COC_OP_SWEEP                  5u
#define COC_OP_VREF                   6u
#define COC_OP_EPILOGUE               7u

/* Wait field of OP_MRW, OP_MRR, OP_CMD, OP_WAIT and OP_VREF */
#define COC_STEP_WAIT_SHIFT           0u
#define COC_STEP_WAIT_MASK            0x000000000000FFFFull

/* OP_MRW and OP_MRR */
#define COC_STEP_MR_INDEX_SHIFT       16u
#define COC_STEP_MR_INDEX_MASK        0x00000000001F0000ull
#define COC_STEP_MRR_DEST_SHIFT       21u
#define COC_STEP_MRR_DEST_MASK        0x0000000000600000ull
#define COC_MRR_TO_NONE               0u
#define COC_MRR_TO_OSC_LOW            1u
#define COC_MRR_TO_OSC_HIGH           2u

/* OP_CMD */
#define COC_STEP_CMD_ROW_SHIFT        16u
#define COC_STEP_CMD_ROW_MASK         0x00000003FFFF0000ull
#define COC_STEP_CMD_BANK_SHIFT       34u
#define COC_STEP_CMD_BANK_MASK        0x0000007C00000000ull
#define COC_STEP_CMD_ALL_BANKS_SHIFT  39u
#define COC_STEP_CMD_ALL_BANKS_MASK   0x0000008000000000ull
#define COC_STEP_CMD_KIND_SHIFT       40u
#define COC_STEP_CMD_KIND_MASK        0x0000070000000000ull
#define COC_CMD_ACT                   0u
#define COC_CMD_RD                    1u
#define COC_CMD_WR                    2u
#define COC_CMD_PRE                   3u
#define COC_CMD_REF                   4u
#define COC_CMD_MRW                   5u
#define COC_CMD_MRR                   6u

/* OP_SWEEP */
#define COC_STEP_SWEEP_PATTERN_SHIFT      0u
#define COC_STEP_SWEEP_PATTERN_MASK       0x000000000000FFFFull
#define COC_STEP_SWEEP_SETTLE_SHIFT       16u
#define COC_STEP_SWEEP_SETTLE_MASK        0x0000000000FF0000ull
#define COC_STEP_SWEEP_BURST_GAP_SHIFT    24u
#define COC_STEP_SWEEP_BURST_GAP_MASK     0x00000000FF000000ull
#define COC_STEP_SWEEP_BURSTS_SHIFT       32u
#define COC_STEP_SWEEP_BURSTS_MASK        0x000000FF00000000ull
#define COC_STEP_SWEEP_THRESHOLD_SHIFT    40u
#define COC_STEP_SWEEP_THRESHOLD_MASK     0x0000FF0000000000ull
#define COC_STEP_SWEEP_HYSTERESIS_SHIFT   48u
#define COC_STEP_SWEEP_HYSTERESIS_MASK    0x0007000000000000ull
#define COC_STEP_SWEEP_WRITE_FIRST_SHIFT  51u
#define COC_STEP_SWEEP_WRITE_FIRST_MASK   0x0008000000000000ull
#define COC_STEP_SWEEP_PRBS_SHIFT         52u
#define COC_STEP_SWEEP_PRBS_MASK          0x0010000000000000ull
#define COC_STEP_SWEEP_FIELD_SHIFT        53u
#define COC_STEP_SWEEP_FIELD_MASK         0x00E0000000000000ull

/* OP_VREF */
#define COC_STEP_VREF_CODES_PER_ROW_SHIFT 16u
#define COC_STEP_VREF_CODES_PER_ROW_MASK  0x0000000000FF0000ull
#define COC_STEP_VREF_ROW_STEP_SHIFT      24u
#define COC_STEP_VREF_ROW_STEP_MASK       0x000000000F000000ull
#define COC_STEP_VREF_ROW_COUNT_SHIFT     28u
#define COC_STEP_VREF_ROW_COUNT_MASK      0x0000000FF0000000ull
#define COC_STEP_VREF_FIRST_ROW_SHIFT     36u
#define COC_STEP_VREF_FIRST_ROW_MASK      0x00000FF000000000ull
#define COC_STEP_VREF_MR_INDEX_SHIFT      44u
#define COC_STEP_VREF_MR_INDEX_MASK       0x0001F00000000000ull
#define COC_STEP_VREF_TARGET_SHIFT        49u
#define COC_STEP_VREF_TARGET_MASK         0x0002000000000000ull
#define COC_VREF_HOST                     0u
#define COC_VREF_DRAM                     1u

/* Region sizes and limits of the map */
#define COC_GLB_SIZE              0x100u
#define COC_PAGE_SIZE             0x100u
#define COC_STEP_KINDS            8u
#define COC_STEP_END              (COC_STEP_BASE + COC_STEP_KINDS * COC_STEP_KIND_STRIDE)
#define COC_MR_END                (COC_MR_BASE + COC_MR_ENTRIES * 0x4u)
#define COC_SHADOW_SUBCH_STRIDE   0x1000u
#define COC_SHADOW_RANK_STRIDE    0x400u
#define COC_SHADOW_NIBBLE_STRIDE  0x40u
#define COC_SHADOW_SLOTS          13u

/* Access types */
#define COC_ACCESS_RO             0u
#define COC_ACCESS_RW             1u
#define COC_ACCESS_WO             2u
#define COC_ACCESS_W1C            3u

/*
 * Access type, reset value and writable bits of every register. The global
 * STATUS value is the one first read, because no access completes before
 * the initialization sweep is done. PARAMS depends on the build.
 */
#define COC_GLB_ID_ACCESS                COC_ACCESS_RO
#define COC_GLB_ID_RESET                 COC_ID_VALUE
#define COC_GLB_ID_WMASK                 0x00000000u
#define COC_GLB_PARAMS_ACCESS            COC_ACCESS_RO
#define COC_GLB_PARAMS_WMASK             0x00000000u
#define COC_GLB_CTRL_ACCESS              COC_ACCESS_RW
#define COC_GLB_CTRL_RESET               0x00000000u
#define COC_GLB_CTRL_WMASK               0x00000001u
#define COC_GLB_STATUS_ACCESS            COC_ACCESS_RO
#define COC_GLB_STATUS_RESET             0x00000003u
#define COC_GLB_STATUS_WMASK             0x00000000u
#define COC_GLB_QUANTUM_ACCESS           COC_ACCESS_RW
#define COC_GLB_QUANTUM_RESET            135u
#define COC_GLB_QUANTUM_WMASK            0x00000FFFu
#define COC_GLB_BUDGET_WINDOW_ACCESS     COC_ACCESS_RW
#define COC_GLB_BUDGET_WINDOW_RESET      65536u
#define COC_GLB_BUDGET_WINDOW_WMASK      0x000FFFFFu
#define COC_GLB_SLICE_MIN_ACCESS         COC_ACCESS_RW
#define COC_GLB_SLICE_MIN_RESET          444u
#define COC_GLB_SLICE_MIN_WMASK          0x00000FFFu
#define COC_GLB_RELEASE_ALLOW_ACCESS     COC_ACCESS_RW
#define COC_GLB_RELEASE_ALLOW_RESET      64u
#define COC_GLB_RELEASE_ALLOW_WMASK      0x000003FFu
#define COC_GLB_IRQ_SUMMARY_ACCESS       COC_ACCESS_RO
#define COC_GLB_IRQ_SUMMARY_RESET        0x00000000u
#define COC_GLB_IRQ_SUMMARY_WMASK        0x00000000u
#define COC_GLB_PORT_STALL_ACCESS        COC_ACCESS_RW
#define COC_GLB_PORT_STALL_RESET         16u
#define COC_GLB_PORT_STALL_WMASK         0x000003FFu

/* CTRL bit 8 is write-only and reads zero; JOB_INITIAL and JOB_FIRMWARE read zero */
#define COC_PAGE_CTRL_ACCESS             COC_ACCESS_RW
#define COC_PAGE_CTRL_RESET              0x00000000u
#define COC_PAGE_CTRL_WMASK              0x00000003u
#define COC_PAGE_JOB_INITIAL_ACCESS      COC_ACCESS_WO
#define COC_PAGE_JOB_INITIAL_RESET       0x00000000u
#define COC_PAGE_JOB_INITIAL_WMASK       0x00000000u
#define COC_PAGE_JOB_FIRMWARE_ACCESS     COC_ACCESS_WO
#define COC_PAGE_JOB_FIRMWARE_RESET      0x00000000u
#define COC_PAGE_JOB_FIRMWARE_WMASK      0x00000000u
#define COC_PAGE_JOB_PERIODIC_ACCESS     COC_ACCESS_RW
#define COC_PAGE_JOB_PERIODIC_RESET      0x00000000u
#define COC_PAGE_JOB_PERIODIC_WMASK      (COC_JOB_KINDS_MASK | COC_JOB_RANKS_MASK)
#define COC_PAGE_WEIGHT_ACCESS           COC_ACCESS_RW
#define COC_PAGE_WEIGHT_RESET            4u
#define COC_PAGE_WEIGHT_WMASK            COC_WEIGHT_MASK
#define COC_PAGE_BUDGET_ACCESS           COC_ACCESS_RW
#define COC_PAGE_BUDGET_RESET            65536u
#define COC_PAGE_BUDGET_WMASK            COC_BUDGET_MASK
#define COC_PAGE_SLICE_MAX_ACCESS        COC_ACCESS_RW
#define COC_PAGE_SLICE_MAX_RESET         4096u
#define COC_PAGE_SLICE_MAX_WMASK         COC_SLICE_MAX_MASK
#define COC_PAGE_MSTR_TIMEOUT_ACCESS     COC_ACCESS_RW
#define COC_PAGE_MSTR_TIMEOUT_RESET      ((32u << COC_MSTR_RELEASE_TIMEOUT_SHIFT) | 64u)
#define COC_PAGE_MSTR_TIMEOUT_WMASK      (COC_MSTR_ACK_TIMEOUT_MASK | COC_MSTR_RELEASE_TIMEOUT_MASK)
#define COC_PAGE_UPD_TIMEOUT_ACCESS      COC_ACCESS_RW
#define COC_PAGE_UPD_TIMEOUT_RESET       ((8u << COC_UPD_RESPONSE_WINDOW_SHIFT) | \
                                          (32u << COC_UPD_BACKOFF_SHIFT) | 200u)
#define COC_PAGE_UPD_TIMEOUT_WMASK       (COC_UPD_ACK_TIMEOUT_MASK | COC_UPD_BACKOFF_MASK | \
                                          COC_UPD_RESPONSE_WINDOW_MASK)
#define COC_PAGE_RECOVER_TIME_ACCESS     COC_ACCESS_RW
#define COC_PAGE_RECOVER_TIME_RESET      64u
#define COC_PAGE_RECOVER_TIME_WMASK      COC_RECOVER_TIME_MASK
#define COC_PAGE_DATA_TIMEOUT_ACCESS     COC_ACCESS_RW
#define COC_PAGE_DATA_TIMEOUT_RESET      32u
#define COC_PAGE_DATA_TIMEOUT_WMASK      COC_DATA_TIMEOUT_MASK
#define COC_PAGE_PERIODIC_TIMER_ACCESS   COC_ACCESS_RW
#define COC_PAGE_PERIODIC_TIMER_RESET    0x00000000u
#define COC_PAGE_PERIODIC_TIMER_WMASK    COC_PERIODIC_TIMER_MASK
#define COC_PAGE_MSTR_CFG_ACCESS         COC_ACCESS_RW
#define COC_PAGE_MSTR_CFG_RESET          0x00000000u
#define COC_PAGE_MSTR_CFG_WMASK          (COC_MSTR_CFG_MSTR_TYPE_MASK | COC_MSTR_CFG_UPD_TYPE_MASK)
#define COC_PAGE_TRACK_GAIN_ACCESS       COC_ACCESS_RW
#define COC_PAGE_TRACK_GAIN_RESET        ((2u << COC_TRACK_GAIN_KI_SHIFT) | 16u)
#define COC_PAGE_TRACK_GAIN_WMASK        (COC_TRACK_GAIN_KP_MASK | COC_TRACK_GAIN_KI_MASK)
#define COC_PAGE_TRACK_CTRL_ACCESS       COC_ACCESS_RW
#define COC_PAGE_TRACK_CTRL_RESET        ((4096u << COC_TRACK_CTRL_INTERVAL_SHIFT) | \
                                          (1u << COC_TRACK_CTRL_STEP_SHIFT) | 1u)
#define COC_PAGE_TRACK_CTRL_WMASK        (COC_TRACK_CTRL_DEAD_BAND_MASK | COC_TRACK_CTRL_STEP_MASK | \
                                          COC_TRACK_CTRL_INTERVAL_MASK)
#define COC_PAGE_WR_DRIFT_GAIN_ACCESS    COC_ACCESS_RW
#define COC_PAGE_WR_DRIFT_GAIN_RESET     256u
#define COC_PAGE_WR_DRIFT_GAIN_WMASK     COC_WR_DRIFT_GAIN_MASK
#define COC_PAGE_STATUS_ACCESS           COC_ACCESS_RO
#define COC_PAGE_STATUS_RESET            COC_STATUS_DIRTY_MASK
#define COC_PAGE_STATUS_WMASK            0x00000000u
#define COC_PAGE_ERROR_ACCESS            COC_ACCESS_W1C
#define COC_PAGE_ERROR_RESET             0x00000000u
#define COC_PAGE_ERROR_WMASK             (COC_ERROR_CAUSE_MASK | COC_ERROR_SUBMIT_DROPPED_MASK | \
                                          COC_ERROR_PERIODIC_MISSED_MASK)
#define COC_PAGE_ERROR_INFO_ACCESS       COC_ACCESS_RO
#define COC_PAGE_ERROR_INFO_RESET        0x00000000u
#define COC_PAGE_ERROR_INFO_WMASK        0x00000000u
#define COC_PAGE_IRQ_ENABLE_ACCESS       COC_ACCESS_RW
#define COC_PAGE_IRQ_ENABLE_RESET        0x00000000u
#define COC_PAGE_IRQ_ENABLE_WMASK        0x0000000Fu
#define COC_PAGE_IRQ_STATUS_ACCESS       COC_ACCESS_W1C
#define COC_PAGE_IRQ_STATUS_RESET        0x00000000u
#define COC_PAGE_IRQ_STATUS_WMASK        0x0000000Fu
#define COC_PAGE_HOST_VREF_ACCESS        COC_ACCESS_RW
/* HOST_VREF resets to half the code range, 1 << (CodeWidth - 1) */
#define COC_PAGE_HOST_VREF_RESET(code_width) (1u << ((code_width) - 1u))
#define COC_PAGE_HOST_VREF_WMASK         COC_HOST_VREF_MASK
#define COC_PAGE_FENCE_COUNT_ACCESS      COC_ACCESS_RO
#define COC_PAGE_FENCE_COUNT_RESET       0x00000000u
#define COC_PAGE_FENCE_COUNT_WMASK       0x00000000u
#define COC_PAGE_REFUSAL_COUNT_ACCESS    COC_ACCESS_RO
#define COC_PAGE_REFUSAL_COUNT_RESET     0x00000000u
#define COC_PAGE_REFUSAL_COUNT_WMASK     0x00000000u
#define COC_PAGE_UPDATE_COUNT_ACCESS     COC_ACCESS_RO
#define COC_PAGE_UPDATE_COUNT_RESET      0x00000000u
#define COC_PAGE_UPDATE_COUNT_WMASK      0x00000000u
#define COC_PAGE_JOB_COUNT_ACCESS        COC_ACCESS_RO
#define COC_PAGE_JOB_COUNT_RESET         0x00000000u
#define COC_PAGE_JOB_COUNT_WMASK         0x00000000u
#define COC_PAGE_MISSED_COUNT_ACCESS     COC_ACCESS_RO
#define COC_PAGE_MISSED_COUNT_RESET      0x00000000u
#define COC_PAGE_MISSED_COUNT_WMASK      0x00000000u
#define COC_PAGE_DROPPED_COUNT_ACCESS    COC_ACCESS_RO
#define COC_PAGE_DROPPED_COUNT_RESET     0x00000000u
#define COC_PAGE_DROPPED_COUNT_WMASK     0x00000000u

/* Queue depth per class and counter maximum */
#define COC_QUEUE_DEPTH               2u
#define COC_COUNT_MAX                 0xFFFFu

/* Field helpers */
#define COC_FIELD(name, value)        (((value) << name##_SHIFT) & name##_MASK)
#define COC_GET(name, word)           (((word) & name##_MASK) >> name##_SHIFT)
#define COC_STEP_FIELD(name, value)   ((((unsigned long long)(value)) << name##_SHIFT) & name##_MASK)

#endif /* COC_REGS_H */
