#ifndef BT_REGS_H
#define BT_REGS_H

/* Batam-LDPC register map: offsets from the block's APB base, fields as shift and mask. */

#define BT_NUM_RINGS 4u
#define BT_NUM_CORES 4u

/* global registers */
#define BT_ID                    0x000u
#define BT_VERSION               0x004u
#define BT_CTRL                  0x008u
#define BT_STATUS                0x00Cu
#define BT_AGE_LIMIT             0x010u
#define BT_IRQ_STATUS            0x014u
#define BT_IRQ_ENABLE            0x018u
#define BT_HARQ_ERR              0x01Cu
#define BT_ABORT                 0x020u
#define BT_ABORT_STATUS          0x024u
#define BT_SLOT_SEL              0x028u
#define BT_SLOT_INFO             0x02Cu
#define BT_SLOT_RECORD           0x030u
#define BT_SLOT_CMD              0x034u
#define BT_CNT_CTRL              0x038u
#define BT_PACK_CTRL             0x03Cu

#define BT_ID_VALUE              0x42544C44u
#define BT_VERSION_VALUE         0x00010001u
#define BT_VERSION_MAJOR_SHIFT   16u
#define BT_VERSION_MAJOR_MASK    0xFFFF0000u
#define BT_VERSION_MINOR_SHIFT   0u
#define BT_VERSION_MINOR_MASK    0x0000FFFFu

#define BT_CTRL_ENABLE_SHIFT     0u
#define BT_CTRL_ENABLE_MASK      0x00000001u

#define BT_STATUS_IDLE_SHIFT     0u
#define BT_STATUS_IDLE_MASK      0x00000001u
#define BT_STATUS_HALTED_SHIFT   4u
#define BT_STATUS_HALTED_MASK    0x000000F0u

#define BT_AGE_LIMIT_RESET       4096u

/* IRQ_STATUS and IRQ_ENABLE */
#define BT_IRQ_DONE_SHIFT        0u
#define BT_IRQ_DONE_MASK         0x0000000Fu
#define BT_IRQ_ERROR_SHIFT       4u
#define BT_IRQ_ERROR_MASK        0x000000F0u
#define BT_IRQ_HARQ_SHIFT        8u
#define BT_IRQ_HARQ_MASK         0x00000100u
#define BT_IRQ_DONE(ring)        (1u << (BT_IRQ_DONE_SHIFT + (ring)))
#define BT_IRQ_ERROR(ring)       (1u << (BT_IRQ_ERROR_SHIFT + (ring)))

#define BT_HARQ_ERR_SEEN_SHIFT   0u
#define BT_HARQ_ERR_SEEN_MASK    0x00000001u
#define BT_HARQ_ERR_SLOT_SHIFT   8u
#define BT_HARQ_ERR_SLOT_MASK    0x0000FF00u

#define BT_ABORT_INDEX_SHIFT     0u
#define BT_ABORT_INDEX_MASK      0x0000FFFFu
#define BT_ABORT_RING_SHIFT      16u
#define BT_ABORT_RING_MASK       0x00030000u
#define BT_ABORT_START_SHIFT     31u
#define BT_ABORT_START_MASK      0x80000000u

#define BT_ABORT_STATUS_BUSY_SHIFT  0u
#define BT_ABORT_STATUS_BUSY_MASK   0x00000001u
#define BT_ABORT_STATUS_FOUND_SHIFT 1u
#define BT_ABORT_STATUS_FOUND_MASK  0x00000002u
#define BT_ABORT_STATUS_DONE_SHIFT  2u
#define BT_ABORT_STATUS_DONE_MASK   0x00000004u

#define BT_SLOT_SEL_SHIFT        0u
#define BT_SLOT_SEL_MASK         0x000000FFu

#define BT_SLOT_INFO_STATE_SHIFT 0u
#define BT_SLOT_INFO_STATE_MASK  0x00000003u
#define BT_SLOT_INFO_GEN_SHIFT   8u
#define BT_SLOT_INFO_GEN_MASK    0x00007F00u
#define BT_SLOT_INFO_VALID_SHIFT 16u
#define BT_SLOT_INFO_VALID_MASK  0x00010000u

#define BT_SLOT_STATE_EMPTY      0u
#define BT_SLOT_STATE_HELD       1u
#define BT_SLOT_STATE_DONE       2u
#define BT_SLOT_STATE_INVALID    3u

#define BT_SLOT_RECORD_C_SHIFT   0u
#define BT_SLOT_RECORD_C_MASK    0x000000FFu
#define BT_SLOT_RECORD_FMT_SHIFT   8u
#define BT_SLOT_RECORD_FMT_MASK    0x00000300u
#define BT_SLOT_RECORD_SCALE_SHIFT 12u
#define BT_SLOT_RECORD_SCALE_MASK  0x00007000u
#define BT_SLOT_RECORD_NCB_SHIFT 16u
#define BT_SLOT_RECORD_NCB_MASK  0x7FFF0000u

