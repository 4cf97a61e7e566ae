import numpy as np
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph, nrLDPCEncode

from btmodel.tables import COLS, INFO_COLS, LIFTING_SETS, ROWS, base_graph

WORD = 256


def code_cols(bg2):
    return COLS[bg2] - 2


def _py3gpp_kb(k, bg2):
    if bg2:
        return 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    return 22


def _py3gpp_set(k, bg2):
    """Set index that nrLDPCEncode derives from K alone, with the Kb of K."""
    kb = _py3gpp_kb(k, bg2)
    best, index = None, None
    for ils, sizes in enumerate(LIFTING_SETS):
        for z in sizes:
            if kb * z >= k and (best is None or kb * z < best):
                best, index = kb * z, ils
    return index


def encode(info, bg2, zc, ils):
    """Codeword c_0 .. of one block from every info column of the base graph.

    nrLDPCEncode takes Kb and the set from K as if K held no more than Kb Zc bits, which
    is wrong for base graph 2 with K <= 640 (it splits the graph at Kb and may pick another
    set), so those blocks go through its row-by-row encoder with the set given.
    """
    info = np.asarray(info, dtype=np.int8)
    k = INFO_COLS[bg2] * zc
    assert info.size == k
    if _py3gpp_kb(k, bg2) == INFO_COLS[bg2] and _py3gpp_set(k, bg2) == ils:
        d = nrLDPCEncode(info.reshape(k, 1).astype(int), 2 if bg2 else 1)[:, 0]
        return np.concatenate([info[: 2 * zc], d]).astype(np.int8)
    graph = _load_basegraph(ils, 2 if bg2 else 1)
    return _encode_thangaraj(graph, zc, info.astype(int)).astype(np.int8)


def syndrome_zero(codeword, bg2, zc, ils):
    """Every check of the lifted base graph, straight from the shift table."""
    table = base_graph(bg2)[ils]
    columns = np.asarray(codeword, dtype=np.int8).reshape(COLS[bg2], zc)
    for row in range(ROWS[bg2]):
        check = np.zeros(zc, dtype=np.int8)
        for column in range(COLS[bg2]):
            if table[row, column] >= 0:
                check ^= np.roll(columns[column], -int(table[row, column] % zc))
        if check.any():
            return False
    return True


def circular_buffer_words(codeword, bg2, zc):
    """Words of d_k = c_(k + 2 Zc), bit b of word w holding d_(256 w + b)."""
    d = np.asarray(codeword[2 * zc:], dtype=np.uint8)
    assert d.size == code_cols(bg2) * zc
    words = -(-d.size // WORD)
    padded = np.zeros(words * WORD, dtype=np.uint8)
    padded[: d.size] = d
    result = []
    for word in range(words):
        bits = padded[word * WORD:(word + 1) * WORD]
        result.append(int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little"))
    return result


def info_column_values(info, bg2, zc):
    """The info buffer words, column j holding c_(j Zc) .. in bits 0 to Zc - 1."""
    info = np.asarray(info, dtype=np.uint8).reshape(INFO_COLS[bg2], zc)
    return [int.from_bytes(np.packbits(column, bitorder="little").tobytes(), "little")
            for column in info]
