#!/usr/bin/env python3
"""Checks that the C register headers agree with the RTL register includes and
the result entry fields of the block-wide includes, for the baseband and the
angle-of-arrival block."""

import argparse
import re
import sys

# Fields whose width is log2 N, which only the C header can name
LOG2N_FIELDS = ("ACQ_CFG2_GUARD", "FPD_CFG_SEARCH_BACK")

# Result entry fields of FIFO_DATA0 and the RTL widths they take
ENTRY_WIDTHS = {
    "ENTRY_TYPE": "RES_TYPE_W",
    "ENTRY_STATUS": "RES_STATUS_W",
    "ENTRY_TAG": "TAG_W",
    "ENTRY_CTRL": "CTRL_ID_W",
}

# Angle-of-arrival result entry fields and their widths, as sums of RTL names
# and numbers; a field split over two words has a LO part of 32 bits
AOA_ENTRY_WIDTHS = {
    "AOA_ENTRY_STATUS": "RES_STATUS_W",
    "AOA_ENTRY_TAG": "TAG_W",
    "AOA_ENTRY_SYMBOLS": "SYM_COUNT_W",
    "AOA_ENTRY_ANGLE": "AOA_ANGLE_W",
    "AOA_ENTRY_CAL_PHASE": "AOA_PHASE_W",
    "AOA_ENTRY_RAW_PHASE": "AOA_PHASE_W",
    "AOA_ENTRY_TAP": "AOA_TAP_INDEX_W",
    "AOA_ENTRY_PATH_TIME_HI": "TIME_W - 32",
    "AOA_ENTRY_PATH_TIME_LO": "32",
    "AOA_ENTRY_COHERENCE": "AOA_QUALITY_W",
    "AOA_ENTRY_RATIO": "AOA_QUALITY_W",
    "AOA_ENTRY_ENERGY_LO": "32",
    "AOA_ENTRY_FLOOR_LO": "32",
    "AOA_ENTRY_ENERGY_HI": "AOA_REPORT_W - 32",
    "AOA_ENTRY_FLOOR_HI": "AOA_REPORT_W - 32",
    "AOA_ENTRY_SLIP_START": "AOA_SLIP_START_W",
    "AOA_ENTRY_BASE_TIME_LO": "32",
    "AOA_ENTRY_BASE_TIME_HI": "TIME_W - 32",
    "AOA_ENTRY_DRIFT": "AOA_DRIFT_W",
}

# Angle-of-arrival block constants that software takes as they are
AOA_SHARED = re.compile(r"AOA_(ST_\w+|ACQ_(IDLE|SEARCH|ESTIMATE|SUM|RESULT)|"
                        r"CAL_(IDLE|RUNNING|DONE|ABORTED)|TABLE_ENTRIES|ENTRY_WORDS)$")


def verilog_value(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F]+)", text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(2)]
        return int(sized.group(3), base)
    return int(text, 10)


def read_include(path, wanted=None):
    """Values of the include's constants, or only of those that wanted accepts."""
    values = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("//", 1)[0].strip()
            if not line:
                continue
            match = re.fullmatch(r"localparam\s+(\w+)\s*=\s*([^;]+);", line)
            if not match:
                sys.exit(f"{path}:{number}: cannot read '{line}'")
            if wanted is None or wanted(match.group(1)):
                values[match.group(1)] = verilog_value(match.group(2))
    return values


def read_header(path):
    macros = {}
    with open(path) as handle:
        text = re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)
    for line in text.splitlines():
        match = re.match(r"\s*#define\s+(\w+)(\([^)]*\))?\s*(.*)", line)
        if match and not match.group(2):
            macros[match.group(1)] = match.group(3).strip()
    return macros


def evaluate(name, macros, log2n, depth=0):
    if name == "SFU_LOG2N":
        return log2n
    if depth > 20:
        raise ValueError(f"{name}: macros nest too deep")
    text = macros[name]

    def expand(match):
        word = match.group(0)
        if word in macros or word == "SFU_LOG2N":
            return str(evaluate(word, macros, log2n, depth + 1))
        raise ValueError(f"{name}: unknown name {word}")

    text = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)[uU]\b", r"\1", text)
    text = re.sub(r"(?<![0-9A-Za-z_])[A-Za-z_]\w*", expand, text)
    if not re.fullmatch(r"[0-9xXa-fA-F()+\-*<> ~|&]*", text):
        raise ValueError(f"{name}: cannot evaluate '{macros[name]}'")
    return eval(text, {"__builtins__": {}}) & 0xFFFFFFFF


def c_name(name):
    return name if name.startswith("SFU_") else "SFU_" + name


