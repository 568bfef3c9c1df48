#ifndef YKP_UL_REGS_H
#define YKP_UL_REGS_H

#include <stdint.h>

/* register offsets from the APB base of the block */

#define YKP_UL_ID                       0x000u
#define YKP_UL_ID_VALUE                 0x594B5501u

/* cell register blocks */
#define YKP_UL_CELL_BASE(c)             (0x100u + 0x100u * (unsigned)(c))
#define YKP_UL_NUM_CELLS                2u

#define YKP_UL_CTRL                     0x00u
#define YKP_UL_STATUS                   0x04u
#define YKP_UL_IRQ_STATUS               0x08u
#define YKP_UL_IRQ_ENABLE               0x0Cu
#define YKP_UL_DRING_BASE_LO            0x10u
#define YKP_UL_DRING_BASE_HI            0x14u
#define YKP_UL_DRING_LOG2               0x18u
#define YKP_UL_DRING_PROD               0x1Cu
#define YKP_UL_DRING_CONS               0x20u
#define YKP_UL_RRING_BASE_LO            0x24u
#define YKP_UL_RRING_BASE_HI            0x28u
#define YKP_UL_RRING_LOG2               0x2Cu
#define YKP_UL_RRING_WR                 0x30u
#define YKP_UL_RRING_RD                 0x34u
#define YKP_UL_BUDGET                   0x38u
#define YKP_UL_WEIGHT                   0x3Cu
#define YKP_UL_NOISE_FLOOR              0x40u
#define YKP_UL_CNT_ITEMS                0x44u
#define YKP_UL_CNT_DROPPED              0x48u
#define YKP_UL_CNT_DESC_ERROR           0x4Cu
#define YKP_UL_CNT_ALLOC_ERROR          0x50u
#define YKP_UL_CNT_RD_ERROR             0x54u
#define YKP_UL_CNT_WR_ERROR             0x58u
#define YKP_UL_CNT_RPT_ERROR            0x5Cu
#define YKP_UL_CNT_EXPIRED              0x60u

#define YKP_UL_CELL_REG(c, reg)         (YKP_UL_CELL_BASE(c) + (reg))

/* CTRL */
#define YKP_UL_CTRL_ENABLE              (1u << 0)
#define YKP_UL_CTRL_ABORT               (1u << 1)

/* STATUS */
#define YKP_UL_STATUS_ENABLED           (1u << 0)
#define YKP_UL_STATUS_ABORTING          (1u << 1)
#define YKP_UL_STATUS_FETCH_ERROR       (1u << 2)
#define YKP_UL_STATUS_REPORT_ERROR      (1u << 3)
#define YKP_UL_STATUS_HELD_SHIFT        4u
#define YKP_UL_STATUS_HELD_MASK         (0x3u << YKP_UL_STATUS_HELD_SHIFT)
#define YKP_UL_STATUS_HELD(v)           (((v) & YKP_UL_STATUS_HELD_MASK) >> YKP_UL_STATUS_HELD_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define YKP_UL_IRQ_SUMMARY              (1u << 0)
#define YKP_UL_IRQ_ERROR                (1u << 1)
#define YKP_UL_IRQ_FETCH_ERROR          (1u << 2)
#define YKP_UL_IRQ_REPORT_ERROR         (1u << 3)
#define YKP_UL_IRQ_DROPPED              (1u << 4)
#define YKP_UL_IRQ_ABORT_DONE           (1u << 5)
#define YKP_UL_IRQ_ALL                  0x3Fu

/* rings */
#define YKP_UL_DRING_BASE_LO_MASK       0xFFFFFFF0u
#define YKP_UL_DRING_BASE_HI_MASK       0x000000FFu
#define YKP_UL_RRING_BASE_LO_MASK       0xFFFFFFC0u
#define YKP_UL_RRING_BASE_HI_MASK       0x000000FFu
#define YKP_UL_RING_LOG2_MASK           0x0000000Fu
#define YKP_UL_RING_LOG2_MAX            12u
#define YKP_UL_RING_INDEX_MASK          0x0000FFFFu

