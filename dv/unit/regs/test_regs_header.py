import re
import subprocess
import tempfile
from pathlib import Path

import pytest

from env.flist import ROOT

INTERFACE = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "bt_regs.h"

# register tables of the interface chapter: (table's first register, offset macro form)
TABLES = {
    "ID": "BT_{name}",
    "BUSY_CYCLES": "BT_{name}(1)",
    "RING_BASE_LO": "BT_{name}(1)",
}

# instance bases of the per-core and per-ring tables, for instance 1
INSTANCE_BASE = {"BUSY_CYCLES": 0x080 + 0x10, "RING_BASE_LO": 0x100 + 0x40}

# header prefix of each field, by register and bit range; every field of the chapter must
# be listed, so a field added to one side only fails the test
FIELDS = {
    ("VERSION", "31:16"): "BT_VERSION_MAJOR",
    ("VERSION", "15:0"): "BT_VERSION_MINOR",
    ("CTRL", "0"): "BT_CTRL_ENABLE",
    ("STATUS", "0"): "BT_STATUS_IDLE",
    ("STATUS", "7:4"): "BT_STATUS_HALTED",
    ("AGE_LIMIT", "31:0"): None,
    ("IRQ_STATUS", "3:0"): "BT_IRQ_DONE",
    ("IRQ_STATUS", "7:4"): "BT_IRQ_ERROR",
    ("IRQ_STATUS", "8"): "BT_IRQ_HARQ",
    ("HARQ_ERR", "0"): "BT_HARQ_ERR_SEEN",
    ("HARQ_ERR", "15:8"): "BT_HARQ_ERR_SLOT",
    ("ABORT", "15:0"): "BT_ABORT_INDEX",
    ("ABORT", "17:16"): "BT_ABORT_RING",
    ("ABORT", "31"): "BT_ABORT_START",
    ("ABORT_STATUS", "0"): "BT_ABORT_STATUS_BUSY",
    ("ABORT_STATUS", "1"): "BT_ABORT_STATUS_FOUND",
    ("ABORT_STATUS", "2"): "BT_ABORT_STATUS_DONE",
    ("SLOT_SEL", "7:0"): "BT_SLOT_SEL",
    ("SLOT_INFO", "1:0"): "BT_SLOT_INFO_STATE",
    ("SLOT_INFO", "14:8"): "BT_SLOT_INFO_GEN",
    ("SLOT_INFO", "16"): "BT_SLOT_INFO_VALID",
    ("SLOT_RECORD", "7:0"): "BT_SLOT_RECORD_C",
    ("SLOT_RECORD", "9:8"): "BT_SLOT_RECORD_FMT",
    ("SLOT_RECORD", "14:12"): "BT_SLOT_RECORD_SCALE",
    ("SLOT_RECORD", "30:16"): "BT_SLOT_RECORD_NCB",
    ("SLOT_CMD", "0"): "BT_SLOT_CMD_CLEAR",
    ("CNT_CTRL", "0"): "BT_CNT_CTRL_CLEAR",
    ("PACK_CTRL", "0"): "BT_PACK_CTRL_ENABLE",
    ("PACK_CTRL", "5:4"): "BT_PACK_CTRL_MAX_LOG",
    ("RING_BASE_LO", "31:6"): "BT_RING_BASE_LO",
    ("RING_BASE_HI", "7:0"): "BT_RING_BASE_HI",
    ("RING_SIZE", "15:0"): "BT_RING_SIZE",
    ("RING_TAIL", "15:0"): "BT_RING_TAIL",
    ("RING_HEAD", "15:0"): "BT_RING_HEAD",
    ("RING_WB_LO", "31:2"): "BT_RING_WB_LO",
    ("RING_WB_HI", "7:0"): "BT_RING_WB_HI",
    ("RING_CTRL", "0"): "BT_RING_CTRL_ENABLE",
    ("RING_CTRL", "1"): "BT_RING_CTRL_WB",
    ("RING_STATUS", "0"): "BT_RING_STATUS_HALTED",
    ("RING_STATUS", "1"): "BT_RING_STATUS_TAIL_ERR",
    ("RING_STATUS", "2"): "BT_RING_STATUS_DESC_RD_ERR",
    ("RING_STATUS", "3"): "BT_RING_STATUS_WR_ERR",
    ("IRQ_COUNT", "7:0"): "BT_IRQ_COUNT",
    ("IRQ_TIMER", "31:0"): "BT_IRQ_TIMER",
}

