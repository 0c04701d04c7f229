/* Longclaw-MIMO registers, byte offsets in the block's 4 KiB window */
#ifndef LCW_REGS_H
#define LCW_REGS_H

/* Register offsets */
#define LCW_REG_ID            0x000u
#define LCW_REG_VERSION       0x004u
#define LCW_REG_CTRL          0x008u
#define LCW_REG_STATUS        0x00Cu
#define LCW_REG_IRQ_STATUS    0x010u
#define LCW_REG_IRQ_ENABLE    0x014u
#define LCW_REG_ERR_STATUS    0x018u
#define LCW_REG_ERR_JOB       0x01Cu
#define LCW_REG_DONE_JOB      0x020u
#define LCW_REG_DESC_CFG      0x040u
#define LCW_REG_DESC_SIZE     0x044u
#define LCW_REG_DESC_LLR      0x048u
#define LCW_REG_DESC_L_QPSK   0x050u
#define LCW_REG_DESC_L_QAM16  0x054u
#define LCW_REG_DESC_L_QAM64  0x058u
#define LCW_REG_DESC_L_QAM256 0x060u
#define LCW_REG_COMMIT        0x070u
#define LCW_REG_DESC_L_QAM1024 0x080u

/* Identity */
#define LCW_ID_VALUE      0x4C435731u
#define LCW_VERSION_VALUE 0x00010200u

/* CTRL */
#define LCW_CTRL_FLUSH (1u << 0)

/* STATUS */
#define LCW_STATUS_SHADOW_PENDING (1u << 0)
#define LCW_STATUS_FLUSHING       (1u << 1)
#define LCW_STATUS_BUSY           (1u << 2)
#define LCW_STATUS_CTX_USED_SHIFT 4
#define LCW_STATUS_CTX_USED_MASK  (0xFu << LCW_STATUS_CTX_USED_SHIFT)
/* Job contexts, the most that STATUS can count in use */
#define LCW_CONTEXTS 12u

/* IRQ_STATUS and IRQ_ENABLE */
#define LCW_IRQ_JOB_DONE    (1u << 0)
#define LCW_IRQ_SHADOW_FREE (1u << 1)
#define LCW_IRQ_ERROR       (1u << 2)
#define LCW_IRQ_FLUSH_DONE  (1u << 3)

/* ERR_STATUS */
#define LCW_ERR_DESC           (1u << 0)
#define LCW_ERR_BUSY           (1u << 1)
#define LCW_ERR_RX_SHORT       (1u << 2)
#define LCW_ERR_RX_LONG        (1u << 3)
#define LCW_ERR_RX_START       (1u << 4)
#define LCW_ERR_CH_SHORT       (1u << 5)
#define LCW_ERR_CH_LONG        (1u << 6)
#define LCW_ERR_CH_START       (1u << 7)
#define LCW_ERR_CH_END_EARLY   (1u << 8)
#define LCW_ERR_CH_END_MISSING (1u << 9)
#define LCW_ERR_SFBC_LONE      (1u << 10)
#define LCW_ERR_JOB_CUT        (1u << 11)
#define LCW_ERR_RX_HALF        (1u << 12)
#define LCW_ERR_APR_SHORT      (1u << 13)
#define LCW_ERR_APR_LONG       (1u << 14)
#define LCW_ERR_APR_START      (1u << 15)
#define LCW_ERR_APR_CUT        (1u << 16)
#define LCW_ERR_ALL            0x1FFFFu

/* ERR_JOB */
#define LCW_ERR_JOB_TAG_MASK 0xFFu
#define LCW_ERR_JOB_VALID    (1u << 31)

/* DONE_JOB */
#define LCW_DONE_JOB_TAG_MASK    0xFFu
#define LCW_DONE_JOB_COUNT_SHIFT 16
#define LCW_DONE_JOB_COUNT_MASK  (0xFFFFu << LCW_DONE_JOB_COUNT_SHIFT)

