#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test.

A mutant is killed when its test fails in simulation: a failed check, an
assertion or the cycle watchdog. A build error or a wall-clock time-out is
not a kill. A row whose test column starts with "equivalent:" is a mutant
that cannot change any output; its proof in dv/mutants/equiv is run instead.
Rows marked waived are reported but not run.
"""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

COPIED = ("rtl", "dv", "tools")
SIM_STARTED = ("TEST ", "PASS", "FAIL", "Assertion", "assertion", "watchdog")


def read_table(path):
    with open(path) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        return [dict(zip(header, line.rstrip("\n").split("\t"))) for line in handle if line.strip()]


def apply_mutant(lines, row):
    # Edits above a drawn line move it, so we take the matching line nearest
    # to the recorded number.
    recorded = int(row["line"]) - 1
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    number = min(matches, key=lambda n: abs(n - recorded))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    return lines[:number] + [indent + row["new"] + "\n"] + lines[number + 1:]


def run_mutant(row, build, sim):
    root = os.path.join(build, row["id"])
    shutil.rmtree(root, ignore_errors=True)
    for folder in COPIED:
        shutil.copytree(folder, os.path.join(root, folder))
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = apply_mutant(handle.readlines(), row)
    if lines is None:
        return row, "line gone"
    with open(path, "w") as handle:
        handle.writelines(lines)

    result = subprocess.run(
        [sys.executable, "dv/scripts/regress.py", "--list", "dv/tests.txt", "--build",
         "build/regress", "--sim", sim, "--jobs", "1", "--only", row["test"]],
        cwd=root, capture_output=True, text=True)
    if result.returncode == 0:
        return row, "survived"
    log_path = os.path.join(root, "build/regress", row["test"], "sim.log")
    log = open(log_path, errors="replace").read() if os.path.exists(log_path) else ""
    if "wall-clock time-out" in result.stdout:
        return row, "time-out"
    if any(word in log for word in SIM_STARTED):
        return row, "killed"
    return row, "did not build"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--sim", default="tools/sim.sh")
    parser.add_argument("--units", nargs="*", help="only the rows of these units")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    sim = os.path.abspath(args.sim)

    rows = read_table(args.table)
    if args.units:
        rows = [r for r in rows if r["file"].split("/")[1] in args.units]
    waived = [r for r in rows if r["test"].startswith("waived")]
    proofs = [r for r in rows if r["test"].startswith("equivalent")]
    rows = [r for r in rows if not r["test"].startswith(("waived", "equivalent"))]

    counts = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_mutant(r, args.build, sim), rows):
            counts[outcome] = counts.get(outcome, 0) + 1
            print(f"{outcome:14s} {row['id']} {row['file']}:{row['line']} {row['operator']} "
                  f"({row['test']})", flush=True)
    proved = 0
    for row in proofs:
        code = subprocess.run([sys.executable, "dv/mutants/equiv/equiv.py", row["id"]],
                              capture_output=True, text=True).returncode
        outcome = "proved" if code == 0 else "proof failed"
        proved += code == 0
        print(f"{outcome:14s} {row['id']} {row['file']}:{row['line']} {row['operator']}", flush=True)
    for row in waived:
        print(f"{'waived':14s} {row['id']} {row['file']}:{row['line']} {row['test']}")

    killed = counts.get("killed", 0)
    missed = len(rows) - killed
    print(f"mutants: {killed} killed, {counts.get('survived', 0)} survived, "
          f"{counts.get('did not build', 0)} did not build, {counts.get('time-out', 0)} timed out, "
          f"{counts.get('line gone', 0)} lines gone, {proved} of {len(proofs)} proved equivalent, "
          f"{len(waived)} waived")
    return 1 if missed or proved != len(proofs) else 0


if __name__ == "__main__":
    sys.exit(main())