#define BT_SLOT_CMD_CLEAR_SHIFT  0u
#define BT_SLOT_CMD_CLEAR_MASK   0x00000001u

#define BT_CNT_CTRL_CLEAR_SHIFT  0u
#define BT_CNT_CTRL_CLEAR_MASK   0x00000001u

#define BT_PACK_CTRL_ENABLE_SHIFT  0u
#define BT_PACK_CTRL_ENABLE_MASK   0x00000001u
#define BT_PACK_CTRL_MAX_LOG_SHIFT 4u
#define BT_PACK_CTRL_MAX_LOG_MASK  0x00000030u
#define BT_PACK_CTRL_RESET         0x00000031u

/* per-core counters */
#define BT_CORE_BASE(core)       (0x080u + 0x10u * (core))
#define BT_BUSY_CYCLES(core)     (BT_CORE_BASE(core) + 0x0u)
#define BT_ITERATIONS(core)      (BT_CORE_BASE(core) + 0x4u)
#define BT_BLOCKS(core)          (BT_CORE_BASE(core) + 0x8u)
#define BT_PACKS(core)           (BT_CORE_BASE(core) + 0xCu)

/* per-ring registers */
#define BT_RING_BASE(ring)       (0x100u + 0x40u * (ring))
#define BT_RING_BASE_LO(ring)    (BT_RING_BASE(ring) + 0x00u)
#define BT_RING_BASE_HI(ring)    (BT_RING_BASE(ring) + 0x04u)
#define BT_RING_SIZE(ring)       (BT_RING_BASE(ring) + 0x08u)
#define BT_RING_TAIL(ring)       (BT_RING_BASE(ring) + 0x0Cu)
#define BT_RING_HEAD(ring)       (BT_RING_BASE(ring) + 0x10u)
#define BT_RING_WB_LO(ring)      (BT_RING_BASE(ring) + 0x14u)
#define BT_RING_WB_HI(ring)      (BT_RING_BASE(ring) + 0x18u)
#define BT_RING_CTRL(ring)       (BT_RING_BASE(ring) + 0x1Cu)
#define BT_RING_STATUS(ring)     (BT_RING_BASE(ring) + 0x20u)
#define BT_IRQ_COUNT(ring)       (BT_RING_BASE(ring) + 0x24u)
#define BT_IRQ_TIMER(ring)       (BT_RING_BASE(ring) + 0x28u)

#define BT_RING_BASE_LO_SHIFT    6u
#define BT_RING_BASE_LO_MASK     0xFFFFFFC0u
#define BT_RING_BASE_HI_SHIFT    0u
#define BT_RING_BASE_HI_MASK     0x000000FFu
#define BT_RING_SIZE_SHIFT       0u
#define BT_RING_SIZE_MASK        0x0000FFFFu
#define BT_RING_TAIL_SHIFT       0u
#define BT_RING_TAIL_MASK        0x0000FFFFu
#define BT_RING_HEAD_SHIFT       0u
#define BT_RING_HEAD_MASK        0x0000FFFFu
#define BT_RING_WB_LO_SHIFT      2u
#define BT_RING_WB_LO_MASK       0xFFFFFFFCu
#define BT_RING_WB_HI_SHIFT      0u
#define BT_RING_WB_HI_MASK       0x000000FFu

#define BT_RING_CTRL_ENABLE_SHIFT 0u
#define BT_RING_CTRL_ENABLE_MASK  0x00000001u
#define BT_RING_CTRL_WB_SHIFT     1u
#define BT_RING_CTRL_WB_MASK      0x00000002u

#define BT_RING_STATUS_HALTED_SHIFT      0u
#define BT_RING_STATUS_HALTED_MASK       0x00000001u
#define BT_RING_STATUS_TAIL_ERR_SHIFT    1u
#define BT_RING_STATUS_TAIL_ERR_MASK     0x00000002u
#define BT_RING_STATUS_DESC_RD_ERR_SHIFT 2u
#define BT_RING_STATUS_DESC_RD_ERR_MASK  0x00000004u
#define BT_RING_STATUS_WR_ERR_SHIFT      3u
#define BT_RING_STATUS_WR_ERR_MASK       0x00000008u

#define BT_IRQ_COUNT_SHIFT       0u
#define BT_IRQ_COUNT_MASK        0x000000FFu
#define BT_IRQ_TIMER_SHIFT       0u
#define BT_IRQ_TIMER_MASK        0xFFFFFFFFu

/* descriptor and status record sizes in memory */
#define BT_DESC_BYTES            64u

/* soft-buffer formats of the descriptor and the slot record, and the largest scale */
#define BT_HARQ_FMT_8            0u
#define BT_HARQ_FMT_6            1u
#define BT_HARQ_FMT_4            2u
#define BT_HARQ_SCALE_MAX        4u
#define BT_HEADER_BYTES          32u
#define BT_BLOCK_WORD(r)         (BT_HEADER_BYTES + 4u * (r))

#endif
