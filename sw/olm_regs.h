#ifndef OLM_REGS_H
#define OLM_REGS_H

#include <stdint.h>

/* Olinda-MIMO register map, byte offsets from the block's APB base */

#define OLM_ID                 0x000u
#define OLM_VERSION            0x004u
#define OLM_HWCFG              0x008u
#define OLM_CTRL               0x010u
#define OLM_PIVOT              0x014u
#define OLM_HOLD_TIMEOUT       0x018u
#define OLM_DL_INFLIGHT        0x01Cu
#define OLM_DL_POWER           0x020u
#define OLM_DL_SWITCH          0x024u
#define OLM_LLR_CLIP           0x028u
#define OLM_STATUS             0x030u
#define OLM_IRQ_EN             0x034u
#define OLM_IRQ_PENDING        0x038u
#define OLM_ALLOC_CTRL         0x040u
#define OLM_CE_DROP_INFO       0x050u
#define OLM_PIVOT_INFO         0x054u
#define OLM_TIMEOUT_INFO       0x058u
#define OLM_FIFO_FIRST         0x060u
#define OLM_FIFO_LAST          0x064u
#define OLM_WLAT_MAX           0x068u
#define OLM_WLAT_DL_MAX        0x06Cu
#define OLM_DL_OV_INFO         0x070u
#define OLM_DL_FIFO_FIRST      0x074u
#define OLM_DL_FIFO_LAST       0x078u

/* event counters, 32 bits, stop at all ones, any write clears */
#define OLM_UL_DROP_CNT        0x100u
#define OLM_UL_FRAMING_CNT     0x104u
#define OLM_UL_LENGTH_CNT      0x108u
#define OLM_UL_LONE_CNT        0x10Cu
#define OLM_DL_DROP_CNT        0x110u
#define OLM_MISSING_CNT        0x114u
#define OLM_UL_SAT_CNT         0x118u
#define OLM_FIFO_DROP_CNT      0x11Cu
#define OLM_PIVOT_CNT          0x120u
#define OLM_TIMEOUT_CNT        0x124u
#define OLM_SWAP_CNT           0x128u
#define OLM_CARRY_CNT          0x12Cu
#define OLM_RETIRE_UL_CNT      0x130u
#define OLM_RETIRE_DL_CNT      0x134u
#define OLM_CE_DROP_CNT(cause) (0x140u + 4u * (uint32_t)(cause))
#define OLM_DL_CE_DROP_CNT(cause) (0x160u + 4u * (uint32_t)(cause))
#define OLM_DL_FRAMING_CNT     0x180u
#define OLM_DL_OVERFLOW_CNT    0x184u
#define OLM_DL_MISSING_CNT     0x188u
#define OLM_DL_SAT_CNT         0x18Cu
#define OLM_DL_FIFO_DROP_CNT   0x190u
#define OLM_DL_PROMOTE_CNT     0x194u
#define OLM_DL_CANCEL_CNT      0x198u
#define OLM_KBEST_CNT          0x19Cu
#define OLM_KBEST_LINEAR_CNT   0x1A0u

/* allocation window: shadow entry of group g, word w */
#define OLM_ALLOC_WINDOW       0x400u
#define OLM_ALLOC_GROUPS       69u
#define OLM_ALLOC_ENTRY(g, w)  (OLM_ALLOC_WINDOW + 16u * (uint32_t)(g) + 4u * (uint32_t)(w))

/* reset values, HWCFG and the limits below are those of the default build, and HWCFG of
   another build reports its own antennas, layers, groups and H slots */
#define OLM_ID_RESET           0x4F4C4D49u
#define OLM_VERSION_RESET      0x00010100u
#define OLM_HWCFG_RESET        0x10451040u
#define OLM_CTRL_RESET         0x01110000u
#define OLM_PIVOT_RESET        0x00010000u
#define OLM_HOLD_TIMEOUT_RESET 0x00008000u
#define OLM_DL_INFLIGHT_RESET  0x00000008u
#define OLM_DL_POWER_RESET     0x00008400u
#define OLM_DL_SWITCH_RESET    0x00000004u
#define OLM_LLR_CLIP_RESET     0x00007FFFu
#define OLM_STATUS_RESET       0x00000000u
#define OLM_IRQ_EN_RESET       0x00000000u

/* VERSION */
#define OLM_VERSION_PATCH_SHIFT 0u
#define OLM_VERSION_PATCH_MASK  0x000000FFu
#define OLM_VERSION_MINOR_SHIFT 8u
#define OLM_VERSION_MINOR_MASK  0x0000FF00u
#define OLM_VERSION_MAJOR_SHIFT 16u
#define OLM_VERSION_MAJOR_MASK  0x00FF0000u