def check_baseband(args):
    include = read_include(args.include)
    macros = read_header(args.header)
    problems = []
    checked = set()

    # every RTL constant, same value
    for name, value in include.items():
        macro = c_name(name)
        checked.add(macro)
        if macro not in macros:
            problems.append(f"{macro} missing from the header")
        elif evaluate(macro, macros, args.log2n) != value:
            problems.append(f"{macro} is {macros[macro]}, the RTL has {value}")

    # every field mask from its position and width
    fields = {}
    for name, value in include.items():
        if name.endswith("_BIT"):
            fields[name[:-4]] = (value, 1)
        elif name.endswith("_LSB"):
            base = name[:-4]
            if base + "_W" in include:
                fields[base] = (value, include[base + "_W"])
            elif base in LOG2N_FIELDS:
                fields[base] = (value, args.log2n)
                checked.add(f"SFU_{base}_W")
                if evaluate(f"SFU_{base}_W", macros, args.log2n) != args.log2n:
                    problems.append(f"SFU_{base}_W is not log2 N")
    # result entry fields in word 0, from the block-wide include
    defs = read_include(args.defs, lambda name: name.startswith("ENTRY_") or
                        name in ENTRY_WIDTHS.values())
    for name, value in defs.items():
        if not name.startswith("ENTRY_") or not name.endswith(("_BIT", "_LSB")) or value >= 32:
            continue
        macro = c_name(name)
        checked.add(macro)
        if macro not in macros:
            problems.append(f"{macro} missing from the header")
        elif evaluate(macro, macros, args.log2n) != value:
            problems.append(f"{macro} is {macros[macro]}, the RTL has {value}")
        base = name[:-4]
        if name.endswith("_BIT"):
            fields[base] = (value, 1)
        elif base not in ENTRY_WIDTHS:
            problems.append(f"{name} has no width to check against")
        else:
            width = defs[ENTRY_WIDTHS[base]]
            fields[base] = (value, width)
            checked.add(f"SFU_{base}_W")
            if f"SFU_{base}_W" not in macros:
                problems.append(f"SFU_{base}_W missing from the header")
            elif evaluate(f"SFU_{base}_W", macros, args.log2n) != width:
                problems.append(f"SFU_{base}_W is {macros[f'SFU_{base}_W']}, the RTL has {width}")

    for base, (lsb, width) in fields.items():
        macro = f"SFU_{base}_MASK"
        checked.add(macro)
        want = ((1 << width) - 1) << lsb
        if macro not in macros:
            problems.append(f"{macro} missing from the header")
        elif evaluate(macro, macros, args.log2n) != want:
            problems.append(f"{macro} is {macros[macro]}, expected 0x{want:08X}")

    # nothing in the header that the RTL does not know
    for macro in macros:
        if macro in checked or macro in ("SFU_REGS_H", "SFU_LOG2N"):
            continue
        problems.append(f"{macro} has no counterpart in the RTL include")
    return problems, len(checked)


def check_aoa(args):
    include = read_include(args.aoa_include)
    macros = read_header(args.aoa_header)
    problems = []
    checked = set()

    def expect(macro, want):
        checked.add(macro)
        if macro not in macros:
            problems.append(f"{macro} missing from the header")
        elif evaluate(macro, macros, args.log2n) != want:
            problems.append(f"{macro} is {macros[macro]}, expected {want} (0x{want:X})")

    # every constant of the register include, and every field mask
    for name, value in include.items():
        expect(c_name(name), value)
    for name, value in include.items():
        if name.endswith("_BIT"):
            expect(c_name(name[:-4] + "_MASK"), 1 << value)
        elif name.endswith("_LSB") and name[:-4] + "_W" in include:
            width = include[name[:-4] + "_W"]
            expect(c_name(name[:-4] + "_MASK"), ((1 << width) - 1) << value)

    # status codes, states and sizes of the block-wide include
    names = {word for text in AOA_ENTRY_WIDTHS.values() for word in re.findall(r"[A-Z_]\w*", text)}
    defs = read_include(args.defs, lambda name: name in names)
    block = read_include(args.aoa_block, lambda name: name in names or
                         AOA_SHARED.match(name) or
                         (name.startswith("AOA_ENTRY_") and name.endswith("_LSB")))
    known = {**defs, **block}
    for name, value in block.items():
        if AOA_SHARED.match(name):
            expect(c_name(name), value)

    # entry fields by word, position in the word and width
    for name, lsb in block.items():
        if not (name.startswith("AOA_ENTRY_") and name.endswith("_LSB")):
            continue
        base = name[:-4]
        if base not in AOA_ENTRY_WIDTHS:
            problems.append(f"{name} has no width to check against")
            continue
        text = re.sub(r"[A-Z_]\w*", lambda word: str(known[word.group(0)]), AOA_ENTRY_WIDTHS[base])
        width = eval(text, {"__builtins__": {}})
        if lsb % 32 + width > 32:
            problems.append(f"{base} crosses a word boundary")
        expect(c_name(base + "_WORD"), lsb // 32)
        expect(c_name(base + "_LSB"), lsb % 32)
        expect(c_name(base + "_W"), width)
        expect(c_name(base + "_MASK"), ((1 << width) - 1) << (lsb % 32))

    for macro in macros:
        if macro not in checked and macro != "SFU_AOA_REGS_H":
            problems.append(f"{macro} has no counterpart in the RTL includes")
    return problems, len(checked)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--include", default="rtl/include/sfu_regs.vh")
    parser.add_argument("--defs", default="rtl/include/sfu_defs.vh")
    parser.add_argument("--header", default="sw/sfu_regs.h")
    parser.add_argument("--aoa-include", default="rtl/include/sfu_aoa_regs.vh")
    parser.add_argument("--aoa-block", default="rtl/include/sfu_aoa.vh")
    parser.add_argument("--aoa-header", default="sw/sfu_aoa_regs.h")
    parser.add_argument("--log2n", type=int, default=10)
    args = parser.parse_args()

    failed = False
    for name, check in (("check_regs", check_baseband), ("check_regs aoa", check_aoa)):
        problems, count = check(args)
        for problem in problems:
            print(problem)
        if problems:
            print(f"FAIL {name}: {len(problems)} disagreements")
            failed = True
        else:
            print(f"PASS {name}: {count} names agree")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
