#!/usr/bin/env python3
# ============================================================================
# equiv.py : equivalence proofs of surviving mutants
# ============================================================================

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import time

from run import ROOT, TABLE, apply

WORK = ROOT / "build" / "mutants" / "equiv"
CONFIGS = ROOT / "mutants"

# Mutant, its proof, and a control: edits on the same path that the same
# proof must refute, to show that it can see a difference there
PROOFS = {
    "5": ("m05.eqy", [{
        "line": "96",
        "old": "&& (COUNT_W'(entry) < COUNT_W'(way_offset_s1[way]) + way_count_s1[way])) begin",
        "new": "&& (COUNT_W'(entry) <= COUNT_W'(way_offset_s1[way]) + way_count_s1[way])) begin",
    }]),
    "20": ("m20.eqy", [{}, {
        "line": "192",
        "old": "assign nstate_tport_rdata = ram_rdata & StateMask;",
        "new": "assign nstate_tport_rdata = ram_rdata;",
    }]),
}

# eqy leaves one of these files in its run folder
OUTCOMES = ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")


def run_proof(edits, config, label, jobs, timeout):
    folder = WORK / label
    if folder.exists():
        shutil.rmtree(folder)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", folder / side / "rtl")
    if not all(apply(row, folder / "gate") for row in edits):
        return "GONE", "a line no longer holds the old text"

    # eqy runs its parts through make, so a time-out ends the whole group
    start = time.monotonic()
    with open(folder / "eqy.log", "w") as log:
        process = subprocess.Popen(
            ["eqy", "-f", "-j", str(jobs), "-d", "run", str(CONFIGS / config)],
            cwd=folder, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
            start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", f"no answer after {timeout} s"
    seconds = time.monotonic() - start

    found = [outcome for outcome in OUTCOMES if (folder / "run" / outcome).exists()]
    outcome = found[0] if len(found) == 1 else "ERROR"
    if outcome == "PASS" and process.returncode != 0:
        outcome = "ERROR"
    return outcome, f"{seconds:.0f} s, log {folder.relative_to(ROOT)}/eqy.log"


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent to the RTL with eqy.")
    parser.add_argument("--id", action="append", default=[], help="only this mutant")
    parser.add_argument("--control", action="store_true",
                        help="also run each proof on its control fault, which must be refuted")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per proof")
    args = parser.parse_args()

    with open(TABLE, newline="") as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}

    if shutil.which("eqy") is None:
        print("FAIL   eqy is not installed")
        print("mutants-equiv: 0 passed, 1 failed")
        return 1

    passed = failed = 0
    for mutant, (config, control) in PROOFS.items():
        if args.id and mutant not in args.id:
            continue
        name = f"m{int(mutant):02d}"
        runs = [([rows[mutant]], name, "PASS", "proved equivalent")]
        if args.control:
            edits = [dict(rows[mutant], **change) for change in control]
            runs.append((edits, f"{name}-control", "FAIL", "control refuted"))
        for edits, label, expected, wanted in runs:
            outcome, detail = run_proof(edits, config, label, args.j, args.timeout)
            ok = outcome == expected
            passed, failed = passed + ok, failed + (not ok)
            verdict = wanted if ok else f"{outcome}, expected {wanted}"
            print(f"{'PASS' if ok else 'FAIL':6} {label:12} {verdict} ({detail})")
            sys.stdout.flush()

    print(f"mutants-equiv: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
