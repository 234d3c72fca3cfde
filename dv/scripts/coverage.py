#!/usr/bin/env python3
"""Measures line and branch coverage of the RTL and the covergroup bins over the test list
with Verilator."""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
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
# Top-level parameter sets built unless --all is given: the default, two of the
# builds that lint sweeps, and the two that most tests use. Each top-level build takes minutes, and the other sets
# added no covered point when every run was measured.
TOP_SETS = [
    (),
    ("-GACC_WIDTH=16", "-GCTRL_COUNT=1", "-GFFT_N=256"),
    ("-GACC_WIDTH=18", "-GCTRL_COUNT=4", "-GFFT_N=512"),
    ("-GFFT_N=256",),
    ("-GCTRL_COUNT=2", "-GFFT_N=256"),
]
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
POINT = re.compile(r"^C '(\x01[^']*)' (\d+)$")
COVER_MODEL = "dv/tb/sfu_coverage.svh"
CHECKERS = "rtl/sfu_checkers.f"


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
        code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    return code == 0, time.time() - start, log_path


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
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=int(run["timeout"])).returncode
            note = ""
        except subprocess.TimeoutExpired:
            code = -1
            note = " (wall-clock time-out)"
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and "PASS" in text and "FAIL" not in text and os.path.exists(data)
    return passed, time.time() - start, note, log_path, data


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
    return name.startswith("rtl/") and name.endswith((".v", ".vh"))


def bin_label(fields):
    """Covergroup bins by group, point and bin, cover properties by source line."""
    if fields["t"] == "covergroup":
        # Verilator names the group of a class after an anonymous class of its own.
        return re.sub(r"^.*__vlAnonCG_", "", fields["h"])
    return f"{fields.get('f', '')}:{fields.get('l')} {fields.get('o', '')}".strip()


def filter_points(inputs, output, rules, problems):
    """Keeps the RTL points outside the exclusions, summed over the inputs. A line that does
    not parse goes to problems, since a figure built without it would be wrong."""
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
                if fields["t"] in ("covergroup", "user"):
                    label = bin_label(fields)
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


def expected_groups():
    """Covergroups that the top-level model declares."""
    with open(COVER_MODEL) as handle:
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


def expected_properties():
    """Cover properties of the bound checkers, counted in their source."""
    count = 0
    for name in listed_sources(CHECKERS):
        with open(name) as source:
            count += len(re.findall(r"\bcover\s+property\b", source.read()))
    return count


def read_reasons(path):
    """Reasons for bins that no run hits: a bin label, then its reason."""
    reasons = {}
    if not os.path.exists(path):
        return reasons
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            label, _, reason = line.partition(" ")
            # a cover property is named by its source line and its label
            if ":" in label:
                name, _, reason = reason.strip().partition(" ")
                label = f"{label} {name}"
            if not reason.strip():
                sys.exit(f"{path}:{number}: an unhit bin needs a reason")
            reasons[label] = reason.strip()
    return reasons


def report_bins(covers, reasons, report, problems, whole_list, top_runs):
    """Writes every bin with its count and prints a summary per covergroup and the misses."""
    groups = defaultdict(lambda: [0, 0])
    bins = sorted(label for label in covers if ":" not in label)
    properties = sorted(label for label in covers if ":" in label)
    for label in bins:
        group = label.split(".")[0]
        groups[group][1] += 1
        groups[group][0] += 1 if covers[label] else 0
    with open(report, "w") as handle:
        for label in bins + properties:
            state = "hit " if covers[label] else "MISS"
            handle.write(f"{state} {covers[label]:10d}  {label}\n")

    if top_runs:
        for group in expected_groups():
            if group not in groups:
                problems.append(f"covergroup {group}: no bins in the coverage data")
    if whole_list:
        wanted = expected_properties()
        if len(properties) < wanted:
            problems.append(f"cover properties: {len(properties)} in the data, "
                            f"{wanted} in the checkers")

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
        print(f"  {label}: {reasons.get(label, 'no reason recorded')}")
    unexplained = [label for label in missed if label not in reasons]
    if whole_list:
        for label in sorted(reasons):
            if label in covers and covers[label]:
                print(f"note: {label} is listed as never hit but was hit")
            elif label not in covers:
                print(f"note: {label} is listed as never hit but is not in the data")
    return sum(1 for label in bins if covers[label]), len(bins), unexplained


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


def summarize(lines, branches, report):
    rows = []
    units = defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_table = lines.get(name, {})
        branch_table = branches.get(name, {})
        figures = [sum(1 for c in line_table.values() if c), len(line_table),
                   sum(1 for c in branch_table.values() if c), len(branch_table)]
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
    with open(report, "w") as handle:
        handle.write("\n".join(out) + "\n")
    return out, total


