#!/usr/bin/env python3
"""Adds the floating-point reference CIR to accumulated symbols read from a file."""

import argparse
import os
import sys

import numpy as np

CHIP_CODE = {1: 1, -1: 3, 0: 0}


def read_cases(lines):
    words = iter(lines)
    n, case_count = (int(x) for x in next(words).split())
    cases = []
    for _ in range(case_count):
        count = int(next(words))
        chips = np.array([int(next(words)) for _ in range(n // 4)])
        acc = np.array([complex(*(int(x) for x in next(words).split())) for _ in range(n)])
        cases.append((count, chips, acc))
    return n, cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--acc", default="-", help="accumulated symbols, - for standard input")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    if args.acc == "-":
        lines = sys.stdin.read().splitlines()
    else:
        with open(args.acc) as source:
            lines = source.read().splitlines()
    n, cases = read_cases(lines)

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        out.write("%d %d\n" % (n, len(cases)))
        for count, chips, acc in cases:
            code = np.zeros(n)
            code[::4] = chips
            # circular cross-correlation CIR[t] = sum_n acc[n] c[n - t]
            cir = np.fft.ifft(np.fft.fft(acc) * np.conj(np.fft.fft(code)))
            out.write("%d\n" % count)
            for chip in chips:
                out.write("%d\n" % CHIP_CODE[int(chip)])
            for value in acc:
                out.write("%d %d\n" % (int(value.real), int(value.imag)))
            for value in cir:
                out.write("%.3f %.3f\n" % (value.real, value.imag))


if __name__ == "__main__":
    main()
