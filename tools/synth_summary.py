import argparse
import math
import re
import sys
from pathlib import Path

MACRO_LIMIT_BITS = 4096


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def estimate(log):
    failed = re.search(r"\[SDC-002\].*", log)
    if failed:
        raise ReportError(f"a constraint did not apply: {failed.group(0)}")
    match = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"the clock of [\d.]+ ps is (met with|missed by) ([\d.]+) ps", log)
    if not match:
        raise ReportError("synthesis log has no FLOW-040 line")
    cells, registers, area, verdict, margin = match.groups()
    slack = float(margin) if verdict == "met with" else -float(margin)
    return int(cells), int(registers), float(area), slack


def key_values(path):
    values = {}
    for line in read(path).splitlines():
        fields = line.split()
        if len(fields) == 2:
            values[fields[0]] = float(fields[1])
    for key in ("setup_wns", "setup_tns", "hold_wns", "hold_tns"):
        if key not in values:
            raise ReportError(f"{path} has no {key}")
    return values


def macro_shapes(libraries):
    shapes = []
    for library in libraries:
        path = Path(library)
        match = re.fullmatch(r"(fake\w+?)_(\d+)x(\d+)\.lib", path.name)
        if not match:
            raise ReportError(f"macro library {path.name} has no shape in its name")
        name, depth, width = path.stem, int(match.group(2)), int(match.group(3))
        area = re.search(r"area\s*:\s*([\d.]+)", read(path))
        if not area:
            raise ReportError(f"{path} has no area")
        ports = "1r1w" if name.startswith("fakeregfile") else "1rw"
        shapes.append((name, ports, depth, width, float(area.group(1))))
    return shapes


def tile(ports, depth, width, shapes):
    best = None
    for name, macro_ports, macro_depth, macro_width, area in shapes:
        if macro_ports != ports:
            continue
        count = math.ceil(depth / macro_depth) * math.ceil(width / macro_width)
        choice = (count, count * area, name)
        if best is None or choice < best:
            best = choice
    return best


def wrappers(elaborated):
    found = []
    pattern = re.compile(r"^\s*(bt_ram_1r1w|bt_ram_1rw)\s*#\((.*?)\)\s*(\S+)\s*\(", re.M)
    for module, parameters, instance in pattern.findall(elaborated):
        values = dict((name, int(value, 16)) for name, value in
                      re.findall(r"\.(\w+)\(32'h([0-9a-f]+)\)", parameters))
        if "DEPTH" not in values or "WIDTH" not in values:
            raise ReportError(f"ram {instance} has no DEPTH or WIDTH")
        found.append((instance.lstrip("\\"), module, values["DEPTH"], values["WIDTH"]))
    return found


def netlist_macros(netlist, top, shapes):
    """Macro instances of the top, by hierarchical name, with kept modules expanded."""
    names = {shape[0] for shape in shapes}
    modules = {}
    for match in re.finditer(r"^module (\S+?)\s*\((.*?)^endmodule", netlist, re.M | re.S):
        instances = re.findall(r"^\s+(\S+)\s+(\\\S+|[\w$.\[\]]+)\s+\(", match.group(2), re.M)
        modules[match.group(1)] = [(cell, name.lstrip("\\")) for cell, name in instances]
    if top not in modules:
        raise ReportError(f"netlist has no module {top}")

    def expand(module, prefix):
        for cell, name in modules[module]:
            if cell in names:
                yield prefix + name, cell
            elif cell in modules:
                yield from expand(cell, prefix + name + ".")

    return list(expand(top, ""))


def memories(elaborated, netlist, top, shapes, built):
    by_name = {shape[0]: shape for shape in shapes}
    placed = {}
    if built:
        for name, cell in netlist_macros(netlist, top, shapes):
            if ".g_macros." not in name:
                raise ReportError(f"macro {name} lies outside a ram wrapper")
            placed.setdefault(name.split(".g_macros.")[0], []).append(cell)
    rows = []
    for instance, module, depth, width in wrappers(elaborated):
        ports = "1r1w" if module.endswith("1r1w") else "1rw"
        bits = depth * width
        if bits <= MACRO_LIMIT_BITS:
            rows.append((instance, ports, depth, width, bits, "flops", 0, 0.0, 0.0))
            continue
        count, area, macro = tile(ports, depth, width, shapes)
        if built:
            cells = placed.pop(instance, [])
            if len(set(cells)) != 1 or len(cells) != count or cells[0] != macro:
                raise ReportError(f"ram {instance} holds {len(cells)} macros {sorted(set(cells))}, "
                                  f"not {count} x {macro}")
        _, _, macro_depth, macro_width, _ = by_name[macro]
        fill = bits / (count * macro_depth * macro_width)
        rows.append((instance, ports, depth, width, bits, f"{count} x {macro}", count, area, fill))
    if placed:
        raise ReportError(f"macros outside the listed rams: {sorted(placed)[:4]}")
    return rows


