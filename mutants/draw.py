#!/usr/bin/env python3
# ============================================================================
# draw.py : draws mutant lines and faults into the table
# ============================================================================

import argparse
import csv
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "suite", "test"]

# unit: (files, suite whose tests must catch its mutants)
UNITS = {
    "common":       (["rtl/common/pb_fifo.sv", "rtl/common/pb_skid.sv"], "unit_common"),
    "ingress":      (["rtl/pb_ingress.sv"], "top_accum"),
    "syn_fetch":    (["rtl/pb_syn_fetch*.sv"], "unit_syn_fetch"),
    "bank_router":  (["rtl/pb_bank_router.sv"], "top_accum"),
    "ring_bank":    (["rtl/pb_ring_bank*.sv"], "unit_ring_bank"),
    "neuron_lane":  (["rtl/pb_neuron_lane.sv"], "top_step"),
    "spike_egress": (["rtl/pb_spike_egress.sv"], "top_step"),
    "step_seq":     (["rtl/pb_step_seq.sv"], "top_step"),
    "regs":         (["rtl/pb_regs.sv"], "top_regs"),
    "table_port":   (["rtl/pb_table_port*.sv"], "top_accum"),
    "mesh_inject":  (["rtl/pb_mesh_inject.sv"], "mesh_router"),
    "mesh_input":   (["rtl/pb_mesh_input.sv"], "mesh_router"),
    "mesh_switch":  (["rtl/pb_mesh_switch.sv"], "mesh_router"),
    "mesh_output":  (["rtl/pb_mesh_output.sv"], "mesh_router"),
    "mesh_eject":   (["rtl/pb_mesh_eject.sv"], "mesh_router"),
    "mesh_barrier": (["rtl/pb_mesh_barrier.sv"], "mesh_router"),
    "mesh_regs":    (["rtl/pb_mesh_regs.sv"], "mesh_regs"),
    "plast_tap":    (["rtl/pb_plast_tap.sv"], "plast_modes"),
    "plast_seq":    (["rtl/pb_plast_seq.sv"], "plast_modes"),
    "plast_trace":  (["rtl/pb_plast_trace.sv"], "plast_corners"),
    "plast_sweep":  (["rtl/pb_plast_sweep.sv"], "plast_corners"),
    "plast_wb":     (["rtl/pb_plast_wb*.sv"], "plast_reset"),
    "plast_regs":   (["rtl/pb_plast_regs.sv"], "plast_regs"),
}

# Fixed operator list: the first one that applies to a drawn line is used.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "&"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"!(?=[A-Za-z_(])", ""),
    (r"~(?=[A-Za-z_(])", ""),
]

# A line is data when the value it assigns is a datapath value, else control.
DATA = re.compile(
    r"^\s*(assign\s+)?[\w\[\].]*(data|charge|weight|membrane|sum|addr|word|entry|contrib|threshold|"
    r"decay|product|value|slot|neuron|leak|level|delta|triple|rdata|wdata|base|length|index|"
    r"mask|flit|axon|region|record|beat|counter|count)\w*"
)
SKIP = re.compile(
    r"^\s*(//|input|output|inout|logic|wire|reg|localparam|parameter|typedef|module|endmodule|import|"
    r"package|assert|assume|cover|property|function|endfunction|for\s*\(genvar|`)"
)


def candidates(unit):
    lines = {"control": [], "data": []}
    for pattern in UNITS[unit][0]:
        for path in sorted(ROOT.glob(pattern)):
            in_reset = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//")[0]
                if "rst_n" in code:
                    in_reset = True
                    continue
                if in_reset and "end" in code:
                    in_reset = False
                if in_reset or SKIP.match(code) or ": g_" in code or not fault(code):
                    continue
                kind = "data" if DATA.match(code) else "control"
                lines[kind].append(f"{path.relative_to(ROOT)}:{number}")
    return lines


def fault(code):
    for pattern, replacement in OPERATORS:
        mutated, count = re.subn(pattern, replacement, code, count=1)
        if count:
            return mutated
    return None


def shuffle_pick(items, seed):
    # shuf with a fixed byte stream makes the draw repeatable
    with tempfile.NamedTemporaryFile() as source:
        source.write((str(seed) * 4096).encode())
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", "1", f"--random-source={source.name}"],
            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.strip()


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into mutants/mutants.tsv.")
    parser.add_argument("--unit", action="append", required=True, help="unit to draw for, repeatable")
    parser.add_argument("--control", type=int, default=2, help="control lines per unit")
    parser.add_argument("--data", type=int, default=1, help="data lines per unit")
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with open(TABLE, newline="") as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {f"{row['file']}:{row['line']}" for row in rows}

    # Edits above a drawn line move it, so a line whose text is already in the
    # table is taken wherever it now stands.
    for row in rows:
        for number, text in enumerate((ROOT / row["file"]).read_text().splitlines(), start=1):
            if text.strip() == row["old"]:
                taken.add(f"{row['file']}:{number}")
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)

    for unit in args.unit:
        pool = candidates(unit)
        for kind, quota in (("control", args.control), ("data", args.data)):
            for draw in range(quota):
                free = [item for item in pool[kind] if item not in taken]
                if not free:
                    sys.exit(f"{unit}: no {kind} line left to draw")
                where = shuffle_pick(free, args.seed + next_id)
                taken.add(where)
                file, line = where.rsplit(":", 1)
                old = (ROOT / file).read_text().splitlines()[int(line) - 1]
                rows.append({
                    "id": str(next_id), "unit": unit, "class": kind, "file": file, "line": line,
                    "old": old.strip(), "new": fault(old.split("//")[0]).strip(),
                    "suite": UNITS[unit][1], "test": "",
                })
                next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
