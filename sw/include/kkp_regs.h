/* ============================================================================
 * kkp_regs.h : Kokopu-RDC register map, zone entry, command and status words
 * ============================================================================ */

#ifndef KKP_REGS_H
#define KKP_REGS_H

#include <stdint.h>

/* ---------------------------------------------------------------------------
 * Register offsets (bytes from the block's APB base, 32-bit registers)
 * --------------------------------------------------------------------------- */
#define KKP_R_ID              0x000u
#define KKP_R_BUILD           0x004u
#define KKP_R_CTRL            0x008u
#define KKP_R_STATUS          0x00Cu
#define KKP_R_IRQ_STAT        0x010u
#define KKP_R_IRQ_EN          0x014u
#define KKP_R_TIMEOUT         0x018u
#define KKP_R_ERR_GATE        0x01Cu
#define KKP_R_ERR_CMD         0x020u
#define KKP_R_ERR_ABORT       0x024u
#define KKP_R_SNR_THR         0x028u
#define KKP_R_AVG_STAT        0x030u
#define KKP_R_AVG_LBA         0x034u

#define KKP_R_TA_THR          0x040u
#define KKP_R_TA_GUARD        0x044u
#define KKP_R_SM_CFG          0x048u
#define KKP_R_SM_WIN          0x04Cu
#define KKP_R_LOOP_GAIN       0x050u
#define KKP_R_LMS_GAIN        0x054u
#define KKP_R_SKEW            0x058u
#define KKP_R_DEC_CFG         0x05Cu
#define KKP_R_FE_CFG          0x060u
#define KKP_R_PCOMP           0x064u
#define KKP_R_NP_IDX          0x068u
#define KKP_R_NP_DATA         0x06Cu
#define KKP_R_SV_SAM          0x070u
#define KKP_R_SV_WIN          0x074u
#define KKP_R_SV_FMT          0x078u
#define KKP_R_SV_BURST        0x07Cu

#define KKP_R_ZONE_CMD        0x080u
#define KKP_R_ZONE_VLD0       0x084u
#define KKP_R_ZONE_VLD1       0x088u
#define KKP_R_SV_RRO          0x090u
#define KKP_R_SV_RWIN         0x094u
#define KKP_R_SV_RMARK        0x098u
#define KKP_R_ZONE_W(n)       (0x0A0u + 4u * (uint32_t)(n))   /* n = 0 to 7 */

#define KKP_R_STAT_SNAP       0x0C0u
#define KKP_R_STAT_OK         0x0C4u
#define KKP_R_STAT_FAIL       0x0C8u
#define KKP_R_STAT_SNR        0x0CCu
#define KKP_R_STAT_HIST(n)    (0x0D0u + 4u * (uint32_t)(n))   /* n = 0 to 15 */

/* ---------------------------------------------------------------------------
 * Register fields
 * --------------------------------------------------------------------------- */
#define KKP_ID_VALUE          0x4B4B0102u   /* release 1.2 */
#define KKP_ID_CODE(v)        (((v) >> 16) & 0xFFFFu)
#define KKP_ID_MAJOR(v)       (((v) >> 8) & 0xFFu)
#define KKP_ID_MINOR(v)       (((v) >> 0) & 0xFFu)

#define KKP_BUILD_READERS(v)  (((v) >> 0) & 0xFFu)
#define KKP_BUILD_LANES(v)    (((v) >> 8) & 0xFFu)
#define KKP_BUILD_SLOTS(v)    (((v) >> 16) & 0xFFu)
#define KKP_BUILD_QDEPTH(v)   (((v) >> 24) & 0xFFu)

#define KKP_CTRL_ABORT        (1u << 0)
#define KKP_CTRL_STAT_CLR     (1u << 1)
#define KKP_CTRL_ERR_CLR      (1u << 2)
#define KKP_CTRL_AVG_CLR      (1u << 3)

#define KKP_STATUS_OUTSTANDING(v) (((v) >> 0) & 0xFu)
#define KKP_STATUS_QUEUED(v)      (((v) >> 4) & 0xFu)
#define KKP_STATUS_SERVO(v)       (((v) >> 8) & 0x7u)
#define KKP_STATUS_ACTIVE         (1u << 16)
#define KKP_STATUS_ACTIVE_WRITE   (1u << 17)
#define KKP_STATUS_ABORTING       (1u << 18)

#define KKP_IRQ_GATE          (1u << 0)
#define KKP_IRQ_CMD           (1u << 1)
#define KKP_IRQ_TIMEOUT       (1u << 2)
#define KKP_IRQ_ABORT         (1u << 3)
#define KKP_IRQ_FAIL          (1u << 4)
#define KKP_IRQ_ALL           0x1Fu

