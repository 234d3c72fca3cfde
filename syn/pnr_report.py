#!/usr/bin/env python3
"""Sign-off figures of a layout run: pnr_report.py PNR_DIR --units U,.. [--design TOP] [--macros N]"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK = "clk"
PERIOD = 2000.0
PORTS_WITHOUT_DELAY = ("clk", "rst_n")


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def read_json(path):
    if not path.is_file():
        fail(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except ValueError:
        fail(f"cannot parse {path}")


def read_lines(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text().splitlines()


def number(text):
    return None if text == "none" else float(text)


def metric(data, key, path):
    value = data.get(key)
    if not isinstance(value, (int, float)):
        fail(f"no {key} in {path}")
    return value


def main():
    parser = argparse.ArgumentParser(description="Sign-off figures of a layout run")
    parser.add_argument("run", type=Path)
    parser.add_argument("--units", required=True)
    parser.add_argument("--design", default="sfu_top")
    parser.add_argument("--macros", type=int)
    args = parser.parse_args()
    units = [unit for unit in args.units.split(",") if unit]
    if not units:
        fail("no units named")
    reports = args.run / f"reports/asap7/{args.design}/base"
    logs = args.run / f"logs/asap7/{args.design}/base"

    # slack, clocks, unrouted nets, port delays and cells per unit
    signoff = reports / "6_signoff.rpt"
    slack = {}
    periods = {}
    unrouted = None
    delays = {}
    cells = {}
    outside = None
    for line in read_lines(signoff):
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        clock = re.fullmatch(r"clock (\S+) period (\S+)", line)
        count = re.fullmatch(r"unrouted nets (\d+)", line)
        port = re.fullmatch(r"port (\w+) (input|output) (\S+) (?:arrival|required) min (\S+) max (\S+)", line)
        unit = re.fullmatch(r"cells in (\S+) (\d+)", line)
        other = re.fullmatch(r"cells outside units (\d+)", line)
        try:
            if corner:
                slack[corner[1]] = (float(corner[2]), float(corner[3]))
            elif clock:
                periods[clock[1]] = float(clock[2])
            elif count:
                unrouted = int(count[1])
            elif port:
                delays[port[3], port[1]] = (number(port[4]), number(port[5]))
            elif unit:
                cells[unit[1]] = int(unit[2])
            elif other:
                outside = int(other[1])
            else:
                raise ValueError
        except ValueError:
            fail(f"unparsed line in {signoff}: {line}")
    for corner in CORNERS:
        if corner not in slack:
            fail(f"no slack for corner {corner} in {signoff}")
    if unrouted is None:
        fail(f"no unrouted net count in {signoff}")
    if not delays:
        fail(f"no port delays in {signoff}")
    if outside is None:
        fail(f"no cells outside units in {signoff}")

    # Every data port needs a min and a max delay at both corners, and a port
    # missing at a corner has neither there.
    ports = sorted({name for name, _ in delays} - set(PORTS_WITHOUT_DELAY))
    no_min = []
    no_max = []
    for name in ports:
        found = [delays.get((name, corner), (None, None)) for corner in CORNERS]
        if any(low is None for low, _ in found):
            no_min.append(name)
        if any(high is None for _, high in found):
            no_max.append(name)

    # check_setup lists only rst_n, as an input without a delay
    setup_report = reports / "6_port_delays.rpt"
    warnings = {}
    heading = None
    for line in read_lines(setup_report):
        warning = re.fullmatch(r"Warning: There (?:is|are) (\d+) (.+)\.", line)
        item = re.fullmatch(r"  (\S+)", line)
        if warning:
            heading = warning[2]
            warnings[heading] = (int(warning[1]), [])
        elif item and heading:
            warnings[heading][1].append(item[1])
        else:
            fail(f"unparsed line in {setup_report}: {line}")
    untimed = []
    for heading, (count, names) in warnings.items():
        if count != len(names):
            fail(f"{setup_report} counts {count} {heading} but lists {len(names)}")
        if re.fullmatch(r"input ports? missing set_input_delay", heading):
            names = [name for name in names if name != "rst_n"]
        if names:
            untimed.append(f"{heading}: {' '.join(names)}")

    # router violations, from its metrics and its own report
    route_path = logs / "5_2_route.json"
    drc = metric(read_json(route_path), "detailedroute__route__drc_errors", route_path)
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(f"missing {drc_report}")
    listed = len(re.findall(r"^\s*violation type", drc_report.read_text(), re.M))
    if listed != drc:
        fail(f"{drc_report} lists {listed} violations, the metrics {drc}")

    # cells and area
    final_path = logs / "6_report.json"
    final = read_json(final_path)
    cells_total = metric(final, "finish__design__instance__count__stdcell", final_path)
    cell_area = metric(final, "finish__design__instance__area__stdcell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)
    macro_area = metric(final, "finish__design__instance__area__macros", final_path)
    core_area = metric(final, "finish__design__core__area", final_path)
    counted = sum(cells.values()) + outside
    if counted != cells_total:
        fail(f"{signoff} counts {counted} cells, the metrics {int(cells_total)}")
    unit_cells = {unit: cells.get(unit, 0) for unit in units}
    period = periods.get(CLOCK)
    delayed = len(set(ports) - set(no_min) - set(no_max))

    rows = [(f"setup slack {corner} (ps)", f"{slack[corner][0]:.1f}") for corner in CORNERS]
    rows += [(f"hold slack {corner} (ps)", f"{slack[corner][1]:.1f}") for corner in CORNERS]
    rows += [
        (f"clock {CLOCK} period (ps)", "none" if period is None else f"{period:.1f}"),
        ("ports with min and max delay", f"{delayed} of {len(ports)}"),
        ("unrouted nets", str(unrouted)),
        ("router DRC violations", str(int(drc))),
        ("standard cells", str(int(cells_total))),
        ("standard cell area (um2)", f"{cell_area:.0f}"),
        ("macros", str(int(macros))),
        ("macro area (um2)", f"{macro_area:.0f}"),
        ("core area (um2)", f"{core_area:.0f}"),
    ]
    rows += [(f"named cells in {unit}", str(count)) for unit, count in unit_cells.items()]
    rows.append(("other cells", str(int(cells_total) - sum(unit_cells.values()))))
    for name, value in rows:
        print(f"{name:28s} {value}")

    problems = []
    if period is None:
        problems.append(f"no clock {CLOCK}")
    elif abs(period - PERIOD) > 1e-3:
        problems.append(f"clock {CLOCK} period {period:g} ps, expected {PERIOD:g}")
    if no_min:
        problems.append(f"ports without a min delay: {' '.join(no_min)}")
    if no_max:
        problems.append(f"ports without a max delay: {' '.join(no_max)}")
    if untimed:
        problems.append(", ".join(untimed))
    problems += [f"no cells in unit {unit}" for unit, count in unit_cells.items() if not count]
    problems += [f"negative setup slack at {c}" for c in CORNERS if slack[c][0] < 0]
    problems += [f"negative hold slack at {c}" for c in CORNERS if slack[c][1] < 0]
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc:
        problems.append(f"{int(drc)} router DRC violations")
    # The baseband must have placed its macros, and a design that names its
    # count must have placed exactly that many.
    if args.macros is None and macros == 0:
        problems.append("no macros placed")
    if args.macros is not None and macros != args.macros:
        problems.append(f"{int(macros)} macros placed, expected {args.macros}")
    if problems:
        fail(", ".join(problems))
    print("pnr: layout met")


if __name__ == "__main__":
    main()
