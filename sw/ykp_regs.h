#ifndef YKP_REGS_H
#define YKP_REGS_H

/* register offsets from the APB base of the block */

#define YKP_ID                      0x000u
#define YKP_ID_VALUE                0x594B5001u
#define YKP_LANE_ERRORS(l)          (0x010u + 4u * (unsigned)(l))
#define YKP_NUM_LANES               4u

/* cell register blocks */
#define YKP_CELL_BASE(c)            (0x100u + 0x100u * (unsigned)(c))
#define YKP_NUM_CELLS               2u

#define YKP_CTRL                    0x00u
#define YKP_STATUS                  0x04u
#define YKP_IRQ_STATUS              0x08u
#define YKP_IRQ_ENABLE              0x0Cu
#define YKP_DRING_BASE_LO           0x10u
#define YKP_DRING_BASE_HI           0x14u
#define YKP_DRING_LOG2              0x18u
#define YKP_DRING_PROD              0x1Cu
#define YKP_DRING_CONS              0x20u
#define YKP_RRING_BASE_LO           0x24u
#define YKP_RRING_BASE_HI           0x28u
#define YKP_RRING_LOG2              0x2Cu
#define YKP_RRING_WR                0x30u
#define YKP_RRING_RD                0x34u
#define YKP_THRESH_A                0x38u
#define YKP_THRESH_B                0x3Cu
#define YKP_SIDELOBE                0x40u
#define YKP_PRE_THRESH              0x44u
#define YKP_BUDGET                  0x48u
#define YKP_WEIGHT                  0x4Cu
#define YKP_SUBFRAME                0x50u
#define YKP_CNT_DROPPED             0x54u
#define YKP_CNT_OVERRUN             0x58u
#define YKP_CNT_DESC_ERROR          0x5Cu
#define YKP_CNT_RPT_ERROR           0x60u
#define YKP_CNT_STREAM_ERROR        0x64u
#define YKP_CNT_EXPIRED             0x68u
#define YKP_GUARD                   0x6Cu
#define YKP_CNT_FFT_SAT             0x70u

#define YKP_CELL_REG(c, reg)        (YKP_CELL_BASE(c) + (reg))

/* CTRL */
#define YKP_CTRL_ENABLE             (1u << 0)
#define YKP_CTRL_ABORT              (1u << 1)

/* STATUS */
#define YKP_STATUS_ENABLED          (1u << 0)
#define YKP_STATUS_ABORTING         (1u << 1)
#define YKP_STATUS_DESC_READ_ERROR  (1u << 2)
#define YKP_STATUS_RPT_WRITE_ERROR  (1u << 3)
#define YKP_STATUS_SLOTS_SHIFT      4u
#define YKP_STATUS_SLOTS_MASK       (0x7u << YKP_STATUS_SLOTS_SHIFT)
#define YKP_STATUS_SLOTS(v)         (((v) & YKP_STATUS_SLOTS_MASK) >> YKP_STATUS_SLOTS_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define YKP_IRQ_RECORD              (1u << 0)
#define YKP_IRQ_DESC_ERROR          (1u << 1)
#define YKP_IRQ_DESC_READ_ERROR     (1u << 2)
#define YKP_IRQ_RPT_WRITE_ERROR     (1u << 3)
#define YKP_IRQ_DROPPED             (1u << 4)
#define YKP_IRQ_OVERRUN             (1u << 5)
#define YKP_IRQ_ABORT_DONE          (1u << 6)
#define YKP_IRQ_STREAM_ERROR        (1u << 7)
#define YKP_IRQ_ALL                 0xFFu

/* ring registers */
#define YKP_DRING_BASE_LO_MASK      0xFFFFFF00u
#define YKP_DRING_BASE_HI_MASK      0x000000FFu
#define YKP_RRING_BASE_LO_MASK      0xFFFFFFE0u
#define YKP_RRING_BASE_HI_MASK      0x000000FFu
#define YKP_RING_LOG2_MASK          0x0000000Fu
#define YKP_RING_LOG2_MAX           12u
#define YKP_RING_INDEX_MASK         0x0000FFFFu

/* occasion defaults and scheduling */
#define YKP_THRESH_A_MASK           0x0000FFFFu
#define YKP_THRESH_A_RESET          0x0A00u
#define YKP_THRESH_B_MASK           0xFFFFFFFFu
#define YKP_SIDELOBE_MASK           0x0000FFFFu
#define YKP_SIDELOBE_RESET          0x0A00u
#define YKP_PRE_THRESH_MASK         0x0000FFFFu
#define YKP_PRE_THRESH_RESET        0x0200u
#define YKP_BUDGET_MASK             0x000FFFFFu
#define YKP_BUDGET_RESET            80000u
#define YKP_WEIGHT_MASK             0x0000000Fu
#define YKP_WEIGHT_RESET            1u
#define YKP_GUARD_MASK              0x00000003u
#define YKP_GUARD_RESET             2u
#define YKP_SUBFRAME_MASK           0x0000FFFFu
#define YKP_SUBFRAME_RESET          0xFFFFu
#define YKP_COUNTER_MASK            0x0000FFFFu
#define YKP_COUNTER_MAX             0xFFFFu

/* descriptor, 18 little-endian 64-bit words in a 256-byte entry */
#define YKP_DESC_BYTES              256u
#define YKP_DESC_WORDS              18u

