#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover point coverage
# ============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
import tomllib
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from dataclasses import dataclass
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[1]
SUITE_DIR = ROOT / "dv" / "suites"
RUN_DIR = ROOT / "build" / "sim"
RTL_GLOBS = ("rtl/*.sv", "rtl/common/*.sv")
MINIMUM_PERCENT = 90.0


# ============================================================================
# Blocks
# ============================================================================
@dataclass(frozen=True)
class Block:
    name: str
    filelist: str
    suites: tuple
    plan: str
    checkers: str = ""


# Each block is measured on its own suites over the RTL files of its file
# list, so a file shared by both blocks gets a figure in each. The router's
# system suites also run the neuron engine, which they do not count for.
BLOCKS = (
    Block("pb_core", "rtl/pb_core.f", ("top_*", "unit_*"), "doc/verification*.rst"),
    Block("router", "rtl/pb_mesh_router.f", ("mesh_*",), "doc/mesh_verification.rst", "rtl/chk/pb_mesh_*_chk.sv"),
)
SUITE_GLOBS = tuple(pattern for block in BLOCKS for pattern in block.suites)

# A block that is not yet measured, by its file list, with the reason that
# every report prints. Files that only such a block names are left out of the
# check that every RTL file belongs to a measured block.
NOT_MEASURED = (
    ("rtl/pb_plast.f", "the plasticity engine's coverage is not yet measured, "
                       "and its suites run on the simulator of record only"),
)

# Suites of a measured block that do not run on Verilator, with the reason
# that every report prints
NOT_RUN = {
    "mesh_grid8": "it repeats the idle barrier test of mesh_grid4 on an 8 by 8 mesh for its figure, "
                  "and the Verilator build of 64 routers takes over six minutes",
}


# ============================================================================
# Simulation runs
# ============================================================================
def run_suites(build, jobs):
    """Runs every suite on Verilator with coverage. Returns the runner's output lines."""
    env = dict(os.environ, LINE_COVERAGE="1")

    # The top-level suites compile the same C++ model, so a compiler cache
    # cuts each build after the first from minutes to seconds.
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(build / "ccache"), CCACHE_BASEDIR=str(ROOT),
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    else:
        print("note   no ccache on PATH, so every suite compiles its model in full")

    command = [sys.executable, str(ROOT / "dv" / "run.py"), "--sim", "verilator", "-j", str(jobs)]
    command += [argument for pattern in SUITE_GLOBS for argument in ("--suite", pattern)]
    with open(build / "runs.log", "w") as log:
        subprocess.run(command, cwd=ROOT, env=env, stdin=subprocess.DEVNULL, stdout=log, stderr=subprocess.STDOUT)
    return (build / "runs.log").read_text().splitlines()


def suite_folders(block, started, problems):
    """Run folder of every suite of a block, each checked for a fresh coverage.dat."""
    folders = []
    for path in sorted({path for pattern in block.suites for path in SUITE_DIR.glob(f"{pattern}.toml")}):
        with open(path, "rb") as handle:
            simulators = tomllib.load(handle).get("simulators", ["sim"])
        folder = RUN_DIR / path.stem / "verilator"
        data = folder / "coverage.dat"
        if path.stem in NOT_RUN and "verilator" not in simulators:
            continue
        if "verilator" not in simulators:
            problems.append(f"suite {path.stem} does not run on Verilator")
        elif not data.is_file() or data.stat().st_mtime < started:
            problems.append(f"suite {path.stem} wrote no coverage.dat in this run")
        else:
            folders.append(folder)
    if not folders and not problems:
        problems.append(f"no suite matches {', '.join(block.suites)}")
    return folders


# ============================================================================
# Line and branch points
# ============================================================================
def rtl_files():
    return sorted(str(path.relative_to(ROOT)) for pattern in RTL_GLOBS for path in ROOT.glob(pattern))


def block_files(block, problems):
    """RTL files named in the block's file list, in rtl/ or rtl/common/."""
    path = ROOT / block.filelist
    if not path.is_file():
        problems.append(f"no file list {block.filelist}")
        return []
    names = set()
    for row in path.read_text().splitlines():
        row = row.split("//")[0].strip()
        if row.endswith(".sv") and any(Path(row).match(pattern) for pattern in RTL_GLOBS):
            names.add(os.path.normpath(row))
    missing = sorted(name for name in names if not (ROOT / name).is_file())
    problems.extend(f"{block.filelist} names {name}, which does not exist" for name in missing)
    if not names:
        problems.append(f"{block.filelist} names no RTL file")
    return sorted(names - set(missing))