/* DESC_CFG */
#define LCW_CFG_MODE_SHIFT   0
#define LCW_CFG_MODE_MASK    (0x3u << LCW_CFG_MODE_SHIFT)
#define LCW_CFG_RANK_SHIFT   2
#define LCW_CFG_RANK_MASK    (0x3u << LCW_CFG_RANK_SHIFT)
#define LCW_CFG_ANT2         (1u << 4)
#define LCW_CFG_ANT8         (1u << 5)
#define LCW_CFG_WANTED_SHIFT 6
#define LCW_CFG_WANTED_MASK  (0x3u << LCW_CFG_WANTED_SHIFT)
#define LCW_CFG_TAG_SHIFT    8
#define LCW_CFG_TAG_MASK     (0xFFu << LCW_CFG_TAG_SHIFT)
#define LCW_CFG_MOD_SHIFT(layer) (16 + 2 * (layer))
#define LCW_CFG_MOD_MASK(layer)  (0x3u << LCW_CFG_MOD_SHIFT(layer))
/* MODX bit n is bit 2 of layer n's modulation code */
#define LCW_CFG_MODX_SHIFT       24
#define LCW_CFG_MODX_MASK        (0xFu << LCW_CFG_MODX_SHIFT)
#define LCW_CFG_MODX(layer)      (1u << (LCW_CFG_MODX_SHIFT + (layer)))

/* Priors on the prior stream. LCW_CFG leaves it clear, so a prior job ORs it in. */
#define LCW_CFG_APR              (1u << 28)

#define LCW_MODE_SU   0u
#define LCW_MODE_MU   1u
#define LCW_MODE_SFBC 2u

#define LCW_MOD_QPSK   0u
#define LCW_MOD_QAM16  1u
#define LCW_MOD_QAM64  2u
#define LCW_MOD_QAM256 3u
#define LCW_MOD_QAM1024 4u

/* The RANK field holds the rank minus one */
#define LCW_CFG(mode, rank, ant2, wanted, tag, mods)                  \
  ((((mode) & 0x3u) << LCW_CFG_MODE_SHIFT) |                          \
   ((((rank) - 1u) & 0x3u) << LCW_CFG_RANK_SHIFT) |                   \
   ((ant2) ? LCW_CFG_ANT2 : 0u) |                                     \
   (((wanted) & 0x3u) << LCW_CFG_WANTED_SHIFT) |                      \
   (((tag) & 0xFFu) << LCW_CFG_TAG_SHIFT) |                           \
   (((mods) & 0xFFu) << LCW_CFG_MOD_SHIFT(0)) |                       \
   ((((mods) >> 8) & 0xFu) << LCW_CFG_MODX_SHIFT))

/* Antenna bits of a job on 2, 4 or 8 receive antennas. LCW_CFG takes ANT2 alone, so an
   eight-antenna job ORs this into LCW_CFG(mode, rank, 0, wanted, tag, mods). */
#define LCW_CFG_ANTENNAS(count) \
  ((count) == 2u ? LCW_CFG_ANT2 : ((count) == 8u ? LCW_CFG_ANT8 : 0u))

/* Modulations of layers 0 to 3, for LCW_CFG: the two low bits of each code in [7:0], two per
   layer, and bit 2 of each code in [11:8]. Codes 0 to 3 give the 1.0 value. */
#define LCW_MOD_LOW(mod, layer)  (((mod) & 0x3u) << (2 * (layer)))
#define LCW_MOD_HIGH(mod, layer) ((((mod) >> 2) & 0x1u) << (8 + (layer)))
#define LCW_MODS(mod0, mod1, mod2, mod3)                                    \
  (LCW_MOD_LOW(mod0, 0) | LCW_MOD_LOW(mod1, 1) | LCW_MOD_LOW(mod2, 2) |     \
   LCW_MOD_LOW(mod3, 3) | LCW_MOD_HIGH(mod0, 0) | LCW_MOD_HIGH(mod1, 1) |   \
   LCW_MOD_HIGH(mod2, 2) | LCW_MOD_HIGH(mod3, 3))

