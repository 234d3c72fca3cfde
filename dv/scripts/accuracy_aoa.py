#!/usr/bin/env python3
"""Pools the angle error of the angle-of-arrival accuracy runs of one group."""

import argparse
import os
import re
import sys

FIELDS = ("channel", "frames", "angles", "not_ok", "missing", "dropped", "sum_square_deg2",
          "worst_deg", "rms_deg", "periods", "extremes", "cal_error_units")
LINE = re.compile(r"^ACCURACY_AOA " + r" ".join(f"{name}=(\\S+)" for name in FIELDS) + r"\s*$")


def runs_of(test_list, group):
    """Returns (name, frames asked) for each run of the group."""
    runs = []
    with open(test_list) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if f"group={group}" not in words:
                continue
            name = next(word[5:] for word in words if word.startswith("name="))
            frames = [int(word[8:]) for word in words if word.startswith("+FRAMES=")]
            runs.append((name, frames[0] if frames else None))
    return runs


def read_run(path):
    """Returns the fields of the run's ACCURACY_AOA line, whether it passed, and any problem."""
    found = []
    passed = False
    try:
        with open(path, errors="replace") as log:
            for text in log:
                match = LINE.match(text)
                if match:
                    found.append(dict(zip(FIELDS, match.groups())))
                elif text.startswith("ACCURACY_AOA"):
                    return None, False, f"unparsed line: {text.strip()}"
                if text.startswith("TEST aoa_accuracy PASS"):
                    passed = True
    except OSError as error:
        return None, False, f"no log ({error.strerror})"
    if len(found) != 1:
        return None, passed, f"{len(found)} ACCURACY_AOA lines"
    return found[0], passed, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", default="build/regress")
    parser.add_argument("--group", required=True)
    parser.add_argument("--frames", type=int, required=True, help="frames the pool must hold")
    parser.add_argument("--target", type=float, help="RMS limit in degrees; none reports only")
    args = parser.parse_args()

    runs = runs_of(args.list, args.group)
    if not runs:
        print(f"accuracy: no run of group {args.group} in {args.list}")
        return 1

    problems = []
    frames = angles = not_ok = missing = dropped = extremes = 0
    squares = 0.0
    worst = 0.0
    worst_run = "none"
    periods = []
    calibration = []
    for name, asked in runs:
        fields, passed, problem = read_run(os.path.join(args.build, name, "sim.log"))
        if fields is None:
            problems.append(f"{name}: {problem}")
            continue
        if not passed:
            problems.append(f"{name}: the run did not pass")
        run_frames = int(fields["frames"])
        run_angles = int(fields["angles"])
        if asked is not None and run_frames != asked:
            problems.append(f"{name}: {run_frames} frames run, {asked} asked")
        if run_angles != run_frames:
            problems.append(f"{name}: {run_angles} angles of {run_frames} frames")
        for key in ("not_ok", "missing", "dropped"):
            if int(fields[key]) and (key != "not_ok" or fields["channel"] == "los"):
                problems.append(f"{name}: {fields[key]} frames {key.replace('_', ' ')}")
        frames += run_frames
        angles += run_angles
        not_ok += int(fields["not_ok"])
        missing += int(fields["missing"])
        dropped += int(fields["dropped"])
        extremes += int(fields["extremes"])
        squares += float(fields["sum_square_deg2"])
        periods += [int(value) for value in fields["periods"].split("-")]
        calibration.append(int(fields["cal_error_units"]))
        if float(fields["worst_deg"]) > worst:
            worst = float(fields["worst_deg"])
            worst_run = name

    if frames != args.frames:
        problems.append(f"{frames} frames pooled over {len(runs)} runs, {args.frames} required")
    if angles:
        rms = (squares / angles) ** 0.5
        print(f"accuracy: {angles} angles of {frames} frames over {len(runs)} runs, "
              f"RMS angle error {rms:.3f} deg, worst {worst:.3f} deg ({worst_run})"
              + (f", target {args.target} deg" if args.target is not None else ", no target"))
        print(f"accuracy: {not_ok} frames not OK, {missing} missing, {dropped} dropped, "
              f"{extremes} at +-20 ppm, S from {min(periods)} to {max(periods)}, calibration "
              f"offsets {min(calibration)} to {max(calibration)} units from the chain phase")
        if args.target is not None and rms > args.target:
            problems.append(f"RMS angle error {rms:.3f} deg above the target of {args.target} deg")
    for problem in problems:
        print(f"accuracy: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
