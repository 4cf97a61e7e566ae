import argparse
import json
import re
import sys
from pathlib import Path

TIMING_KEYS = ("wc_setup_wns", "bc_setup_wns", "wc_hold_wns", "bc_hold_wns")
CHECK_KEYS = TIMING_KEYS + ("signal_nets", "unrouted_nets")

# flow metrics that the verdict needs, by the log that holds them
METRICS = {
    "5_1_grt.json": ("globalroute__design__violations",),
    "5_2_route.json": ("detailedroute__route__drc_errors",),
    "6_report.json": ("finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
                      "finish__design__core__area", "finish__design__die__area",
                      "finish__design__instance__utilization"),
}


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return json.loads(path.read_text())


def read_values(path, keys, convert=str):
    """The name and value pairs of a report written by the layout checks, one pair a line."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"{path}: line not understood: {line!r}")
        values[fields[0]] = convert(fields[1])
    for key in keys:
        if key not in values:
            raise ReportError(f"{path} has no {key}")
    return values


def check(arguments):
    directory = Path(arguments.dir)
    values = read_values(directory / "layout.txt", CHECK_KEYS, float)

    for log, keys in METRICS.items():
        metrics = read_json(Path(arguments.logs) / log)
        for key in keys:
            if key not in metrics:
                raise ReportError(f"{log} has no {key}")
            values[key] = float(metrics[key])
    for report in ("5_route_drc.rpt", "6_finish.rpt"):
        if not (Path(arguments.reports) / report).is_file():
            raise ReportError(f"{report} is missing")

    # the last congestion table of global routing ends in the total overflow, horizontal and
    # vertical; the router writes a congestion report only where edges are over capacity, and the
    # latest stage's report is the state that detailed routing starts from
    values["globalroute__route__overflow"], values["globalroute__congested_edges"] = global_route_overflow(
        arguments.logs, arguments.reports)

    faults = []
    if (values["globalroute__route__overflow"] != 0 or values["globalroute__design__violations"] != 0
            or values["globalroute__congested_edges"] != 0):
        faults.append("global routing overflow")
    if values["detailedroute__route__drc_errors"] != 0:
        faults.append("router drc violations")
    if values["unrouted_nets"] != 0 or values["signal_nets"] == 0:
        faults.append("unrouted nets")
    faults += [key for key in TIMING_KEYS if values[key] < 0]
    values["clean"] = 0 if faults else 1

    with open(directory / "summary.txt", "w") as summary:
        for key, value in values.items():
            summary.write(f"{key} {value}\n")
    print(f"{arguments.name} layout: {values['finish__design__instance__count__stdcell']:.0f} cells, "
          f"{values['finish__design__instance__count__macros']:.0f} macros, core "
          f"{values['finish__design__core__area']:.0f} um2, overflow "
          f"{values['globalroute__route__overflow']:.0f} ({values['globalroute__congested_edges']:.0f} edges after "
          f"repair), router drc "
          f"{values['detailedroute__route__drc_errors']:.0f}, unrouted nets {values['unrouted_nets']:.0f}")
    print(f"  setup {values['wc_setup_wns']:.0f} ps (slow) {values['bc_setup_wns']:.0f} ps (fast), hold "
          f"{values['wc_hold_wns']:.0f} ps (slow) {values['bc_hold_wns']:.0f} ps (fast): "
          + ("clean" if not faults else "not clean (" + ", ".join(faults) + ")"))
    return 0 if not faults else 1


def global_route_overflow(logs, reports):
    route_log = Path(logs) / "5_1_grt.log"
    if not route_log.is_file():
        raise ReportError(f"{route_log} is missing")
    totals = re.findall(r"^Total\s+\d+\s+\d+\s+[\d.]+%\s+(\d+)\s*/\s*(\d+)\s*/\s*(\d+)\s*$",
                        route_log.read_text(), re.M)
    if not totals:
        raise ReportError(f"{route_log} has no congestion total")
    congested = 0
    for report in ("congestion_post_recover_power.rpt", "congestion_post_repair_timing.rpt",
                   "congestion_post_repair_design.rpt", "congestion.rpt"):
        path = Path(reports) / report
        if path.is_file():
            congested = path.read_text().count("violation type:")
            break
    return float(totals[-1][2]), float(congested)


# A layout that stopped early is timed at its last finished stage by syn/stage_check.tcl; the
# figures are reported, and the layout is never counted as clean.
def stage(arguments):
    directory = Path(arguments.dir)
    values = read_values(directory / f"stage_{arguments.stage}.txt",
                         TIMING_KEYS + ("cells", "macros", "core_area", "parasitics"))

    if arguments.stage == "5_1_grt":
        overflow, congested = global_route_overflow(arguments.logs, arguments.reports)
        values["globalroute__route__overflow"] = f"{overflow:.0f}"
        values["globalroute__congested_edges"] = f"{congested:.0f}"

    # passes of detailed routing that ended, and the violations after the last of them
    for name in ("5_2_route.log", "5_2_route.tmp.log"):
        route_log = Path(arguments.logs) / name
        if route_log.is_file():
            counts = re.findall(r"Number of violations = (\d+)", route_log.read_text())
            values["route_passes"] = str(len(counts))
            values["route_violations"] = counts[-1] if counts else "-"
            break

    with open(directory / "stage_summary.txt", "w") as summary:
        summary.write(f"stage {arguments.stage}\n")
        for key, value in values.items():
            summary.write(f"{key} {value}\n")
    print(f"{arguments.name} stopped after {arguments.stage}: {values['cells']} cells, {values['macros']} macros, "
          f"core {values['core_area']} um2, overflow {values.get('globalroute__route__overflow', '-')}, "
          f"router passes {values.get('route_passes', '0')} with {values.get('route_violations', '-')} violations")
    print(f"  by {values['parasitics']} parasitics: setup {float(values['wc_setup_wns']):.0f} ps (slow) "
          f"{float(values['bc_setup_wns']):.0f} ps (fast), hold {float(values['wc_hold_wns']):.0f} ps (slow) "
          f"{float(values['bc_hold_wns']):.0f} ps (fast): not clean (layout unfinished)")
    return 1


def table(arguments):
    heading = ("unit", "cells", "macros", "core um2", "util", "overflow", "drc", "unrouted",
               "wc setup", "bc setup", "wc hold", "bc hold", "result")
    lines = [heading]
    for name in arguments.units:
        path = Path(arguments.out) / name / "summary.txt"
        if not path.is_file():
            lines.append((name,) + ("-",) * (len(heading) - 2) + ("failed",))
            continue
        values = {key: float(value) for key, value in (line.split() for line in path.read_text().splitlines())}
        lines.append((name, f"{values['finish__design__instance__count__stdcell']:.0f}",
                      f"{values['finish__design__instance__count__macros']:.0f}",
                      f"{values['finish__design__core__area']:.0f}",
                      f"{values['finish__design__instance__utilization']:.2f}",
                      f"{values['globalroute__route__overflow']:.0f}",
                      f"{values['detailedroute__route__drc_errors']:.0f}", f"{values['unrouted_nets']:.0f}",
                      *(f"{values[key]:.0f}" for key in ("wc_setup_wns", "bc_setup_wns", "wc_hold_wns",
                                                         "bc_hold_wns")),
                      "clean" if values["clean"] else "not clean"))
    widths = [max(len(line[column]) for line in lines) for column in range(len(heading))]
    for line in lines:
        print("  ".join(field.rjust(width) for field, width in zip(line, widths)))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", action="store_true")
    parser.add_argument("--stage")
    parser.add_argument("--out")
    parser.add_argument("--name")
    parser.add_argument("--dir")
    parser.add_argument("--logs")
    parser.add_argument("--reports")
    parser.add_argument("units", nargs="*")
    arguments = parser.parse_args()
    try:
        if arguments.table:
            return table(arguments)
        if arguments.stage:
            return stage(arguments)
        return check(arguments)
    except ReportError as error:
        print(f"layout report: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
