from dataclasses import dataclass, field

from . import softbuf
from .tables import INFO_COLS, LIFTING_SIZES, set_index

MAX_CB = 152
QM_VALUES = (1, 2, 4, 6, 8)
RV_START = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}
RV_DENOM = {False: 66, True: 50}


@dataclass
class Segmentation:
    a: int
    bg2: bool
    g: int
    qm: int
    nl: int
    rv: int
    tbs_lbrm: int
    crc: str = "16"
    l: int = 16
    b: int = 0
    c: int = 1
    kp: int = 0
    kb: int = 0
    zc: int = 0
    ils: int = 0
    k: int = 0
    f: int = 0
    n: int = 0
    ncb: int = 0
    k0: int = 0
    e: list = field(default_factory=list)
    harq_fmt: int = 0
    harq_scale: int = 0
    harq_bytes: int = 0
    errors: list = field(default_factory=list)

    @property
    def desc_error(self):
        return bool(self.errors)

    @property
    def nc(self):
        return 52 if self.bg2 else 68

    @property
    def cb_crc(self):
        """CRC that the decoder checks over each block's K' bits."""
        return "24B" if self.c > 1 else self.crc

    @property
    def filler_start(self):
        return self.kp - 2 * self.zc

    @property
    def filler_end(self):
        return self.k - 2 * self.zc

    @property
    def harq_beats(self):
        """Storage beats of one block's soft buffer, which its HARQ read and write-back move."""
        return self.harq_bytes // softbuf.BEAT_BYTES

    @property
    def harq_groups(self):
        """64-position groups of one block's combine stream and write-back read-out."""
        return softbuf.position_groups(self.ncb)

    @property
    def info_bits(self):
        """Transport-block bits carried per block (block CRC removed)."""
        return self.kp - 24 if self.c > 1 else self.kp


def segment(a, bg2, g, qm, nl, rv, tbs_lbrm, iter_limit=None, harq_fmt=0, harq_scale=0):
    """Job parameters of a descriptor; harq_fmt and harq_scale set the soft buffer's size S (harq_bytes).

    seg.harq_scale is the scale the job uses and records, 0 in format 0.
    """
    bg2 = bool(bg2)
    seg = Segmentation(a=int(a), bg2=bg2, g=int(g), qm=int(qm), nl=int(nl), rv=int(rv), tbs_lbrm=int(tbs_lbrm))
    errors = seg.errors
    errors += softbuf.format_errors(harq_fmt, harq_scale)
    seg.harq_fmt = int(harq_fmt)
    seg.harq_scale = softbuf.effective_scale(harq_fmt, harq_scale)

    if a < 24:
        errors.append("A below 24")
    if a % 8:
        errors.append("A not a multiple of 8")
    if qm not in QM_VALUES:
        errors.append("Qm not 1, 2, 4, 6 or 8")
    if not 1 <= nl <= 4:
        errors.append("layers outside 1 to 4")
    if not 0 <= rv <= 3:
        errors.append("rv outside 0 to 3")
    if iter_limit is not None and not 1 <= iter_limit <= 31:
        errors.append("iteration limit outside 1 to 31")

    # transport-block crc and block count
    if a > 3824:
        seg.crc, seg.l = "24A", 24
    else:
        seg.crc, seg.l = "16", 16
    seg.b = seg.a + seg.l
    kcb = 3840 if bg2 else 8448
    if seg.b <= kcb:
        seg.c = 1
        seg.kp = seg.b
    else:
        seg.c = -(-seg.b // (kcb - 24))
        if seg.b % seg.c:
            errors.append("B not a multiple of C")
        seg.kp = -(-seg.b // seg.c) + 24
    if seg.c > MAX_CB:
        errors.append("C above the specification's maximum")

    # lifting size
    if bg2:
        seg.kb = 10 if seg.b > 640 else 9 if seg.b > 560 else 8 if seg.b > 192 else 6
    else:
        seg.kb = 22
    seg.zc = next((z for z in LIFTING_SIZES if seg.kb * z >= seg.kp), 0)
    if seg.zc == 0:
        errors.append("no lifting size fits K'")
        return seg
    seg.ils = set_index(seg.zc)
    seg.k = INFO_COLS[bg2] * seg.zc
    seg.f = seg.k - seg.kp
    seg.n = (50 if bg2 else 66) * seg.zc

    # circular buffer
    if seg.tbs_lbrm == 0:
        seg.ncb = seg.n
    else:
        seg.ncb = min(seg.n, (3 * seg.tbs_lbrm) // (2 * seg.c))
    if seg.ncb < seg.k - 2 * seg.zc:
        errors.append("Ncb below K - 2 Zc")
    if 0 <= seg.rv <= 3:
        start = RV_START[bg2][seg.rv]
        seg.k0 = (start * seg.ncb) // (RV_DENOM[bg2] * seg.zc) * seg.zc
    if seg.harq_fmt in softbuf.FORMATS:
        seg.harq_bytes = softbuf.buffer_bytes(seg.ncb, seg.harq_fmt)

    # rate-matched lengths
    step = seg.nl * seg.qm
    if step <= 0 or seg.qm not in QM_VALUES or not 1 <= nl <= 4:
        return seg
    if seg.g % step:
        errors.append("G not a multiple of NL * Qm")
    gp = seg.g // step
    if gp < seg.c:
        errors.append("G' below C")
    low, high = step * (gp // seg.c), step * (-(-gp // seg.c))
    split = seg.c - gp % seg.c - 1
    seg.e = [low if r <= split else high for r in range(seg.c)]
    if any(e > 16 * (seg.ncb - seg.f) for e in seg.e):
        errors.append("E above 16 times the circular buffer")
    return seg
