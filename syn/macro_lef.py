#!/usr/bin/env python3
"""Write a copy of a macro's LEF whose M4 supply rails keep the M4 spacing from its signal pins.

The platform's fakeregfile_128x64 abstract starts its M4 rails 0.024 um from the signal pins,
where M4 needs 0.072 um beside metal wider than 0.025 um. The other fakeregfile shapes start
theirs 0.072 um from the pins. This script moves the end of every M4 supply rect that comes
closer than the rule to a signal pin back to the rule, and fails if any rect still breaks it.
The copy is made at run time in the layout's own folder; the platform's file is not touched.

usage: macro_lef.py SOURCE.lef DEST.lef
"""
import re
import sys

SPACING = 0.072  # M4 beside metal wider than 0.025 um (ASAP7 design rules)
LAYER = "M4"

RECT = re.compile(r"^(\s*RECT\s+)([-\d.]+)\s+([-\d.]+)\s+([-\d.]+)\s+([-\d.]+)(\s*;.*)$")


def parse(lines):
    """Yield (index, pin, use, layer, rect) for every RECT inside a PIN's PORT."""
    pin = use = layer = None
    for index, line in enumerate(lines):
        words = line.split()
        if not words:
            continue
        if words[0] == "PIN":
            pin, use, layer = words[1], "SIGNAL", None
        elif words[0] == "END" and len(words) > 1 and words[1] == pin:
            pin = None
        elif words[0] == "OBS":
            pin = None
        elif pin and words[0] == "USE":
            use = words[1]
        elif pin and words[0] == "LAYER":
            layer = words[1]
        elif pin and words[0] == "RECT":
            match = RECT.match(line)
            if not match:
                sys.exit(f"macro_lef: line {index + 1} not parsed: {line.strip()}")
            yield index, pin, use, layer, [float(match.group(k)) for k in range(2, 6)]


def gap(a, b):
    """Edge-to-edge distance of two rects (0 where they touch or overlap)."""
    dx = max(b[0] - a[2], a[0] - b[2], 0.0)
    dy = max(b[1] - a[3], a[1] - b[3], 0.0)
    return (dx * dx + dy * dy) ** 0.5


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    with open(sys.argv[1]) as handle:
        lines = handle.read().split("\n")
    rects = list(parse(lines))
    pins = [r for _, _, use, layer, r in rects if use == "SIGNAL" and layer == LAYER]
    rails = [(i, r) for i, _, use, layer, r in rects if use in ("POWER", "GROUND") and layer == LAYER]
    if not pins or not rails:
        sys.exit("macro_lef: no M4 signal pins or no M4 supply rails found")
    moved = 0
    for index, rail in rails:
        new = list(rail)
        for pin in pins:
            overlap_y = pin[1] < rail[3] + SPACING and pin[3] > rail[1] - SPACING
            if not overlap_y:
                continue
            if pin[2] <= rail[0] and rail[0] - pin[2] < SPACING - 1e-9:
                new[0] = max(new[0], round(pin[2] + SPACING, 3))
            if pin[0] >= rail[2] and pin[0] - rail[2] < SPACING - 1e-9:
                new[2] = min(new[2], round(pin[0] - SPACING, 3))
        if new != rail:
            if new[0] >= new[2]:
                sys.exit(f"macro_lef: rail on line {index + 1} vanishes")
            match = RECT.match(lines[index])
            lines[index] = "{}{:.3f} {:.3f} {:.3f} {:.3f}{}".format(match.group(1), *new, match.group(6))
            moved += 1
    # check the copy as written
    for _, _, use, layer, rail in parse(lines):
        if use in ("POWER", "GROUND") and layer == LAYER:
            near = min(gap(rail, pin) for pin in pins)
            if near < SPACING - 1e-9:
                sys.exit(f"macro_lef: a rail is still {near:.3f} um from a signal pin")
    with open(sys.argv[2], "w") as handle:
        handle.write("\n".join(lines))
    print(f"macro_lef: {sys.argv[2]}: {moved} of {len(rails)} M4 supply rects moved to {SPACING} um from the pins")


if __name__ == "__main__":
    main()
