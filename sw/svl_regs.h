/* Serval-DSP register map. */
#ifndef SVL_REGS_H
#define SVL_REGS_H

#include <stdint.h>

/* Register offsets from the block base */
#define SVL_ID              0x000u
#define SVL_BUILD           0x004u
#define SVL_LATENCY         0x008u
#define SVL_CTRL            0x010u
#define SVL_STATUS          0x014u
#define SVL_IRQ_STATUS      0x018u
#define SVL_IRQ_ENABLE      0x01Cu
#define SVL_MODE            0x040u
#define SVL_FE_DESKEW       0x044u
#define SVL_FE_CTRL         0x048u
#define SVL_FE_AGC_TARGET   0x04Cu
#define SVL_CD_CTRL         0x050u
#define SVL_TL_CTRL         0x054u
#define SVL_EQ_CTRL         0x058u
#define SVL_EQ_CMA_LEN      0x05Cu
#define SVL_FOE_CTRL        0x060u
#define SVL_FOE_DW          0x064u
#define SVL_CPR_CTRL        0x068u
#define SVL_PILOT_CTRL      0x06Cu
#define SVL_DEMAP_CTRL      0x070u
#define SVL_FE_FRAC_XI      0x074u
#define SVL_FE_FRAC_XQ      0x078u
#define SVL_FE_FRAC_YI      0x07Cu
#define SVL_FE_FRAC_YQ      0x080u
#define SVL_FE_FRAC(lane)   (0x074u + 4u * (uint32_t)(lane))
#define SVL_FE_LOS          0x084u
#define SVL_FE_LOS_HOLD     0x088u
#define SVL_TL_LOCK         0x08Cu
#define SVL_TL_CENT         0x090u
#define SVL_EQ_CONV         0x094u
#define SVL_EQ_RDE_LEN      0x098u
#define SVL_EQ_CORR         0x09Cu
#define SVL_CPR_AID         0x0A0u
#define SVL_CPR_NOLOCK      0x0A4u
#define SVL_TL_ACQ          0x0A8u
#define SVL_CPR_REOPEN      0x0ACu
#define SVL_SNAP_FE_AGC     0x100u
#define SVL_SNAP_FE         0x104u
#define SVL_SNAP_TL         0x108u
#define SVL_SNAP_TL_FREQ    0x10Cu
#define SVL_SNAP_EB_FILL    0x110u
#define SVL_SNAP_EB_WR_LO   0x114u
#define SVL_SNAP_EB_WR_HI   0x118u
#define SVL_SNAP_EB_RD_LO   0x11Cu
#define SVL_SNAP_EB_RD_HI   0x120u
#define SVL_SNAP_EQ         0x124u
#define SVL_SNAP_FOE        0x128u
#define SVL_SNAP_CPR        0x12Cu
#define SVL_SNAP_PILOT      0x130u
#define SVL_SNAP_PILOT_ERR  0x134u
#define SVL_SNAP_PILOT_SLIP 0x138u
#define SVL_SNAP_DROP       0x13Cu
#define SVL_SNAP_NOISE      0x140u
#define SVL_SNAP_FE_POWER   0x144u
#define SVL_SNAP_FE_IQ      0x148u
#define SVL_SNAP_TL_METRIC  0x14Cu
#define SVL_SNAP_EQ_START   0x150u
#define SVL_SNAP_SIGNAL     0x154u
#define SVL_SNAP_SNR        0x158u
#define SVL_SNAP_EVENTS     0x15Cu
#define SVL_SNAP_CPR_LOCK   0x160u
#define SVL_EQ_TAP(f, t)    (0x200u + 4u * (15u * (uint32_t)(f) + (uint32_t)(t)))
#define SVL_CD_COEF(k)      (0x400u + 4u * (uint32_t)(k))
#define SVL_FDEQ_TAP(f, t)  (0x800u + 4u * (65u * (uint32_t)(f) + (uint32_t)(t)))
#define SVL_FDEQ_CTRL       0xC40u
#define SVL_FDEQ_CMA_LEN    0xC44u
#define SVL_FDEQ_CONV       0xC48u
#define SVL_FDEQ_RDE_LEN    0xC4Cu
#define SVL_FDEQ_CORR       0xC50u

#define SVL_ID_VALUE        0x53564C01u
#define SVL_EQ_TAP_WORDS    60u
#define SVL_FDEQ_TAP_WORDS  260u

