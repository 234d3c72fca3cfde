#!/usr/bin/env python3
"""Runs the test list in parallel and prints one line per run and a total."""

import argparse
import os
import resource
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def parse_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = {}
            words = []
            for word in line.split():
                key, sep, value = word.partition("=")
                if sep and key in ("name", "top", "seed", "timeout", "known", "group"):
                    fields[key] = value
                else:
                    words.append(word)
            if "name" not in fields or "top" not in fields:
                sys.exit(f"{path}:{number}: a run needs name= and top=")
            fields.setdefault("seed", "1")
            fields.setdefault("timeout", "600")
            fields.setdefault("group", "test")
            fields["words"] = words
            runs.append(fields)
    return runs


def run_one(run, build, sim):
    out = os.path.join(build, run["name"])
    os.makedirs(out, exist_ok=True)
    log_path = os.path.join(out, "sim.log")
    command = [sim, out, run["top"], run["seed"]] + run["words"]
    start = time.time()
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=int(run["timeout"])).returncode
            note = ""
        except subprocess.TimeoutExpired:
            code = -1
            note = " (wall-clock time-out)"
    with open(log_path, errors="replace") as log:
        text = log.read()
    # A run passes only when the simulator exits 0 and the bench says PASS.
    passed = code == 0 and "PASS" in text and "FAIL" not in text
    return run, passed, time.time() - start, note, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", default="build/regress")
    parser.add_argument("--sim", default="tools/sim.sh")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--group", action="append")
    parser.add_argument("--only", action="append")
    parser.add_argument("--step", action="append", default=[],
                        help="NAME=COMMAND run before the list and counted with it")
    args = parser.parse_args()

    passed = failed = known_failed = 0
    begin = time.time()
    for step in args.step:
        name, _, command = step.partition("=")
        start = time.time()
        code = subprocess.run(command, shell=True).returncode
        state = "PASS" if code == 0 else "FAIL"
        passed += code == 0
        failed += code != 0
        print(f"{state:20s} {name:36s} {time.time() - start:7.1f} s", flush=True)

    runs = parse_list(args.list)
    if args.group:
        runs = [r for r in runs if r["group"] in args.group]
    if args.only:
        runs = [r for r in runs if r["name"] in args.only]
    if not runs:
        sys.exit("no run selected")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for run, ok, seconds, note, log_path in pool.map(
                lambda r: run_one(r, args.build, args.sim), runs):
            known = run.get("known") == "1"
            if ok:
                state = "PASS"
                passed += 1
            elif known:
                state = "FAIL (known issue)"
                known_failed += 1
            else:
                state = "FAIL"
                failed += 1
            print(f"{state:20s} {run['name']:36s} {seconds:7.1f} s{note}  {log_path}",
                  flush=True)

    if known_failed:
        print(f"{known_failed} listed known-issue runs failed and are not counted below")
    # CPU time of every step and run, which decides how long a machine with
    # fewer cores needs
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time {(usage.ru_utime + usage.ru_stime) / 60:.1f} min, "
          f"wall time {(time.time() - begin) / 60:.1f} min")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