def unit(arguments):
    directory = Path(arguments.dir)
    log = read(directory / "synth.log")
    cells, registers, area, estimate_slack = estimate(log)
    unrepaired = re.search(r"^worst slack (\S+)", read(directory / "results.rpt"), re.M)
    if not unrepaired:
        raise ReportError("results.rpt has no worst slack")
    slow = key_values(directory / "sta_wc.txt")
    fast = key_values(directory / "sta_bc.txt")
    shapes = macro_shapes(arguments.macro_libs.split())
    built = arguments.rams == "macros"
    rows = memories(read(directory / "rams.v"), read(directory / f"{arguments.top}.v") if built else "",
                    arguments.top, shapes, built)

    met = estimate_slack >= 0 and slow["setup_wns"] >= 0
    summary = {
        "top": arguments.top,
        "status": "met" if met else "missed",
        "cells": cells,
        "registers": registers,
        "area": area,
        "estimate_slack": estimate_slack,
        "unrepaired_slack": float("inf") if unrepaired.group(1) == "none" else float(unrepaired.group(1)),
        "wc_setup": slow["setup_wns"],
        "wc_hold": slow["hold_wns"],
        "bc_setup": fast["setup_wns"],
        "bc_hold": fast["hold_wns"],
        "rams": arguments.rams,
        "macros": sum(row[6] for row in rows),
        "macro_area": sum(row[7] for row in rows),
        "macro_bits": sum(row[4] for row in rows if row[5] != "flops"),
        "flop_ram_bits": sum(row[4] for row in rows if row[5] == "flops"),
    }
    with open(directory / "summary.txt", "w") as summary_file:
        for key, value in summary.items():
            summary_file.write(f"{key} {value}\n")
    with open(directory / "rams.txt", "w") as rams_file:
        for row in rows:
            rams_file.write(" | ".join(str(field) for field in row[:6]) + f" | {row[8]:.2f}\n")

    print(f"{arguments.name} ({arguments.top}): {cells} cells, {registers} registers, area {area:.1f} um2")
    print(f"  slack by estimate {estimate_slack:.0f} ps, unrepaired {summary['unrepaired_slack']:.0f} ps, "
          f"slow setup {slow['setup_wns']:.0f} ps, hold {slow['hold_wns']:.0f} ps (slow) "
          f"{fast['hold_wns']:.0f} ps (fast): {summary['status']}")
    for row in rows:
        print(f"  ram {row[0]}: {row[1]} {row[2]} x {row[3]} = {row[4]} bits, {row[5]}"
              + (f", fill {row[8]:.0%}" if row[6] else ""))
    return 0 if met else 1


def table(arguments):
    out = Path(arguments.out)
    heading = ("unit", "top", "status", "cells", "registers", "area", "estimate", "unrepaired",
               "wc setup", "bc setup", "wc hold", "bc hold", "macros", "macro area", "macro bits")
    lines = [heading]
    for name in arguments.units:
        path = out / name / "summary.txt"
        if not path.is_file():
            lines.append((name, "-", "failed") + ("-",) * (len(heading) - 3))
            continue
        values = dict(line.split(" ", 1) for line in path.read_text().splitlines())
        lines.append((name, values["top"], values["status"], values["cells"], values["registers"],
                      f"{float(values['area']):.0f}", f"{float(values['estimate_slack']):.0f}",
                      f"{float(values['unrepaired_slack']):.0f}", f"{float(values['wc_setup']):.0f}",
                      f"{float(values['bc_setup']):.0f}", f"{float(values['wc_hold']):.0f}",
                      f"{float(values['bc_hold']):.0f}", values["macros"],
                      f"{float(values['macro_area']):.0f}", values["macro_bits"]))
    widths = [max(len(str(line[column])) for line in lines) for column in range(len(heading))]
    for line in lines:
        print("  ".join(str(field).rjust(width) for field, width in zip(line, widths)))
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("unit")
    one.add_argument("--name", required=True)
    one.add_argument("--top", required=True)
    one.add_argument("--dir", required=True)
    one.add_argument("--macro-libs", required=True)
    one.add_argument("--rams", choices=("macros", "boxes", "mock"), required=True)
    every = commands.add_parser("table")
    every.add_argument("--out", required=True)
    every.add_argument("units", nargs="+")
    arguments = parser.parse_args()
    try:
        return {"unit": unit, "table": table}[arguments.command](arguments)
    except ReportError as error:
        print(f"synth summary: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
