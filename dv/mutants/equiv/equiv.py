#!/usr/bin/env python3
"""Proves that a reset-value mutant of the table cannot change any output.

Such a mutant only changes the value a register takes in reset. It is
equivalent to the original when every read of the register is preceded by a
write since reset. The property file <id>.sv next to this script adds a flag
that is set where the RTL writes the register and asserts that the flag is
set wherever the register is read. We append it to a copy of the original
module and prove it for all time with a property-directed reachability
engine. Which lines read and write the register is given in the property
file and in the mutants document.
"""

import argparse
import os
import re
import subprocess
import sys


def read_row(table, mutant):
    with open(table) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        for line in handle:
            row = dict(zip(header, line.rstrip("\n").split("\t")))
            if row["id"] == mutant:
                return row
    sys.exit(f"{mutant} is not in {table}")


def unit_files(unit):
    with open(f"rtl/{unit}.f") as handle:
        return [w for w in handle.read().split() if w.endswith(".v")]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutants", nargs="+")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants/equiv")
    args = parser.parse_args()
    here = os.path.dirname(os.path.abspath(__file__))
    include = os.path.abspath("rtl/include")
    failed = 0

    for mutant in args.mutants:
        row = read_row(args.table, mutant)
        root = os.path.abspath(os.path.join(args.build, mutant))
        os.makedirs(root, exist_ok=True)
        text = open(row["file"]).read()
        module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
        prop = open(os.path.join(here, f"{mutant}.sv")).read()
        end = text.rindex("endmodule")
        checked = os.path.join(root, os.path.basename(row["file"]))
        with open(checked, "w") as handle:
            handle.write(text[:end] + prop + "\n" + text[end:])

        files = [os.path.abspath(f) for f in unit_files("common") + unit_files(row["file"].split("/")[1])
                 if os.path.abspath(f) != os.path.abspath(row["file"])]
        with open(os.path.join(root, "equiv.sby"), "w") as handle:
            handle.write(
                "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n"
                f"read -formal -I{include} " + " ".join(os.path.basename(f) for f in files) +
                f" {os.path.basename(checked)}\nprep -top {module}\n\n[files]\n" +
                "\n".join(files + [checked]) + "\n")
        result = subprocess.run(["sby", "-f", "equiv.sby"], cwd=root, capture_output=True,
                                text=True)
        status = "PASS" if "DONE (PASS" in result.stdout else "FAIL"
        if status == "FAIL":
            failed += 1
            print("\n".join(result.stdout.splitlines()[-6:]))
        print(f"{status} {mutant} {row['file']}:{row['line']} {row['old']}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
