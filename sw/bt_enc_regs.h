#ifndef BT_ENC_REGS_H
#define BT_ENC_REGS_H

/* Batam-LDPC downlink encoder register map: offsets from the encoder's APB base, fields as
   shift and mask. */

#define BT_ENC_NUM_RINGS 4u

/* global registers */
#define BT_ENC_ID                    0x000u
#define BT_ENC_VERSION               0x004u
#define BT_ENC_CTRL                  0x008u
#define BT_ENC_STATUS                0x00Cu
#define BT_ENC_AGE_LIMIT             0x010u
#define BT_ENC_IRQ_STATUS            0x014u
#define BT_ENC_IRQ_ENABLE            0x018u
#define BT_ENC_ABORT                 0x020u
#define BT_ENC_ABORT_STATUS          0x024u
#define BT_ENC_CNT_CTRL              0x038u

#define BT_ENC_ID_VALUE              0x4254454Eu
#define BT_ENC_VERSION_VALUE         0x00010000u
#define BT_ENC_VERSION_MAJOR_SHIFT   16u
#define BT_ENC_VERSION_MAJOR_MASK    0xFFFF0000u
#define BT_ENC_VERSION_MINOR_SHIFT   0u
#define BT_ENC_VERSION_MINOR_MASK    0x0000FFFFu

#define BT_ENC_CTRL_ENABLE_SHIFT     0u
#define BT_ENC_CTRL_ENABLE_MASK      0x00000001u

#define BT_ENC_STATUS_IDLE_SHIFT     0u
#define BT_ENC_STATUS_IDLE_MASK      0x00000001u
#define BT_ENC_STATUS_HALTED_SHIFT   4u
#define BT_ENC_STATUS_HALTED_MASK    0x000000F0u

#define BT_ENC_AGE_LIMIT_RESET       4096u

/* IRQ_STATUS and IRQ_ENABLE */
#define BT_ENC_IRQ_DONE_SHIFT        0u
#define BT_ENC_IRQ_DONE_MASK         0x0000000Fu
#define BT_ENC_IRQ_ERROR_SHIFT       4u
#define BT_ENC_IRQ_ERROR_MASK        0x000000F0u
#define BT_ENC_IRQ_DONE(ring)        (1u << (BT_ENC_IRQ_DONE_SHIFT + (ring)))
#define BT_ENC_IRQ_ERROR(ring)       (1u << (BT_ENC_IRQ_ERROR_SHIFT + (ring)))

#define BT_ENC_ABORT_INDEX_SHIFT     0u
#define BT_ENC_ABORT_INDEX_MASK      0x0000FFFFu
#define BT_ENC_ABORT_RING_SHIFT      16u
#define BT_ENC_ABORT_RING_MASK       0x00030000u
#define BT_ENC_ABORT_START_SHIFT     31u
#define BT_ENC_ABORT_START_MASK      0x80000000u

#define BT_ENC_ABORT_STATUS_BUSY_SHIFT  0u
#define BT_ENC_ABORT_STATUS_BUSY_MASK   0x00000001u
#define BT_ENC_ABORT_STATUS_FOUND_SHIFT 1u
#define BT_ENC_ABORT_STATUS_FOUND_MASK  0x00000002u
#define BT_ENC_ABORT_STATUS_DONE_SHIFT  2u
#define BT_ENC_ABORT_STATUS_DONE_MASK   0x00000004u

#define BT_ENC_CNT_CTRL_CLEAR_SHIFT  0u
#define BT_ENC_CNT_CTRL_CLEAR_MASK   0x00000001u

/* counters */
#define BT_ENC_BUSY_CYCLES           0x080u
#define BT_ENC_JOBS                  0x084u
#define BT_ENC_BLOCKS                0x088u

/* per-ring registers */
#define BT_ENC_RING_BASE(ring)       (0x100u + 0x40u * (ring))
#define BT_ENC_RING_BASE_LO(ring)    (BT_ENC_RING_BASE(ring) + 0x00u)
#define BT_ENC_RING_BASE_HI(ring)    (BT_ENC_RING_BASE(ring) + 0x04u)
#define BT_ENC_RING_SIZE(ring)       (BT_ENC_RING_BASE(ring) + 0x08u)
#define BT_ENC_RING_TAIL(ring)       (BT_ENC_RING_BASE(ring) + 0x0Cu)
#define BT_ENC_RING_HEAD(ring)       (BT_ENC_RING_BASE(ring) + 0x10u)
#define BT_ENC_RING_WB_LO(ring)      (BT_ENC_RING_BASE(ring) + 0x14u)
#define BT_ENC_RING_WB_HI(ring)      (BT_ENC_RING_BASE(ring) + 0x18u)
#define BT_ENC_RING_CTRL(ring)       (BT_ENC_RING_BASE(ring) + 0x1Cu)
#define BT_ENC_RING_STATUS(ring)     (BT_ENC_RING_BASE(ring) + 0x20u)
#define BT_ENC_IRQ_COUNT(ring)       (BT_ENC_RING_BASE(ring) + 0x24u)
#define BT_ENC_IRQ_TIMER(ring)       (BT_ENC_RING_BASE(ring) + 0x28u)

#define BT_ENC_RING_BASE_LO_SHIFT    6u
#define BT_ENC_RING_BASE_LO_MASK     0xFFFFFFC0u
#define BT_ENC_RING_BASE_HI_SHIFT    0u
#define BT_ENC_RING_BASE_HI_MASK     0x000000FFu
#define BT_ENC_RING_SIZE_SHIFT       0u
#define BT_ENC_RING_SIZE_MASK        0x0000FFFFu
#define BT_ENC_RING_TAIL_SHIFT       0u
#define BT_ENC_RING_TAIL_MASK        0x0000FFFFu
#define BT_ENC_RING_HEAD_SHIFT       0u
#define BT_ENC_RING_HEAD_MASK        0x0000FFFFu
#define BT_ENC_RING_WB_LO_SHIFT      2u
#define BT_ENC_RING_WB_LO_MASK       0xFFFFFFFCu
#define BT_ENC_RING_WB_HI_SHIFT      0u
#define BT_ENC_RING_WB_HI_MASK       0x000000FFu

#define BT_ENC_RING_CTRL_ENABLE_SHIFT 0u
#define BT_ENC_RING_CTRL_ENABLE_MASK  0x00000001u
#define BT_ENC_RING_CTRL_WB_SHIFT     1u
#define BT_ENC_RING_CTRL_WB_MASK      0x00000002u

#define BT_ENC_RING_STATUS_HALTED_SHIFT      0u
#define BT_ENC_RING_STATUS_HALTED_MASK       0x00000001u
#define BT_ENC_RING_STATUS_TAIL_ERR_SHIFT    1u
#define BT_ENC_RING_STATUS_TAIL_ERR_MASK     0x00000002u
#define BT_ENC_RING_STATUS_DESC_RD_ERR_SHIFT 2u
#define BT_ENC_RING_STATUS_DESC_RD_ERR_MASK  0x00000004u
#define BT_ENC_RING_STATUS_WR_ERR_SHIFT      3u
#define BT_ENC_RING_STATUS_WR_ERR_MASK       0x00000008u

#define BT_ENC_IRQ_COUNT_SHIFT       0u
#define BT_ENC_IRQ_COUNT_MASK        0x000000FFu
#define BT_ENC_IRQ_TIMER_SHIFT       0u
#define BT_ENC_IRQ_TIMER_MASK        0xFFFFFFFFu

/* descriptor and job header sizes in memory */
#define BT_ENC_DESC_BYTES            64u
#define BT_ENC_HEADER_BYTES          32u

#endif