/* scheduling and noise */
#define YKP_UL_BUDGET_MASK              0x000FFFFFu
#define YKP_UL_BUDGET_RESET             80000u
#define YKP_UL_WEIGHT_MASK              0x0000000Fu
#define YKP_UL_WEIGHT_RESET             1u
#define YKP_UL_WEIGHT_UNIT_RB           100u
#define YKP_UL_NOISE_FLOOR_RESET        0x100u
#define YKP_UL_COUNTER_MASK             0x0000FFFFu
#define YKP_UL_COUNTER_MAX              0xFFFFu

/*
 * Descriptors, allocation records and report records are little-endian
 * arrays of 64-bit words. Their fields are given as a bit offset and a width
 * within the whole structure, and some fields straddle two words.
 */
#define YKP_UL_FIELD_MASK(width)        ((width) >= 64u ? ~0ull : ((1ull << (width)) - 1ull))
#define YKP_UL_FIELD_GET(words, lsb, width)                                          \
    ((((words)[(lsb) / 64u] >> ((lsb) % 64u))                                        \
      | (((lsb) % 64u) + (width) > 64u ? (words)[(lsb) / 64u + 1u] << (64u - (lsb) % 64u) \
                                        : 0ull))                                     \
     & YKP_UL_FIELD_MASK(width))

/* descriptor, 16 bytes */
#define YKP_UL_DESC_BYTES               16u
#define YKP_UL_DESC_WORDS               2u

#define YKP_UL_DESC_GRID_LSB            0u
#define YKP_UL_DESC_GRID_WIDTH          40u
#define YKP_UL_DESC_STRIDE_LSB          40u
#define YKP_UL_DESC_STRIDE_WIDTH        24u
#define YKP_UL_DESC_TABLE_LSB           64u
#define YKP_UL_DESC_TABLE_WIDTH         40u
#define YKP_UL_DESC_COUNT_LSB           104u
#define YKP_UL_DESC_COUNT_WIDTH         5u
#define YKP_UL_DESC_CP_LSB              109u
#define YKP_UL_DESC_CP_WIDTH            2u
#define YKP_UL_DESC_TAG_LSB             112u
#define YKP_UL_DESC_TAG_WIDTH           16u

#define YKP_UL_CP_NORMAL                0u
#define YKP_UL_CP_EXTENDED              1u
#define YKP_UL_MAX_ALLOCS               16u
#define YKP_UL_MIN_STRIDE               19200u
#define YKP_UL_GRID_ALIGN               16u
#define YKP_UL_TABLE_ALIGN              64u

/* allocation record, 64 bytes */
#define YKP_UL_ALLOC_BYTES              64u
#define YKP_UL_ALLOC_WORDS              8u

#define YKP_UL_ALLOC_OUT_LSB(l)         ((unsigned)(l) == 3u ? 128u : 40u * (unsigned)(l))
#define YKP_UL_ALLOC_OUT_WIDTH          40u
#define YKP_UL_ALLOC_RB_LSB             168u
#define YKP_UL_ALLOC_RB_WIDTH           7u
#define YKP_UL_ALLOC_LAYERS_LSB         176u
#define YKP_UL_ALLOC_LAYERS_WIDTH       3u
#define YKP_UL_ALLOC_SPACING_LSB        180u
#define YKP_UL_ALLOC_SPACING_WIDTH      3u
#define YKP_UL_ALLOC_SMOOTH_LSB         184u
#define YKP_UL_ALLOC_SMOOTH_WIDTH       4u
#define YKP_UL_ALLOC_SHORTENED_LSB      188u
#define YKP_UL_ALLOC_SHORTENED_WIDTH    1u
#define YKP_UL_ALLOC_OCC_LSB            192u
#define YKP_UL_ALLOC_OCC_WIDTH          4u

#define YKP_UL_ALLOC_SLOT_LSB(s)        (256u + 128u * (unsigned)(s))
#define YKP_UL_ALLOC_FIRST_RB_LSB(s)    (YKP_UL_ALLOC_SLOT_LSB(s) + 0u)
#define YKP_UL_ALLOC_FIRST_RB_WIDTH     7u
#define YKP_UL_ALLOC_SHIFT_LSB(s, l)    (YKP_UL_ALLOC_SLOT_LSB(s) + 16u + 4u * (unsigned)(l))
#define YKP_UL_ALLOC_SHIFT_WIDTH        4u
#define YKP_UL_ALLOC_ROOT_LSB(s)        (YKP_UL_ALLOC_SLOT_LSB(s) + 32u)
#define YKP_UL_ALLOC_ROOT_WIDTH         11u
#define YKP_UL_ALLOC_NZC_LSB(s)         (YKP_UL_ALLOC_SLOT_LSB(s) + 48u)
#define YKP_UL_ALLOC_NZC_WIDTH          11u
#define YKP_UL_ALLOC_PHASE_LSB(s, n)    (YKP_UL_ALLOC_SLOT_LSB(s) + 64u + 2u * (unsigned)(n))
#define YKP_UL_ALLOC_PHASE_WIDTH        2u
#define YKP_UL_ALLOC_PHASE_COUNT        24u

