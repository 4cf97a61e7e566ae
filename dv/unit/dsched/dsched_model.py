"""Records of the scheduler's ports and the iteration control of a block decoded alone."""

from dataclasses import dataclass, field

SLOTS = 8
ZC_W = 9
JOB_W = 6
ROB_W = 4
ILS_W = 3
KB_W = 5
K_W = 14
ITER_W = 5
NORM_W = 5
ALPHA_W = NORM_W
NORM_ENTRIES = 16
PACK_LOG_W = 2
COL_W = 7
ROW_W = 6
POS_W = 5
CIRC_W = 9
POOL_W = 6
CTX_W = 3
ITER_CYCLES = {False: 348, True: 232}
ITER_TARGET = {False: 379, True: 236}

SLOT_CFG = [("job", JOB_W), ("rob", ROB_W), ("zc", ZC_W), ("ils", ILS_W), ("kb", KB_W), ("kp", K_W),
            ("crc_kind", 2), ("iter_limit", ITER_W), ("et_en", 1), ("adapt_en", 1), ("aborted", 1),
            ("norm", NORM_W * NORM_ENTRIES)]
SLOT_SHIFTS = SLOTS * ZC_W
READ_OP = [("column", COL_W), ("down", SLOT_SHIFTS), ("up", SLOT_SHIFTS), ("circulant", CIRC_W),
           ("layer", ROW_W), ("position", POS_W), ("first", 1), ("last", 1), ("update", SLOTS),
           ("fresh", 1), ("hard", SLOTS), ("bank", SLOTS), ("slot", POOL_W), ("context_slot", CTX_W),
           ("pass_last", 1)]
WRITE_OP = [("column", COL_W), ("down", SLOT_SHIFTS), ("up", SLOT_SHIFTS), ("update", SLOTS),
            ("circulant", CIRC_W), ("slot", POOL_W), ("context_slot", CTX_W), ("position", POS_W),
            ("pass_last", 1)]
DEC_END = [("buffer", 1), ("lane_slot", 3), ("pack_last", 1), ("bank", 1), ("iterations", ITER_W),
           ("pass", 1), ("crc_ok", 1), ("syndrome_ok", 1), ("check_pass", 1), ("aborted", 1)]


def width(layout):
    return sum(w for _, w in layout)


def pack_fields(layout, values):
    raw = 0
    for name, w in layout:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << w), f"{name} = {value} does not fit {w} bits"
        raw = (raw << w) | value
    return raw


def unpack_fields(layout, raw):
    values = {}
    shift = width(layout)
    for name, w in layout:
        shift -= w
        values[name] = (raw >> shift) & ((1 << w) - 1)
    return values


def split(value, count, w):
    """Element i of a packed array [count-1:0] of w-bit elements."""
    return [(value >> (i * w)) & ((1 << w) - 1) for i in range(count)]


def join(elements, w):
    raw = 0
    for i, element in enumerate(elements):
        raw |= int(element) << (i * w)
    return raw


@dataclass
class SlotJob:
    """A block in a lane slot and the datapath results that the bench plays for it."""
    job: int
    zc: int
    ils: int
    kb: int
    iter_limit: int
    et_en: bool
    adapt_en: bool
    norm: list
    unsat: list            # unsatisfied checks of each update iteration
    changed: list          # a hard decision changed in the iteration
    crc: list              # crc of the bank written by pass i (i = iter_limit is the check pass)
    check_unsat: int = 0   # unsatisfied checks of the check pass
    aborted: bool = False
    rob: int = 0

    def cfg(self):
        return {"job": self.job, "rob": self.rob, "zc": self.zc, "ils": self.ils, "kb": self.kb,
                "kp": 0, "crc_kind": 0, "iter_limit": self.iter_limit, "et_en": int(self.et_en),
                "adapt_en": int(self.adapt_en), "aborted": int(self.aborted),
                "norm": join(self.norm, NORM_W)}


def pack_word(bg2, slots_log, buffer, slots):
    """pack_t of a dictionary lane slot -> SlotJob."""
    used = 0
    cfg = 0
    for g in range(SLOTS):
        raw = 0
        if g in slots:
            used |= 1 << g
            raw = pack_fields(SLOT_CFG, slots[g].cfg())
        cfg |= raw << (g * width(SLOT_CFG))
    head = pack_fields([("buffer", 1), ("bg2", 1), ("slots_log", PACK_LOG_W), ("used", SLOTS)],
                       {"buffer": buffer, "bg2": int(bg2), "slots_log": slots_log, "used": used})
    return (head << (SLOTS * width(SLOT_CFG))) | cfg


@dataclass
class Expected:
    iterations: int
    passed: bool
    crc_ok: bool
    syndrome_ok: bool
    check_pass: bool
    bank: int
    alpha: list = field(default_factory=list)


def alphas(job):
    """Normalization factor of every update iteration (decoder arithmetic, normalization factor)."""
    factors = []
    for i in range(job.iter_limit):
        if not job.adapt_en:
            factors.append(job.norm[min(i, NORM_ENTRIES - 1)])
        elif i <= 1:
            factors.append(job.norm[0])
        else:
            previous = factors[-1]
            lower = job.unsat[i - 1] >= job.unsat[i - 2]
            factors.append(max(1, previous - 1) if lower else previous)
    return factors


def decode_alone(job):
    """Stop decision of a block decoded alone (decoder arithmetic, termination)."""
    limit = job.iter_limit
    factors = alphas(job)
    for i in range(limit):
        clean = job.unsat[i] == 0 and not job.changed[i]
        last = i == limit - 1
        if clean and (job.et_en or last):
            ok = job.crc[i]
            if (ok and job.et_en) or last:
                return Expected(i + 1, ok, ok, True, False, i % 2, factors)
        elif last:
            ok = job.crc[limit]
            syndrome = job.check_unsat == 0
            return Expected(limit, ok and syndrome, ok, syndrome, True, limit % 2, factors)
    raise AssertionError("no stop decision")
