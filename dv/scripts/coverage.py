#!/usr/bin/env python3
"""Measures line and branch coverage of the RTL and the covergroup bins over the test list
with Verilator, for the baseband and for the angle-of-arrival block."""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor, as_completed

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from regress import parse_list  # noqa: E402

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--output-split", "4000", "--output-split-cfuncs", "400",
    # The runs are short, so a light optimization level saves more in the build than it costs.
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]
# The counters and the light optimization make a run slower here than in the regression, so
# each run gets twice the wall-clock limit of its list line.
TIMEOUT_FACTOR = 2
# Top-level parameter sets of the baseband built unless --all is given: the shipped default,
# the set that most tests use, and the one set that lint sweeps whose runs reach points the
# others do not. --gain on a run of every set showed that the other sets add none.
TOP_SETS = [
    (),
    ("-GACC_WIDTH=16", "-GCTRL_COUNT=1", "-GFFT_N=256"),
    ("-GFFT_N=256",),
]
# Baseband unit runs made unless --all is given. The top-level runs reach every line,
# branch and cover property of the other unit runs.
SFU_UNIT_RUNS = [
    "fe_unit",
    "fe_unit_random",
    "fft_unit_256_w16",
    "fft_overdrive_1024",
    "rngtrk_unit_1",
    "host_unit_n256",
    "acq_n256_saturate",
    "fpd_interp_unit_n256",
    "tsu_unit_1024",
]
# Baseband runs of the kept builds left out unless --all is given. --gain on a whole run of
# the selection showed that together they reach no point that the other runs miss, and they
# cost 25.5 of its CPU-minutes, random_default about 14 of them.
SFU_RUNS_LEFT_OUT = [
    "random_default", "code_guard_handover_default", "accuracy_short_default", "tx_exact_default",
    "exchange_ppm_n256_acc256", "code_guard_handover_n256", "cir_readout_default",
    "tx_launch_n256_all_fine", "code_guard_default", "cir_model_default", "rx_latency_default",
    "exchange_ppm_n256", "interleaved_n256", "first_path_weak_n256_s5",
    "predict_latency_n256_one_ctrl", "predict_latency_n256", "predict_latency_n256_fast",
    "cir_readout_n256", "rx_latency_n256", "cir_model_n256_30db", "exchange_basic_n256",
    "exchange_basic_n256_random_init", "exchange_basic_n256_c1", "timebase_n256",
    "timebase_n256_random_init", "fe_unit", "reg_access_n256",
]
# Builds of the angle-of-arrival block made unless --all is given, by top and parameter set:
# the two top-level builds that most tests use, the default build, the one build with three
# multipliers, and the one set of each unit bench that reaches lines the top level does not.
# When every run was measured, the other sets added no covered line or branch.
AOA_SETS = [
    ("tb_aoa", ("-GFFT_N=256", "-GWINDOW=16")),
    ("tb_aoa", ("-GFFT_N=256", "-GFIFO_DEPTH=4", "-GWINDOW=16")),
    ("tb_aoa", ("-GFFT_N=1024", "-GWINDOW=32")),
    ("tb_aoa", ("-GFFT_N=512", "-GWINDOW=64")),
    ("tb_aoa_fe", ()),
    ("tb_aoa_acq", ("-GFFT_N=256", "-GWINDOW=20")),
    ("tb_aoa_xprod", ("-GFFT_N=1024", "-GWINDOW=16")),
    ("tb_aoa_angle", ("-GFFT_N=256", "-GWINDOW=16")),
    ("tb_aoa_cal", ("-GFFT_N=256", "-GWINDOW=16")),
]
# Runs whose builds are made only for a cell of the N x W cross of cg_build, which a build
# samples once at the start. Each is the register test, the shortest run of its build, and
# the other runs of these builds are left out because they added no line or branch.
AOA_CELL_RUNS = [
    "aoa_regs_n256_w32",
    "aoa_regs_n512_w16",
    "aoa_regs_n512_w32_random_init",
    "aoa_regs_n1024_w16",
    "aoa_regs_n1024_w64_d32",
]
# Runs built with SFU_ASAP7_MACROS and the macro models (fe_unit_macros and
# exchange_basic_default_macros) are made only with --all. The top-level one is a build of its
# own, about 3.4 CPU-minutes, and the regression already runs both.
MACRO_LIST = "rtl/macro_models.f"
# The macro models are simulation models of the kit's macros, not design, and are never counted.
MACRO_MODELS = "rtl/common/macro_models/"
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
POINT = re.compile(r"^C '(\x01[^']*)' (\d+)$")


