#!/usr/bin/env python3
"""Pools the range error of the accuracy runs and checks the 5 cm target."""

import argparse
import os
import re
import sys

TARGET_CM = 5.0
EXCHANGES_REQUIRED = 1000
LINE = re.compile(r"^ACCURACY exchanges=(\d+) sum_square_cm2=([\d.]+) rms_cm=[\d.]+ dropped=(\d+)\s*$")


def run_names(test_list):
    names = []
    with open(test_list) as handle:
        for line in handle:
            line = line.split("#", 1)[0]
            if "group=accuracy" in line.split():
                names.append(line.split("name=", 1)[1].split()[0])
    return names


def read_run(path):
    """Returns (exchanges, sum of squares) of one run, or a reason it cannot be pooled."""
    results = []
    passed = False
    try:
        with open(path, errors="replace") as log:
            for text in log:
                match = LINE.match(text)
                if match:
                    results.append((int(match.group(1)), float(match.group(2)), int(match.group(3))))
                elif text.startswith("ACCURACY"):
                    return None, f"unparsed line: {text.strip()}"
                if text.startswith("TEST accuracy PASS"):
                    passed = True
    except OSError as error:
        return None, f"no log ({error.strerror})"
    if len(results) != 1:
        return None, f"{len(results)} ACCURACY lines"
    exchanges, squares, dropped = results[0]
    if dropped:
        return None, f"{dropped} exchanges dropped"
    if not passed:
        return None, "the run did not pass"
    return (exchanges, squares), None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", default="build/regress")
    args = parser.parse_args()

    names = run_names(args.list)
    if not names:
        print(f"accuracy: no accuracy run in {args.list}")
        return 1

    exchanges = 0
    squares = 0.0
    for name in names:
        result, reason = read_run(os.path.join(args.build, name, "sim.log"))
        if result is None:
            print(f"accuracy: {name}: {reason}")
            return 1
        exchanges += result[0]
        squares += result[1]

    if exchanges != EXCHANGES_REQUIRED:
        print(f"accuracy: {exchanges} exchanges pooled over {len(names)} runs, "
              f"{EXCHANGES_REQUIRED} required")
        return 1

    rms = (squares / exchanges) ** 0.5
    print(f"accuracy: {exchanges} exchanges over {len(names)} runs, RMS range error {rms:.2f} cm "
          f"(target {TARGET_CM} cm)")
    return 0 if rms <= TARGET_CM else 1


if __name__ == "__main__":
    sys.exit(main())