/* Field helpers: value v placed at bit position s, field of width n at s */
#define SVL_FIELD(v, s)     ((uint32_t)(v) << (s))
#define SVL_GET(w, s, n)    (((uint32_t)(w) >> (s)) & ((1u << (n)) - 1u))
#define SVL_GET16(w, s)     ((uint32_t)(w) >> (s) & 0xFFFFu)

/* BUILD */
#define SVL_BUILD_P(w)      SVL_GET(w, 0, 8)
#define SVL_BUILD_N(w)      SVL_GET(w, 8, 10)
#define SVL_BUILD_EQ_FD     (1u << 24)

/* CTRL */
#define SVL_CTRL_COMMIT       (1u << 0)
#define SVL_CTRL_SWAP         (1u << 1)
#define SVL_CTRL_RELOCK       (1u << 2)
#define SVL_CTRL_SNAPSHOT     (1u << 3)
#define SVL_CTRL_TAP_SNAPSHOT (1u << 4)

/* STATUS */
#define SVL_STATUS_COMMIT_PENDING (1u << 0)
#define SVL_STATUS_SWAP_PENDING   (1u << 1)
#define SVL_STATUS_ACTIVE_BANK    (1u << 2)
#define SVL_STATUS_BANK_IN_USE    (1u << 3)
#define SVL_STATUS_EPOCH          (1u << 4)
#define SVL_STATUS_LOS            (1u << 5)
#define SVL_STATUS_CPR_LOCK_X     (1u << 6)
#define SVL_STATUS_CPR_LOCK_Y     (1u << 7)

/* IRQ_STATUS and IRQ_ENABLE */
#define SVL_IRQ_DROP        (1u << 0)
#define SVL_IRQ_PILOT_LOSS  (1u << 1)
#define SVL_IRQ_TL_LOSS     (1u << 2)
#define SVL_IRQ_LOS         (1u << 3)
#define SVL_IRQ_CPR_LOSS    (1u << 4)

/* MODE */
#define SVL_MODE_QPSK       0u
#define SVL_MODE_16QAM      1u

/* FE_DESKEW: lane 0 XI, 1 XQ, 2 YI, 3 YQ */
#define SVL_FE_DESKEW_LANE(lane, v) SVL_FIELD((v) & 0x1Fu, 8u * (uint32_t)(lane))

/* FE_CTRL */
#define SVL_FE_DC_EN        (1u << 0)
#define SVL_FE_DC_SHIFT(v)  SVL_FIELD((v) & 0xFu, 4)
#define SVL_FE_AGC_EN       (1u << 8)
#define SVL_FE_AGC_SHIFT(v) SVL_FIELD((v) & 0xFu, 12)
#define SVL_FE_FRAC_EN      (1u << 16)
#define SVL_FE_IQ_EN        (1u << 20)
#define SVL_FE_IQ_SHIFT(v)  SVL_FIELD((v) & 0xFu, 24)

/* FE_AGC_TARGET */
#define SVL_FE_AGC_TARGET_VALUE(v) SVL_FIELD((v) & 0xFFFFu, 0)

/* FE_FRAC_XI .. FE_FRAC_YQ: signed 8-bit tap k of a lane */
#define SVL_FE_FRAC_TAP(k, v) SVL_FIELD((uint8_t)(v), 8u * (uint32_t)(k))

/* FE_LOS and FE_LOS_HOLD */
#define SVL_FE_LOS_LOW(v)   SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_FE_LOS_HIGH(v)  SVL_FIELD((v) & 0xFFFFu, 16)
#define SVL_FE_LOS_HOLD_BLOCKS(v) SVL_FIELD((v) & 0xFFu, 0)

/* CD_CTRL */
#define SVL_CD_BYPASS       (1u << 0)

/* TL_CTRL */
#define SVL_TL_ACQ_EN       (1u << 0)
#define SVL_TL_ACQ_LOG2(v)  SVL_FIELD((v) & 0xFu, 4)
#define SVL_TL_KP_SHIFT(v)  SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_TL_KI_SHIFT(v)  SVL_FIELD((v) & 0x1Fu, 16)
#define SVL_TL_LOCK_WIN_LOG2(v) SVL_FIELD((v) & 0xFu, 24)

/* TL_LOCK */
#define SVL_TL_LOCK_ON(v)   SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_TL_LOCK_OFF(v)  SVL_FIELD((v) & 0xFFFFu, 16)

/* TL_CENT */
#define SVL_TL_CENT_EN       (1u << 0)
#define SVL_TL_CENT_SHIFT(v) SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_TL_CENT_DEAD(v)  SVL_FIELD((v) & 0xFFu, 16)

