import sys
from pathlib import Path

from env.unit_bench import ROOT, run_unit_bench

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))


def test_csr():
    run_unit_bench("csr", HERE, 19)


# register fields of the interface chapter, as (macro prefix, mask)
FIELDS = {
    "BT_CTRL_ENABLE": 0x1,
    "BT_STATUS_IDLE": 0x1,
    "BT_STATUS_HALTED": 0xF0,
    "BT_IRQ_DONE": 0xF,
    "BT_IRQ_ERROR": 0xF0,
    "BT_IRQ_HARQ": 0x100,
    "BT_HARQ_ERR_SEEN": 0x1,
    "BT_HARQ_ERR_SLOT": 0xFF00,
    "BT_ABORT_INDEX": 0xFFFF,
    "BT_ABORT_RING": 0x30000,
    "BT_ABORT_START": 0x80000000,
    "BT_ABORT_STATUS_BUSY": 0x1,
    "BT_ABORT_STATUS_FOUND": 0x2,
    "BT_ABORT_STATUS_DONE": 0x4,
    "BT_SLOT_SEL": 0xFF,
    "BT_SLOT_INFO_STATE": 0x3,
    "BT_SLOT_INFO_GEN": 0x7F00,
    "BT_SLOT_INFO_VALID": 0x10000,
    "BT_SLOT_RECORD_C": 0xFF,
    "BT_SLOT_RECORD_FMT": 0x300,
    "BT_SLOT_RECORD_SCALE": 0x7000,
    "BT_SLOT_RECORD_NCB": 0x7FFF0000,
    "BT_SLOT_CMD_CLEAR": 0x1,
    "BT_CNT_CTRL_CLEAR": 0x1,
    "BT_PACK_CTRL_ENABLE": 0x1,
    "BT_PACK_CTRL_MAX_LOG": 0x30,
    "BT_RING_BASE_LO": 0xFFFFFFC0,
    "BT_RING_BASE_HI": 0xFF,
    "BT_RING_SIZE": 0xFFFF,
    "BT_RING_TAIL": 0xFFFF,
    "BT_RING_HEAD": 0xFFFF,
    "BT_RING_WB_LO": 0xFFFFFFFC,
    "BT_RING_WB_HI": 0xFF,
    "BT_RING_CTRL_ENABLE": 0x1,
    "BT_RING_CTRL_WB": 0x2,
    "BT_RING_STATUS_HALTED": 0x1,
    "BT_RING_STATUS_TAIL_ERR": 0x2,
    "BT_RING_STATUS_DESC_RD_ERR": 0x4,
    "BT_RING_STATUS_WR_ERR": 0x8,
    "BT_IRQ_COUNT": 0xFF,
    "BT_IRQ_TIMER": 0xFFFFFFFF,
}


def test_register_header(tmp_path):
    import shutil
    import subprocess

    from bench_csr import GLOBAL
    from env.csr_bench import RING

    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to check sw/bt_regs.h"
    lines = ['#include <stdio.h>', f'#include "{ROOT / "sw" / "bt_regs.h"}"', "int main(void) {"]
    expect = {}
    for name, (offset, *_rest) in GLOBAL.items():
        lines.append(f'printf("BT_{name} %u\\n", (unsigned)BT_{name});')
        expect[f"BT_{name}"] = offset
    for name, (offset, *_rest) in RING.items():
        macro = "BT_" + name
        for ring in range(4):
            lines.append(f'printf("{macro}({ring}) %u\\n", (unsigned){macro}({ring}));')
            expect[f"{macro}({ring})"] = 0x100 + 0x40 * ring + offset
    for core in range(4):
        for index, name in enumerate(("BUSY_CYCLES", "ITERATIONS", "BLOCKS", "PACKS")):
            lines.append(f'printf("BT_{name}({core}) %u\\n", (unsigned)BT_{name}({core}));')
            expect[f"BT_{name}({core})"] = 0x080 + 0x10 * core + 4 * index
    for prefix, mask in FIELDS.items():
        lines.append(f'printf("{prefix}_MASK %u\\n", (unsigned){prefix}_MASK);')
        lines.append(f'printf("{prefix}_SHIFT %u\\n", (unsigned){prefix}_SHIFT);')
        expect[prefix + "_MASK"] = mask
        expect[prefix + "_SHIFT"] = (mask & -mask).bit_length() - 1
    lines += ["return 0;", "}"]
    source = tmp_path / "regs.c"
    source.write_text("\n".join(lines) + "\n")
    program = tmp_path / "regs"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-o", str(program), str(source)], check=True)
    output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout
    got = dict(line.rsplit(" ", 1) for line in output.splitlines())
    wrong = {key: (int(got[key]), value) for key, value in expect.items() if int(got[key]) != value}
    assert not wrong, f"sw/bt_regs.h differs from the register map: {wrong}"
