#ifndef CHV_REGS_H
#define CHV_REGS_H

#include <stdint.h>

/* register offsets on s_axil */
#define CHV_REG_ID           0x000u
#define CHV_REG_BUILD0       0x004u
#define CHV_REG_BUILD1       0x008u
#define CHV_REG_BUILD2       0x00Cu
#define CHV_REG_CODE_N       0x010u
#define CHV_REG_CODE_M       0x014u
#define CHV_REG_CODE_COMMIT  0x018u
#define CHV_REG_CODE_STATUS  0x01Cu
#define CHV_REG_CODE_ERR_LOC 0x020u
#define CHV_REG_JOB_ITER     0x030u
#define CHV_REG_JOB_SEARCH   0x034u
#define CHV_REG_JOB_BUDGET   0x038u
#define CHV_REG_JOB_MISC     0x03Cu
#define CHV_REG_JOB_SEED     0x040u
#define CHV_REG_JOB_SUBMIT   0x044u
#define CHV_REG_ABORT        0x048u
#define CHV_REG_SYND_TIMEOUT 0x04Cu
#define CHV_REG_STATUS       0x050u
#define CHV_REG_IRQ_STATUS   0x054u
#define CHV_REG_IRQ_ENABLE   0x058u
#define CHV_REG_COMPL        0x05Cu
#define CHV_REG_CNT_JOBS     0x060u
#define CHV_REG_CNT_FAILED   0x064u
#define CHV_REG_CNT_STRAY    0x068u
#define CHV_REG_CNT_REFUSED  0x06Cu
#define CHV_REG_PERF_SWEEPS  0x070u
#define CHV_REG_PERF_CYCLES  0x074u
#define CHV_REG_PERF_SLOTS   0x078u
#define CHV_REG_CNT_CLEAR    0x07Cu

#define CHV_ID_VALUE 0x43485642u

/* field access */
#define CHV_GET(reg, field) (((reg) >> CHV_##field##_SHIFT) & CHV_##field##_MASK)
#define CHV_SET(field, value) (((uint32_t)(value) & CHV_##field##_MASK) << CHV_##field##_SHIFT)

/* BUILD0 */
#define CHV_BUILD0_N_MAX_SHIFT 0
#define CHV_BUILD0_N_MAX_MASK  0xFFFFu
#define CHV_BUILD0_M_MAX_SHIFT 16
#define CHV_BUILD0_M_MAX_MASK  0xFFFFu

/* BUILD1 */
#define CHV_BUILD1_E_MAX_SHIFT     0
#define CHV_BUILD1_E_MAX_MASK      0xFFFFu
#define CHV_BUILD1_LANES_SHIFT     16
#define CHV_BUILD1_LANES_MASK      0xFFu
#define CHV_BUILD1_SNAPSHOTS_SHIFT 24
#define CHV_BUILD1_SNAPSHOTS_MASK  0xFu

/* BUILD2 */
#define CHV_BUILD2_W_MAX_SHIFT       0
#define CHV_BUILD2_W_MAX_MASK        0xFFFFu
#define CHV_BUILD2_K_MAX_SHIFT       16
#define CHV_BUILD2_K_MAX_MASK        0xFFu
#define CHV_BUILD2_HIST_SHIFT        24
#define CHV_BUILD2_HIST_MASK         0xFu
#define CHV_BUILD2_QUEUE_DEPTH_SHIFT 28
#define CHV_BUILD2_QUEUE_DEPTH_MASK  0xFu

/* CODE_N, CODE_M, CODE_COMMIT */
#define CHV_CODE_N_SHIFT      0
#define CHV_CODE_N_MASK       0x1FFFu
#define CHV_CODE_M_SHIFT      0
#define CHV_CODE_M_MASK       0xFFFu
#define CHV_CODE_COMMIT_W_SHIFT 0
#define CHV_CODE_COMMIT_W_MASK  0x3FFu

/* CODE_STATUS */
#define CHV_CODE_STATUS_STATE_SHIFT   0
#define CHV_CODE_STATUS_STATE_MASK    0x3u
#define CHV_CODE_STATUS_REFUSED_SHIFT 8
#define CHV_CODE_STATUS_REFUSED_MASK  0x1u
#define CHV_CODE_STATUS_ERR_SHIFT     16
#define CHV_CODE_STATUS_ERR_MASK      0xFFu

/* CODE_ERR_LOC */
#define CHV_CODE_ERR_LOC_ROW_SHIFT   0
#define CHV_CODE_ERR_LOC_ROW_MASK    0x3FFu
#define CHV_CODE_ERR_LOC_INDEX_SHIFT 16
#define CHV_CODE_ERR_LOC_INDEX_MASK  0xFFu

/* JOB_ITER */
#define CHV_JOB_ITER_MAX_SHIFT   0
#define CHV_JOB_ITER_MAX_MASK    0xFFu
#define CHV_JOB_ITER_TRIAL_SHIFT 8
#define CHV_JOB_ITER_TRIAL_MASK  0xFFu

/* JOB_SEARCH */
#define CHV_JOB_SEARCH_DEPTH_SHIFT  0
#define CHV_JOB_SEARCH_DEPTH_MASK   0x7u
#define CHV_JOB_SEARCH_K_SHIFT      8
#define CHV_JOB_SEARCH_K_MASK       0x1Fu
#define CHV_JOB_SEARCH_WINDOW_SHIFT 16
#define CHV_JOB_SEARCH_WINDOW_MASK  0xFu

