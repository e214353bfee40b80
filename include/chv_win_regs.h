#ifndef CHV_WIN_REGS_H
#define CHV_WIN_REGS_H

#include <stdint.h>

/* register offsets on s_axil */
#define CHV_WIN_REG_ID             0x000u
#define CHV_WIN_REG_BUILD0         0x004u
#define CHV_WIN_REG_BUILD1         0x008u
#define CHV_WIN_REG_BUILD2         0x00Cu
#define CHV_WIN_REG_CFG_M          0x010u
#define CHV_WIN_REG_CFG_N          0x014u
#define CHV_WIN_REG_CFG_WINDOW     0x018u
#define CHV_WIN_REG_CFG_VARS       0x01Cu
#define CHV_WIN_REG_CFG_MODE       0x020u
#define CHV_WIN_REG_DEC_BASE       0x024u
#define CHV_WIN_REG_RESULT_TIMEOUT 0x028u
#define CHV_WIN_REG_START          0x02Cu
#define CHV_WIN_REG_STOP           0x030u
#define CHV_WIN_REG_STATUS         0x034u
#define CHV_WIN_REG_START_ERROR    0x038u
#define CHV_WIN_REG_IRQ_STATUS     0x03Cu
#define CHV_WIN_REG_IRQ_ENABLE     0x040u
#define CHV_WIN_REG_ROUNDS_IN      0x044u
#define CHV_WIN_REG_ROUNDS_DONE    0x048u
#define CHV_WIN_REG_CNT_ROUNDS     0x04Cu
#define CHV_WIN_REG_CNT_BAD        0x050u
#define CHV_WIN_REG_CNT_DROPPED    0x054u
#define CHV_WIN_REG_CNT_WINDOWS    0x058u
#define CHV_WIN_REG_CNT_FAILED     0x05Cu
#define CHV_WIN_REG_CNT_STALE      0x060u
#define CHV_WIN_REG_CNT_TIMEOUTS   0x064u
#define CHV_WIN_REG_CNT_CLEAR      0x068u

/* windows: FRAME word i holds frame bits 32i to 32i + 31, MAP word v is the entry of variable v */
#define CHV_WIN_FRAME_BASE 0x0400u
#define CHV_WIN_MAP_BASE   0x4000u
#define CHV_WIN_FRAME_ADDR(word) (CHV_WIN_FRAME_BASE + 4u * (uint32_t)(word))
#define CHV_WIN_MAP_ADDR(var)    (CHV_WIN_MAP_BASE + 4u * (uint32_t)(var))

#define CHV_WIN_ID_VALUE 0x4348574Du

/* decoder registers written through m_axil, relative to DEC_BASE */
#define CHV_WIN_DEC_JOB_SUBMIT 0x044u
#define CHV_WIN_DEC_ABORT      0x048u

/* field access */
#define CHV_WIN_GET(reg, field) (((reg) >> CHV_WIN_##field##_SHIFT) & CHV_WIN_##field##_MASK)
#define CHV_WIN_SET(field, value) (((uint32_t)(value) & CHV_WIN_##field##_MASK) << CHV_WIN_##field##_SHIFT)

/* BUILD0, BUILD1, BUILD2 */
#define CHV_WIN_BUILD0_M_ROUND_MAX_SHIFT    0
#define CHV_WIN_BUILD0_M_ROUND_MAX_MASK     0xFFFFu
#define CHV_WIN_BUILD0_N_FRAME_MAX_SHIFT    16
#define CHV_WIN_BUILD0_N_FRAME_MAX_MASK     0xFFFFu
#define CHV_WIN_BUILD1_VARS_MAX_SHIFT       0
#define CHV_WIN_BUILD1_VARS_MAX_MASK        0xFFFFu
#define CHV_WIN_BUILD1_W_MAX_SHIFT          16
#define CHV_WIN_BUILD1_W_MAX_MASK           0xFFu
#define CHV_WIN_BUILD1_SLOTS_SHIFT          24
#define CHV_WIN_BUILD1_SLOTS_MASK           0xFFu
#define CHV_WIN_BUILD2_CHECKS_MAX_SHIFT     0
#define CHV_WIN_BUILD2_CHECKS_MAX_MASK      0xFFFFu

