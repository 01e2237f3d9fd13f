#ifndef RPA_REGS_H
#define RPA_REGS_H

/* REGISTER OFFSETS */
#define RPA_ID               0x000u
#define RPA_QUEUE            0x004u
#define RPA_DOORBELL         0x008u
#define RPA_RETIRE           0x00Cu
#define RPA_IRQ_STATUS       0x010u
#define RPA_IRQ_ENABLE       0x014u
#define RPA_REFUSED          0x018u
#define RPA_CNT_CYCLES       0x020u
#define RPA_CNT_RBEATS       0x024u
#define RPA_CNT_SCORE        0x028u
#define RPA_CNT_CLEAR        0x02Cu
#define RPA_JOB_STATUS(i)    (0x100u + 4u * (unsigned)(i))

/* DESCRIPTOR STAGING */
#define RPA_CFG              0x040u
#define RPA_TOK_BEGIN        0x044u
#define RPA_TOK_END          0x048u
#define RPA_WIN_BEGIN        0x04Cu
#define RPA_BT_ADDR_LO       0x050u
#define RPA_BT_ADDR_HI       0x054u
#define RPA_K_BASE_LO        0x058u
#define RPA_K_BASE_HI        0x05Cu
#define RPA_V_BASE_LO        0x060u
#define RPA_V_BASE_HI        0x064u
#define RPA_PAGE_STRIDE      0x068u
#define RPA_K_SCALE          0x06Cu
#define RPA_V_SCALE          0x070u
#define RPA_Q_ADDR_LO        0x074u
#define RPA_Q_ADDR_HI        0x078u
#define RPA_OUT_ADDR_LO      0x07Cu
#define RPA_OUT_ADDR_HI      0x080u
#define RPA_PART_ADDR_LO     0x084u
#define RPA_PART_ADDR_HI     0x088u
#define RPA_PART_COUNT       0x08Cu
#define RPA_PART_STRIDE      0x090u

#define RPA_ID_VALUE         0x52504131u
#define RPA_QUEUE_DEPTH      16u
#define RPA_MAX_PARTIALS     16u
#define RPA_MAX_HEADS        8u

/* QUEUE FIELDS */
#define RPA_QUEUE_COUNT_SHIFT    0u
#define RPA_QUEUE_COUNT_MASK     0x1Fu
#define RPA_QUEUE_HEAD_SHIFT     8u
#define RPA_QUEUE_HEAD_MASK      0xFu
#define RPA_QUEUE_TAIL_SHIFT     16u
#define RPA_QUEUE_TAIL_MASK      0xFu
#define RPA_QUEUE_FULL           (1u << 24)

/* IRQ_STATUS AND IRQ_ENABLE BITS */
#define RPA_IRQ_DONE_OK          (1u << 0)
#define RPA_IRQ_DONE_ERROR       (1u << 1)

/* CNT_CLEAR BITS */
#define RPA_CNT_CLEAR_ALL        (1u << 0)

/* CFG FIELDS */
#define RPA_CFG_OP_SHIFT         0u
#define RPA_CFG_OP_MASK          0x3u
#define RPA_CFG_FMT_SHIFT        4u
#define RPA_CFG_FMT_MASK         0x3u
#define RPA_CFG_HEAD_DIM_SHIFT   8u
#define RPA_CFG_HEAD_DIM_MASK    0xFFu
#define RPA_CFG_HEADS_SHIFT      16u
#define RPA_CFG_HEADS_MASK       0xFu
#define RPA_CFG_IRQ_EN           (1u << 24)

#define RPA_CFG_VALUE(op, fmt, head_dim, heads, irq_en)                                 \
  ((((unsigned)(op) & RPA_CFG_OP_MASK) << RPA_CFG_OP_SHIFT) |                       \
   (((unsigned)(fmt) & RPA_CFG_FMT_MASK) << RPA_CFG_FMT_SHIFT) |                    \
   (((unsigned)(head_dim) & RPA_CFG_HEAD_DIM_MASK) << RPA_CFG_HEAD_DIM_SHIFT) |     \
   (((unsigned)(heads) & RPA_CFG_HEADS_MASK) << RPA_CFG_HEADS_SHIFT) |              \
   ((irq_en) ? RPA_CFG_IRQ_EN : 0u))

#define RPA_PART_COUNT_MASK      0x1Fu
#define RPA_ADDR_HI_MASK         0xFFu

/* OPERATIONS AND FORMATS */
#define RPA_OP_ATTN_NORM         0u
#define RPA_OP_ATTN_PARTIAL      1u
#define RPA_OP_MERGE             2u

#define RPA_FMT_FP8              0u
#define RPA_FMT_BF16             1u

/* JOB_STATUS FIELDS */
#define RPA_JOB_STATE_SHIFT      0u
#define RPA_JOB_STATE_MASK       0x3u
#define RPA_JOB_ERROR_SHIFT      4u
#define RPA_JOB_ERROR_MASK       0x3u
#define RPA_JOB_NAN              (1u << 8)

#define RPA_STATE_FREE           0u
#define RPA_STATE_QUEUED         1u
#define RPA_STATE_RUNNING        2u
#define RPA_STATE_DONE           3u

#define RPA_ERROR_NONE           0u
#define RPA_ERROR_DESCRIPTOR     1u
#define RPA_ERROR_READ           2u
#define RPA_ERROR_WRITE          3u

/* ALIGNMENT OF DESCRIPTOR ADDRESSES IN BYTES */
#define RPA_ALIGN_BLOCK          256u
#define RPA_ALIGN_ROW            128u

#endif
