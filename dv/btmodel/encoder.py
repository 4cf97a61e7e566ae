from dataclasses import dataclass, field

import numpy as np

from .crc import crc_attach
from .segment import segment
from .tables import INFO_COLS, ROWS, base_graph

ADDR_MASK = (1 << 40) - 1
G_LIMIT = 1 << 26
HEADER_BYTES = 32
CORE_ROWS = 4

# name, byte offset, lsb, width
ENC_DESC_LAYOUT = (
    ("tag", 0x00, 0, 16),
    ("bg2", 0x00, 24, 1),
    ("tbs", 0x04, 0, 24),
    ("g", 0x08, 0, 32),
    ("qm", 0x0C, 0, 4),
    ("layers", 0x0C, 4, 3),
    ("rv", 0x0C, 8, 2),
    ("tbs_lbrm", 0x10, 0, 32),
    ("in_addr", 0x18, 0, 64),
    ("out_addr", 0x20, 0, 64),
    ("status_addr", 0x28, 0, 64),
)

ENC_HEADER_LAYOUT = (
    ("tag", 0x00, 0, 16),
    ("done", 0x00, 16, 1),
    ("desc_err", 0x00, 19, 1),
    ("aborted", 0x00, 20, 1),
    ("bus_err", 0x00, 21, 1),
    ("c", 0x04, 0, 8),
    ("ring_index", 0x08, 0, 16),
    ("ring", 0x08, 16, 2),
)


@dataclass
class EncDescriptor:
    tag: int = 0
    bg2: int = 0
    tbs: int = 0
    g: int = 0
    qm: int = 2
    layers: int = 1
    rv: int = 0
    tbs_lbrm: int = 0
    in_addr: int = 0
    out_addr: int = 0
    status_addr: int = 0
    extra: dict = field(default_factory=dict)

    def pack(self):
        values = {name: getattr(self, name) for name, *_ in ENC_DESC_LAYOUT}
        raw = bytearray(_pack(ENC_DESC_LAYOUT, values, 64))
        # raw words placed over the fields, for reserved bits and out-of-range values
        for offset, (value, width) in self.extra.items():
            raw[offset : offset + width] = (int(value) & ((1 << 8 * width) - 1)).to_bytes(width, "little")
        return bytes(raw)


def _pack(layout, values, size):
    raw = bytearray(size)
    for name, offset, lsb, width in layout:
        value = int(values.get(name, 0)) & ((1 << width) - 1)
        span = (lsb + width + 7) // 8
        word = int.from_bytes(raw[offset : offset + span], "little") | value << lsb
        raw[offset : offset + span] = word.to_bytes(span, "little")
    return bytes(raw)


def _unpack(layout, raw):
    values = {}
    for name, offset, lsb, width in layout:
        span = (lsb + width + 7) // 8
        values[name] = int.from_bytes(raw[offset : offset + span], "little") >> lsb & ((1 << width) - 1)
    return values


def unpack_enc_descriptor(raw):
    return _unpack(ENC_DESC_LAYOUT, bytes(raw))


def pack_enc_header(fields):
    return _pack(ENC_HEADER_LAYOUT, fields, HEADER_BYTES)


def unpack_enc_header(raw):
    return _unpack(ENC_HEADER_LAYOUT, bytes(raw))


# job parameters and range rules

def enc_segment(fields):
    """Segmentation of a parsed descriptor, with the encoder's own range rules added."""
    seg = segment(fields["tbs"], fields["bg2"], fields["g"], fields["qm"], fields["layers"], fields["rv"],
                  fields["tbs_lbrm"])
    if fields["g"] >= G_LIMIT:
        seg.errors.append("G at or above 2^26")
    if (fields["out_addr"] & ADDR_MASK) % 32:
        seg.errors.append("output address not 32-byte aligned")
    if (fields["status_addr"] & ADDR_MASK) % 32:
        seg.errors.append("status address not 32-byte aligned")
    return seg


# crc attachment and segmentation

def code_blocks(a_bits, seg):
    """Blocks c_0 .. c_(K-1), shape (C, K), filler as 0, and the filler mask of one block."""
    if seg.errors:
        raise ValueError(f"no code blocks for a descriptor error: {seg.errors}")
    a_bits = np.asarray(a_bits, dtype=np.int8).ravel()
    if a_bits.size != seg.a:
        raise ValueError(f"transport block has {a_bits.size} bits, A is {seg.a}")
    b = crc_attach(a_bits, seg.crc)
    blocks = np.zeros((seg.c, seg.k), dtype=np.int8)
    if seg.c == 1:
        blocks[0, : seg.kp] = b
    else:
        width = seg.kp - 24
        for r in range(seg.c):
            blocks[r, : seg.kp] = crc_attach(b[r * width : (r + 1) * width], "24B")
    filler = np.zeros(seg.k, dtype=bool)
    filler[seg.kp :] = True
    return blocks, filler


# ldpc encoding through the double-diagonal core

def _rotate(columns, shift, zc):
    """Lane z of the result is lane (z + shift) mod Zc of the input, for every block."""
    return columns[..., (np.arange(zc) + shift % zc) % zc]