/* settings */
#define CHV_WIN_CFG_M_SHIFT                 0
#define CHV_WIN_CFG_M_MASK                  0x7FFu
#define CHV_WIN_CFG_N_SHIFT                 0
#define CHV_WIN_CFG_N_MASK                  0xFFFu
#define CHV_WIN_CFG_WINDOW_W_SHIFT          0
#define CHV_WIN_CFG_WINDOW_W_MASK           0x1Fu
#define CHV_WIN_CFG_WINDOW_C_SHIFT          8
#define CHV_WIN_CFG_WINDOW_C_MASK           0x1Fu
#define CHV_WIN_CFG_VARS_SHIFT              0
#define CHV_WIN_CFG_VARS_MASK               0x1FFFu
#define CHV_WIN_CFG_MODE_REFERENCE_ROUND    (1u << 0)
#define CHV_WIN_RESULT_TIMEOUT_SHIFT        0
#define CHV_WIN_RESULT_TIMEOUT_MASK         0xFFFFFFu
#define CHV_WIN_RESULT_TIMEOUT_RESET        0x80u

/* STATUS */
#define CHV_WIN_STATUS_STATE_SHIFT          0
#define CHV_WIN_STATUS_STATE_MASK           0x3u
#define CHV_WIN_STATUS_JOB_SHIFT            2
#define CHV_WIN_STATUS_JOB_MASK             0x1u
#define CHV_WIN_STATUS_LAST_SHIFT           3
#define CHV_WIN_STATUS_LAST_MASK            0x1u
#define CHV_WIN_STATUS_PACKET_SHIFT         4
#define CHV_WIN_STATUS_PACKET_MASK          0x1u
#define CHV_WIN_STATUS_SLOTS_SHIFT          8
#define CHV_WIN_STATUS_SLOTS_MASK           0x7Fu
#define CHV_WIN_STATUS_TAG_SHIFT            16
#define CHV_WIN_STATUS_TAG_MASK             0xFFu

#define CHV_WIN_STATE_IDLE    0u
#define CHV_WIN_STATE_CHECK   1u
#define CHV_WIN_STATE_RUNNING 2u
#define CHV_WIN_STATE_STOPPING 3u

/* START_ERROR */
#define CHV_WIN_START_ERROR_CODE_SHIFT      0
#define CHV_WIN_START_ERROR_CODE_MASK       0xFFu
#define CHV_WIN_START_ERROR_ENTRY_SHIFT     16
#define CHV_WIN_START_ERROR_ENTRY_MASK      0x1FFFu

#define CHV_WIN_ERR_NONE           0x00u
#define CHV_WIN_ERR_BUSY           0x01u
#define CHV_WIN_ERR_M_RANGE        0x02u
#define CHV_WIN_ERR_N_RANGE        0x03u
#define CHV_WIN_ERR_W_RANGE        0x04u
#define CHV_WIN_ERR_C_RANGE        0x05u
#define CHV_WIN_ERR_CHECKS_RANGE   0x06u
#define CHV_WIN_ERR_VARS_RANGE     0x07u
#define CHV_WIN_ERR_TIMEOUT_ZERO   0x08u
#define CHV_WIN_ERR_MAP_NOT_LOADED 0x09u
#define CHV_WIN_ERR_MAP_KIND       0x0Au
#define CHV_WIN_ERR_MAP_ROUND      0x0Bu
#define CHV_WIN_ERR_MAP_INDEX      0x0Cu

