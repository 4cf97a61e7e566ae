import csv
import os
from functools import lru_cache
from importlib.resources import files

import numpy as np

LIFTING_SETS = (
    (2, 4, 8, 16, 32, 64, 128, 256),
    (3, 6, 12, 24, 48, 96, 192, 384),
    (5, 10, 20, 40, 80, 160, 320),
    (7, 14, 28, 56, 112, 224),
    (9, 18, 36, 72, 144, 288),
    (11, 22, 44, 88, 176, 352),
    (13, 26, 52, 104, 208),
    (15, 30, 60, 120, 240),
)

LIFTING_SIZES = tuple(sorted(z for row in LIFTING_SETS for z in row))

ROWS = {False: 46, True: 42}
COLS = {False: 68, True: 52}
INFO_COLS = {False: 22, True: 10}
CIRCULANTS = {False: 316, True: 197}

REPO_ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
LAYER_ORDER_PATH = os.path.join(REPO_ROOT, "gen", "layer_order.csv")


def set_index(zc):
    for ils, row in enumerate(LIFTING_SETS):
        if zc in row:
            return ils
    raise ValueError(f"{zc} is not a lifting size")


@lru_cache(maxsize=None)
def base_graph(bg2):
    """Shift table P[set][row][col], -1 where the base graph has no circulant."""
    bg2 = bool(bg2)
    name = "bg2.csv" if bg2 else "bg1.csv"
    text = files("py3gpp.codes").joinpath(name).read_text()
    table = np.full((8, ROWS[bg2], COLS[bg2]), -1, dtype=np.int32)
    row = None
    for number, line in enumerate(text.splitlines()):
        if number < 2 or not line.strip():
            continue
        fields = line.split(";")
        if fields[0].strip():
            row = int(fields[0])
        col = int(fields[1])
        table[:, row, col] = [int(v) for v in fields[2:10]]
    count = int(np.count_nonzero(table[0] >= 0))
    if count != CIRCULANTS[bg2] or np.any((table >= 0) != (table[0] >= 0)):
        raise RuntimeError(f"base graph {2 if bg2 else 1} table is inconsistent")
    table.setflags(write=False)
    return table


def _file_key(path):
    stat = os.stat(path)
    return (path, stat.st_mtime_ns, stat.st_size)


@lru_cache(maxsize=8)
def _read_layer_order(key):
    path = key[0]
    orders = {False: {}, True: {}}
    with open(path, newline="") as handle:
        reader = csv.reader(handle)
        header = next(reader, None)
        if header is None or [h.strip() for h in header] != ["bg", "step", "layer"]:
            raise ValueError(f"{path}: header must be bg,step,layer")
        for number, fields in enumerate(reader, start=2):
            if not fields or all(not f.strip() for f in fields):
                continue
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: expected three fields")
            try:
                bg, step, layer = (int(f) for f in fields)
            except ValueError as error:
                raise ValueError(f"{path}:{number}: {error}") from None
            if bg not in (1, 2):
                raise ValueError(f"{path}:{number}: base graph {bg}")
            table = orders[bg == 2]
            if step in table:
                raise ValueError(f"{path}:{number}: step {step} repeated")
            table[step] = layer
    result = {}
    for bg2, table in orders.items():
        rows = ROWS[bg2]
        if sorted(table) != list(range(rows)) or sorted(table.values()) != list(range(rows)):
            raise ValueError(f"{path}: base graph {2 if bg2 else 1} order is not a permutation of {rows} layers")
        result[bg2] = tuple(table[s] for s in range(rows))
    return result


def layer_order(bg2, path=None):
    """Layer processing order, read from the layer order table every time it changes."""
    return _read_layer_order(_file_key(path or LAYER_ORDER_PATH))[bool(bg2)]