/* HWCFG */
#define OLM_HWCFG_ANT_SHIFT    0u
#define OLM_HWCFG_ANT_MASK     0x000000FFu
#define OLM_HWCFG_LAYER_SHIFT  8u
#define OLM_HWCFG_LAYER_MASK   0x0000FF00u
#define OLM_HWCFG_GROUP_SHIFT  16u
#define OLM_HWCFG_GROUP_MASK   0x00FF0000u
#define OLM_HWCFG_HSLOT_SHIFT  24u
#define OLM_HWCFG_HSLOT_MASK   0xFF000000u

/* CTRL */
#define OLM_CTRL_ENABLE_SHIFT   0u
#define OLM_CTRL_ENABLE_MASK    0x00000001u
#define OLM_CTRL_SOFT_RST_SHIFT 1u
#define OLM_CTRL_SOFT_RST_MASK  0x00000002u
#define OLM_CTRL_N_PRB_SHIFT    16u
#define OLM_CTRL_N_PRB_MASK     0x01FF0000u
#define OLM_CTRL_N_PRB_RESET    273u
#define OLM_N_PRB_MAX           273u

/* soft reset: the datapath is released this many cycles after the write */
#define OLM_SOFT_RST_CYCLES     18u

/* PIVOT */
#define OLM_PIVOT_THR_SHIFT    0u
#define OLM_PIVOT_THR_MASK     0x00FFFFFFu
#define OLM_PIVOT_SKIP_SHIFT   31u
#define OLM_PIVOT_SKIP_MASK    0x80000000u
#define OLM_PIVOT_THR_RESET    0x010000u

/* HOLD_TIMEOUT, DL_INFLIGHT, DL_POWER */
#define OLM_HOLD_TIMEOUT_SHIFT 0u
#define OLM_HOLD_TIMEOUT_MASK  0x00FFFFFFu
#define OLM_DL_INFLIGHT_SHIFT  0u
#define OLM_DL_INFLIGHT_MASK   0x0000001Fu
#define OLM_DL_INFLIGHT_MAX    16u
#define OLM_DL_INFLIGHT_MIN_SRS 7u
#define OLM_DL_POWER_SHIFT     0u
#define OLM_DL_POWER_MASK      0x0000FFFFu

/* DL_SWITCH: symbols from an SRS to the use of its version, a write outside 1 to 14 is ignored */
#define OLM_DL_SWITCH_SHIFT    0u
#define OLM_DL_SWITCH_MASK     0x0000000Fu
#define OLM_DL_SWITCH_MIN      1u
#define OLM_DL_SWITCH_MAX      14u

/* LLR_CLIP: largest LLR magnitude of a K-best group */
#define OLM_LLR_CLIP_SHIFT     0u
#define OLM_LLR_CLIP_MASK      0x00007FFFu

/* STATUS, IRQ_EN and IRQ_PENDING bits */
#define OLM_ST_UL_DROP         (1u << 0)
#define OLM_ST_UL_FRAMING      (1u << 1)
#define OLM_ST_UL_LENGTH       (1u << 2)
#define OLM_ST_UL_LONE         (1u << 3)
#define OLM_ST_CE_DROP         (1u << 4)
#define OLM_ST_DL_DROP         (1u << 5)
#define OLM_ST_MISSING         (1u << 6)
#define OLM_ST_PIVOT           (1u << 7)
#define OLM_ST_TIMEOUT         (1u << 8)
#define OLM_ST_FIFO_DROP       (1u << 9)
#define OLM_ST_UL_SAT          (1u << 10)
#define OLM_ST_CARRY           (1u << 11)
#define OLM_ST_SLOT            (1u << 12)
#define OLM_ST_DL_FRAMING      (1u << 13)
#define OLM_ST_DL_OVERFLOW     (1u << 14)
#define OLM_ST_DL_MISSING      (1u << 15)
#define OLM_ST_DL_FIFO_DROP    (1u << 16)
#define OLM_ST_DL_SAT          (1u << 17)
#define OLM_ST_KBEST_LINEAR    (1u << 18)
#define OLM_ST_ALL             0x0007FFFFu

/* ALLOC_CTRL */
#define OLM_ALLOC_CTRL_ARM_SHIFT 0u
#define OLM_ALLOC_CTRL_ARM_MASK  0x00000001u