/* IRQ_STATUS and IRQ_ENABLE bits */
#define CHV_WIN_IRQ_COMMIT        (1u << 0)
#define CHV_WIN_IRQ_FAILED        (1u << 1)
#define CHV_WIN_IRQ_END           (1u << 2)
#define CHV_WIN_IRQ_START_REFUSED (1u << 3)
#define CHV_WIN_IRQ_BAD_ROUND     (1u << 4)
#define CHV_WIN_IRQ_STALE         (1u << 5)
#define CHV_WIN_IRQ_DROPPED       (1u << 6)
#define CHV_WIN_IRQ_STARTED       (1u << 7)

/* map entry */
#define CHV_WIN_MAP_KIND_SHIFT   0
#define CHV_WIN_MAP_KIND_MASK    0x3u
#define CHV_WIN_MAP_ROUND_SHIFT  8
#define CHV_WIN_MAP_ROUND_MASK   0xFu
#define CHV_WIN_MAP_INDEX_SHIFT  16
#define CHV_WIN_MAP_INDEX_MASK   0xFFFu
#define CHV_WIN_KIND_NONE        0u
#define CHV_WIN_KIND_DATA        1u
#define CHV_WIN_KIND_MEAS        2u
#define CHV_WIN_MAP_ENTRY(kind, round, index) \
  (CHV_WIN_SET(MAP_KIND, kind) | CHV_WIN_SET(MAP_ROUND, round) | CHV_WIN_SET(MAP_INDEX, index))

/* round packet TUSER and syndrome packet TUSER */
#define CHV_WIN_ROUND_USER_LAST   0x1u
#define CHV_WIN_SYND_USER_TAG_SHIFT   0
#define CHV_WIN_SYND_USER_TAG_MASK    0xFFu
#define CHV_WIN_SYND_USER_BITS_SHIFT  8
#define CHV_WIN_SYND_USER_BITS_MASK   0xFFFFu

/* commit header, beat 0 */
#define CHV_WIN_CMT0_TAG_SHIFT        0
#define CHV_WIN_CMT0_TAG_MASK         0xFFull
#define CHV_WIN_CMT0_STATUS_SHIFT     8
#define CHV_WIN_CMT0_STATUS_MASK      0xFull
#define CHV_WIN_CMT0_CORRECTED        (1ull << 12)
#define CHV_WIN_CMT0_BAD_ROUND        (1ull << 13)
#define CHV_WIN_CMT0_FAILURE          (1ull << 14)
#define CHV_WIN_CMT0_TIMEOUT          (1ull << 15)
#define CHV_WIN_CMT0_FINAL            (1ull << 16)
#define CHV_WIN_CMT0_STOP             (1ull << 17)
#define CHV_WIN_CMT0_CAUSE_SHIFT      24
#define CHV_WIN_CMT0_CAUSE_MASK       0xFFull
#define CHV_WIN_CMT0_ERR_SHIFT        32
#define CHV_WIN_CMT0_ERR_MASK         0xFFull
#define CHV_WIN_CMT0_ITER_SHIFT       40
#define CHV_WIN_CMT0_ITER_MASK        0xFFull
#define CHV_WIN_CMT0_TRIALS_SHIFT     48
#define CHV_WIN_CMT0_TRIALS_MASK      0xFFFFull

/* commit header, beat 1 */
#define CHV_WIN_CMT1_ROUND_SHIFT      0
#define CHV_WIN_CMT1_ROUND_MASK       0xFFFFFFFFull
#define CHV_WIN_CMT1_COUNT_SHIFT      32
#define CHV_WIN_CMT1_COUNT_MASK       0xFFull
#define CHV_WIN_CMT1_BEST_U_SHIFT     40
#define CHV_WIN_CMT1_BEST_U_MASK      0xFFFFull

#define CHV_WIN_DEC_STATUS_NONE       15u

#define CHV_WIN_CAUSE_NONE            0u
#define CHV_WIN_CAUSE_REJECTED        1u
#define CHV_WIN_CAUSE_NO_CORRECTION   2u
#define CHV_WIN_CAUSE_RESULT_FORMAT   3u
#define CHV_WIN_CAUSE_SUBMIT_ERROR    4u
#define CHV_WIN_CAUSE_TIMEOUT         5u

#endif
