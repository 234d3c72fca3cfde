#!/usr/bin/env python3
"""Stimulus and floating-point reference CIR for the correlation engine testbench."""

import argparse
import os
import sys

import numpy as np

from ref_fft_cases import command_line, write_cases

SAMPLE_MAX = 511


def make_case(rng, n, count, acc_width):
    chips = rng.choice([-1, 0, 1], size=n // 4, p=[0.45, 0.1, 0.45])
    code = np.zeros(n)
    code[::4] = chips

    # a few paths at random delays and phases within the first eighth
    paths = np.zeros(n, complex)
    for _ in range(rng.integers(1, 5)):
        delay = rng.integers(0, n // 8)
        paths[delay] += rng.uniform(0.2, 1.0) * np.exp(2j * np.pi * rng.random())
    symbol = np.fft.ifft(np.fft.fft(code) * np.fft.fft(paths))

    amplitude = rng.uniform(60.0, 160.0)
    noise_sigma = amplitude * 0.3
    acc = np.zeros(n, complex)
    acc_max = (1 << (acc_width - 1)) - 1
    for _ in range(count):
        noise = rng.normal(size=n) + 1j * rng.normal(size=n)
        sample = amplitude * symbol + noise_sigma * noise
        re = np.clip(np.round(sample.real), -SAMPLE_MAX - 1, SAMPLE_MAX)
        im = np.clip(np.round(sample.imag), -SAMPLE_MAX - 1, SAMPLE_MAX)
        acc += re + 1j * im
        acc = np.clip(acc.real, -acc_max - 1, acc_max) + 1j * np.clip(acc.imag, -acc_max - 1, acc_max)

    return chips, acc


def make_worst_case(rng, n, acc_width):
    """Full-scale accumulator matched to the code, the largest CIR peak the format allows."""
    chips = rng.choice([-1, 1], size=n // 4)
    code = np.zeros(n)
    code[::4] = chips
    # 1,024 symbols of full-scale samples, or the accumulator limit if lower
    peak = min((1 << (acc_width - 1)) - 1, 1024 * (SAMPLE_MAX + 1))
    acc = np.where(code > 0, peak, np.where(code < 0, -peak, 0)) * (1 + 1j)
    return chips, acc


def make_overdrive_case(rng, n):
    """One symbol of words near twice the legal sample range with random signs, which clips
    in the passes although the shifted input still fits."""
    chips = rng.choice([-1, 1], size=n // 4)
    level = 1000
    acc = level * (rng.choice([-1, 1], size=n) + 1j * rng.choice([-1, 1], size=n))
    return chips, acc


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--counts", default="1,64,1024")
    parser.add_argument("--acc-width", type=int, default=20)
    parser.add_argument("--worst", action="store_true", help="add a full-scale matched case")
    parser.add_argument("--overdrive", action="store_true",
                        help="start with a case beyond the legal input range")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    counts = [int(c) for c in args.counts.split(",") if c]
    # the overdriven case goes first, so the next frame shows the flag cleared
    cases = [(1,) + make_overdrive_case(rng, args.n)] if args.overdrive else []
    cases += [(count,) + make_case(rng, args.n, count, args.acc_width) for count in counts]
    if args.worst:
        cases.append((1024,) + make_worst_case(rng, args.n, args.acc_width))
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        write_cases(out, args.n, args.acc_width, cases, 6,
                    [command_line("gen_fft_cases.py", sys.argv[1:])])


if __name__ == "__main__":
    main()