/* CE_DROP_INFO and the cause codes of OLM_CE_DROP_CNT and OLM_DL_CE_DROP_CNT */
#define OLM_CE_DROP_INFO_CAUSE_SHIFT 0u
#define OLM_CE_DROP_INFO_CAUSE_MASK  0x00000007u
#define OLM_CE_DROP_INFO_GROUP_SHIFT 8u
#define OLM_CE_DROP_INFO_GROUP_MASK  0x00007F00u
#define OLM_CE_DROP_INFO_DIR_SHIFT   15u
#define OLM_CE_DROP_INFO_DIR_MASK    0x00008000u

#define OLM_CE_NO_SLOT         0u
#define OLM_CE_LENGTH          1u
#define OLM_CE_SYMBOL          2u
#define OLM_CE_LATE            3u
#define OLM_CE_DISABLED        4u
#define OLM_CE_GROUP           5u
#define OLM_CE_NUM_CAUSES      6u

/* PIVOT_INFO, TIMEOUT_INFO */
#define OLM_PIVOT_INFO_GROUP_SHIFT   0u
#define OLM_PIVOT_INFO_GROUP_MASK    0x0000007Fu
#define OLM_PIVOT_INFO_DIR_SHIFT     15u
#define OLM_PIVOT_INFO_DIR_MASK      0x00008000u
#define OLM_TIMEOUT_INFO_GROUP_SHIFT 0u
#define OLM_TIMEOUT_INFO_GROUP_MASK  0x0000007Fu

/* FIFO_FIRST, FIFO_LAST, DL_OV_INFO, DL_FIFO_FIRST, DL_FIFO_LAST */
#define OLM_FIFO_POS_SLOT_SHIFT   0u
#define OLM_FIFO_POS_SLOT_MASK    0x0000FFFFu
#define OLM_FIFO_POS_SYMBOL_SHIFT 16u
#define OLM_FIFO_POS_SYMBOL_MASK  0x000F0000u
#define OLM_FIFO_POS_SUBC_SHIFT   20u
#define OLM_FIFO_POS_SUBC_MASK    0xFFF00000u

/* WLAT_MAX, WLAT_DL_MAX */
#define OLM_WLAT_MAX_SHIFT     0u
#define OLM_WLAT_MAX_MASK      0x0000FFFFu

/* allocation entry words */
#define OLM_ALLOC_W0_UL_LAYERS_SHIFT 0u
#define OLM_ALLOC_W0_UL_LAYERS_MASK  0x0000001Fu
#define OLM_ALLOC_W0_DL_LAYERS_SHIFT 8u
#define OLM_ALLOC_W0_DL_LAYERS_MASK  0x00001F00u
#define OLM_ALLOC_W1_UL_NVAR_SHIFT   0u
#define OLM_ALLOC_W1_UL_NVAR_MASK    0x0000FFFFu
#define OLM_ALLOC_W1_DL_REG_SHIFT    16u
#define OLM_ALLOC_W1_DL_REG_MASK     0xFFFF0000u
#define OLM_ALLOC_W2_DMRS_SHIFT      0u
#define OLM_ALLOC_W2_DMRS_MASK       0x00003FFFu
#define OLM_ALLOC_W2_SRS_SHIFT       16u
#define OLM_ALLOC_W2_SRS_MASK        0x3FFF0000u
#define OLM_ALLOC_W3_DET_SHIFT       0u
#define OLM_ALLOC_W3_DET_MASK        0x00000001u
#define OLM_ALLOC_W3_MOD_SHIFT(k)    (8u + 2u * (uint32_t)(k))
#define OLM_ALLOC_W3_MOD_MASK(k)     (0x3u << OLM_ALLOC_W3_MOD_SHIFT(k))
#define OLM_ALLOC_W3_MODS_MASK       0x0000FF00u

/* detector and modulation order codes of allocation word 3 */
#define OLM_DET_LINEAR         0u
#define OLM_DET_KBEST          1u
#define OLM_MOD_QPSK           0u
#define OLM_MOD_QAM16          1u
#define OLM_MOD_QAM64          2u
#define OLM_MOD_QAM256         3u
#define OLM_KBEST_MAX_LAYERS   4u

/* ufloat16: value mant * 2^exp */
#define OLM_UFLOAT16_MANT_SHIFT 0u
#define OLM_UFLOAT16_MANT_MASK  0x07FFu
#define OLM_UFLOAT16_EXP_SHIFT  11u
#define OLM_UFLOAT16_EXP_MASK   0xF800u

#endif