/* EQ_CTRL */
#define SVL_EQ_FREEZE       (1u << 0)
#define SVL_EQ_DD_EN        (1u << 1)
#define SVL_EQ_MU_CMA(v)    SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_EQ_MU_DD(v)     SVL_FIELD((v) & 0x1Fu, 16)
#define SVL_EQ_MU_RDE(v)    SVL_FIELD((v) & 0x1Fu, 24)

/* EQ_CMA_LEN */
#define SVL_EQ_CMA_X_UPDATES(v)  SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_EQ_CMA_XY_UPDATES(v) SVL_FIELD((v) & 0xFFFFu, 16)

/* EQ_CONV, EQ_RDE_LEN and EQ_CORR */
#define SVL_EQ_CONV_THRESH(v) SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_EQ_CONV_COUNT(v)  SVL_FIELD((v) & 0xFFu, 16)
#define SVL_EQ_RDE_UPDATES(v) SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_EQ_CORR_THRESH(v) SVL_FIELD((v) & 0xFFFFu, 0)

/* FDEQ_CTRL: U = 2^U_LOG2 valid blocks per update, stored as 5 to 8 */
#define SVL_FDEQ_FREEZE     (1u << 0)
#define SVL_FDEQ_DD_EN      (1u << 1)
#define SVL_FDEQ_U_LOG2(v)  SVL_FIELD((v) & 0xFu, 4)
#define SVL_FDEQ_MU_CMA(v)  SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_FDEQ_MU_DD(v)   SVL_FIELD((v) & 0x1Fu, 16)
#define SVL_FDEQ_MU_RDE(v)  SVL_FIELD((v) & 0x1Fu, 24)

/* FDEQ_CMA_LEN */
#define SVL_FDEQ_CMA_X_UPDATES(v)  SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_FDEQ_CMA_XY_UPDATES(v) SVL_FIELD((v) & 0xFFFFu, 16)

/* FDEQ_CONV, FDEQ_RDE_LEN and FDEQ_CORR */
#define SVL_FDEQ_CONV_THRESH(v) SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_FDEQ_CONV_COUNT(v)  SVL_FIELD((v) & 0xFFu, 16)
#define SVL_FDEQ_RDE_UPDATES(v) SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_FDEQ_CORR_THRESH(v) SVL_FIELD((v) & 0xFFFFu, 0)

/* FOE_CTRL */
#define SVL_FOE_EN          (1u << 0)
#define SVL_FOE_WIN_LOG2(v) SVL_FIELD((v) & 0xFu, 8)
#define SVL_FOE_AVG(v)      SVL_FIELD((v) & 0xFu, 16)

/* FOE_DW: binary angle per symbol, 2*pi = 65536 */
#define SVL_FOE_DW_VALUE(v) SVL_FIELD((uint16_t)(v), 0)

/* CPR_CTRL */
#define SVL_CPR_VV_EN       (1u << 0)
#define SVL_CPR_DPLL_EN     (1u << 1)
#define SVL_CPR_L2          (1u << 2)
#define SVL_CPR_VV_N(v)     SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_CPR_KP_SHIFT(v) SVL_FIELD((v) & 0xFu, 16)
#define SVL_CPR_KI_SHIFT(v) SVL_FIELD((v) & 0x1Fu, 24)

/* CPR_AID: COUNT and THRESH close the aid gate */
#define SVL_CPR_AID_EN        (1u << 0)
#define SVL_CPR_AID_SHIFT(v)  SVL_FIELD((v) & 0xFu, 4)
#define SVL_CPR_AID_COUNT(v)  SVL_FIELD((v) & 0xFFu, 8)
#define SVL_CPR_AID_THRESH(v) SVL_FIELD((v) & 0xFFFFu, 16)

/* CPR_REOPEN: THRESH 0 never reopens the aid gate */
#define SVL_CPR_REOPEN_THRESH(v) SVL_FIELD((v) & 0xFFFFu, 0)
#define SVL_CPR_REOPEN_SHIFT(v)  SVL_FIELD((v) & 0xFu, 16)
#define SVL_CPR_REOPEN_COUNT(v)  SVL_FIELD((v) & 0xFFFu, 20)

/* CPR_NOLOCK: blocks without CPR lock, 0 never */
#define SVL_CPR_NOLOCK_BLOCKS(v) SVL_FIELD((v) & 0xFFFFu, 0)

/* TL_ACQ: blocks without timing lock before acquisition restarts, 0 never */
#define SVL_TL_ACQ_TIMEOUT(v) SVL_FIELD((v) & 0xFFFFu, 0)

