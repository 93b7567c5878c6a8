/* Tupiza-IMD register map */
#ifndef TPZ_REGS_H
#define TPZ_REGS_H

/* Register offsets */
#define TPZ_ID                0x000u
#define TPZ_VERSION           0x004u
#define TPZ_CTRL              0x008u
#define TPZ_STATUS            0x00Cu
#define TPZ_IRQ_STATUS        0x010u
#define TPZ_IRQ_ENABLE        0x014u
#define TPZ_PUSH_ERROR        0x018u
#define TPZ_DONE_ID           0x01Cu
#define TPZ_PIC_ID            0x040u
#define TPZ_PIC_SIZE          0x044u
#define TPZ_PIC_FORMAT        0x048u
#define TPZ_PIC_QP            0x04Cu
#define TPZ_BASE_Y_LO         0x050u
#define TPZ_BASE_Y_HI         0x054u
#define TPZ_BASE_CB_LO        0x058u
#define TPZ_BASE_CB_HI        0x05Cu
#define TPZ_BASE_CR_LO        0x060u
#define TPZ_BASE_CR_HI        0x064u
#define TPZ_STRIDE            0x068u
#define TPZ_PIC_SEARCH        0x06Cu
#define TPZ_PIC_RMD_CAP       0x070u
#define TPZ_PIC_RDO_COUNT     0x074u
#define TPZ_PIC_GUARD         0x078u

/* Fixed values */
#define TPZ_ID_VALUE          0x54505A31u
#define TPZ_VERSION_VALUE     0x00010000u

/* CTRL */
#define TPZ_CTRL_PUSH_SHIFT   0
#define TPZ_CTRL_PUSH_MASK    0x00000001u

/* STATUS */
#define TPZ_STATUS_IDLE_SHIFT    0
#define TPZ_STATUS_IDLE_MASK     0x00000001u
#define TPZ_STATUS_QUEUED_SHIFT  4
#define TPZ_STATUS_QUEUED_MASK   0x00000070u
#define TPZ_STATUS_LIVE_SHIFT    8
#define TPZ_STATUS_LIVE_MASK     0x00000F00u

/* IRQ_STATUS and IRQ_ENABLE */
#define TPZ_IRQ_PIC_DONE_SHIFT      0
#define TPZ_IRQ_PIC_DONE_MASK       0x00000001u
#define TPZ_IRQ_PUSH_REFUSED_SHIFT  1
#define TPZ_IRQ_PUSH_REFUSED_MASK   0x00000002u
#define TPZ_IRQ_UNMAPPED_SHIFT      2
#define TPZ_IRQ_UNMAPPED_MASK       0x00000004u
#define TPZ_IRQ_ALL_MASK            0x00000007u

/* PUSH_ERROR */
#define TPZ_PUSH_ERROR_REASON_SHIFT  0
#define TPZ_PUSH_ERROR_REASON_MASK   0x00000007u

/* Refusal reasons */
#define TPZ_PUSH_QUEUE_FULL     1u
#define TPZ_PUSH_ID_IN_USE      2u
#define TPZ_PUSH_BAD_GEOMETRY   3u
#define TPZ_PUSH_BAD_LAYOUT     4u

/* DONE_ID and PIC_ID */
#define TPZ_DONE_ID_SHIFT     0
#define TPZ_DONE_ID_MASK      0x0000FFFFu
#define TPZ_PIC_ID_SHIFT      0
#define TPZ_PIC_ID_MASK       0x0000FFFFu

/* PIC_SIZE */
#define TPZ_PIC_SIZE_WIDTH_SHIFT   0
#define TPZ_PIC_SIZE_WIDTH_MASK    0x00001FFFu
#define TPZ_PIC_SIZE_HEIGHT_SHIFT  16
#define TPZ_PIC_SIZE_HEIGHT_MASK   0x0FFF0000u

