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
#define SVL_CD_COEF(k)      (0x400u + 4u * (uint32_t)(k))

#define SVL_ID_VALUE        0x53564C01u

/* CTRL */
#define SVL_CTRL_COMMIT     (1u << 0)
#define SVL_CTRL_SWAP       (1u << 1)
#define SVL_CTRL_RELOCK     (1u << 2)
#define SVL_CTRL_SNAPSHOT   (1u << 3)

/* STATUS */
#define SVL_STATUS_COMMIT_PENDING (1u << 0)
#define SVL_STATUS_SWAP_PENDING   (1u << 1)
#define SVL_STATUS_ACTIVE_BANK    (1u << 2)
#define SVL_STATUS_BANK_IN_USE    (1u << 3)
#define SVL_STATUS_EPOCH          (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define SVL_IRQ_DROP        (1u << 0)
#define SVL_IRQ_PILOT_LOSS  (1u << 1)
#define SVL_IRQ_TL_LOSS     (1u << 2)
#define SVL_IRQ_LOS         (1u << 3)

/* Field helpers: value v placed at bit position s */
#define SVL_FIELD(v, s)     ((uint32_t)(v) << (s))

/* FE_CTRL */
#define SVL_FE_DC_EN        (1u << 0)
#define SVL_FE_DC_SHIFT(v)  SVL_FIELD((v) & 0xFu, 4)
#define SVL_FE_AGC_EN       (1u << 8)
#define SVL_FE_AGC_SHIFT(v) SVL_FIELD((v) & 0xFu, 12)

/* CD_CTRL */
#define SVL_CD_BYPASS       (1u << 0)

/* TL_CTRL */
#define SVL_TL_ACQ_EN       (1u << 0)
#define SVL_TL_ACQ_LOG2(v)  SVL_FIELD((v) & 0xFu, 4)
#define SVL_TL_KP_SHIFT(v)  SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_TL_KI_SHIFT(v)  SVL_FIELD((v) & 0x1Fu, 16)

/* EQ_CTRL */
#define SVL_EQ_FREEZE       (1u << 0)
#define SVL_EQ_DD_EN        (1u << 1)
#define SVL_EQ_MU_CMA(v)    SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_EQ_MU_DD(v)     SVL_FIELD((v) & 0x1Fu, 16)

/* FOE_CTRL */
#define SVL_FOE_EN          (1u << 0)
#define SVL_FOE_WIN_LOG2(v) SVL_FIELD((v) & 0xFu, 8)
#define SVL_FOE_AVG(v)      SVL_FIELD((v) & 0xFu, 16)

/* CPR_CTRL */
#define SVL_CPR_VV_EN       (1u << 0)
#define SVL_CPR_DPLL_EN     (1u << 1)
#define SVL_CPR_L2          (1u << 2)
#define SVL_CPR_VV_N(v)     SVL_FIELD((v) & 0x1Fu, 8)
#define SVL_CPR_KP_SHIFT(v) SVL_FIELD((v) & 0xFu, 16)
#define SVL_CPR_KI_SHIFT(v) SVL_FIELD((v) & 0x1Fu, 24)

/* PILOT_CTRL */
#define SVL_PILOT_SPACING(v)    SVL_FIELD((v) & 0x1FFu, 0)
#define SVL_PILOT_LOCK_COUNT(v) SVL_FIELD((v) & 0xFu, 12)
#define SVL_PILOT_ERR_LIMIT(v)  SVL_FIELD((v) & 0x3Fu, 16)
#define SVL_PILOT_DIFF_EN       (1u << 24)

/* CD coefficient word: real part high, imaginary part low */
#define SVL_CD_COEF_WORD(re, im) \
  (((uint32_t)(uint16_t)(re) << 16) | (uint32_t)(uint16_t)(im))

#endif
