ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
AGE_LIMIT = 0x010
IRQ_STATUS = 0x014
IRQ_ENABLE = 0x018
HARQ_ERR = 0x01C
ABORT = 0x020
ABORT_STATUS = 0x024
SLOT_SEL = 0x028
SLOT_INFO = 0x02C
SLOT_RECORD = 0x030
SLOT_CMD = 0x034
CNT_CTRL = 0x038
PACK_CTRL = 0x03C

ID_VALUE = 0x42544C44
VERSION_VALUE = 0x00010001
AGE_LIMIT_RESET = 4096

PACK_ENABLE = 1 << 0
PACK_MAX_LOG_SHIFT = 4
PACK_MAX_LOG_MASK = 0x3 << PACK_MAX_LOG_SHIFT
PACK_CTRL_RESET = PACK_ENABLE | 3 << PACK_MAX_LOG_SHIFT


def pack_ctrl(enable=True, max_slots=8):
    """PACK_CTRL value for packing on or off and a largest pack of 1, 2, 4 or 8 blocks."""
    log = {1: 0, 2: 1, 4: 2, 8: 3}[max_slots]
    return (PACK_ENABLE if enable else 0) | log << PACK_MAX_LOG_SHIFT


def core_counter(core, field):
    return 0x080 + 0x10 * core + {"busy": 0x0, "iterations": 0x4, "blocks": 0x8, "packs": 0xC}[field]


RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_SIZE = 0x08
RING_TAIL = 0x0C
RING_HEAD = 0x10
RING_WB_LO = 0x14
RING_WB_HI = 0x18
RING_CTRL = 0x1C
RING_STATUS = 0x20
IRQ_COUNT = 0x24
IRQ_TIMER = 0x28


def ring(index, offset):
    return 0x100 + 0x40 * index + offset


SLOT_EMPTY, SLOT_HELD, SLOT_DONE, SLOT_INVALID = 0, 1, 2, 3
