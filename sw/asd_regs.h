#ifndef ASD_REGS_H
#define ASD_REGS_H

#include <stdint.h>

/* Byte offsets */
#define ASD_ID              0x000u
#define ASD_CTRL            0x004u
#define ASD_STATUS          0x008u
#define ASD_INPUT_LEAD      0x00Cu
#define ASD_IRQ_RAW         0x010u
#define ASD_IRQ_ENABLE      0x014u
#define ASD_IRQ_STATUS      0x018u

#define ASD_CFG_LAYOUT      0x040u
#define ASD_CFG_RE_COUNT    0x044u
#define ASD_CFG_LATENCY     0x048u
#define ASD_CFG_PACING      0x04Cu
#define ASD_CFG_SEARCH      0x050u
#define ASD_CFG_BUDGET      0x054u
#define ASD_CFG_POOL        0x058u
#define ASD_CFG_LLR         0x05Cu
#define ASD_CFG_ARM         0x060u

/* Active set, read only, at the staged offset plus this */
#define ASD_ACT_OFFSET      0x040u
#define ASD_ACT_LAYOUT      0x080u
#define ASD_ACT_RE_COUNT    0x084u
#define ASD_ACT_LATENCY     0x088u
#define ASD_ACT_PACING      0x08Cu
#define ASD_ACT_SEARCH      0x090u
#define ASD_ACT_BUDGET      0x094u
#define ASD_ACT_POOL        0x098u
#define ASD_ACT_LLR         0x09Cu

#define ASD_DESC_ID         0x0C0u
#define ASD_DESC_H_BASE     0x0C4u
#define ASD_DESC_NOISE_BASE 0x0C8u
#define ASD_DESC_SHAPE      0x0CCu
#define ASD_DESC_PUSH       0x0D0u

/* Counters: 32 bits, saturating, cleared by a write */
#define ASD_CNT_LATE_SAMPLE    0x100u
#define ASD_CNT_LATE_CHANNEL   0x104u
#define ASD_CNT_DESC_MISS      0x108u
#define ASD_CNT_DUPLICATE      0x10Cu
#define ASD_CNT_SEQUENCE       0x110u
#define ASD_CNT_PAST_LIMIT     0x114u
#define ASD_CNT_DEADLINE_MISS  0x118u
#define ASD_CNT_ERASURES       0x11Cu
#define ASD_CNT_FLUSHES        0x120u
#define ASD_CNT_EGRESS_DROPS   0x124u
#define ASD_CNT_AXI_ERRORS     0x128u
#define ASD_CNT_SYMBOLS        0x12Cu
#define ASD_CNT_RES_OUT        0x130u
#define ASD_CNT_NODES          0x134u
#define ASD_CNT_CFG_ERRORS     0x138u
#define ASD_CNT_REFUSED        0x13Cu
#define ASD_CNT_DESC_DISCARDS  0x140u

#define ASD_ID_VALUE        0x41534401u

/* CTRL */
#define ASD_CTRL_ENABLE     (1u << 0)
#define ASD_CTRL_ABORT      (1u << 1)

/* STATUS */
#define ASD_STATUS_ENABLED          (1u << 0)
#define ASD_STATUS_IDLE             (1u << 1)
#define ASD_STATUS_ARMED            (1u << 2)
#define ASD_STATUS_DESC_COUNT_SHIFT 4u
#define ASD_STATUS_DESC_COUNT_MASK  (0x3u << 4)
#define ASD_STATUS_LIVE_SHIFT       8u
#define ASD_STATUS_LIVE_MASK        (0xFu << 8)

/* INPUT_LEAD */
#define ASD_INPUT_LEAD_MASK         0xFFFFu

/* IRQ_RAW, IRQ_ENABLE and IRQ_STATUS bits */
#define ASD_IRQ_CFG_ERROR       (1u << 0)
#define ASD_IRQ_STROBE_REFUSED  (1u << 1)
#define ASD_IRQ_DESC_MISS       (1u << 2)
#define ASD_IRQ_DESC_DISCARD    (1u << 3)
#define ASD_IRQ_DESC_FULL       (1u << 4)
#define ASD_IRQ_LEAD_WRITE      (1u << 5)
#define ASD_IRQ_ABORT           (1u << 6)
#define ASD_IRQ_FATAL           (1u << 7)
#define ASD_IRQ_AXI_ERROR       (1u << 8)
#define ASD_IRQ_OVERFLOW        (1u << 9)
#define ASD_IRQ_FLUSH           (1u << 10)
#define ASD_IRQ_ERASURE         (1u << 11)
#define ASD_IRQ_DEADLINE_MISS   (1u << 12)
#define ASD_IRQ_ALL             0x1FFFu