class Block:
    """One design measured on its own: its RTL, its runs, its covergroups and checkers."""

    def __init__(self, name, title, rtl, cover_model, checkers, prefix, folder):
        self.name = name
        self.title = title
        self.rtl = rtl
        self.cover_model = cover_model
        self.checkers = checkers
        self.prefix = prefix
        self.folder = folder

    def counted(self, path):
        """RTL of the block's own figure."""
        if not in_scope(path):
            return False
        if self.rtl:
            return path.startswith(self.rtl)
        return not any(path.startswith(other.rtl) for other in BLOCKS if other.rtl)

    def owns(self, label):
        """A bin or cover property of this block, by its label."""
        if self.prefix:
            return label.startswith(self.prefix) or label.startswith(self.rtl)
        return not any(label.startswith(other.prefix) or label.startswith(other.rtl)
                       for other in BLOCKS if other.prefix)


# The baseband counts rtl/ outside rtl/aoa/. The angle-of-arrival block counts rtl/aoa/, and
# the baseband modules that its runs instantiate are reported beside it and not counted,
# because the baseband's own runs measure them.
BLOCKS = [
    Block("sfu", "baseband", "", "dv/tb/sfu_coverage.svh", "rtl/sfu_checkers.f", "", ""),
    Block("aoa", "angle-of-arrival block", "rtl/aoa/", "dv/aoa/tb/sfu_aoa_coverage.svh",
          "rtl/aoa/checkers.f", "aoa.", "aoa"),
]


def block_of(words):
    """Runs whose file lists lie under dv/aoa/ belong to the angle-of-arrival block."""
    if any(word.startswith("dv/aoa/") and word.endswith(".f") for word in words):
        return BLOCKS[1]
    return BLOCKS[0]


def run_measured(command, log, timeout=None):
    """Runs a command and returns its exit code, the CPU seconds of it and its children, and
    whether the wall-clock limit stopped it."""
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
    expired = []

    def stop():
        expired.append(True)
        process.kill()

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    return process.returncode, usage.ru_utime + usage.ru_stime, bool(expired)


def split_words(words):
    files, sources, params, plusargs = [], [], [], []
    for word in words:
        if word.endswith(".f"):
            files += ["-f", word]
        elif word.endswith((".c", ".cc", ".cpp")):
            sources.append(word)
        elif word.startswith("+"):
            plusargs.append(word)
        elif word.startswith("RANDOM_INIT="):
            # Verilator's random start would also scramble the benches' own 2-state variables,
            # which start at zero in the language, so these runs start from zero here.
            continue
        elif "=" in word:
            params.append("-G" + word)
        else:
            sources.append(word)
    return files, sources, params, plusargs


def build_one(key, folder, build_jobs):
    top, files, sources, params = key
    os.makedirs(folder, exist_ok=True)
    command = (["verilator"] + VERILATOR_FLAGS
               + ["--top-module", top, "--Mdir", os.path.join(folder, "obj"),
                  "-o", "sim", "-j", str(build_jobs)]
               + list(files) + list(sources) + list(params))
    log_path = os.path.join(folder, "build.log")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        code, cpu, _ = run_measured(command, log)
        log.write(f"CPU time {cpu:.1f} s\n")
    return code == 0, time.time() - start, cpu, log_path


def run_one(run, folder, build_folder):
    os.makedirs(folder, exist_ok=True)
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [os.path.join(build_folder, "obj", "sim"),
               "+verilator+seed+" + run["seed"],
               "+verilator+coverage+file+" + data] + run["plusargs"]
    log_path = os.path.join(folder, "sim.log")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        code, cpu, expired = run_measured(command, log, TIMEOUT_FACTOR * int(run["timeout"]))
        log.write(f"\nCPU time {cpu:.1f} s\n")
    note = " (wall-clock time-out)" if expired else ""
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and "PASS" in text and "FAIL" not in text and os.path.exists(data)
    return passed, time.time() - start, cpu, note, log_path, data