/* DESC_SIZE */
#define LCW_SIZE_RE_COUNT_SHIFT   0
#define LCW_SIZE_RE_COUNT_MASK    0xFFFFu
#define LCW_SIZE_GROUP_SIZE_SHIFT 16
#define LCW_SIZE_GROUP_SIZE_MASK  (0xFFu << LCW_SIZE_GROUP_SIZE_SHIFT)
#define LCW_SIZE(re_count, group_size) \
  (((re_count) & 0xFFFFu) | (((group_size) & 0xFFu) << LCW_SIZE_GROUP_SIZE_SHIFT))

/* DESC_LLR, scale 0x0100 is 1.0 */
#define LCW_LLR_SCALE_SHIFT 0
#define LCW_LLR_SCALE_MASK  0xFFFFu
#define LCW_LLR_CLIP_SHIFT  16
#define LCW_LLR_CLIP_MASK   (0x7Fu << LCW_LLR_CLIP_SHIFT)
#define LCW_LLR(scale, clip) (((scale) & 0xFFFFu) | (((clip) & 0x7Fu) << LCW_LLR_CLIP_SHIFT))

/* L registers: entry i of a register at bits [8i+4:8i], four entries per register */
#define LCW_L_ENTRY_SHIFT(i) (8 * (i))
#define LCW_L_ENTRY_MASK(i)  (0x1Fu << LCW_L_ENTRY_SHIFT(i))
#define LCW_L_WORD(l0, l1, l2, l3) \
  (((l0) & 0x1Fu) | (((l1) & 0x1Fu) << 8) | (((l2) & 0x1Fu) << 16) | (((l3) & 0x1Fu) << 24))
/* Register holding entry i of the 64-QAM, 256-QAM or 1024-QAM vector */
#define LCW_REG_DESC_L_QAM64_ENTRY(i)   (LCW_REG_DESC_L_QAM64 + 4u * ((i) / 4u))
#define LCW_REG_DESC_L_QAM256_ENTRY(i)  (LCW_REG_DESC_L_QAM256 + 4u * ((i) / 4u))
#define LCW_REG_DESC_L_QAM1024_ENTRY(i) (LCW_REG_DESC_L_QAM1024 + 4u * ((i) / 4u))
#define LCW_L_SUM_MAX 24u

/* COMMIT */
#define LCW_COMMIT_GO (1u << 0)

/* Descriptor registers after reset */
#define LCW_RESET_DESC_CFG      0x00000000u
#define LCW_RESET_DESC_SIZE     0x00010001u
#define LCW_RESET_DESC_LLR      0x007F0100u
#define LCW_RESET_L_QPSK        0x00000202u
#define LCW_RESET_L_QAM16       0x04040404u
#define LCW_RESET_L_QAM64_0     0x03030505u
#define LCW_RESET_L_QAM64_1     0x00000202u
#define LCW_RESET_L_QAM256_0    0x03040506u
#define LCW_RESET_L_QAM256_1    0x00010203u
#define LCW_RESET_L_QAM256_2    0x00000000u
#define LCW_RESET_L_QAM256_3    0x00000000u
#define LCW_RESET_L_QAM1024_0   0x04040606u
#define LCW_RESET_L_QAM1024_1   0x00000202u
#define LCW_RESET_L_QAM1024_2   0x00000000u
#define LCW_RESET_L_QAM1024_3   0x00000000u
#define LCW_RESET_L_QAM1024_4   0x00000000u
#define LCW_RESET_L_QAM1024_5   0x00000000u
#define LCW_RESET_L_QAM1024_6   0x00000000u
#define LCW_RESET_L_QAM1024_7   0x00000000u

#endif