/* CFG_LAYOUT */
#define ASD_LAYOUT_LAYERS_SHIFT     0u
#define ASD_LAYOUT_LAYERS_MASK      (0x7u << 0)
#define ASD_LAYOUT_PORTS_SHIFT      4u
#define ASD_LAYOUT_PORTS_MASK       (0xFu << 4)
#define ASD_LAYOUT_MOD_SHIFT(layer) (8u + 2u * (layer))
#define ASD_LAYOUT_MOD_MASK(layer)  (0x3u << ASD_LAYOUT_MOD_SHIFT(layer))
#define ASD_LAYOUT_PER_SLOT         (1u << 16)
#define ASD_LAYOUT_GROUP_SHIFT      20u
#define ASD_LAYOUT_GROUP_MASK       (0x3u << 20)

#define ASD_MOD_QPSK    0u
#define ASD_MOD_QAM16   1u
#define ASD_MOD_QAM64   2u
#define ASD_MOD_QAM256  3u

#define ASD_GROUP_4     0u
#define ASD_GROUP_6     1u
#define ASD_GROUP_12    2u

/* CFG_RE_COUNT, CFG_LATENCY, CFG_PACING */
#define ASD_RE_COUNT_MASK   0x1FFFu
#define ASD_LATENCY_MASK    0xFFFFu
#define ASD_PACING_ONE      0x00010000u  /* 1.0 in 16.16 */

/* CFG_SEARCH */
#define ASD_SEARCH_KBEST            (1u << 0)
#define ASD_SEARCH_K_SHIFT          4u
#define ASD_SEARCH_K_MASK           (0xFu << 4)
#define ASD_SEARCH_CLIP_SHIFT       8u
#define ASD_SEARCH_CLIP_MASK        (0xFFu << 8)

/* CFG_BUDGET */
#define ASD_BUDGET_ALLOWANCE_SHIFT  0u
#define ASD_BUDGET_ALLOWANCE_MASK   (0x1FFu << 0)
#define ASD_BUDGET_FLOOR_SHIFT      16u
#define ASD_BUDGET_FLOOR_MASK       (0x1FFu << 16)

/* CFG_POOL */
#define ASD_POOL_CAP_SHIFT          0u
#define ASD_POOL_CAP_MASK           (0x1FFu << 0)
#define ASD_POOL_WINDOW_SHIFT       16u
#define ASD_POOL_WINDOW_MASK        (0xFFu << 16)
#define ASD_POOL_SHARE_SHIFT        24u
#define ASD_POOL_SHARE_MASK         (0xFu << 24)
#define ASD_POOL_CARRY_OVER         (1u << 31)

/* CFG_LLR */
#define ASD_LLR_SCALE_SHIFT         0u
#define ASD_LLR_SCALE_MASK          (0xFFu << 0)
#define ASD_LLR_CLIP_SHIFT          8u
#define ASD_LLR_CLIP_MASK           (0x7Fu << 8)
#define ASD_LLR_BIT_ORDER_SHIFT     16u
#define ASD_LLR_BIT_ORDER_MASK      (0x3u << 16)

/* CFG_ARM */
#define ASD_ARM                     (1u << 0)

/* DESC_ID */
#define ASD_DESC_SLOT_SHIFT         0u
#define ASD_DESC_SLOT_MASK          (0xFFu << 0)
#define ASD_DESC_SYMBOL_SHIFT       8u
#define ASD_DESC_SYMBOL_MASK        (0xFu << 8)

/* DESC_SHAPE */
#define ASD_DESC_LAYERS_SHIFT       0u
#define ASD_DESC_LAYERS_MASK        (0x7u << 0)
#define ASD_DESC_PORTS_SHIFT        4u
#define ASD_DESC_PORTS_MASK         (0xFu << 4)
#define ASD_DESC_REGULARIZE         (1u << 8)
#define ASD_DESC_GROUP_SHIFT        12u
#define ASD_DESC_GROUP_MASK         (0x3u << 12)
#define ASD_DESC_GROUPS_SHIFT       16u
#define ASD_DESC_GROUPS_MASK        (0x3FFu << 16)

/* DESC_PUSH */
#define ASD_DESC_PUSH_GO            (1u << 0)
#define ASD_DESC_PUSH_COUNT_MASK    0x3u

/* Reset values of the staged set */
#define ASD_CFG_LAYOUT_RESET    0x0020FF84u
#define ASD_CFG_RE_COUNT_RESET  0x00000CCCu
#define ASD_CFG_LATENCY_RESET   0x00000400u
#define ASD_CFG_PACING_RESET    0x0003A000u
#define ASD_CFG_SEARCH_RESET    0x00008040u
#define ASD_CFG_BUDGET_RESET    0x00100054u
#define ASD_CFG_POOL_RESET      0x83FF0100u
#define ASD_CFG_LLR_RESET       0x00007F40u
#define ASD_INPUT_LEAD_RESET    0x00000080u

#endif