def line_span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, files, kinds=("line", "branch")):
    """Sums Verilator's points over instances, keyed by file, line, column and kind."""
    points = defaultdict(lambda: {"count": 0, "lines": set()})
    for row in path.read_text().splitlines():
        if not row.startswith("C '"):
            continue
        key, count = row[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
        name = os.path.normpath(fields["f"])
        if fields.get("t") not in kinds or name not in files:
            continue
        line = int(fields["l"])
        point = points[(name, line, int(fields.get("n", 0)), fields["t"], fields.get("o", ""))]
        point["count"] += int(count)
        if "S" in fields:
            point["lines"] |= line_span(fields["S"])
        elif fields["t"] == "line":
            point["lines"].add(line)
    return points


# ============================================================================
# Exclusions
# ============================================================================
def read_exclusions(path, files, problems):
    entries = []
    for number, row in enumerate(path.read_text().splitlines(), 1):
        row = row.strip()
        if not row or row.startswith("#"):
            continue
        parts = row.split(maxsplit=2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) > 1 else None
        if len(parts) < 3 or not match:
            problems.append(f"{path.name} line {number}: expected file, line or range, and reason")
            continue
        if parts[0] not in files:
            problems.append(f"{path.name} line {number}: {parts[0]} is not an RTL file")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        entries.append({"file": parts[0], "lines": set(range(first, last + 1)), "reason": parts[2], "row": number})
    return entries


def matching(entries, name, line):
    return {entry["row"] for entry in entries if entry["file"] == name and line in entry["lines"]}


# ============================================================================
# Per-file figures
# ============================================================================
def measure(points, entries, files):
    """Returns per-file line hits and branch points, with exclusions taken out."""
    lines = {name: {} for name in files}
    branches = {name: [] for name in files}
    used = set()

    for (name, line, column, kind, comment), point in points.items():
        for number in point["lines"]:
            rows = matching(entries, name, number)
            used |= rows
            if not rows:
                lines[name][number] = max(lines[name].get(number, 0), point["count"])
        if kind != "branch":
            continue
        rows = matching(entries, name, line)
        used |= rows
        if not rows:
            branches[name].append((line, column, comment, point["count"]))
    return lines, branches, used


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ============================================================================
# Cover points
# ============================================================================
def plan_points(block):
    """Cover point names from the Cover points tables of the block's verification documents."""
    names = set()
    for path in sorted(ROOT.glob(block.plan)):
        rows = path.read_text().splitlines()
        section = ""
        for index, row in enumerate(rows):
            below = rows[index + 1] if index + 1 < len(rows) else ""
            if row.strip() and re.fullmatch(r"([=\-~^])\1{2,}", below) and len(below) >= len(row):
                section = row.strip()
            match = re.fullmatch(r"\s+\* - ``([a-z_]+\.[a-z_]+)``", row)
            if section == "Cover points" and match:
                names.add(match.group(1))
    return names


def exports(folder, started):
    found = list(folder.glob("cover_points.xml")) + list(folder.glob("*.yml")) + list(folder.glob("*.yaml"))
    return sorted(path for path in found if path.stat().st_mtime >= started)


def read_bins(paths):
    """Bin hits of every cover point in the exported databases, and the hits each bin needs."""
    bins = defaultdict(lambda: defaultdict(int))
    needed = defaultdict(lambda: 1)
    for path in paths:
        if path.suffix != ".xml":
            for name, item in (yaml.safe_load(path.read_text()) or {}).items():
                for bin_name, hits in (item.get("bins:_hits") or {}).items():
                    bins[name][str(bin_name)] += int(hits)
                needed[name] = max(needed[name], int(item.get("at_least", 1)))
            continue
        root = ElementTree.parse(path).getroot()
        for point in root.iter():
            for child in point:
                if "bin" in child.attrib and "hits" in child.attrib:
                    bins[point.get("abs_name")][child.get("bin")] += int(child.get("hits"))
                    needed[point.get("abs_name")] = max(needed[point.get("abs_name")], int(point.get("at_least", 1)))
    return bins, needed


# ============================================================================
# Cover properties
# ============================================================================
def checker_files(block):
    if not block.checkers:
        return []
    return sorted(str(path.relative_to(ROOT)) for path in ROOT.glob(block.checkers))


def cover_properties(block, data, problems):
    """Hits of every cover property in the block's checkers, summed over instances.

    Every property in the source must have exactly one point in the data,
    so a checker left out of a build or a property Verilator did not count
    fails the run instead of shrinking the list."""
    files = checker_files(block)
    if not files:
        return []
    points = read_points(data, set(files), kinds=("user",)) if data.is_file() else {}
    found = []
    for name in files:
        text = "\n".join(row.split("//")[0] for row in (ROOT / name).read_text().splitlines())
        written = len(re.findall(r"\bcover\s+property\b", text))
        counted = sorted((line, comment, point["count"]) for (file, line, _, _, comment), point in points.items()
                         if file == name)
        if len(counted) != written:
            problems.append(f"{name} holds {written} cover properties, and the data {len(counted)}")
        found += [(name, line, comment, hits) for line, comment, hits in counted]
    return found


# ============================================================================
# Report
# ============================================================================
def source_line(name, number):
    try:
        return (ROOT / name).read_text().splitlines()[number - 1].strip()
    except IndexError:
        return "(past the end of the file)"


def write_details(path, lines, branches, entries, merged, plan, properties):
    with open(path, "w") as out:
        for name in lines:
            missed_lines = sorted(number for number, count in lines[name].items() if count == 0)
            missed_branches = sorted(item for item in branches[name] if item[3] == 0)
            if not missed_lines and not missed_branches:
                continue
            out.write(f"== {name}\n")
            for number in missed_lines:
                out.write(f"line   {number:5} {source_line(name, number)}\n")
            for line, column, comment, _ in missed_branches:
                out.write(f"branch {line:5} col {column:3} {comment:10} {source_line(name, line)}\n")
        out.write("== exclusions\n")
        for entry in entries:
            if entry["file"] not in lines:
                continue
            span = f"{min(entry['lines'])}-{max(entry['lines'])}"
            out.write(f"{entry['file']}:{span} {entry['reason']}\n")
            for number in sorted(entry["lines"]):
                out.write(f"    {number:5} {source_line(entry['file'], number)}\n")
        out.write("== cover points\n")
        for name in sorted(plan):
            for bin_name, hits in merged.get(name, {}).items():
                out.write(f"{name:24} {bin_name:36} {hits}\n")
        if properties:
            out.write("== cover properties\n")
        for name, line, comment, hits in properties:
            out.write(f"{name}:{line:<5} {comment:32} {hits}\n")


def merge(folders, output, problems):
    output.unlink(missing_ok=True)
    if not folders:
        return
    command = ["verilator_coverage", "--write", str(output)] + [str(folder / "coverage.dat") for folder in folders]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    except OSError as error:
        problems.append(f"verilator_coverage did not start: {error}")
        return
    if result.returncode != 0:
        problems.append(f"verilator_coverage exit {result.returncode}: {result.stderr.strip()[:200]}")


def report_block(block, args, started, entries, common_problems):
    """Prints the figures of one block and returns its checks."""
    run_problems = []
    code_problems = []
    print(f"== {block.name}")
    folders = suite_folders(block, started, run_problems)
    files = block_files(block, code_problems)
    code_problems += common_problems

    # Merge
    folder = args.build / block.name
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    merge(folders, data, code_problems)
    points = read_points(data, set(files)) if data.is_file() else {}
    lines, branches, used = measure(points, entries, files)
    for entry in entries:
        if entry["file"] in files and entry["row"] not in used:
            code_problems.append(f"exclusion {entry['file']} line {min(entry['lines'])} covers no point")

    # Per file
    totals = [0, 0, 0, 0]
    for name in files:
        line_hit = sum(count > 0 for count in lines[name].values())
        branch_hit = sum(item[3] > 0 for item in branches[name])
        figures = (line_hit, len(lines[name]), branch_hit, len(branches[name]))
        totals = [total + figure for total, figure in zip(totals, figures)]
        if not figures[1] and not figures[3]:
            if re.search(r"(?m)^\s*always(_ff|_comb|_latch)?\b", (ROOT / name).read_text()):
                code_problems.append(f"{name} has no coverage points, so it was never built with coverage")
            print(f"{name:36} no procedural code")
            continue
        print(f"{name:36} lines {percent(line_hit, figures[1]):5.1f}% {line_hit:5}/{figures[1]:<5}"
              f" branches {percent(branch_hit, figures[3]):5.1f}% {branch_hit:5}/{figures[3]:<5}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':36} lines {line_total:5.1f}% {totals[0]:5}/{totals[1]:<5}"
          f" branches {branch_total:5.1f}% {totals[2]:5}/{totals[3]:<5}")
    print(f"{sum(entry['file'] in files for entry in entries)} exclusions in the block's files")

    # Cover points and properties
    plan = plan_points(block)
    merged, needed = read_bins([path for folder in folders for path in exports(folder, started)])
    absent = sorted(name for name in plan if name not in merged)
    unhit = [f"{name}.{bin_name}" for name in sorted(plan) for bin_name, hits in merged.get(name, {}).items()
             if hits < needed[name]]
    bin_count = sum(len(merged.get(name, {})) for name in plan)
    property_problems = []
    properties = cover_properties(block, data, property_problems)
    unreached = [f"{name}:{line} {comment}" for name, line, comment, hits in properties if hits == 0]
    write_details(folder / "uncovered.txt", lines, branches, entries, merged, plan, properties)

    # Checks
    for problem in run_problems + code_problems + property_problems:
        print(f"error  {problem}")
    label = f"{block.name}: "
    fault = " after errors" if run_problems + code_problems else ""
    checks = [
        (not run_problems + code_problems and line_total >= MINIMUM_PERCENT and totals[1] > 0,
         f"{label}line coverage {line_total:.1f}% (at least {MINIMUM_PERCENT:.0f}%){fault}"),
        (not run_problems + code_problems and branch_total >= MINIMUM_PERCENT and totals[3] > 0,
         f"{label}branch coverage {branch_total:.1f}% (at least {MINIMUM_PERCENT:.0f}%){fault}"),
    ]
    text = (f"{label}cover points: {len(plan) - len(absent)} of {len(plan)} in the test plan exported,"
            f" {bin_count - len(unhit)} of {bin_count} bins hit")
    if block.checkers:
        text += f", {len(properties) - len(unreached)} of {len(properties)} cover properties reached"
    fault = " after errors" if run_problems + property_problems else ""
    checks.append((not run_problems + property_problems and bool(plan) and not absent and not unhit
                   and not unreached, text + fault))
    for good, text in checks:
        print(f"{'PASS' if good else 'FAIL':6} {text}")
    if absent:
        print(f"       not exported: {', '.join(absent)}")
    if unhit:
        print(f"       unhit: {', '.join(unhit)}")
    if unreached:
        print(f"       not reached: {', '.join(unreached)}")
    print(f"       details: {(folder / 'uncovered.txt').relative_to(ROOT)}")
    return checks


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point coverage of the RTL.")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "cov", help="output folder (build/cov)")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("-j", type=int, default=2, help="suites run in parallel (2)")
    parser.add_argument("--no-run", action="store_true", help="report on the data of the last run")
    args = parser.parse_args()
    args.build = args.build.resolve()
    args.exclusions = args.exclusions.resolve()
    args.build.mkdir(parents=True, exist_ok=True)

    # Runs
    stamp = args.build / "started"
    if not args.no_run:
        stamp.write_text(time.ctime() + "\n")
        output = run_suites(args.build, args.j)
        for row in output:
            if row.startswith(("FAIL ", "XPASS ")) or " log: " in row or re.fullmatch(r"\d+ runs in \d+ s", row):
                print(row)
        closing = [row for row in output if re.fullmatch(r"\d+ passed, \d+ failed", row)]
        print(f"tests on Verilator: {closing[-1] if closing else 'runner gave no count'}")
    if not stamp.is_file():
        print("FAIL   no earlier run in this build folder")
        print(f"coverage: 0 passed, {3 * len(BLOCKS)} failed")
        return 1
    started = stamp.stat().st_mtime - 1

    # Exclusions and files outside every block fail both blocks
    measured = set()
    for block in BLOCKS:
        measured |= set(block_files(block, []))
    left_out = set()
    for filelist, reason in NOT_MEASURED:
        names = block_files(Block(filelist, filelist, (), ""), [])
        left_out |= set(names) - measured
        print(f"not measured: {filelist}, {reason}")
    for suite, reason in NOT_RUN.items():
        print(f"not run on Verilator: suite {suite}, because {reason}")
    common_problems = [f"{name} is in no block's file list, so it is not measured"
                       for name in rtl_files() if name not in measured | left_out]
    entries = []
    if args.exclusions.is_file():
        entries = read_exclusions(args.exclusions, measured, common_problems)
    else:
        common_problems.append(f"no exclusion file {args.exclusions.relative_to(ROOT)}")

    checks = []
    for block in BLOCKS:
        checks += report_block(block, args, started, entries, common_problems)

    passed = sum(good for good, _ in checks)
    print(f"coverage: {passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