#define KKP_ERR_LO(v)         ((v) & 0xFFFFu)          /* read/write gates, illegal commands, aborted sectors */
#define KKP_ERR_HI(v)         (((v) >> 16) & 0xFFFFu)  /* servo gates, illegal opcodes, timeouts */

#define KKP_SNR_THR_MASK      0xFFFFu                  /* signed, LSB 1/16 dB */

#define KKP_ZONE_CMD_IDX_MASK 0x3Fu
#define KKP_ZONE_CMD_READ     (1u << 8)

#define KKP_AVG_STAT_READS(v)     (((v) >> 0) & 0xFu)      /* 0 when the store is empty */
#define KKP_AVG_STAT_CLR_PEND     (1u << 8)
#define KKP_AVG_STAT_LBA_HI(v)    (((v) >> 16) & 0xFFFFu)  /* store LBA bits 47:32 */
#define KKP_AVG_READS_MAX         8u

#define KKP_STAT_SNR_LAST(v)  ((int16_t)((v) & 0xFFFFu))          /* LSB 1/16 dB */
#define KKP_STAT_SNR_MIN(v)   ((int16_t)(((v) >> 16) & 0xFFFFu))  /* 0x7FFF when none */

#define KKP_SV_SAM(pattern, thr)        (((uint32_t)(pattern) & 0xFFFFu) | (((uint32_t)(thr) & 0xFFFFu) << 16))
#define KKP_SV_WIN(start, end)          (((uint32_t)(start) & 0xFFFu) | (((uint32_t)(end) & 0xFFFu) << 16))
#define KKP_SV_FMT(gray, period, conf, gain)                                    \
  (((uint32_t)(gray) & 0x1Fu) | (((uint32_t)(period) & 0x3u) << 8) |            \
   (((uint32_t)(conf) & 0xFFu) << 16) | (((uint32_t)(gain) & 0xFFu) << 24))
#define KKP_SV_BURST(offset, length, spacing)                                   \
  (((uint32_t)(offset) & 0xFFFu) | (((uint32_t)(length) & 0xFFu) << 12) |       \
   (((uint32_t)(spacing) & 0x1FFu) << 20))
#define KKP_SV_RRO(enable, bits, thr)                                           \
  (((uint32_t)(enable) & 0x1u) | (((uint32_t)(bits) & 0x1Fu) << 8) |            \
   (((uint32_t)(thr) & 0xFFFFu) << 16))
#define KKP_SV_RRO_ENABLE     (1u << 0)
#define KKP_SV_RWIN(start, end)         (((uint32_t)(start) & 0xFFFu) | (((uint32_t)(end) & 0xFFFu) << 16))
#define KKP_SV_RMARK(pattern)           ((uint32_t)(pattern) & 0xFFu)

#define KKP_SV_RRO_RESET      0x04B00C00u   /* disabled, 12 bits a value, threshold 1200 */
#define KKP_SV_RWIN_RESET     0x02A00280u   /* 640 to 672 samples after the mark */
#define KKP_SV_RMARK_RESET    0x000000E4u

/* ---------------------------------------------------------------------------
 * Zone entry (256 bits as eight words, W0 first)
 * --------------------------------------------------------------------------- */
#define KKP_ZONES             64u
#define KKP_Z_STEP_MASK       0x00FFFFFFu   /* W0[23:0]  NCO step, LSB 2^-22 sample */
#define KKP_Z_BUDGET_SHIFT    24u           /* W0[27:24] global-iteration budget */
#define KKP_Z_BUDGET_MASK     (0xFu << KKP_Z_BUDGET_SHIFT)
#define KKP_Z_FREEZE          (1u << 28)    /* W0[28]    adaptation frozen */
#define KKP_Z_VALID           (1u << 31)    /* W0[31]    entry valid */
#define KKP_Z_G_SHIFT(k)      (8u * (uint32_t)(k))   /* W1: target tap k, signed, LSB 1/32 */
#define KKP_Z_SEED0_WORD      2u            /* W2 to W4: reader 0 taps, tap k at bit 8k */
#define KKP_Z_SEED1_WORD      5u            /* W5 to W7: reader 1 taps */
#define KKP_STEP_MIN          4236671u      /* ratio 0.99 */
#define KKP_STEP_MAX          8388608u      /* ratio 0.5 */

/* ---------------------------------------------------------------------------
 * Command words
 * --------------------------------------------------------------------------- */
#define KKP_OP_READ           0x1u
#define KKP_OP_WRITE          0x2u
#define KKP_OP_SERVO          0x3u

#define KKP_C_OP_SHIFT        60u
#define KKP_C_ZONE_SHIFT      54u
#define KKP_C_COUNT_SHIFT     45u
#define KKP_C_SPLIT_SHIFT     44u
#define KKP_C_SSECT_SHIFT     36u
#define KKP_C_SBYTE_SHIFT     23u
#define KKP_C_KEEP            (1ull << 22)  /* read only, count 1 */
#define KKP_C_AVG             (1ull << 21)  /* read only, count 1 */
#define KKP_C_WEDGE_SHIFT     44u
#define KKP_C_LBA_MASK        0x0000FFFFFFFFFFFFull

