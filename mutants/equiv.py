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

# Window accesses taken while a step runs, which the proof of m74 and m75
# must then refute
WINDOW_UNREFUSED = {
    "file": "rtl/pb_plast_regs.sv",
    "line": "283",
    "old": "if (addr_window && engine_busy) setup_refused = 1'b1;",
    "new": "if (addr_window && engine_busy) setup_refused = 1'b0;",
}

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
    "74": ("m74.sby", [{}, WINDOW_UNREFUSED]),
    "75": ("m74.sby", [{}, WINDOW_UNREFUSED]),
    "84": ("m84.eqy", [{
        "line": "404",
        "old": "weight_new_s2 = floor_s2 > SUM_W'(regs_wb_rule.wmax) ? regs_wb_rule.wmax : WEIGHT_W'(floor_s2);",
        "new": "weight_new_s2 = floor_s2 >= SUM_W'(regs_wb_rule.wmax) - 1 ? regs_wb_rule.wmax : WEIGHT_W'(floor_s2);",
    }]),
    "85": ("m85.eqy", [{}, {
        "line": "325",
        "old": "flight_done_q[alloc_index] <= 1'b0;",
        "new": "flight_done_q[alloc_index] <= 1'b1;",
    }]),
}

# eqy and SymbiYosys leave one of these files in their run folder
OUTCOMES = ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")


def run_proof(edits, config, label, jobs, timeout):
    folder = WORK / label
    if folder.exists():
        shutil.rmtree(folder)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", folder / side / "rtl")
    if not all(apply(row, folder / "gate") for row in edits):
        return "GONE", "a line no longer holds the old text"

    # eqy runs its parts through make, so a time-out ends the whole group.
    # A proof that eqy cannot carry is an .sby file, run on the mutant alone.
    tool = "sby" if config.endswith(".sby") else "eqy"
    start = time.monotonic()
    with open(folder / f"{tool}.log", "w") as log:
        process = subprocess.Popen(
            [tool, "-f", "-j", str(jobs), "-d", "run", str(CONFIGS / config)],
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
    return outcome, f"{seconds:.0f} s, log {folder.relative_to(ROOT)}/{tool}.log"


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent to the RTL with eqy or SymbiYosys.")
    parser.add_argument("--id", action="append", default=[], help="only this mutant")
    parser.add_argument("--control", action="store_true",
                        help="also run each proof on its control fault, which must be refuted")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per proof")
    args = parser.parse_args()

    with open(TABLE, newline="") as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}

    missing = [tool for tool in ("eqy", "sby") if shutil.which(tool) is None]
    if missing:
        print(f"FAIL   {' and '.join(missing)} not installed")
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