/* PIC_FORMAT */
#define TPZ_PIC_FORMAT_PLANAR8_SHIFT  0
#define TPZ_PIC_FORMAT_PLANAR8_MASK   0x00000001u
#define TPZ_PIC_FORMAT_BD10_SHIFT     1
#define TPZ_PIC_FORMAT_BD10_MASK      0x00000002u
#define TPZ_PIC_FORMAT_BANK_SHIFT     4
#define TPZ_PIC_FORMAT_BANK_MASK      0x00000010u
#define TPZ_FORMAT_P010               0u
#define TPZ_FORMAT_PLANAR8            1u

/* PIC_QP, chroma offsets are 5-bit two's complement */
#define TPZ_PIC_QP_QP_SHIFT     0
#define TPZ_PIC_QP_QP_MASK      0x0000003Fu
#define TPZ_PIC_QP_CB_SHIFT     8
#define TPZ_PIC_QP_CB_MASK      0x00001F00u
#define TPZ_PIC_QP_CR_SHIFT     16
#define TPZ_PIC_QP_CR_MASK      0x001F0000u

/* BASE_*_HI hold address bits 39:32 */
#define TPZ_BASE_HI_SHIFT     0
#define TPZ_BASE_HI_MASK      0x000000FFu

/* STRIDE, in bytes */
#define TPZ_STRIDE_LUMA_SHIFT    0
#define TPZ_STRIDE_LUMA_MASK     0x0000FFFFu
#define TPZ_STRIDE_CHROMA_SHIFT  16
#define TPZ_STRIDE_CHROMA_MASK   0xFFFF0000u

/* PIC_SEARCH, depths 0 to 4 where 4 is the NxN partition of an 8x8 CU */
#define TPZ_PIC_SEARCH_DEPTH_MIN_SHIFT      0
#define TPZ_PIC_SEARCH_DEPTH_MIN_MASK       0x00000007u
#define TPZ_PIC_SEARCH_DEPTH_MAX_SHIFT      4
#define TPZ_PIC_SEARCH_DEPTH_MAX_MASK       0x00000070u
#define TPZ_PIC_SEARCH_TU_SPLIT_SHIFT       8
#define TPZ_PIC_SEARCH_TU_SPLIT_MASK        0x00000100u
#define TPZ_PIC_SEARCH_STRONG_SMOOTH_SHIFT  9
#define TPZ_PIC_SEARCH_STRONG_SMOOTH_MASK   0x00000200u
#define TPZ_PIC_SEARCH_ROUGH_SPLIT_SHIFT    10
#define TPZ_PIC_SEARCH_ROUGH_SPLIT_MASK     0x00000400u
#define TPZ_PIC_SEARCH_SPLIT_MARGIN_SHIFT   12
#define TPZ_PIC_SEARCH_SPLIT_MARGIN_MASK    0x0000F000u

/* PIC_RMD_CAP and PIC_RDO_COUNT, one field per depth d */
#define TPZ_NUM_DEPTHS                5u
#define TPZ_RMD_CAP_SHIFT(d)          (4u * (unsigned)(d))
#define TPZ_RMD_CAP_MASK(d)           (0xFu << TPZ_RMD_CAP_SHIFT(d))
#define TPZ_RDO_COUNT_SHIFT(d)        (2u * (unsigned)(d))
#define TPZ_RDO_COUNT_MASK(d)         (0x3u << TPZ_RDO_COUNT_SHIFT(d))

/* PIC_GUARD, nominal cycles of the CTU */
#define TPZ_PIC_GUARD_SPLIT_SHIFT     0
#define TPZ_PIC_GUARD_SPLIT_MASK      0x0000FFFFu
#define TPZ_PIC_GUARD_FALLBACK_SHIFT  16
#define TPZ_PIC_GUARD_FALLBACK_MASK   0xFFFF0000u

/* Reset values of the search registers */
#define TPZ_PIC_SEARCH_RESET     0x00003540u
#define TPZ_PIC_RMD_CAP_RESET    0x000AAAAAu
#define TPZ_PIC_RDO_COUNT_RESET  0x000002FEu
#define TPZ_PIC_GUARD_RESET      0x0A280A28u

