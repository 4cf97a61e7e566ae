import argparse
import json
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


def memories(log, boxes_text, shapes):
    parameters = {}
    for match in re.finditer(r"\[SV-071\] \S+ (\S+) stands for (bt_ram_\w+) #\(\.DEPTH\(32'h([0-9a-f]+)\), "
                             r"\.WIDTH\(32'h([0-9a-f]+)\)\)", log):
        box, module, depth, width = match.groups()
        parameters[box] = (module, int(depth, 16), int(width, 16))
    rows = []
    for line in boxes_text.splitlines():
        if not line.strip():
            continue
        instance, box = line.split()
        if box not in parameters:
            raise ReportError(f"box {box} of {instance} has no SV-071 line")
        module, depth, width = parameters[box]
        ports = "1r1w" if module.endswith("1r1w") else "1rw"
        bits = depth * width
        if bits > MACRO_LIMIT_BITS:
            count, area, macro = tile(ports, depth, width, shapes)
            rows.append((instance, ports, depth, width, bits, f"{count} x {macro}", count, area))
        else:
            rows.append((instance, ports, depth, width, bits, "flops", 0, 0.0))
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
    rows = memories(log, read(directory / "boxes.rpt"), macro_shapes(arguments.macro_libs.split()))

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
            rams_file.write(" | ".join(str(field) for field in row[:6]) + "\n")

    print(f"{arguments.name} ({arguments.top}): {cells} cells, {registers} registers, area {area:.1f} um2")
    print(f"  slack by estimate {estimate_slack:.0f} ps, unrepaired {summary['unrepaired_slack']:.0f} ps, "
          f"slow setup {slow['setup_wns']:.0f} ps, hold {slow['hold_wns']:.0f} ps (slow) "
          f"{fast['hold_wns']:.0f} ps (fast): {summary['status']}")
    for row in rows:
        print(f"  ram {row[0]}: {row[1]} {row[2]} x {row[3]} = {row[4]} bits, {row[5]}")
    return 0 if met else 1


def layout(arguments):
    directory = Path(arguments.dir)
    logs = Path(arguments.logs)
    values = {}
    for line in read(directory / "layout.txt").splitlines():
        key, value = line.split()
        values[key] = float(value)
    keys = ("wc_setup_wns", "wc_hold_wns", "bc_setup_wns", "bc_hold_wns", "wiring_faults")
    for key in keys:
        if key not in values:
            raise ReportError(f"layout.txt has no {key}")
    route = json.loads(read(logs / "5_2_route.json"))
    global_route = json.loads(read(logs / "5_1_grt.json"))
    finish = json.loads(read(logs / "6_report.json"))
    for name, metrics, key in (("detailed route", route, "detailedroute__route__drc_errors"),
                               ("global route", global_route, "globalroute__design__violations"),
                               ("final report", finish, "finish__design__instance__count__stdcell")):
        if key not in metrics:
            raise ReportError(f"{name} metrics have no {key}")
    drc = route["detailedroute__route__drc_errors"]
    overflow = global_route["globalroute__design__violations"]
    clean = drc == 0 and overflow == 0 and values["wiring_faults"] == 0 and min(
        values[key] for key in keys[:4]) >= 0
    print(f"{arguments.name} layout: {finish['finish__design__instance__count__stdcell']} cells, "
          f"core {finish['finish__design__core__area']:.0f} um2, router drc {drc}, global route "
          f"overflow {overflow}, wiring faults {values['wiring_faults']:.0f}")
    print(f"  setup {values['wc_setup_wns']:.0f} ps (slow) {values['bc_setup_wns']:.0f} ps (fast), "
          f"hold {values['wc_hold_wns']:.0f} ps (slow) {values['bc_hold_wns']:.0f} ps (fast): "
          f"{'clean' if clean else 'not clean'}")
    return 0 if clean else 1


def table(arguments):
    out = Path(arguments.out)
    heading = ("unit", "top", "status", "cells", "registers", "area", "estimate", "unrepaired",
               "wc setup", "wc hold", "bc hold", "macros", "macro bits")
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
                      f"{float(values['wc_hold']):.0f}", f"{float(values['bc_hold']):.0f}",
                      values["macros"], values["macro_bits"]))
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
    placed = commands.add_parser("layout")
    placed.add_argument("--name", required=True)
    placed.add_argument("--dir", required=True)
    placed.add_argument("--logs", required=True)
    every = commands.add_parser("table")
    every.add_argument("--out", required=True)
    every.add_argument("units", nargs="+")
    arguments = parser.parse_args()
    try:
        return {"unit": unit, "layout": layout, "table": table}[arguments.command](arguments)
    except ReportError as error:
        print(f"synth summary: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
