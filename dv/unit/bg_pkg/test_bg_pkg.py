"""bt_bg_pkg, as Verilator reads it, against py3gpp's base-graph tables."""

import re
import subprocess
from pathlib import Path

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

REPO = Path(__file__).resolve().parents[3]
PACKAGE = REPO / "rtl" / "pkg" / "bt_bg_pkg.sv"
BUILD = REPO / "build" / "foundation" / "bg_pkg"
HERE = Path(__file__).resolve().parent

SHAPES = {1: (46, 68), 2: (42, 52)}
CIRCULANTS = {1: 316, 2: 197}
SETS = 8

LINE = {
    "counts": re.compile(r"counts (\d+) (\d+) (\d+) (\d+) (\d+)"),
    "shape": re.compile(r"shape ([12]) (\d+) (\d+)"),
    "circulant": re.compile(r"circulant ([12]) (\d+) (\d+)((?: \d+){8})"),
    "row": re.compile(r"row ([12]) (\d+) (\d+) (\d+)"),
}


def dump_tables():
    BUILD.mkdir(parents=True, exist_ok=True)
    subprocess.run(
        [
            "verilator", "--binary", "--build-jobs", "1", "-Wall", "-Wno-UNUSEDPARAM",
            "--Mdir", str(BUILD), "--top-module", "tb_bg_dump", "-o", "tb_bg_dump",
            str(PACKAGE), str(HERE / "tb_bg_dump.sv"),
        ],
        check=True,
        capture_output=True,
        text=True,
    )
    run = subprocess.run([str(BUILD / "tb_bg_dump")], check=True, capture_output=True, text=True, timeout=60)
    return run.stdout.splitlines()


def parse(lines):
    tables = {"shape": {}, "circulant": {1: {}, 2: {}}, "row": {1: {}, 2: {}}}
    ended = False
    for line in lines:
        line = line.strip()
        if not line or line.startswith("- "):
            continue
        if line == "end":
            ended = True
            continue
        assert not ended, f"output after the end marker: {line!r}"
        kind = line.split()[0]
        match = LINE[kind].fullmatch(line) if kind in LINE else None
        assert match, f"unparsed dump line: {line!r}"
        values = [int(text) for text in " ".join(match.groups()).split()]
        if kind == "counts":
            tables["counts"] = values
        elif kind == "shape":
            tables["shape"][values[0]] = tuple(values[1:])
        elif kind == "circulant":
            bg, index, column, shifts = values[0], values[1], values[2], values[3:]
            assert index not in tables["circulant"][bg], f"BG{bg} circulant {index} dumped twice"
            tables["circulant"][bg][index] = (column, shifts)
        else:
            bg, row, start, degree = values
            tables["row"][bg][row] = (start, degree)
    assert ended, "dump has no end marker"
    return tables


def test_bg_pkg_matches_py3gpp():
    tables = parse(dump_tables())
    max_degree = {}
    for bg, (rows, columns) in SHAPES.items():
        assert tables["shape"][bg] == (rows, columns)
        circulants = tables["circulant"][bg]
        assert sorted(circulants) == list(range(CIRCULANTS[bg])), f"BG{bg} circulant indices"
        assert sorted(tables["row"][bg]) == list(range(rows)), f"BG{bg} row indices"

        # rebuild each set's matrix from the row starts, degrees and records
        matrices = np.full((SETS, rows, columns), -1)
        expected_start = 0
        for row in range(rows):
            start, degree = tables["row"][bg][row]
            assert start == expected_start, f"BG{bg} row {row} starts at {start}, expected {expected_start}"
            expected_start += degree
            previous_column = -1
            for index in range(start, start + degree):
                column, shifts = circulants[index]
                assert column > previous_column, f"BG{bg} row {row}: columns not increasing at record {index}"
                assert column < columns, f"BG{bg} row {row}: column {column} out of range"
                previous_column = column
                for set_index in range(SETS):
                    matrices[set_index, row, column] = shifts[set_index]
        assert expected_start == CIRCULANTS[bg], f"BG{bg} rows cover {expected_start} records"
        max_degree[bg] = max(degree for _, degree in tables["row"][bg].values())

        for set_index in range(SETS):
            reference = np.asarray(_load_basegraph(set_index, bg)).astype(int)
            mismatch = np.argwhere(matrices[set_index] != reference)
            assert mismatch.size == 0, (
                f"BG{bg} set {set_index}: {len(mismatch)} entries differ, first at row, column "
                f"{tuple(mismatch[0])}: package {matrices[set_index][tuple(mismatch[0])]}, "
                f"py3gpp {reference[tuple(mismatch[0])]}"
            )

    assert tables["counts"] == [316, 197, 19, max_degree[1], max_degree[2]]
    assert max_degree == {1: 19, 2: 10}

