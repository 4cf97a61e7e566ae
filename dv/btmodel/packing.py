LANES = 384
PACK_SLOTS = 8


def pack_slots(zc, enable=True, max_slots=PACK_SLOTS):
    """Slots S of a pack opened by a block of lifting size zc under PACK_CTRL."""
    if not enable:
        return 1
    slots = PACK_SLOTS
    while slots > 1 and zc > LANES // slots:
        slots //= 2
    return min(slots, max_slots)


def joins(slots, bg2, zc, first_bg2):
    """A block joins an open pack of S slots when it has the pack's base graph and fits a slot."""
    return bg2 == first_bg2 and zc <= LANES // slots


def pack_counters(packs):
    """BLOCKS, PACKS and ITERATIONS summed over the cores for finished packs.

    Each pack is given as the iterations used by its blocks. A pack runs until its last slot
    stops, so its update iterations are those of its longest block.
    """
    packs = [list(pack) for pack in packs]
    return {"blocks": sum(len(pack) for pack in packs), "packs": len(packs),
            "iterations": sum(max(pack) for pack in packs)}