/* JOB_BUDGET, JOB_MISC, JOB_SEED */
#define CHV_JOB_BUDGET_SHIFT         0
#define CHV_JOB_BUDGET_MASK          0xFFFFu
#define CHV_JOB_MISC_NORM_SHIFT      0
#define CHV_JOB_MISC_NORM_MASK       0x3u
#define CHV_JOB_MISC_PRIOR_BUF_SHIFT 8
#define CHV_JOB_MISC_PRIOR_BUF_MASK  0x1u
#define CHV_JOB_SEED_SHIFT           0
#define CHV_JOB_SEED_MASK            0xFFFFu

/* JOB_SUBMIT, ABORT */
#define CHV_JOB_SUBMIT_TAG_SHIFT 0
#define CHV_JOB_SUBMIT_TAG_MASK  0xFFu
#define CHV_ABORT_TAG_SHIFT      0
#define CHV_ABORT_TAG_MASK       0xFFu

/* SYND_TIMEOUT, in units of 256 cycles */
#define CHV_SYND_TIMEOUT_SHIFT 0
#define CHV_SYND_TIMEOUT_MASK  0xFFFFFFu

/* STATUS */
#define CHV_STATUS_QUEUED_SHIFT       0
#define CHV_STATUS_QUEUED_MASK        0x7u
#define CHV_STATUS_QUEUE_FULL_SHIFT   4
#define CHV_STATUS_QUEUE_FULL_MASK    0x1u
#define CHV_STATUS_DECODER_BUSY_SHIFT 5
#define CHV_STATUS_DECODER_BUSY_MASK  0x1u
#define CHV_STATUS_RESULT_BUSY_SHIFT  6
#define CHV_STATUS_RESULT_BUSY_MASK   0x1u
#define CHV_STATUS_ACTIVE_SHIFT       7
#define CHV_STATUS_ACTIVE_MASK        0x1u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define CHV_IRQ_DONE      (1u << 0)
#define CHV_IRQ_COMMIT    (1u << 1)
#define CHV_IRQ_ERROR     (1u << 2)
#define CHV_IRQ_REFUSED   (1u << 3)
#define CHV_IRQ_COMPL_OVF (1u << 4)
#define CHV_IRQ_ALL       0x1Fu

/* COMPL, popped on read */
#define CHV_COMPL_TAG_SHIFT    0
#define CHV_COMPL_TAG_MASK     0xFFu
#define CHV_COMPL_STATUS_SHIFT 8
#define CHV_COMPL_STATUS_MASK  0xFu
#define CHV_COMPL_ERR_SHIFT    16
#define CHV_COMPL_ERR_MASK     0xFFu
#define CHV_COMPL_VALID_SHIFT  31
#define CHV_COMPL_VALID_MASK   0x1u

/* reset values */
#define CHV_JOB_ITER_RESET   0x00000014u
#define CHV_JOB_SEARCH_RESET 0x00080000u

/* code state */
#define CHV_CODE_NONE      0u
#define CHV_CODE_CHECKING  1u
#define CHV_CODE_COMMITTED 2u
#define CHV_CODE_FAILED    3u

/* job status */
#define CHV_ST_SUCCESS  0u
#define CHV_ST_INVALID  1u
#define CHV_ST_ABORTED  2u
#define CHV_ST_REJECTED 3u

/* error codes */
#define CHV_ERR_NONE          0x00u
#define CHV_ERR_NOT_COMMITTED 0x01u
#define CHV_ERR_SETTINGS      0x02u
#define CHV_ERR_SYND_LENGTH   0x03u
#define CHV_ERR_SYND_MISSING  0x04u
#define CHV_ERR_SYND_TIMEOUT  0x05u
#define CHV_ERR_DIMS          0x10u
#define CHV_ERR_WEIGHT        0x11u
#define CHV_ERR_ROW_OVERFLOW  0x12u
#define CHV_ERR_CHECK_RANGE   0x13u
#define CHV_ERR_CHECK_REPEAT  0x14u
#define CHV_ERR_VAR_RANGE     0x15u
#define CHV_ERR_BANK_CONFLICT 0x16u
#define CHV_ERR_LAYER_REPEAT  0x17u
#define CHV_ERR_EDGES         0x18u
#define CHV_ERR_CHECK_MISSING 0x19u

/* normalization codes */
#define CHV_NORM_1   0u
#define CHV_NORM_7_8 1u
#define CHV_NORM_3_4 2u
#define CHV_NORM_5_8 3u

/* s_axi byte map */
#define CHV_AXI_TABLE_BASE    0x00000u
#define CHV_AXI_PRIOR0_BASE   0x80000u
#define CHV_AXI_PRIOR1_BASE   0x90000u
#define CHV_AXI_PRIOR_STRIDE  0x10000u

/* result header */
#define CHV_RES0_TAG_SHIFT    0
#define CHV_RES0_TAG_MASK     0xFFull
#define CHV_RES0_STATUS_SHIFT 8
#define CHV_RES0_STATUS_MASK  0xFull
#define CHV_RES0_CORR_SHIFT   12
#define CHV_RES0_CORR_MASK    0x1ull
#define CHV_RES0_ERR_SHIFT    16
#define CHV_RES0_ERR_MASK     0xFFull
#define CHV_RES0_ITERS_SHIFT  24
#define CHV_RES0_ITERS_MASK   0xFFull
#define CHV_RES0_TRIALS_SHIFT 32
#define CHV_RES0_TRIALS_MASK  0xFFFFull
#define CHV_RES0_BEST_U_SHIFT 48
#define CHV_RES0_BEST_U_MASK  0xFFFFull
#define CHV_RES1_SWEEPS_SHIFT 0
#define CHV_RES1_SWEEPS_MASK  0xFFFFFFull

#endif