/* Picture limits checked by PUSH */
#define TPZ_MIN_WIDTH          64u
#define TPZ_MAX_WIDTH          4096u
#define TPZ_MIN_HEIGHT         64u
#define TPZ_MAX_HEIGHT         2160u
#define TPZ_SIZE_ALIGN         8u
#define TPZ_MAX_QP             51u
#define TPZ_MAX_CHROMA_OFFSET  12
#define TPZ_MAX_DEPTH          4u
#define TPZ_MIN_RMD_CAP        1u
#define TPZ_MAX_RMD_CAP        10u
#define TPZ_MAX_RDO_COUNT(d)   (((d) == 0u || (d) == 4u) ? 2u : 3u)
/* Lowest GUARD_FALLBACK, with DEPTH_MIN up to 3 and at 4; GUARD_SPLIT may not exceed it */
#define TPZ_MIN_GUARD_FALLBACK(depth_min) ((depth_min) == 4u ? 3080u : 2184u)
#define TPZ_ADDR_ALIGN         64u
#define TPZ_RING_DEPTH         10u
#define TPZ_QUEUE_DEPTH        4u

/* Rate-table banks */
#define TPZ_NUM_BANKS          2u
#define TPZ_BANK0              0x400u
#define TPZ_BANK1              0x800u
#define TPZ_BANK(b)            (0x400u + 0x400u * (unsigned)(b))
#define TPZ_BANK_LAMBDA_RDO    0x000u
#define TPZ_BANK_LAMBDA_RMD    0x100u
#define TPZ_BANK_COST          0x200u
#define TPZ_NUM_QPS            52u
#define TPZ_NUM_COSTS          36u
#define TPZ_COSTS_PER_WORD     4u
#define TPZ_LAMBDA_RDO_MASK    0x00FFFFFFu
#define TPZ_LAMBDA_RMD_MASK    0x0000FFFFu
#define TPZ_COST_MASK          0xFFu

#define TPZ_LAMBDA_RDO(b, q)   (TPZ_BANK(b) + TPZ_BANK_LAMBDA_RDO + 4u * (unsigned)(q))
#define TPZ_LAMBDA_RMD(b, q)   (TPZ_BANK(b) + TPZ_BANK_LAMBDA_RMD + 4u * (unsigned)(q))
#define TPZ_COST_WORD(b, i)    (TPZ_BANK(b) + TPZ_BANK_COST + 4u * ((unsigned)(i) / TPZ_COSTS_PER_WORD))
#define TPZ_COST_SHIFT(i)      (8u * ((unsigned)(i) % TPZ_COSTS_PER_WORD))

/* Bit-cost indices */
#define TPZ_COST_SPLIT_CU0     0u
#define TPZ_COST_SPLIT_CU1     1u
#define TPZ_COST_PART_2NX2N    2u
#define TPZ_COST_PART_NXN      3u
#define TPZ_COST_PREV_FLAG1    4u
#define TPZ_COST_PREV_FLAG0    5u
#define TPZ_COST_MPM_IDX0      6u
#define TPZ_COST_MPM_IDX1      7u
#define TPZ_COST_MPM_IDX2      8u
#define TPZ_COST_REM_MODE      9u
#define TPZ_COST_CHROMA_DM     10u
#define TPZ_COST_CHROMA_OTHER  11u
#define TPZ_COST_SPLIT_TU0     12u
#define TPZ_COST_SPLIT_TU1     13u
#define TPZ_COST_CBF_LUMA0     14u
#define TPZ_COST_CBF_LUMA1     15u
#define TPZ_COST_CBF_CHROMA0   16u
#define TPZ_COST_CBF_CHROMA1   17u
#define TPZ_COST_LEVEL(a)      (18u + (unsigned)(a))
#define TPZ_COST_LEVEL_ESC     34u
#define TPZ_COST_RESERVED      35u

#endif /* TPZ_REGS_H */