def ldpc_encode(blocks, seg):
    """Codewords c_0 .. c_(Nc*Zc-1), shape (C, Nc * Zc), from blocks of K bits."""
    zc = seg.zc
    table = base_graph(seg.bg2)[seg.ils]
    kb = INFO_COLS[seg.bg2]
    rows = ROWS[seg.bg2]
    count = blocks.shape[0]
    word = np.zeros((count, kb + rows, zc), dtype=np.int8)
    word[:, :kb] = blocks.reshape(count, kb, zc)

    # core rows from the info columns
    lam = np.zeros((CORE_ROWS, count, zc), dtype=np.int8)
    for i in range(CORE_ROWS):
        for j in np.flatnonzero(table[i, :kb] >= 0):
            lam[i] ^= _rotate(word[:, j], table[i, j], zc)

    # first core parity column, whose odd shift is left after summing the four rows
    shifts = [int(table[i, kb]) for i in range(CORE_ROWS) if table[i, kb] >= 0]
    odd = [s for s in shifts if shifts.count(s) % 2]
    if len(shifts) != 3 or len(odd) != 1:
        raise RuntimeError("core parity column does not have the double-diagonal form")
    word[:, kb] = _rotate(np.bitwise_xor.reduce(lam, axis=0), -odd[0], zc)

    # the other three down the diagonal
    for i in range(CORE_ROWS - 1):
        column = kb + 1 + i
        if table[i, column] != 0 or table[i + 1, column] != 0:
            raise RuntimeError("core diagonal does not have zero shifts")
        total = lam[i].copy()
        for j in range(kb, column):
            if table[i, j] >= 0:
                total ^= _rotate(word[:, j], table[i, j], zc)
        word[:, column] = total

    # extension rows, one identity column each
    for i in range(CORE_ROWS, rows):
        if table[i, kb + i] != 0:
            raise RuntimeError("extension column is not an identity")
        total = np.zeros((count, zc), dtype=np.int8)
        for j in np.flatnonzero(table[i, : kb + CORE_ROWS] >= 0):
            total ^= _rotate(word[:, j], table[i, j], zc)
        word[:, kb + i] = total
    return word.reshape(count, -1)


def syndrome(codewords, seg):
    """Check values of every row block, shape (C, rows, Zc); all zero for a codeword."""
    zc = seg.zc
    table = base_graph(seg.bg2)[seg.ils]
    count = codewords.shape[0]
    columns = codewords.reshape(count, -1, zc)
    checks = np.zeros((count, table.shape[0], zc), dtype=np.int8)
    for i in range(table.shape[0]):
        for j in np.flatnonzero(table[i] >= 0):
            checks[:, i] ^= _rotate(columns[:, j], table[i, j], zc)
    return checks


# rate matching

def selection_order(seg, length):
    """Circular-buffer positions of e_0 .. e_(length-1): from k0 modulo Ncb, filler skipped."""
    start = seg.kp - 2 * seg.zc
    stop = seg.k - 2 * seg.zc
    ring = (seg.k0 + np.arange(seg.ncb)) % seg.ncb
    ring = ring[(ring < start) | (ring >= stop)]
    return ring[np.arange(length) % ring.size]


def rate_match_block(codeword, seg, length):
    d = codeword[2 * seg.zc : 2 * seg.zc + seg.n]
    e = d[selection_order(seg, length)]
    rows = length // seg.qm
    return e.reshape(seg.qm, rows).T.ravel()


def encode_bits(a_bits, seg):
    """g_0 .. g_(G-1) of a valid job, and the bit where each block starts."""
    blocks, _ = code_blocks(a_bits, seg)
    codewords = ldpc_encode(blocks, seg)
    parts = [rate_match_block(codewords[r], seg, seg.e[r]) for r in range(seg.c)]
    starts = np.concatenate([[0], np.cumsum(seg.e)]).astype(np.int64)
    return np.concatenate(parts).astype(np.int8), starts


def pack_output(g_bits):
    """ceil(G / 8) bytes, most significant bit first, zeros past g_(G-1)."""
    return np.packbits(np.asarray(g_bits, dtype=np.uint8)).tobytes()


def unpack_tb(data, a):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))[:a].astype(np.int8)


# job prediction

@dataclass
class EncPrediction:
    fields: dict
    seg: object
    desc_error: bool
    header: dict
    header_bytes: bytes
    output: bytes
    block_start: list
    g_bits: np.ndarray = None
    exact_bytes: int = 0
    loose_byte: int = None

    @property
    def header_address(self):
        # a misaligned status_addr is a descriptor error whose header still goes to its 32-byte beat
        return self.fields["status_addr"] & ADDR_MASK & ~(HEADER_BYTES - 1)

    @property
    def errors(self):
        return self.seg.errors


def predict_job(desc, tb_bytes, ring=0, ring_index=0, dropped_from=None, bus_err=False):
    """Output and header of one job.

    desc is the 64-byte descriptor or its fields, tb_bytes the transport block's A / 8 bytes as
    the encoder receives them. dropped_from is the first block an abort dropped, None when
    every block was encoded, 0 when the job never reached segmentation.
    """
    fields = unpack_enc_descriptor(desc) if isinstance(desc, (bytes, bytearray)) else dict(desc)
    seg = enc_segment(fields)
    header = {"tag": fields["tag"], "done": 1, "ring": ring, "ring_index": ring_index}
    if seg.errors:
        header.update(desc_err=1, c=0)
        return EncPrediction(fields, seg, True, header, pack_enc_header(header), b"", [], exact_bytes=0)

    a_bits = unpack_tb(tb_bytes, seg.a)
    g_bits, starts = encode_bits(a_bits, seg)
    output = pack_output(g_bits)
    header.update(c=seg.c, aborted=int(dropped_from is not None), bus_err=int(bool(bus_err)))

    # bytes before the one holding the first dropped bit are exact, that byte is free
    exact, loose = len(output), None
    if dropped_from is not None and dropped_from < seg.c:
        loose = int(starts[dropped_from]) // 8
        exact = loose
    return EncPrediction(fields, seg, False, header, pack_enc_header(header), output, list(starts), g_bits,
                         exact_bytes=exact, loose_byte=loose)
