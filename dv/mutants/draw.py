#!/usr/bin/env python3
"""Draws mutant lines from the RTL with shuf and picks each one's fault.

Half of the lines are drawn from control logic and half from the datapath.
The operator of each line is the first entry of OPERATORS that applies to
it, so the same line always gets the same fault. New rows are appended to
the table; rows already in it are kept.
"""

import argparse
import glob
import os
import re
import subprocess

# (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("not-removed", r"!(?!=)", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
    ("shift-right-by-one-more", r">>> ?(\d+)", None),
    ("invert-removed", r"~(?![\^&|])", ""),
]

# Loop headers and parameter overrides give build errors rather than
# faults, replicated zeros are reset values of data registers, and the reset
# test itself is structure.
SKIPPED = re.compile(r"^for \(|^\.[A-Z][A-Z0-9_]*\(|<= \{[^{}]*\{1'b0\}\};$|^if \(!rst_n\)")

CONTROL_WORDS = re.compile(
    r"\b(if|else|case)\b|state|valid|ready|busy|done|start|_en\b|_req|release|count|"
    r"pending|active|flush|pop|push|full|empty|hit|lock")


def candidate_lines(units):
    rows = []
    for unit in units:
        for path in sorted(glob.glob(f"rtl/{unit}/*.v")):
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//", 1)[0]
                    stripped = code.strip()
                    if not stripped or stripped.startswith(("input", "output", "wire", "reg",
                                                            "localparam", "parameter", "`")):
                        continue
                    if SKIPPED.search(stripped):
                        continue
                    if pick_operator(code) is None:
                        continue
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, kind, text.rstrip("\n")))
    return rows


def outside_brackets(code):
    depth = 0
    mask = []
    for char in code:
        if char == "[":
            depth += 1
        mask.append(depth == 0)
        if char == "]":
            depth -= 1
    return mask


def pick_operator(code):
    # An operator inside an index or a part-select only moves the select,
    # which mostly gives a width error, so faults go outside brackets.
    mask = outside_brackets(code)
    for name, pattern, replacement in OPERATORS:
        match = next((m for m in re.finditer(pattern, code) if mask[m.start()]), None)
        if not match:
            continue
        if replacement is None:
            amount = int(match.group(1)) + 1
            new = code[:match.start()] + f">>> {amount}" + code[match.end():]
        else:
            new = code[:match.start()] + replacement + code[match.end():]
        return name, new
    return None


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True).stdout
    seed_path = "build/mutants/shuf-seed"
    os.makedirs(os.path.dirname(seed_path), exist_ok=True)
    with open(seed_path, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_path}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="sfu")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT=TEST, the test that runs against that unit's mutants")
    args = parser.parse_args()
    tests = dict(item.split("=", 1) for item in args.test)

    existing = set()
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for row in handle:
                if row.startswith("id\t"):
                    continue
                fields = row.rstrip("\n").split("\t")
                existing.add((fields[1], int(fields[2])))
                next_id = max(next_id, int(fields[0][1:]) + 1)

    rows = [r for r in candidate_lines(args.units) if (r[0], r[1]) not in existing]
    drawn = []
    for kind, share in (("control", args.count - args.count // 2), ("data", args.count // 2)):
        keys = [f"{r[0]}:{r[1]}" for r in rows if r[2] == kind]
        drawn += shuf(keys, share, f"{args.seed}-{kind}")

    by_key = {f"{r[0]}:{r[1]}": r for r in rows}
    new_table = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_table:
            handle.write("id\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        for key in drawn:
            path, number, kind, text = by_key[key]
            name, new = pick_operator(text.split("//", 1)[0])
            unit = path.split("/")[1]
            handle.write(f"m{next_id:02d}\t{path}\t{number}\t{kind}\t{name}\t{text.strip()}\t"
                         f"{new.strip()}\t{tests.get(unit, '')}\n")
            next_id += 1


if __name__ == "__main__":
    main()
