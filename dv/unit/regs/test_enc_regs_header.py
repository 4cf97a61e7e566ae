import re
import subprocess
import tempfile
from pathlib import Path

from env.flist import ROOT

ENCODER = ROOT / "doc" / "enc_interface.rst"
DECODER = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "bt_enc_regs.h"

# the per-ring registers are the decoder's, so their table is read from the decoder chapter
RING_TABLE = "RING_BASE_LO"
RING_INSTANCE = 0x100 + 0x40

# header prefix of each field, by register and bit range; every field of the tables must be
# listed, so a field added to one side only fails the test
FIELDS = {
    ("VERSION", "31:16"): "BT_ENC_VERSION_MAJOR",
    ("VERSION", "15:0"): "BT_ENC_VERSION_MINOR",
    ("CTRL", "0"): "BT_ENC_CTRL_ENABLE",
    ("STATUS", "0"): "BT_ENC_STATUS_IDLE",
    ("STATUS", "7:4"): "BT_ENC_STATUS_HALTED",
    ("AGE_LIMIT", "31:0"): None,
    ("IRQ_STATUS", "3:0"): "BT_ENC_IRQ_DONE",
    ("IRQ_STATUS", "7:4"): "BT_ENC_IRQ_ERROR",
    ("ABORT", "15:0"): "BT_ENC_ABORT_INDEX",
    ("ABORT", "17:16"): "BT_ENC_ABORT_RING",
    ("ABORT", "31"): "BT_ENC_ABORT_START",
    ("ABORT_STATUS", "0"): "BT_ENC_ABORT_STATUS_BUSY",
    ("ABORT_STATUS", "1"): "BT_ENC_ABORT_STATUS_FOUND",
    ("ABORT_STATUS", "2"): "BT_ENC_ABORT_STATUS_DONE",
    ("CNT_CTRL", "0"): "BT_ENC_CNT_CTRL_CLEAR",
    ("RING_BASE_LO", "31:6"): "BT_ENC_RING_BASE_LO",
    ("RING_BASE_HI", "7:0"): "BT_ENC_RING_BASE_HI",
    ("RING_SIZE", "15:0"): "BT_ENC_RING_SIZE",
    ("RING_TAIL", "15:0"): "BT_ENC_RING_TAIL",
    ("RING_HEAD", "15:0"): "BT_ENC_RING_HEAD",
    ("RING_WB_LO", "31:2"): "BT_ENC_RING_WB_LO",
    ("RING_WB_HI", "7:0"): "BT_ENC_RING_WB_HI",
    ("RING_CTRL", "0"): "BT_ENC_RING_CTRL_ENABLE",
    ("RING_CTRL", "1"): "BT_ENC_RING_CTRL_WB",
    ("RING_STATUS", "0"): "BT_ENC_RING_STATUS_HALTED",
    ("RING_STATUS", "1"): "BT_ENC_RING_STATUS_TAIL_ERR",
    ("RING_STATUS", "2"): "BT_ENC_RING_STATUS_DESC_RD_ERR",
    ("RING_STATUS", "3"): "BT_ENC_RING_STATUS_WR_ERR",
    ("IRQ_COUNT", "7:0"): "BT_ENC_IRQ_COUNT",
    ("IRQ_TIMER", "31:0"): "BT_ENC_IRQ_TIMER",
}

# registers whose whole word is one value, given in the access column
VALUES = {"ID": "BT_ENC_ID_VALUE", "VERSION": "BT_ENC_VERSION_VALUE"}

ROW = re.compile(r"^(\+)?(0x[0-9A-Fa-f]+)\s+([A-Z_]+)\s+(RO|WO|RW|W1C)\s+(.*)$")
FIELD = re.compile(r"\[(\d+(?::\d+)?)\]")


def table_rows(path, first=None):
    """Register rows of a chapter, from the row named `first` on when it is given."""
    rows = {}
    taking = first is None
    for line in path.read_text().splitlines():
        match = ROW.match(line.strip())
        if match is None:
            continue
        _, offset, name, _, text = match.groups()
        taking = taking or name == first
        if taking:
            rows[name] = {"offset": int(offset, 16), "fields": FIELD.findall(text), "text": text}
    return rows


def mask(bits):
    high, _, low = bits.partition(":")
    high = int(high)
    low = int(low) if low else high
    return ((1 << (high - low + 1)) - 1) << low, low


def header_values(names):
    """Evaluates each macro expression by compiling a small program against the header."""
    source = "#include <stdio.h>\n#include \"bt_enc_regs.h\"\nint main(void) {\n"
    for name in names:
        source += f"  printf(\"%lu\\n\", (unsigned long)({name}));\n"
    source += "  return 0;\n}\n"
    build = Path(tempfile.mkdtemp(prefix="enc_regs_header_"))
    (build / "dump.c").write_text(source)
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o",
                    str(build / "dump"), str(build / "dump.c")], check=True)
    output = subprocess.run([str(build / "dump")], check=True, capture_output=True,
                            text=True).stdout.split()
    return dict(zip(names, (int(value) for value in output)))


def test_encoder_header_matches_register_tables():
    encoder = table_rows(ENCODER)
    rings = table_rows(DECODER, first=RING_TABLE)
    assert len(encoder) == 13, f"encoder register table has {len(encoder)} rows, 13 expected"
    assert len(rings) == 11, f"per-ring table has {len(rings)} rows, 11 expected"

    expected = {}
    for table, form, base in ((encoder, "BT_ENC_{name}", 0), (rings, "BT_ENC_{name}(1)",
                                                              RING_INSTANCE)):
        for name, row in table.items():
            expected[form.format(name=name)] = base + row["offset"]
            for bits in row["fields"]:
                assert (name, bits) in FIELDS, f"{name}[{bits}] has no entry in the header check"
                prefix = FIELDS[(name, bits)]
                if prefix is None:
                    continue
                field_mask, shift = mask(bits)
                expected[f"{prefix}_MASK"] = field_mask
                expected[f"{prefix}_SHIFT"] = shift
    every = {**encoder, **rings}
    stale = [key for key in FIELDS if key[0] not in every or key[1] not in every[key[0]]["fields"]]
    assert not stale, f"fields checked but not in the chapters: {stale}"

    for name, macro in VALUES.items():
        value = re.search(r"0x([0-9A-Fa-f_]+)", encoder[name]["text"])
        assert value, f"{name} has no value in the chapter"
        expected[macro] = int(value.group(1).replace("_", ""), 16)

    values = header_values(sorted(expected))
    wrong = {name: (hex(values[name]), hex(value)) for name, value in expected.items()
             if values[name] != value}
    assert not wrong, f"header differs from the chapters (header, chapter): {wrong}"


def test_encoder_header_leaves_out_decoder_registers():
    text = HEADER.read_text()
    for name in ("HARQ_ERR", "SLOT_SEL", "SLOT_INFO", "SLOT_RECORD", "SLOT_CMD", "ITERATIONS"):
        assert f"BT_ENC_{name}" not in text, f"{name} is not an encoder register"
