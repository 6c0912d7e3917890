#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a copy and runs its test
# ============================================================================

import argparse
import concurrent.futures
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
RESULT = re.compile(r"^(PASS|FAIL|XFAIL|XPASS)\s+\S+/\S+\s+(\S+)\s*(.*)$")
SUITE_ERROR = re.compile(r"^FAIL\s+\S+: ")

# Rows whose test starts with one of these run their whole suite and may survive
SURVIVORS = ("waived", "equivalent")


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    listed = subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
        cwd=ROOT, capture_output=True, text=True, check=True).stdout.split("\n")
    for name in filter(None, listed):
        source = ROOT / name
        if source.is_file():
            (target / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target / name)


def find_line(lines, row):
    """Index of the row's line: at its number, or where the same text moved to if it is unique."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    moved = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return moved[0] if len(moved) == 1 else None


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = find_line(lines, row)
    if number is None:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def select_test(row, tree):
    if not row["test"] or row["test"].startswith(SURVIVORS):
        return
    suite = tree / "dv" / "suites" / f"{row['suite']}.toml"
    # the list may run over several lines
    text = re.sub(r"(?ms)^testcases\s*=\s*\[.*?\]\s*\n", "", suite.read_text())
    suite.write_text(text + f'\ntestcases = ["{row["test"]}"]\n')


def run_one(row, python):
    tree = WORK / f"m{int(row['id']):02d}"
    copy_tree(tree)
    if not apply(row, tree):
        return row, "GONE", "the old text is no longer on its line or on one other line"
    select_test(row, tree)
    process = subprocess.run(
        [python, "dv/run.py", "--suite", row["suite"], "--sim", "sim", "-j", "1"],
        cwd=tree, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    (tree / "mutant.log").write_text(process.stdout + process.stderr)

    if any(SUITE_ERROR.match(line) for line in process.stdout.splitlines()):
        return row, "NOBUILD", "the suite file did not load, which is no kill"

    failures = []
    for line in process.stdout.splitlines():
        match = RESULT.match(line)
        if match and match.group(1) == "FAIL":
            failures.append((match.group(2), match.group(3)))
    caught = [name for name, detail in failures if not name.endswith("(run)")]
    if caught:
        return row, "KILLED", caught[0]
    if any("no test results" in detail for _, detail in failures):
        return row, "NOBUILD", "no test results (build error or crash), which is no kill"
    return row, "SURVIVED", "timed out" if failures else "every test passed"


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of mutants/mutants.tsv.")
    parser.add_argument("--unit", action="append", default=[], help="only mutants of this unit")
    parser.add_argument("--id", action="append", default=[], help="only this mutant")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--python", default=sys.executable)
    args = parser.parse_args()

    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    rows = [row for row in rows
            if (not args.unit or row["unit"] in args.unit) and (not args.id or row["id"] in args.id)]

    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        jobs = [pool.submit(run_one, row, args.python) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, detail = job.result()
            waived = row["test"].startswith(SURVIVORS)
            if verdict == "KILLED" or (verdict == "SURVIVED" and waived):
                killed += 1
                status = "PASS"
            else:
                failed += 1
                status = "FAIL"
            print(f"{status:6} m{int(row['id']):02d} {row['unit']:12} {verdict:8} {detail}")
            sys.stdout.flush()
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