#define KKP_SPLIT_MIN         256u
#define KKP_SPLIT_MAX         4352u
#define KKP_COUNT_MAX         256u

#define KKP_CMD_RW(op, zone, count, split, ssect, sbytes)                       \
  (((uint64_t)((op) & 0xFu) << KKP_C_OP_SHIFT) |                                \
   ((uint64_t)((zone) & 0x3Fu) << KKP_C_ZONE_SHIFT) |                           \
   ((uint64_t)((count) & 0x1FFu) << KKP_C_COUNT_SHIFT) |                        \
   ((uint64_t)((split) & 0x1u) << KKP_C_SPLIT_SHIFT) |                          \
   ((uint64_t)((ssect) & 0xFFu) << KKP_C_SSECT_SHIFT) |                         \
   ((uint64_t)((sbytes) & 0x1FFFu) << KKP_C_SBYTE_SHIFT))
#define KKP_CMD_LBA(lba)      ((uint64_t)(lba) & KKP_C_LBA_MASK)
#define KKP_CMD_SERVO(wedge)                                                    \
  (((uint64_t)KKP_OP_SERVO << KKP_C_OP_SHIFT) |                                 \
   ((uint64_t)((wedge) & 0xFFFFu) << KKP_C_WEDGE_SHIFT))

/* ---------------------------------------------------------------------------
 * Status words
 * --------------------------------------------------------------------------- */
#define KKP_ST_READ           0x1u
#define KKP_ST_WRITE          0x2u

#define KKP_S_KIND(w)         ((uint32_t)(((w) >> 60) & 0xFu))
#define KKP_S_OK(w)           ((uint32_t)(((w) >> 59) & 0x1u))
#define KKP_S_FLAGS(w)        ((uint32_t)(((w) >> 48) & 0x3FFu))
#define KKP_S_ITER(w)         ((uint32_t)(((w) >> 44) & 0xFu))
#define KKP_S_UNSAT(w)        ((uint32_t)(((w) >> 32) & 0xFFFu))
#define KKP_S_LBA(w)          ((uint32_t)((w) & 0xFFFFFFFFu))

#define KKP_F_RECOVERED       (1u << 0)
#define KKP_F_TRUNCATED       (1u << 1)
#define KKP_F_FORCED          (1u << 2)
#define KKP_F_OVERRUN         (1u << 3)
#define KKP_F_SYNCFAIL        (1u << 4)
#define KKP_F_MISCORR         (1u << 5)
#define KKP_F_ILLEGAL         (1u << 6)
#define KKP_F_ABORTED         (1u << 7)
#define KKP_F_WFAULT          (1u << 8)

/* User field (m_stat_tuser) of a keep or avg read, zero for every other sector */
#define KKP_U_READS(u)        ((uint32_t)((u) & 0xFu))   /* reads combined in the decoder loads */
#define KKP_U_USED            (1u << 4)
#define KKP_U_UPDATED         (1u << 5)
#define KKP_U_FULL            (1u << 6)
#define KKP_U_BUSY            (1u << 7)

/* ---------------------------------------------------------------------------
 * Servo result words
 * --------------------------------------------------------------------------- */
#define KKP_SV_WEDGE(w)       ((uint32_t)(((w) >> 48) & 0xFFFFu))
#define KKP_SV_TRACK(w)       ((uint32_t)(((w) >> 32) & 0xFFFFu))
#define KKP_SV_PES(w)         ((int16_t)(((w) >> 16) & 0xFFFFu))   /* LSB 1/4096 track */
#define KKP_SV_CONF(w)        ((uint32_t)(((w) >> 8) & 0xFFu))
#define KKP_SV_FLAGS(w)       ((uint32_t)((w) & 0xFFu))
#define KKP_SV_MARK_MISSING   (1u << 0)
#define KKP_SV_LOW_CONF       (1u << 1)
#define KKP_SV_TYPE_RRO       (1u << 7)     /* 0 on a PES word */
#define KKP_SV_IS_RRO(w)      ((KKP_SV_FLAGS(w) & KKP_SV_TYPE_RRO) != 0u)

/* RRO word: wedge, confidence and the flags above as in the PES word */
#define KKP_SV_RRO_READ(w)    ((int16_t)(((w) >> 32) & 0xFFFFu))   /* LSB 1/4096 track */
#define KKP_SV_RRO_WRITE(w)   ((int16_t)(((w) >> 16) & 0xFFFFu))   /* LSB 1/4096 track */
#define KKP_SV_RPARITY_READ   (1u << 2)
#define KKP_SV_RPARITY_WRITE  (1u << 3)

#endif /* KKP_REGS_H */
