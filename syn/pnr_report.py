#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routed layout figures against their targets
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Figures written by the final report hook, each on a line of its own
FIGURE_NAMES = [
    *(f"{kind}_{corner}" for corner in CORNERS
      for kind in ("setup_wns", "setup_tns", "hold_wns", "hold_tns",
                   "reset_max_wns", "reset_min_wns")),
    "unrouted_nets", "cells", "registers", "macros", "core_area_um2",
    "cell_area_um2", "macro_area_um2", "utilization_pct", "cell_density_pct",
]

# Macros of each block, as synthesis counts them
MACROS_EXPECTED = {
    "pb_core":        98,
    "pb_mesh_router": 5,
}

STAGE_TIME = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 2 or fields[0] not in FIGURE_NAMES:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if fields[1] == "none":
            raise ReportError(f"{path}:{number}: no timed path for {fields[0]}")
        try:
            figures[fields[0]] = float(fields[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
    missing = [name for name in FIGURE_NAMES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return figures


# The router writes one block of three lines per violation
DRC_LINE = re.compile(r"violation type: |\tsrcs: |\tbbox = ")


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        count += line.startswith("violation type:")
    return count


# The router's last count in its log must agree with its report
def router_count(path):
    if not path.is_file():
        raise ReportError(f"missing log {path}")
    counts = re.findall(r"Number of violations = (\d+)", path.read_text(errors="replace"))
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def reset_exceptions(path):
    if not path.is_file():
        raise ReportError(f"missing constraints {path}")
    return [line for line in path.read_text().splitlines()
            if re.match(r"\s*set_(false_path|multicycle_path|max_delay|min_delay)\b", line)
            and "rst_n" in line]


def stage_times(log_dir):
    stages = []
    for log in sorted(log_dir.glob("[0-9]_*.log")):
        match = None
        for line in log.read_text(errors="replace").splitlines():
            match = STAGE_TIME.search(line) or match
        if match is None:
            raise ReportError(f"{log}: no elapsed time line")
        hours, minutes, seconds, memory = match.groups()
        wall = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        stages.append((log.stem, wall, int(memory) / 1024))
    if not stages:
        raise ReportError(f"no stage logs in {log_dir}")
    return stages


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="layout folder of the flow")
    parser.add_argument("--design", default="pb_core", choices=sorted(MACROS_EXPECTED))
    arguments = parser.parse_args()

    variant = Path("asap7", arguments.design, "base")
    reports = arguments.work / "reports" / variant
    results = arguments.work / "results" / variant
    logs = arguments.work / "logs" / variant
    macros_expected = MACROS_EXPECTED[arguments.design]

    try:
        figures = read_figures(reports / "6_pnr_figures.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        logged = router_count(logs / "5_2_route.log")
        if logged != drc:
            raise ReportError(f"the router logged {logged} violations and reported {drc}")
        exceptions = reset_exceptions(results / "6_final.sdc")
        stages = stage_times(logs)
    except ReportError as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 1

    # Figure, value, target and verdict
    rows = []

    def row(name, value, target="", met=None):
        verdict = "" if met is None else ("met" if met else "MISSED")
        rows.append((name, value, target, verdict))

    for corner in CORNERS:
        setup = figures[f"setup_wns_{corner}"]
        hold = figures[f"hold_wns_{corner}"]
        row(f"Setup WNS, {corner} (ps)", f"{setup:+.1f}", ">= 0", setup >= 0)
        row(f"Setup TNS, {corner} (ps)", f"{figures[f'setup_tns_{corner}']:.1f}")
        row(f"Hold WNS, {corner} (ps)", f"{hold:+.1f}", ">= 0", hold >= 0)
        row(f"Hold TNS, {corner} (ps)", f"{figures[f'hold_tns_{corner}']:.1f}")
        row(f"Reset paths, late, {corner} (ps)",
            f"{figures[f'reset_max_wns_{corner}']:+.1f}", ">= 0",
            figures[f"reset_max_wns_{corner}"] >= 0)
        row(f"Reset paths, early, {corner} (ps)",
            f"{figures[f'reset_min_wns_{corner}']:+.1f}", ">= 0",
            figures[f"reset_min_wns_{corner}"] >= 0)
    row("Reset exceptions in final constraints", str(len(exceptions)), "0", not exceptions)
    row("Router DRC violations", str(drc), "0", drc == 0)
    row("Unrouted nets", f"{figures['unrouted_nets']:.0f}", "0", figures["unrouted_nets"] == 0)
    row("Cells", f"{figures['cells']:,.0f}")
    row("Registers", f"{figures['registers']:,.0f}")
    row("Macros", f"{figures['macros']:.0f}", str(macros_expected),
        figures["macros"] == macros_expected)
    row("Core area (um2)", f"{figures['core_area_um2']:,.0f}")
    row("Cell area (um2)", f"{figures['cell_area_um2']:,.0f}")
    row("Macro area (um2)", f"{figures['macro_area_um2']:,.0f}")
    row("Utilization, cells and macros (%)", f"{figures['utilization_pct']:.1f}")
    row("Cell density outside macros (%)", f"{figures['cell_density_pct']:.1f}")

    width = max(len(name) for name, *_ in rows)
    print(f"{'Figure':<{width}}  {'Value':>12}  {'Target':>8}  Verdict")
    for name, value, target, verdict in rows:
        print(f"{name:<{width}}  {value:>12}  {target:>8}  {verdict}")
    for line in exceptions:
        print(f"  {line}")

    print()
    print(f"{'Stage':<28}  {'Wall (s)':>9}  {'Peak (MB)':>9}")
    for stage, wall, memory in stages:
        print(f"{stage:<28}  {wall:>9.1f}  {memory:>9.0f}")
    print(f"{'total':<28}  {sum(wall for _, wall, _ in stages):>9.1f}")

    missed = [name for name, _, _, verdict in rows if verdict == "MISSED"]
    if missed:
        print(f"pnr report: {len(missed)} figures missed their targets", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