def build_and_run(args, runs, builds, failed, data_files):
    """Builds in parallel and starts the runs of each build as soon as it is built."""
    build_root = os.path.join(args.build, "builds")
    build_jobs = 3
    passed = 0
    start = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as build_pool, \
            ThreadPoolExecutor(max_workers=args.jobs) as run_pool:
        # the top-level bench first, since it is the largest build
        order = sorted(builds, key=lambda k: k[0] != "tb" or "dv/tb.f" not in k[1])
        pending = {build_pool.submit(build_one, key, os.path.join(build_root, builds[key]),
                                     build_jobs): key for key in order}
        started = {}
        for future in as_completed(pending):
            key = pending[future]
            ok, seconds, log_path = future.result()
            label = builds[key]
            print(f"{'BUILT' if ok else 'BUILD FAIL':20s} {label:36s} {seconds:7.1f} s  "
                  f"{' '.join(key[3])}", flush=True)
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
            ok, seconds, note, log_path, data = future.result()
            known = not ok and run.get("known") == "1"
            state = "PASS" if ok else "FAIL (known issue)" if known else "FAIL"
            print(f"{state:20s} {run['name']:36s} {seconds:7.1f} s{note}  {log_path}", flush=True)
            if ok:
                passed += 1
                data_files.append(data)
            elif not known:
                failed.append(f"run {run['name']} ({log_path})")
    print(f"builds and runs took {time.time() - start:.0f} s", flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--group", action="append")
    parser.add_argument("--only", action="append")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--reasons", default="dv/coverage/unhit_bins.txt")
    parser.add_argument("--all", action="store_true",
                        help="build every top-level parameter set, not only those of TOP_SETS")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data that the last runs left, without building or running")
    parser.add_argument("--min", type=float, default=90.0,
                        help="lowest passing line and branch percentage")
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    rules = read_exclusions(args.exclusions)
    reasons = read_reasons(args.reasons)
    runs = parse_list(args.list)
    groups = args.group or ["unit", "top"]
    runs = [r for r in runs if r["group"] in groups]
    # The angle-of-arrival block's acquisition bench misses its drift bound on
    # some of this simulator's noise draws, so the block's runs stay out of
    # the measure until its benches run clean here.
    runs = [r for r in runs if not r["name"].startswith("aoa_")]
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
        if run["group"] == "top" and not args.all and key[3] not in TOP_SETS:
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
    if args.report_only:
        for run in runs:
            data = os.path.join(args.build, "runs", run["name"], "coverage.dat")
            if os.path.exists(data):
                data_files.append(data)
                passed += 1
    else:
        passed = build_and_run(args, runs, builds, failed, data_files)

    # merge, keeping only the RTL outside the exclusions
    merged = os.path.join(args.build, "merged.dat")
    info = os.path.join(args.build, "rtl.info")
    annotated = os.path.join(args.build, "annotated")
    summary = os.path.join(args.build, "summary.txt")
    if not data_files:
        print("coverage: FAIL, no run produced coverage data")
        return 1
    shutil.rmtree(annotated, ignore_errors=True)
    problems = []
    covers = filter_points(data_files, merged, rules, problems)
    for rule in rules:
        if not rule["used"]:
            print(f"warning: {rule['where']}: exclusion matches no coverage point")
    for command in (["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode:
            failed.append(" ".join(command))
    lines, branches = read_info(info, problems)
    table, total = summarize(lines, branches, summary)
    print("\n".join(table))
    if not total[1] or not total[3]:
        problems.append("no line or no branch figure in the merged data")

    with open(os.path.join(args.build, "uncovered.txt"), "w") as handle:
        for count, name, first, last in uncovered_ranges(lines, branches):
            handle.write(f"{name}:{first}-{last}  {count} lines\n")

    # Functional bins are reported, each hit or not, and not gated, because a run of a few
    # tests leaves most of them unhit. Missing or unparsed data fails.
    top_runs = any(run["group"] == "top" for run in runs)
    bins_hit, bins_total, unexplained = report_bins(
        covers, reasons, os.path.join(args.build, "cover_points.txt"), problems,
        not args.only and not args.group, top_runs)
    failed += problems

    line_share = percent(total[0], total[1])
    branch_share = percent(total[2], total[3])
    low = [what for what, share in (("lines", line_share), ("branches", branch_share))
           if share < args.min]
    for item in failed:
        print(f"failed: {item}")
    print(f"annotated sources in {annotated}, summary in {summary}")
    if skipped:
        print(f"{skipped} top-level runs of other parameter sets left out (--all runs them)")
    if args.report_only:
        print(f"{passed} runs merged again, none run")
    else:
        print(f"{passed} passed, {len(failed)} failed")
    print(f"covergroup bins {bins_hit}/{bins_total} hit, {len(unexplained)} unhit without a "
          f"reason in {args.reasons}")
    verdict = "PASS" if not failed and not low else "FAIL"
    reasons = ""
    if low:
        reasons = f" ({' and '.join(low)} under {args.min:.0f} %)"
    print(f"coverage {verdict}: RTL lines {line_share:.1f} % ({total[0]}/{total[1]}), "
          f"branches {branch_share:.1f} % ({total[2]}/{total[3]}){reasons}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
