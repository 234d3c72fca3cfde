#!/usr/bin/env python3
"""Pools the range error of the accuracy runs and checks the 5 cm target."""

import re
import sys

TARGET_CM = 5.0
LINE = re.compile(r"^ACCURACY exchanges=(\d+) sum_square_cm2=([\d.]+)")


def main():
    names = [line.split("name=", 1)[1].split()[0]
             for line in open("dv/tests.txt")
             if "group=accuracy" in line and not line.startswith("#")]
    exchanges = 0
    squares = 0.0
    for name in names:
        last = None
        try:
            with open(f"build/regress/{name}/sim.log") as log:
                for text in log:
                    match = LINE.match(text)
                    if match:
                        last = (int(match.group(1)), float(match.group(2)))
        except OSError:
            pass
        if last is None:
            print(f"accuracy: no result from {name}")
            return 1
        exchanges += last[0]
        squares += last[1]
    rms = (squares / exchanges) ** 0.5
    print(f"accuracy: {exchanges} exchanges over {len(names)} runs, RMS range error {rms:.2f} cm "
          f"(target {TARGET_CM} cm)")
    return 0 if rms <= TARGET_CM else 1


if __name__ == "__main__":
    sys.exit(main())
