#!/usr/bin/env python3
"""Proves that a mutant of the table cannot change any output.

A mutant with a property file <id>.sv is proved on the original module
alone. For a reset-value mutant the file adds a flag that is set where the
RTL writes the register and asserts that the flag is set wherever the
register is read. For a mutant that changes a mux default it asserts that
the default is never taken. We append the file to a copy of the module and
prove it for all time.

Any other mutant is checked as a miter of the original module and the
mutated one, with the same inputs and reset held in the first cycle, and
the proof asserts that every output matches in every cycle. Registers
without reset start at zero in both copies. Both kinds are proved unbounded
by property-directed reachability, the miter after a faster try by register
correspondence. Parameter sets are read from <id>.params, one line each,
and a word +define+NAME sets a macro.

A property can also be proved in the unit around the mutated module, named
by <id>.module, when only that unit hides the fault. Signals listed in
<id>.cut are driven by free values, which only adds behaviour.
"""

import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run import apply_mutant  # noqa: E402

INDUCTION_DEPTH = 4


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


def write_sby(folder, script, files, name="equiv", mode="prove", engine="abc pdr"):
    depth = f"depth {INDUCTION_DEPTH + 1}\n" if mode == "bmc" else ""
    with open(os.path.join(folder, f"{name}.sby"), "w") as handle:
        handle.write(f"[options]\nmode {mode}\n{depth}\n[engines]\n{engine}\n\n[script]\n" +
                     script + "\n\n[files]\n" + "\n".join(files) + "\n")


def other_files(row):
    unit = row["file"].split("/")[1]
    files = unit_files("common") + (unit_files(unit) if unit != "common" else [])
    files += [os.path.join("rtl/common/macro_models", f)
              for f in sorted(os.listdir("rtl/common/macro_models"))]
    # The block's own list repeats the common modules it uses.
    files = list(dict.fromkeys(os.path.abspath(f) for f in files))
    return [f for f in files if f != os.path.abspath(row["file"])]


def set_parameters(body, words, row):
    # Parameters are set as new defaults, so the module stays a top module.
    for word in words:
        if "=" in word and not word.startswith("+"):
            key, value = word.split("=")
            body, count = re.subn(rf"(parameter\s+(?:integer\s+)?{key}\s*=\s*)[^,\n)]+",
                                  rf"\g<1>{value}", body)
            if count != 1:
                sys.exit(f"{row['id']}: no parameter {key} in {row['file']}")
    return body


def parameter_sets(here, row):
    path = os.path.join(here, f"{row['id']}.params")
    if not os.path.exists(path):
        return [[]]
    return [line.split() for line in open(path) if line.strip()]


def property_runs(row, root, here, include):
    # A fault that the unit around its module hides is proved in that unit,
    # whose file <id>.module names.
    path = os.path.join(here, f"{row['id']}.module")
    source = open(path).read().strip() if os.path.exists(path) else row["file"]
    text = open(source).read()
    module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    prop = open(os.path.join(here, f"{row['id']}.sv")).read()
    end = text.rindex("endmodule")
    files = [f for f in other_files(row) if f != os.path.abspath(source)]
    if source != row["file"]:
        files.append(os.path.abspath(row["file"]))
    # cut points
    path = os.path.join(here, f"{row['id']}.cut")
    names = open(path).read().split() if os.path.exists(path) else []
    cuts = "".join(["\nflatten"] + [f"\nselect -assert-count 1 w:{name}\ncutpoint w:{name}"
                                    for name in names]) if names else ""
    sets = parameter_sets(here, row)
    folders = []
    for number, words in enumerate(sets):
        folder = root if len(sets) == 1 else os.path.join(root, f"set{number}")
        os.makedirs(folder, exist_ok=True)
        checked = os.path.join(folder, os.path.basename(source))
        with open(checked, "w") as handle:
            handle.write(set_parameters(text[:end] + prop + "\n" + text[end:], words, row))
        # A property in the enclosing unit names signals inside its
        # submodules, which only the slang front end resolves.
        reader = f"read_slang --top {module}" if source != row["file"] else "read -formal"
        write_sby(folder, f"{reader} -I{include} " +
                  " ".join(os.path.basename(f) for f in files) +
                  f" {os.path.basename(checked)}\nprep -top {module}" + cuts, files + [checked])
        folders.append(folder)
    return folders