#define YKP_DESC_W0_START_SF_SHIFT  0u
#define YKP_DESC_W0_START_SF_MASK   0xFFFFull
#define YKP_DESC_W0_OFFSET_SHIFT    16u
#define YKP_DESC_W0_OFFSET_MASK     0xFFFFFull
#define YKP_DESC_W0_CP_LEN_SHIFT    36u
#define YKP_DESC_W0_CP_LEN_MASK     0xFFFFull
#define YKP_DESC_W0_NCS_SHIFT       52u
#define YKP_DESC_W0_NCS_MASK        0x3FFull

#define YKP_DESC_W1_FREQ_SHIFT      0u
#define YKP_DESC_W1_FREQ_MASK       0xFFFFFFFFull
#define YKP_DESC_W1_RATIO_SHIFT     32u
#define YKP_DESC_W1_RATIO_MASK      0xFFull
#define YKP_DESC_W1_FFT_LOG2_SHIFT  40u
#define YKP_DESC_W1_FFT_LOG2_MASK   0xFull
#define YKP_DESC_W1_REPS_SHIFT      44u
#define YKP_DESC_W1_REPS_MASK       0xFull
#define YKP_DESC_W1_ROOTS_SHIFT     48u
#define YKP_DESC_W1_ROOTS_MASK      0x7Full
#define YKP_DESC_W1_TAG_SHIFT       56u
#define YKP_DESC_W1_TAG_MASK        0xFFull

#define YKP_DESC_ROOT_WORD(r)       (2u + (unsigned)(r) / 4u)
#define YKP_DESC_ROOT_SHIFT(r)      (16u * ((unsigned)(r) % 4u))
#define YKP_DESC_ROOT_MASK          0x3FFull
#define YKP_DESC_MAX_ROOTS          64u

#define YKP_RATIO_LONG              24u
#define YKP_RATIO_SHORT             16u
#define YKP_FFT_LOG2_LONG           10u
#define YKP_FFT_LOG2_SHORT          8u
#define YKP_NZC_LONG                839u
#define YKP_NZC_SHORT               139u

/* record, four little-endian 64-bit words in a 32-byte entry */
#define YKP_REC_BYTES               32u
#define YKP_REC_WORDS               4u

#define YKP_REC_W0_TYPE_SHIFT       0u
#define YKP_REC_W0_TYPE_MASK        0xFFull
#define YKP_REC_W0_OVERFLOW         (1ull << 8)
#define YKP_REC_W0_CELL             (1ull << 9)
#define YKP_REC_W0_SEQ_SHIFT        16u
#define YKP_REC_W0_SEQ_MASK         0xFFFFull
#define YKP_REC_W0_SUBFRAME_SHIFT   32u
#define YKP_REC_W0_SUBFRAME_MASK    0xFFFFull
#define YKP_REC_W0_TAG_SHIFT        48u
#define YKP_REC_W0_TAG_MASK         0xFFull

#define YKP_REC_TYPE_DETECTION      1u
#define YKP_REC_TYPE_SUMMARY        2u
#define YKP_REC_TYPE_DESC_ERROR     3u

/* detection record */
#define YKP_DET_W1_PREAMBLE_SHIFT   0u
#define YKP_DET_W1_PREAMBLE_MASK    0x3Full
#define YKP_DET_W1_ROOT_POS_SHIFT   8u
#define YKP_DET_W1_ROOT_POS_MASK    0x3Full
#define YKP_DET_W1_ROOT_SHIFT       16u
#define YKP_DET_W1_ROOT_MASK        0x3FFull
#define YKP_DET_W1_TA_SHIFT         32u
#define YKP_DET_W1_TA_MASK          0xFFFFull
#define YKP_DET_W2_PEAK_SHIFT       0u
#define YKP_DET_W2_PEAK_MASK        0xFFFFFFFFull
#define YKP_DET_W2_EXP_SHIFT        32u
#define YKP_DET_W2_EXP_MASK         0x3Full
#define YKP_DET_W3_NOISE_SHIFT      0u
#define YKP_DET_W3_NOISE_MASK       0xFFFFFFFFull

/* occasion summary record */
#define YKP_SUM_W1_STATUS_SHIFT     0u
#define YKP_SUM_W1_STATUS_MASK      0x7ull
#define YKP_SUM_W1_ROOTS_SHIFT      8u
#define YKP_SUM_W1_ROOTS_MASK       0x7Full
#define YKP_SUM_W1_DETECTIONS_SHIFT 16u
#define YKP_SUM_W1_DETECTIONS_MASK  0x7Full
#define YKP_SUM_W2_NOISE_SHIFT      0u
#define YKP_SUM_W2_NOISE_MASK       0xFFFFFFFFull
#define YKP_SUM_W2_EXP_SHIFT        32u
#define YKP_SUM_W2_EXP_MASK         0x3Full

#define YKP_STATUS_COMPLETE         0u
#define YKP_STATUS_EXPIRED          1u
#define YKP_STATUS_ABORTED          2u
#define YKP_STATUS_INCOMPLETE       3u
#define YKP_STATUS_OVERRUN          4u

/* descriptor error record */
#define YKP_ERR_W1_CODE_SHIFT       0u
#define YKP_ERR_W1_CODE_MASK        0xFFull
#define YKP_ERR_W1_INDEX_SHIFT      8u
#define YKP_ERR_W1_INDEX_MASK       0xFFFFull

#define YKP_ERR_CODE_FIELD          1u
#define YKP_ERR_CODE_LATE           2u

#endif