#define YKP_UL_MAX_RB                   100u
#define YKP_UL_MAX_LAYERS               4u
#define YKP_UL_MAX_SHIFT                11u
#define YKP_UL_SMOOTH_MIN               3u
#define YKP_UL_SMOOTH_MAX               15u
#define YKP_UL_OUT_ALIGN                16u

/* report record, 64 bytes */
#define YKP_UL_REC_BYTES                64u
#define YKP_UL_REC_WORDS                8u

#define YKP_UL_REC_SEQ_LSB              0u
#define YKP_UL_REC_SEQ_WIDTH            16u
#define YKP_UL_REC_TYPE_LSB             16u
#define YKP_UL_REC_TYPE_WIDTH           8u
#define YKP_UL_REC_OVERFLOW_LSB         24u
#define YKP_UL_REC_OVERFLOW_WIDTH       1u
#define YKP_UL_REC_TAG_LSB              32u
#define YKP_UL_REC_TAG_WIDTH            16u
#define YKP_UL_REC_ALLOC_LSB            48u
#define YKP_UL_REC_ALLOC_WIDTH          4u
#define YKP_UL_REC_SLOT_LSB             52u
#define YKP_UL_REC_SLOT_WIDTH           1u
#define YKP_UL_REC_STATUS_LSB           56u
#define YKP_UL_REC_STATUS_WIDTH         8u

#define YKP_UL_REC_TYPE_ITEM            1u
#define YKP_UL_REC_TYPE_SUMMARY         2u
#define YKP_UL_REC_TYPE_DESC_ERROR      3u

/* status bits of item and summary records */
#define YKP_UL_REC_STATUS_INVALID       (1u << 0)
#define YKP_UL_REC_STATUS_READ_ERROR    (1u << 1)
#define YKP_UL_REC_STATUS_WRITE_ERROR   (1u << 2)
#define YKP_UL_REC_STATUS_EXPIRED       (1u << 3)
#define YKP_UL_REC_STATUS_ABORTED       (1u << 4)
#define YKP_UL_REC_STATUS_DESC_ERROR    1u

/* item record */
#define YKP_UL_ITEM_NOISE_LSB           64u
#define YKP_UL_ITEM_NOISE_WIDTH         32u
#define YKP_UL_ITEM_LAYER_LSB(l)        (128u + 64u * (unsigned)(l))
#define YKP_UL_ITEM_POWER_LSB(l)        (YKP_UL_ITEM_LAYER_LSB(l) + 0u)
#define YKP_UL_ITEM_POWER_WIDTH         32u
#define YKP_UL_ITEM_OFFSET_LSB(l)       (YKP_UL_ITEM_LAYER_LSB(l) + 32u)
#define YKP_UL_ITEM_OFFSET_WIDTH        16u
#define YKP_UL_ITEM_GAIN_LSB(l)         (YKP_UL_ITEM_LAYER_LSB(l) + 48u)
#define YKP_UL_ITEM_GAIN_WIDTH          16u
#define YKP_UL_ITEM_GAIN_ONE            32768u

/* summary record */
#define YKP_UL_SUM_COMPLETED_LSB        64u
#define YKP_UL_SUM_EXPIRED_LSB          72u
#define YKP_UL_SUM_INVALID_LSB          80u
#define YKP_UL_SUM_ABORTED_LSB          88u
#define YKP_UL_SUM_COUNT_WIDTH          8u

/* summary and descriptor error records */
#define YKP_UL_REC_INDEX_LSB            96u
#define YKP_UL_REC_INDEX_WIDTH          16u

/* output symbols */
#define YKP_UL_OUT_ONE                  4096u

#endif