# registers whose whole word is one value, given in the chapter's access column
VALUES = {"ID": "BT_ID_VALUE", "VERSION": "BT_VERSION_VALUE"}

ROW = re.compile(r"^(?:\+)?(0x[0-9A-Fa-f]+)\s+([A-Z_]+)\s+(RO|WO|RW|W1C)\s+(.*)$")
FIELD = re.compile(r"\[(\d+(?::\d+)?)\]")


def chapter_registers():
    """Rows of the register tables: name, offset, instance base, fields and the row text."""
    registers = {}
    table = None
    last = None
    for line in INTERFACE.read_text().splitlines():
        match = ROW.match(line.strip())
        if match is None:
            # a row's fields may go on in the field column of the lines below it
            if last is not None and line.startswith(" ") and line.strip():
                last["fields"] += FIELD.findall(line)
                last["text"] += " " + line.strip()
            else:
                last = None
            continue
        offset, name, _, text = match.groups()
        if name in TABLES:
            table = name
        if table is None:
            continue
        fields = FIELD.findall(text)
        registers[name] = {"offset": int(offset, 16), "table": table, "fields": fields,
                           "text": text}
        last = registers[name]
    return registers


def mask(bits):
    high, _, low = bits.partition(":")
    high = int(high)
    low = int(low) if low else high
    return ((1 << (high - low + 1)) - 1) << low, low


def header_values(names):
    """Evaluates each macro expression by compiling a small program against the header."""
    source = "#include <stdio.h>\n#include \"bt_regs.h\"\nint main(void) {\n"
    for name in names:
        source += f"  printf(\"%lu\\n\", (unsigned long)({name}));\n"
    source += "  return 0;\n}\n"
    build = Path(tempfile.mkdtemp(prefix="regs_header_"))
    (build / "dump.c").write_text(source)
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o",
                    str(build / "dump"), str(build / "dump.c")], check=True)
    output = subprocess.run([str(build / "dump")], check=True, capture_output=True,
                            text=True).stdout.split()
    return dict(zip(names, (int(value) for value in output)))


def test_header_matches_register_tables():
    registers = chapter_registers()
    assert len(registers) >= 29, "register tables of the interface chapter not found"

    expected = {}
    for name, register in registers.items():
        form = TABLES[register["table"]]
        base = INSTANCE_BASE.get(register["table"], 0)
        expected[form.format(name=name)] = base + register["offset"]
        for bits in register["fields"]:
            assert (name, bits) in FIELDS, f"{name}[{bits}] has no entry in the header check"
            prefix = FIELDS[(name, bits)]
            if prefix is None:
                continue
            field_mask, shift = mask(bits)
            expected[f"{prefix}_MASK"] = field_mask
            expected[f"{prefix}_SHIFT"] = shift
    stale = [key for key in FIELDS if key[0] not in registers or key[1] not in registers[key[0]]["fields"]]
    assert not stale, f"fields checked but not in the chapter: {stale}"

    for name, macro in VALUES.items():
        value = re.search(r"0x([0-9A-Fa-f_]+)", registers[name]["text"])
        assert value, f"{name} has no value in the chapter"
        expected[macro] = int(value.group(1).replace("_", ""), 16)

    values = header_values(sorted(expected))
    wrong = {name: (hex(values[name]), hex(value)) for name, value in expected.items()
             if values[name] != value}
    assert not wrong, f"header differs from the chapter (header, chapter): {wrong}"


@pytest.mark.parametrize("core", range(4))
def test_core_counter_stride(core):
    values = header_values([f"BT_BUSY_CYCLES({core})", f"BT_BLOCKS({core})", f"BT_PACKS({core})"])
    assert values[f"BT_BUSY_CYCLES({core})"] == 0x080 + 0x10 * core
    assert values[f"BT_BLOCKS({core})"] == 0x088 + 0x10 * core
    assert values[f"BT_PACKS({core})"] == 0x08C + 0x10 * core