/* PILOT_CTRL */
#define SVL_PILOT_SPACING(v)    SVL_FIELD((v) & 0x1FFu, 0)
#define SVL_PILOT_LOCK_COUNT(v) SVL_FIELD((v) & 0xFu, 12)
#define SVL_PILOT_ERR_LIMIT(v)  SVL_FIELD((v) & 0x3Fu, 16)
#define SVL_PILOT_DIFF_EN       (1u << 24)

/* DEMAP_CTRL */
#define SVL_DEMAP_NOISE_SHIFT(v) SVL_FIELD((v) & 0xFu, 0)

/* Snapshot words holding X in 15:0 and Y in 31:16: SNAP_FE_AGC, SNAP_CPR,
   SNAP_PILOT_ERR, SNAP_PILOT_SLIP, SNAP_NOISE, SNAP_FE_POWER, SNAP_FE_IQ and
   SNAP_SIGNAL. pol is 0 for X and 1 for Y. */
#define SVL_SNAP_POL(w, pol) SVL_GET16(w, 16u * (uint32_t)(pol))

/* SNAP_FE */
#define SVL_SNAP_FE_LOS     (1u << 0)

/* SNAP_TL */
#define SVL_SNAP_TL_ACQ_DONE (1u << 0)
#define SVL_SNAP_TL_LOCK     (1u << 1)

/* SNAP_TL_METRIC */
#define SVL_SNAP_TL_METRIC_VALUE(w) SVL_GET(w, 0, 16)

/* SNAP_EB_FILL */
#define SVL_SNAP_EB_FILL_NOW(w) SVL_GET(w, 0, 10)
#define SVL_SNAP_EB_FILL_MIN(w) SVL_GET(w, 10, 10)
#define SVL_SNAP_EB_FILL_MAX(w) SVL_GET(w, 20, 10)

/* SNAP_EB_WR_HI and SNAP_EB_RD_HI: bits 47:32 of the count */
#define SVL_SNAP_EB_COUNT_HI(w) SVL_GET(w, 0, 16)

/* SNAP_EQ */
#define SVL_SNAP_EQ_PHASE(w)   SVL_GET(w, 0, 3)
#define SVL_SNAP_EQ_UPDATES(w) SVL_GET(w, 16, 16)

/* SNAP_EQ_START */
#define SVL_SNAP_EQ_RESTARTS(w) SVL_GET(w, 0, 8)
#define SVL_SNAP_EQ_RESEEDS(w)  SVL_GET(w, 8, 8)
#define SVL_SNAP_EQ_CENTROID(w) ((int16_t)SVL_GET(w, 16, 16))

/* SNAP_FOE */
#define SVL_SNAP_FOE_DW(w)  ((int16_t)SVL_GET(w, 0, 16))

/* SNAP_PILOT */
#define SVL_SNAP_PILOT_LOCK_X     (1u << 0)
#define SVL_SNAP_PILOT_LOCK_Y     (1u << 1)
#define SVL_SNAP_PILOT_OFFSET(w, pol) SVL_GET(w, 8u + 8u * (uint32_t)(pol), 8)

/* SNAP_SNR: 0.25 dB steps */
#define SVL_SNAP_SNR_QDB(w, pol) SVL_GET(w, 8u * (uint32_t)(pol), 8)

/* SNAP_EVENTS */
#define SVL_SNAP_EVENTS_LOS(w)        SVL_GET(w, 0, 8)
#define SVL_SNAP_EVENTS_TL_LOSS(w)    SVL_GET(w, 8, 8)
#define SVL_SNAP_EVENTS_PILOT_LOSS(w) SVL_GET(w, 16, 8)
#define SVL_SNAP_EVENTS_TL_RESTART(w) SVL_GET(w, 24, 8)

/* SNAP_CPR_LOCK */
#define SVL_SNAP_CPR_LOCK_X       (1u << 0)
#define SVL_SNAP_CPR_LOCK_Y       (1u << 1)
#define SVL_SNAP_CPR_LOSSES(w)    SVL_GET(w, 8, 8)

/* CD coefficient and equalizer tap words (both windows): real part high, imaginary part low */
#define SVL_CD_COEF_WORD(re, im) \
  (((uint32_t)(uint16_t)(re) << 16) | (uint32_t)(uint16_t)(im))
#define SVL_WORD_RE(w)      ((int16_t)SVL_GET(w, 16, 16))
#define SVL_WORD_IM(w)      ((int16_t)SVL_GET(w, 0, 16))

#endif