def miter_runs(row, root, here, include):
    lines = open(row["file"]).readlines()
    mutated = apply_mutant(lines, row)
    if mutated is None:
        sys.exit(f"{row['id']}: line gone from {row['file']}")
    text = "".join(lines)
    module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    # Inputs left open become free in every cycle.
    reset = ".in_rst_n(rst_n && !first)," if re.search(r"\brst_n\b", text) else ""
    with open(os.path.join(root, "top.sv"), "w") as handle:
        handle.write(f"""module top (
    input clk,
    input rst_n
);
  reg first = 1'b1;
  wire trigger;
  always @(posedge clk) first <= 1'b0;
  miter u_miter (
      .in_clk(clk),
      {reset}
      .trigger(trigger)
  );
  always @* assert (!trigger);
endmodule
""")

    sets = parameter_sets(here, row)
    # Files that instantiate the module, or a module that does, would miss it
    # once it is renamed, so they are left out.
    files = other_files(row)
    parents = [module]
    while True:
        dropped = [f for f in files
                   if any(re.search(rf"^\s*{name}\b", open(f).read(), re.M) for name in parents)]
        if not dropped:
            break
        files = [f for f in files if f not in dropped]
        parents += [name for f in dropped
                    for name in re.findall(r"^module\s+(\w+)", open(f).read(), re.M)]
    folders = []
    for number, words in enumerate(sets):
        folder = os.path.join(root, f"set{number}")
        os.makedirs(folder, exist_ok=True)
        defines = " ".join("-D" + w[len("+define+"):] for w in words if w.startswith("+define+"))

        # two top modules, gold and gate
        for name, body in (("gold", text), ("gate", "".join(mutated))):
            body = re.sub(rf"^module\s+{module}\b", f"module {name}", body, flags=re.M)
            body = set_parameters(body, words, row)
            with open(os.path.join(folder, f"{name}.v"), "w") as handle:
                handle.write(body)

        reads = ["hierarchy -check", "proc", "memory -nomap", "memory_map", "opt_clean"]
        free = ["setundef -anyseq", "setundef -zero -init"]
        # Undefined values are zero in both copies here. Otherwise the
        # scratch variables of functions would be matched as different
        # free values.
        same = ["setundef -zero", "setundef -zero -init"]

        # Register correspondence settles most faults much faster than the
        # miter. Signals that the fault changes in cycles where nothing reads
        # them are listed in <id>.blacklist and left unmatched.
        blacklist = os.path.join(here, f"{row['id']}.blacklist")
        option = f"-blacklist {blacklist} " if os.path.exists(blacklist) else ""
        with open(os.path.join(folder, "correspondence.ys"), "w") as handle:
            handle.write("\n".join(
                [f"read_verilog -sv {defines} -I{include} " + " ".join(files),
                 f"read_verilog -sv {defines} -I{include} gold.v gate.v"] + reads + same +
                ["flatten", "async2sync", f"equiv_make {option}gold gate equiv",
                 "hierarchy -top equiv", "equiv_simple", f"equiv_induct -seq {INDUCTION_DEPTH}",
                 "equiv_status -assert"]) + "\n")

        script = [f"read_verilog -sv {defines} -I{include} " +
                  " ".join(os.path.basename(f) for f in files),
                  f"read_verilog -sv {defines} -I{include} gold.v gate.v"] + reads + free + [
                  "miter -equiv -flatten -make_outputs gold gate miter",
                  "read_verilog -formal top.sv", "prep -top top", "flatten",
                  "setundef -undriven -anyseq"]
        sources = files + [os.path.join(folder, "gold.v"), os.path.join(folder, "gate.v"),
                           os.path.join(root, "top.sv")]
        write_sby(folder, "\n".join(script), sources)

        # The base case compares every named signal that the correspondence
        # matched. Scratch variables of functions carry the file name and
        # stay inside.
        names = open(blacklist).read().split() if option else []
        exposed = "gold/w:* gold/w:*$* %d gate/w:* gate/w:*$* %d %u" + "".join(
            f" gold/w:{name} gate/w:{name} %u %d" for name in names)
        base = script[:2] + reads + same + ["flatten", f"expose {exposed}"] + script[
            2 + len(reads) + len(free):]
        write_sby(folder, "\n".join(base), sources, "base", "bmc", "abc bmc3")
        folders.append(folder)
    return folders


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
        if os.path.exists(os.path.join(here, f"{mutant}.sv")):
            runs = property_runs(row, root, here, include)
        else:
            runs = miter_runs(row, root, here, include)

        for folder in runs:
            # The induction step holds once all matched signals agree for
            # INDUCTION_DEPTH cycles, and the base case checks those cycles
            # from reset.
            if os.path.exists(os.path.join(folder, "correspondence.ys")):
                step = subprocess.run(["yosys", "-q", "-l", "correspondence.log",
                                       "correspondence.ys"], cwd=folder, capture_output=True)
                if step.returncode == 0:
                    base = subprocess.run(["sby", "-f", "base.sby"], cwd=folder,
                                          capture_output=True, text=True)
                    if "DONE (PASS" in base.stdout:
                        print(f"PASS {mutant} {row['file']}:{row['line']} {row['old']} "
                              f"({os.path.basename(folder)}, register correspondence)")
                        continue
            result = subprocess.run(["sby", "-f", "equiv.sby"], cwd=folder, capture_output=True,
                                    text=True)
            status = "PASS" if "DONE (PASS" in result.stdout else "FAIL"
            if status == "FAIL":
                failed += 1
                print("\n".join(result.stdout.splitlines()[-6:]))
            print(f"{status} {mutant} {row['file']}:{row['line']} {row['old']} "
                  f"({os.path.basename(folder)})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
