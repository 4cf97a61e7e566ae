"""Expected jobs, tasks and scheduling decisions of bt_jobq, from btmodel and py3gpp."""

from collections import deque
from math import ceil, floor

from py3gpp.nrDLSCHInfo import getCBSInfo

from btmodel.segment import segment

ADDR_MASK = (1 << 40) - 1
RV_START = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}
DERIVED = ("crc16", "c", "kp", "zc", "ils", "kb", "f", "ncb", "k0", "e_lo", "r_split", "harq_beats",
           "harq_groups", "harq_fmt", "harq_scale")

# soft-buffer formats: positions of a storage unit and its beats of 64 bytes
UNIT_POSITIONS = {0: 64, 1: 256, 2: 128}
UNIT_BEATS = {0: 1, 1: 3, 2: 1}
SCALE_MAX = 4


def alignment_error(desc):
    return bool((desc.out_addr & ADDR_MASK) % 32 or (desc.status_addr & ADDR_MASK) % 32
                or (desc.harq_addr & ADDR_MASK) % 64)


def format_error(desc):
    fmt = getattr(desc, "harq_fmt", 0)
    return fmt not in UNIT_POSITIONS or (fmt != 0 and getattr(desc, "harq_scale", 0) > SCALE_MAX)


def buffer_bytes(fmt, ncb):
    """S, the bytes of one block's soft buffer: whole storage units of the format."""
    return -(-ncb // UNIT_POSITIONS[fmt]) * UNIT_BEATS[fmt] * 64


def expected_job(desc, ring, index):
    """Job fields and task list the queue must emit for one descriptor."""
    seg = segment(desc.tbs, desc.bg2, desc.g, desc.qm, desc.layers, desc.rv, desc.tbs_lbrm,
                  desc.iter_limit)
    error = seg.desc_error or alignment_error(desc) or format_error(desc)
    norm = 0
    for entry, factor in enumerate(desc.norm):
        norm |= factor << (5 * entry)
    job = {
        "tag": desc.tag, "ring": ring, "ring_index": index, "desc_err": int(error),
        "bg2": desc.bg2, "a": desc.tbs, "qm": desc.qm,
        "soft_addr": desc.soft_addr & ADDR_MASK, "out_addr": desc.out_addr & ADDR_MASK,
        "status_addr": desc.status_addr & ADDR_MASK, "harq_addr": desc.harq_addr & ADDR_MASK,
        "slot": desc.harq_slot, "new_data": desc.new_data, "harq_en": desc.harq_en,
        "et_en": desc.et_en, "adapt_en": desc.adapt_en, "iter_limit": desc.iter_limit,
        "norm": norm,
    }
    if error:
        job.update({name: 0 for name in DERIVED})
        tasks = [(0, 1, 1, 0, job["soft_addr"], job["harq_addr"])]
        return job, tasks, seg
    larger = [r for r, e in enumerate(seg.e) if e > seg.e[0]]
    job.update({
        "crc16": int(seg.crc == "16"), "c": seg.c, "kp": seg.kp, "zc": seg.zc, "ils": seg.ils,
        "kb": seg.kb, "f": seg.f, "ncb": seg.ncb, "k0": seg.k0, "e_lo": seg.e[0],
        "r_split": larger[0] if larger else seg.c,
    })
    fmt = getattr(desc, "harq_fmt", 0)
    size = buffer_bytes(fmt, seg.ncb)
    job.update({"harq_beats": size // 64, "harq_groups": -(-seg.ncb // 64), "harq_fmt": fmt,
                "harq_scale": getattr(desc, "harq_scale", 0) if fmt else 0})
    tasks = []
    soft = job["soft_addr"]
    for r, e in enumerate(seg.e):
        tasks.append((r, int(r == 0), int(r == seg.c - 1), e, soft & ADDR_MASK,
                      (job["harq_addr"] + r * size) & ADDR_MASK))
        soft += e
    return job, tasks, seg


def py3gpp_check(desc, job, tasks):
    """Compare the fields py3gpp also computes; returns a list of disagreements."""
    if job["desc_err"]:
        return []
    bgn = 2 if desc.bg2 else 1
    b = desc.tbs + (24 if desc.tbs > 3824 else 16)
    info = getCBSInfo(b, bgn)
    problems = []
    zc = int(info["Zc"])
    expect = {"c": int(info["C"]), "zc": zc, "f": int(info["F"]),
              "kp": int(info["K"]) - int(info["F"])}
    for name, value in expect.items():
        if job[name] != value:
            problems.append(f"{name} {job[name]} against py3gpp {value}")
    c = int(info["C"])
    step = desc.layers * desc.qm
    for r, _, _, e, _, _ in tasks:
        if r <= c - (desc.g / step) % c - 1:
            want = step * floor(desc.g / (step * c))
        else:
            want = step * ceil(desc.g / (step * c))
        if e != want:
            problems.append(f"E_{r} {e} against py3gpp {want}")
    if desc.tbs_lbrm == 0:
        n = (50 if desc.bg2 else 66) * zc
        want = floor(RV_START[bool(desc.bg2)][desc.rv] * n / n) * zc
        if job["k0"] != want:
            problems.append(f"k0 {job['k0']} against py3gpp {want}")
    return problems


class SchedulerModel:
    """Queues per ring with entry cycles; decides which head goes next."""

    def __init__(self, rings=4):
        self.queues = [deque() for _ in range(rings)]

    def clear(self):
        for queue in self.queues:
            queue.clear()

    def enqueue(self, ring, job, cycle):
        self.queues[ring].append((cycle, job))

    def choose(self, now, limit):
        """Ring whose head goes first when the heads are looked at in cycle `now`."""
        present = [ring for ring, queue in enumerate(self.queues) if queue and queue[0][0] < now]
        if not present:
            return None
        top = max(present)
        aged = [ring for ring in present if ring < top
                and now + 1 - self.queues[ring][0][0] > limit]
        if aged:
            return min(aged, key=lambda ring: self.queues[ring][0][0])
        return top

    def pop(self, ring):
        return self.queues[ring].popleft()
