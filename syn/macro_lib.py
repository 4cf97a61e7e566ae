#!/usr/bin/env python3
"""Write a copy of a macro's Liberty whose clock pins ask the clock tree to arrive early.

The platform's fakeram and fakeregfile models require 50 ps of hold at every input at both
corners, and the clock tree reaches their clock pins no sooner than the registers that drive
them. A register that drives a macro pin directly therefore misses hold at the fast corner, and
repair pads every such pin with buffers at the macro's pin column. The copy gives each clock pin
a clock tree path (min_clock_tree_path and max_clock_tree_path) of the given delay, which the
clock tree takes as an insertion delay inside the macro, so it brings the clock to the macro
that much before the registers. Timing itself reads the platform's model, in which the clock
pin has no such path. The copy is made at run time in the layout's own folder.

usage: macro_lib.py EARLY_NS SOURCE.lib DEST.lib
"""
import re
import sys

CLOCK_PIN = re.compile(r"(\n([ \t]*)pin\(\s*\w+\s*\)\s*\{\n(?:\s*\w+\s*:\s*[^;\n]*;\n)*?\s*clock\s*:\s*true\s*;\n)")


def arcs(indent, early):
    lines = []
    for kind in ("min_clock_tree_path", "max_clock_tree_path"):
        lines += [
            f"{indent}    timing() {{",
            f"{indent}        timing_type : {kind};",
            f'{indent}        cell_rise(scalar) {{ values ("{early}"); }}',
            f'{indent}        cell_fall(scalar) {{ values ("{early}"); }}',
            f"{indent}    }}",
        ]
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    early = float(sys.argv[1])
    if not 0.0 < early < 0.2:
        sys.exit(f"macro_lib: {early} ns is not a plausible insertion delay")
    with open(sys.argv[2]) as handle:
        text = handle.read()
    if "clock_tree_path" in text:
        sys.exit(f"macro_lib: {sys.argv[2]} has clock tree paths already")
    count = 0

    def add(match):
        nonlocal count
        count += 1
        return match.group(1) + arcs(match.group(2), f"{early:.3f}")

    text = CLOCK_PIN.sub(add, text)
    if count == 0:
        sys.exit(f"macro_lib: no clock pin found in {sys.argv[2]}")
    with open(sys.argv[3], "w") as handle:
        handle.write(text)
    print(f"macro_lib: {sys.argv[3]}: {count} clock pin(s) {early * 1000:.0f} ps early")


if __name__ == "__main__":
    main()