def function_lines(name, function):
    """Lines from a function's header to its endfunction, found in the source."""
    with open(name) as handle:
        text = handle.read().splitlines()
    header = re.compile(r"^\s*function\b.*\b" + re.escape(function) + r"\s*[;(]")
    for index, line in enumerate(text):
        if header.search(line):
            for end in range(index, len(text)):
                if re.match(r"^\s*endfunction\b", text[end]):
                    return index + 1, end + 1
    return None


def default_lines(name, variable):
    """The default arm of the first case on a variable, from default: to the endcase."""
    with open(name) as handle:
        text = handle.read().splitlines()
    head = re.compile(r"^(\s*)case\s*\(\s*" + re.escape(variable) + r"\s*\)")
    for index, line in enumerate(text):
        match = head.match(line)
        if not match:
            continue
        indent = match.group(1)
        for arm in range(index + 1, len(text)):
            if re.match(indent + r"endcase\b", text[arm]):
                return None
            if re.match(indent + r"\s+default\s*:", text[arm]):
                for end in range(arm, len(text)):
                    if re.match(indent + r"endcase\b", text[end]):
                        return arm + 1, end
    return None


def read_exclusions(path):
    """Entries are FILE, FILE:FIRST-LAST, FILE:function:NAME or FILE:default:VARIABLE,
    then the reason."""
    rules = []
    if not path or not os.path.exists(path):
        return rules
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            where = f"{path}:{number}"
            target, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{where}: an exclusion needs a reason")
            name, _, lines = target.partition(":")
            if not os.path.exists(name):
                sys.exit(f"{where}: no file {name}")
            kind, _, label = lines.partition(":")
            if kind in ("function", "default"):
                span = (function_lines if kind == "function" else default_lines)(name, label)
                if not span:
                    sys.exit(f"{where}: no {lines} in {name}")
                low, high = span
            else:
                first, _, last = lines.partition("-")
                low = int(first) if first else 0
                high = int(last) if last else (low if first else 1 << 30)
            rules.append({"file": name, "low": low, "high": high, "where": where, "used": 0})
    return rules


def in_scope(name):
    return (name.startswith("rtl/") and name.endswith((".v", ".vh"))
            and not name.startswith(MACRO_MODELS))


def bin_label(fields, block):
    """Covergroup bins by group, point and bin, cover properties by source line."""
    if fields["t"] == "covergroup":
        # Verilator names the group of a class after an anonymous class of its own.
        return block.prefix + re.sub(r"^.*__vlAnonCG_", "", fields["h"])
    return f"{fields.get('f', '')}:{fields.get('l')} {fields.get('o', '')}".strip()


def filter_points(inputs, output, rules, problems, block):
    """Keeps the RTL points outside the exclusions, summed over the inputs, and the bins of
    the block's covergroups and checkers. A line that does not parse goes to problems, since
    a figure built without it would be wrong."""
    counts = {}
    kept = {}
    covers = {}
    for path in inputs:
        with open(path, errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                line = line.rstrip("\n")
                if not line.strip() or line.startswith("#"):
                    continue
                match = POINT.match(line)
                fields = dict(FIELD.findall(match.group(1))) if match else {}
                if not match or "t" not in fields or (
                        fields["t"] == "covergroup" and "h" not in fields):
                    problems.append(f"{path}:{number}: unparsed coverage line")
                    continue
                keys, count = match.group(1), match.group(2)
                name = fields.get("f", "")
                if fields["t"] == "covergroup":
                    if name == block.cover_model:
                        label = bin_label(fields, block)
                        covers[label] = covers.get(label, 0) + int(count)
                    continue
                if fields["t"] == "user":
                    label = bin_label(fields, block)
                    if block.owns(label):
                        covers[label] = covers.get(label, 0) + int(count)
                    continue
                if not in_scope(name) or fields.get("t") not in ("line", "branch"):
                    continue
                number = int(fields.get("l", "0"))
                skip = False
                for rule in rules:
                    if rule["file"] == name and rule["low"] <= number <= rule["high"]:
                        rule["used"] += 1
                        skip = True
                if skip:
                    continue
                # Drop the instance so that a point is counted once for its source,
                # over every instance, parameter set and bench.
                fields.pop("h", None)
                fields["page"] = fields.get("page", "").split("__")[0]
                keys = "".join(f"\x01{k}\x02{v}" for k, v in fields.items())
                if not keys:
                    problems.append(f"{path}:{number}: coverage point without fields")
                    continue
                kept[keys] = True
                counts[keys] = counts.get(keys, 0) + int(count)
    with open(output, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for keys in kept:
            handle.write(f"C '{keys}' {counts[keys]}\n")
    return covers


def hit_points(path, rules, block):
    """RTL points and bins that one run's data file counts at least once, keyed as in the
    merge."""
    points = set()
    with open(path, errors="replace") as handle:
        for line in handle:
            match = POINT.match(line.rstrip("\n"))
            if not match or match.group(2) == "0":
                continue
            fields = dict(FIELD.findall(match.group(1)))
            kind = fields.get("t")
            name = fields.get("f", "")
            if kind == "covergroup" and name == block.cover_model and "h" in fields:
                points.add(bin_label(fields, block))
            elif kind == "user" and block.owns(bin_label(fields, block)):
                points.add(bin_label(fields, block))
            elif kind in ("line", "branch") and in_scope(name) and block.counted(name):
                number = int(fields.get("l", "0"))
                if any(rule["file"] == name and rule["low"] <= number <= rule["high"]
                       for rule in rules):
                    continue
                fields.pop("h", None)
                fields["page"] = fields.get("page", "").split("__")[0]
                points.add("".join(f"\x01{k}\x02{v}" for k, v in fields.items()))
    return points


def logged_cpu(path):
    """The CPU seconds that a build or run log ends with, or zero."""
    if os.path.exists(path):
        with open(path, errors="replace") as handle:
            found = re.findall(r"^CPU time ([\d.]+) s$", handle.read(), re.M)
        if found:
            return float(found[-1])
    return 0.0


def drop_greedily(items, spent):
    """Names that can all go, the costliest first, while every point stays reached by some
    item that is kept."""
    holders = defaultdict(int)
    for points in items.values():
        for point in points:
            holders[point] += 1
    dropped = []
    for name in sorted(items, key=lambda item: -spent[item]):
        if all(holders[point] > 1 for point in items[name]):
            dropped.append(name)
            for point in items[name]:
                holders[point] -= 1
    return dropped


def report_gain(runs, builds, args, rules):
    """For each build, the points of its block that no other build reaches. Then the builds
    that can go together without losing a point, and after them the runs of the builds that
    are kept, the costliest first in both."""
    for block in BLOCKS:
        reached = {}
        by_run = {}
        spent = {}
        for key, label in builds.items():
            mine = [run for run in runs if run.get("key") == key and run["block"] is block]
            if not mine:
                continue
            points = set()
            for run in mine:
                data = os.path.join(args.build, "runs", run["name"], "coverage.dat")
                found = hit_points(data, rules, block) if os.path.exists(data) else set()
                by_run[run["name"]] = (label, found)
                spent[run["name"]] = logged_cpu(
                    os.path.join(args.build, "runs", run["name"], "sim.log"))
                points |= found
            reached[label] = (points, " ".join(key[3]) or "default", len(mine))
            spent[label] = logged_cpu(os.path.join(args.build, "builds", label, "build.log"))
            spent[label] += sum(spent[run["name"]] for run in mine)
        if not reached:
            continue
        print(f"\n{block.title}: points that only one build reaches")
        for label, (points, params, count) in sorted(reached.items()):
            others = set().union(*(p for name, (p, _, _) in reached.items() if name != label))
            print(f"  {label:24s} {len(points - others):6d} of {len(points):6d}  "
                  f"{spent[label] / 60:6.1f} CPU-min  {count} runs  {params}")
        dropped = drop_greedily({label: value[0] for label, value in reached.items()}, spent)
        saved = sum(spent[label] for label in dropped) / 60
        print(f"  builds that can go together ({saved:.1f} CPU-min): {' '.join(dropped) or 'none'}")
        kept_runs = {name: points for name, (label, points) in by_run.items()
                     if label not in dropped}
        gone = drop_greedily(kept_runs, spent)
        saved = sum(spent[name] for name in gone) / 60
        print(f"  then runs that can go together ({saved:.1f} CPU-min): {' '.join(gone) or 'none'}")


def read_info(path, problems):
    """Per file: line number to hit count, and branch hit counts."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    name = None
    if not os.path.exists(path):
        problems.append(f"{path}: no LCOV data")
        return lines, branches
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            try:
                if text.startswith("SF:"):
                    name = text[3:]
                elif text.startswith("DA:"):
                    line, count = text[3:].split(",")[:2]
                    lines[name][int(line)] = lines[name].get(int(line), 0) + int(count)
                elif text.startswith("BRDA:"):
                    line, block, arm, count = text[5:].split(",")
                    slot = (int(line), block, arm, len(branches[name]))
                    branches[name][slot] = 0 if count == "-" else int(count)
            except ValueError:
                problems.append(f"{path}:{number}: unparsed LCOV line")
    return lines, branches


def expected_groups(block):
    """Covergroups that the block's coverage model declares."""
    with open(block.cover_model) as handle:
        return re.findall(r"^\s*covergroup\s+(\w+)\s*;", handle.read(), re.M)


def listed_sources(path):
    """Source files of a file list, following nested -f lists."""
    sources = []
    with open(path) as handle:
        words = handle.read().split()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            sources += listed_sources(words[index + 1])
        elif word.endswith((".sv", ".v")):
            sources.append(word)
    return sources


def expected_properties(block):
    """Cover properties of the block's bound checkers, counted in their source."""
    count = 0
    for name in listed_sources(block.checkers):
        with open(name) as source:
            count += len(re.findall(r"\bcover\s+property\b", source.read()))
    return count


def reason_key(label):
    """A cover property's reason is kept under its file and name, without the line, so that
    it survives edits of the checker."""
    if ":" not in label:
        return label
    name, _, rest = label.partition(":")
    return f"{name}:{rest.split()[-1]}"


def read_reasons(path):
    """Reasons for bins that no run hits: a bin label, or a cover property's file:name, then
    the reason."""
    reasons = {}
    if not os.path.exists(path):
        return reasons
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            label, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}:{number}: an unhit bin needs a reason")
            reasons[label] = reason.strip()
    return reasons


def report_bins(covers, reasons, report, problems, whole_list, top_runs, block):
    """Writes every bin with its count and prints a summary per covergroup and the misses."""
    groups = defaultdict(lambda: [0, 0])
    bins = sorted(label for label in covers if ":" not in label)
    properties = sorted(label for label in covers if ":" in label)
    for label in bins:
        group = label[len(block.prefix):].split(".")[0]
        groups[group][1] += 1
        groups[group][0] += 1 if covers[label] else 0
    with open(report, "w") as handle:
        for label in bins + properties:
            state = "hit " if covers[label] else "MISS"
            handle.write(f"{state} {covers[label]:10d}  {label}\n")

    if top_runs:
        for group in expected_groups(block):
            if group not in groups:
                problems.append(f"covergroup {group} of {block.cover_model}: no bins in the "
                                "coverage data")
    if whole_list:
        wanted = expected_properties(block)
        if len(properties) < wanted:
            problems.append(f"cover properties of {block.checkers}: {len(properties)} in the "
                            f"data, {wanted} in the checkers")

    print(f"\n{'covergroup':24s} {'bins hit':>12s}")
    for group in sorted(groups):
        hit, total = groups[group]
        print(f"{group:24s} {hit:5d} / {total:<5d}")
    hit = sum(1 for p in properties if covers[p])
    print(f"{'cover properties':24s} {hit:5d} / {len(properties):<5d}")

    missed = [label for label in bins + properties if not covers[label]]
    if missed:
        print(f"\nbins never hit ({len(missed)}):")
    for label in missed:
        print(f"  {label}: {reasons.get(reason_key(label), 'no reason recorded')}")
    unexplained = [label for label in missed if reason_key(label) not in reasons]
    if whole_list:
        problems += [f"{label}: never hit and no reason in the list" for label in unexplained]
        counts = {reason_key(label): count for label, count in covers.items()}
        for label in sorted(reasons):
            if not block.owns(label):
                continue
            if counts.get(label):
                print(f"note: {label} is listed as never hit but was hit")
            elif label not in counts:
                print(f"note: {label} is listed as never hit but is not in the data")
    bins_hit = sum(1 for label in bins if covers[label])
    return bins_hit, len(bins), hit, len(properties), unexplained


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_ranges(lines, branches):
    """Groups missed lines and lines with a missed branch into ranges."""
    missed = defaultdict(set)
    for name, table in lines.items():
        missed[name].update(n for n, c in table.items() if c == 0)
    for name, table in branches.items():
        missed[name].update(slot[0] for slot, c in table.items() if c == 0)
    ranges = []
    for name, numbers in missed.items():
        numbers = sorted(numbers)
        start = previous = None
        for number in numbers + [None]:
            if number is not None and previous is not None and number - previous <= 3:
                previous = number
                continue
            if start is not None:
                count = sum(1 for n in numbers if start <= n <= previous)
                ranges.append((count, name, start, previous))
            start = previous = number
    return sorted(ranges, key=lambda r: (-r[0], r[1], r[2]))


def summarize(lines, branches, report, block):
    """Lines and branches per file, per unit and in total. Files outside the block's own RTL
    are listed after its total and not counted in it."""
    rows = []
    shared_rows = []
    units = defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    shared = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_table = lines.get(name, {})
        branch_table = branches.get(name, {})
        figures = [sum(1 for c in line_table.values() if c), len(line_table),
                   sum(1 for c in branch_table.values() if c), len(branch_table)]
        if not block.counted(name):
            for index in range(4):
                shared[index] += figures[index]
            shared_rows.append((name, figures))
            continue
        parts = name.split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        for index in range(4):
            units[unit][index] += figures[index]
            total[index] += figures[index]
        rows.append((name, figures))

    def line_for(label, figures):
        line_share = percent(figures[0], figures[1])
        branch_share = percent(figures[2], figures[3])
        return (f"{label:44s} {figures[0]:6d}/{figures[1]:<6d} {line_share:6.1f} %"
                f"   {figures[2]:6d}/{figures[3]:<6d} {branch_share:6.1f} %")

    header = f"{'':44s} {'lines':>20s}   {'branches':>20s}"
    out = [header]
    out += [line_for(name, figures) for name, figures in rows]
    out += ["", header]
    out += [line_for(unit, figures) for unit, figures in sorted(units.items())]
    out += [line_for("total", total)]
    if shared_rows:
        out += ["", f"baseband modules in these runs, not counted above {'':7s}"
                    f"{'lines':>12s}   {'branches':>20s}"]
        out += [line_for(name, figures) for name, figures in shared_rows]
        out += [line_for("shared", shared)]
    with open(report, "w") as handle:
        handle.write("\n".join(out) + "\n")
    return out, total


def build_order(key):
    """The largest builds first: the baseband's top level, the system, then the others."""
    files = key[1]
    if "dv/tb.f" in files:
        return 0
    if "dv/aoa/system.f" in files:
        return 1
    if "dv/aoa/tb.f" in files:
        return 2
    return 3


def build_and_run(args, runs, builds, failed, data_files, cost):
    """Builds in parallel and starts the runs of each build as soon as it is built. The CPU
    time and the finish of each block go to cost."""
    build_root = os.path.join(args.build, "builds")
    # each build's compiler runs up to three jobs, within --jobs
    build_jobs = max(1, min(3, args.jobs // 2))
    passed = 0
    start = time.time()
    owner = {}
    for run in runs:
        owner[run["key"]] = run["block"]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as build_pool, \
            ThreadPoolExecutor(max_workers=args.jobs) as run_pool:
        order = sorted(builds, key=build_order)
        pending = {build_pool.submit(build_one, key, os.path.join(build_root, builds[key]),
                                     build_jobs): key for key in order}
        started = {}
        for future in as_completed(pending):
            key = pending[future]
            ok, seconds, cpu, log_path = future.result()
            label = builds[key]
            block = owner[key].name
            cost[block]["build"] += cpu
            cost[block]["end"] = time.time() - start
            print(f"{'BUILT' if ok else 'BUILD FAIL':20s} {label:36s} {seconds:7.1f} s "
                  f"{cpu:7.1f} s CPU  {' '.join(key[3])}", flush=True)
            if not ok:
                failed.append(f"build {label} ({log_path})")
            # longest time-out first, so the long runs start early
            mine = sorted((r for r in runs if r["key"] == key), key=lambda r: -int(r["timeout"]))
            for run in mine:
                if not ok:
                    failed.append(f"run {run['name']} (its build failed)")
                    continue
                started[run_pool.submit(run_one, run,
                                        os.path.join(args.build, "runs", run["name"]),
                                        os.path.join(build_root, label))] = run
        print(f"builds took {time.time() - start:.0f} s", flush=True)

        for future in as_completed(started):
            run = started[future]
            ok, seconds, cpu, note, log_path, data = future.result()
            block = run["block"].name
            cost[block]["run"] += cpu
            cost[block]["end"] = time.time() - start
            known = not ok and run.get("known") == "1"
            state = "PASS" if ok else "FAIL (known issue)" if known else "FAIL"
            print(f"{state:20s} {run['name']:36s} {seconds:7.1f} s {cpu:7.1f} s CPU{note}  "
                  f"{log_path}", flush=True)
            if ok:
                passed += 1
                data_files.append((run["block"], data))
            elif not known:
                failed.append(f"run {run['name']} ({log_path})")
    print(f"builds and runs took {time.time() - start:.0f} s", flush=True)
    return passed


def report_block(block, inputs, rules, reasons, args, whole_list, top_runs, failed):
    """Merges one block's data and prints its figures. Returns the verdict line and whether
    the block is under the target."""
    folder = os.path.join(args.build, block.folder)
    os.makedirs(folder, exist_ok=True)
    merged = os.path.join(folder, "merged.dat")
    info = os.path.join(folder, "rtl.info")
    annotated = os.path.join(folder, "annotated")
    summary = os.path.join(folder, "summary.txt")
    shutil.rmtree(annotated, ignore_errors=True)
    problems = []
    print(f"\n{block.title}: {len(inputs)} runs merged")
    covers = filter_points(inputs, merged, rules, problems, block)
    for command in (["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode:
            failed.append(" ".join(command))
    lines, branches = read_info(info, problems)
    table, total = summarize(lines, branches, summary, block)
    print("\n".join(table))
    if not total[1] or not total[3]:
        problems.append(f"{block.title}: no line or no branch figure in the merged data")

    own_lines = {name: table for name, table in lines.items() if block.counted(name)}
    own_branches = {name: table for name, table in branches.items() if block.counted(name)}
    with open(os.path.join(folder, "uncovered.txt"), "w") as handle:
        for count, name, first, last in uncovered_ranges(own_lines, own_branches):
            handle.write(f"{name}:{first}-{last}  {count} lines\n")

    # Bins are gated only when every run of the block ran, because a run of a few tests
    # leaves most of them unhit. Missing or unparsed data always fails.
    bins_hit, bins_total, properties_hit, properties, unexplained = report_bins(
        covers, reasons, os.path.join(folder, "cover_points.txt"), problems, whole_list,
        top_runs, block)
    failed += problems

    line_share = percent(total[0], total[1])
    branch_share = percent(total[2], total[3])
    low = [what for what, share in (("lines", line_share), ("branches", branch_share))
           if share < args.min]
    scope = block.rtl or "rtl/"
    verdict = (f"{block.title} {scope}: lines {line_share:.1f} % ({total[0]}/{total[1]}), "
               f"branches {branch_share:.1f} % ({total[2]}/{total[3]}), covergroup bins "
               f"{bins_hit}/{bins_total} and cover properties {properties_hit}/{properties} hit, "
               f"{len(unexplained)} unhit without a reason in {args.reasons}")
    if low:
        verdict += f" ({' and '.join(low)} under {args.min:.0f} %)"
    print(f"annotated sources in {annotated}, summary in {summary}")
    return verdict, bool(low)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--group", action="append")
    parser.add_argument("--block", action="append", choices=[b.name for b in BLOCKS],
                        help="measure only this block's runs (sfu or aoa)")
    parser.add_argument("--only", action="append")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--reasons", default="dv/coverage/unhit_bins.txt")
    parser.add_argument("--all", action="store_true",
                        help="build every parameter set, not only those of TOP_SETS and AOA_SETS")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data that the last runs left, without building or running")
    parser.add_argument("--min", type=float, default=90.0,
                        help="lowest passing line and branch percentage")
    parser.add_argument("--gain", action="store_true",
                        help="with --report-only, show what each build adds that no other does")
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    rules = read_exclusions(args.exclusions)
    reasons = read_reasons(args.reasons)
    runs = parse_list(args.list)
    groups = args.group or ["unit", "top", "aoa"]
    runs = [r for r in runs if r["group"] in groups]
    for run in runs:
        run["block"] = block_of(run["words"])
    if args.block:
        runs = [r for r in runs if r["block"].name in args.block]
    if args.only:
        runs = [r for r in runs if r["name"] in args.only]
    if not runs:
        sys.exit("no run selected")

    # one build for each top, file set and parameter set
    builds = {}
    selected = []
    for run in runs:
        files, sources, params, plusargs = split_words(run["words"])
        key = (run["top"], tuple(files), tuple(sources), tuple(sorted(params)))
        if not args.all and MACRO_LIST in run["words"]:
            continue
        if not args.all and run["name"] in SFU_RUNS_LEFT_OUT:
            continue
        if not args.all and run["group"] == "top" and key[3] not in TOP_SETS:
            continue
        if (not args.all and run["group"] == "unit" and run["block"] is BLOCKS[0]
                and run["name"] not in SFU_UNIT_RUNS):
            continue
        if (not args.all and run["block"] is BLOCKS[1] and (key[0], key[3]) not in AOA_SETS
                and run["name"] not in AOA_CELL_RUNS):
            continue
        selected.append(run)
        digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
        builds.setdefault(key, f"{run['top']}_{digest}")
        run.update(key=key, plusargs=plusargs)
    skipped = len(runs) - len(selected)
    runs = selected
    failed = []
    data_files = []
    passed = 0
    cost = {block.name: {"build": 0.0, "run": 0.0, "end": 0.0} for block in BLOCKS}
    begin = time.time()
    if args.gain:
        report_gain(runs, builds, args, rules)
        return 0
    if args.report_only:
        for run in runs:
            data = os.path.join(args.build, "runs", run["name"], "coverage.dat")
            if os.path.exists(data):
                data_files.append((run["block"], data))
                passed += 1
    else:
        passed = build_and_run(args, runs, builds, failed, data_files, cost)

    if not data_files:
        print("coverage: FAIL, no run produced coverage data")
        return 1
    whole_list = not args.only and not args.group and not args.block
    whole_block = not args.only and not args.group
    verdicts = []
    low = False
    for block in BLOCKS:
        mine = [run for run in runs if run["block"] is block]
        if not mine:
            continue
        inputs = [data for owner, data in data_files if owner is block]
        if not inputs:
            failed.append(f"{block.title}: no run produced coverage data")
            continue
        top_runs = any(run["group"] in ("top", "aoa") for run in mine)
        verdict, under = report_block(block, inputs, rules, reasons, args, whole_block,
                                      top_runs, failed)
        verdicts.append(verdict)
        low = low or under
    measured = [block for block in BLOCKS if any(run["block"] is block for run in runs)]
    for rule in rules:
        if not rule["used"] and (whole_list or any(block.rtl and block.counted(rule["file"])
                                                   for block in measured)):
            print(f"warning: {rule['where']}: exclusion matches no coverage point")

    print()
    for item in failed:
        print(f"failed: {item}")
    if skipped:
        print(f"{skipped} runs of other parameter sets left out (--all runs them)")
    if args.report_only:
        print(f"{passed} runs merged again, none run")
    else:
        print(f"{passed} passed, {len(failed)} failed")
        for block in BLOCKS:
            spent = cost[block.name]
            if spent["build"] or spent["run"]:
                print(f"{block.title}: CPU time {(spent['build'] + spent['run']) / 60:.1f} min "
                      f"(builds {spent['build'] / 60:.1f}, runs {spent['run'] / 60:.1f}), "
                      f"last run done after {spent['end'] / 60:.1f} min")
        print(f"wall time {(time.time() - begin) / 60:.1f} min on {args.jobs} jobs")
    verdict = "PASS" if not failed and not low else "FAIL"
    for line in verdicts:
        print(f"coverage {verdict}: {line}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
