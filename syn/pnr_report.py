#!/usr/bin/env python3
"""Sign-off figures of a layout run: pnr_report.py PNR_DIR --macros N --units U,.. [--design TOP]"""

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK = "clk"
PERIOD = 2000.0
# the timer's slack where no path is timed
UNTIMED = 1e29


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
    if text == "none":
        return None
    value = float(text)
    if not math.isfinite(value):
        raise ValueError
    return value


def port_delays(constraints):
    """Ports with a min and with a max delay on the clock, from the timer's own constraints"""
    delays = {"min": set(), "max": set()}
    pattern = (rf"set_(input|output)_delay (\S+) -clock \[get_clocks \{{{CLOCK}\}}\] -(min|max) -add_delay "
               r"\[get_ports \{(\S+)\}\]")
    for line in read_lines(constraints):
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        delay = re.fullmatch(pattern, line)
        if not delay:
            fail(f"unparsed line in {constraints}: {line}")
        try:
            number(delay[2])
        except ValueError:
            fail(f"unparsed line in {constraints}: {line}")
        delays[delay[3]].add(delay[4])
    return delays


def port_bits(netlist, design):
    """Port bits of the top module of a netlist, as the timer names them"""
    if not netlist.is_file():
        fail(f"missing {netlist}")
    text = netlist.read_text()
    module = re.search(rf"^module {design}\b(.*?)^endmodule", text, re.M | re.S)
    if not module:
        fail(f"no module {design} in {netlist}")
    bits = set()
    declarations = re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;", module[1], re.M)
    for _, high, low, name in declarations:
        if high:
            step = 1 if int(high) >= int(low) else -1
            bits |= {f"{name}[{bit}]" for bit in range(int(low), int(high) + step, step)}
        else:
            bits.add(name)
    if not bits:
        fail(f"no ports in {netlist}")
    return bits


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
    parser.add_argument("--macros", type=int, required=True)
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
    cells = {}
    outside = None
    seen = set()
    for line in read_lines(signoff):
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        clock = re.fullmatch(r"clock (\S+) period (\S+)", line)
        count = re.fullmatch(r"unrouted nets (\d+)", line)
        unit = re.fullmatch(r"cells in (\S+) (\d+)", line)
        other = re.fullmatch(r"cells outside units (\d+)", line)
        # one line for each corner, clock and unit, and one of each count
        key = None
        if corner or clock or unit:
            key = (line.split()[0], (corner or clock or unit)[1])
        elif count or other:
            key = (line.split()[0],)
        if key in seen:
            fail(f"repeated line in {signoff}: {line}")
        seen.add(key)
        try:
            if corner:
                slack[corner[1]] = (number(corner[2]), number(corner[3]))
                if None in slack[corner[1]]:
                    raise ValueError
            elif clock:
                periods[clock[1]] = number(clock[2])
            elif count:
                unrouted = int(count[1])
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
    if outside is None:
        fail(f"no cells outside units in {signoff}")

    # Every port of the routed netlist but the clock needs a min and a max
    # delay on clk. The timer writes its constraints one port and one bound to
    # a line, so a delay given once for both bounds shows as neither.
    results = args.run / f"results/asap7/{args.design}/base"
    bits = port_bits(results / "6_final.v", args.design)
    delays = port_delays(results / "6_final.sdc")
    strange = sorted((delays["min"] | delays["max"]) - bits)
    if strange:
        fail(f"{results / '6_final.sdc'} names ports that the netlist lacks: {' '.join(strange)}")
    ports = sorted(bits - {CLOCK})
    no_min = [name for name in ports if name not in delays["min"]]
    no_max = [name for name in ports if name not in delays["max"]]

    # inputs without a delay and unconstrained endpoints, of which there are none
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
        untimed.append(f"{heading}: {' '.join(names)}")

    # opens, dead ends and rings of the final wires
    wiring_report = reports / "6_wiring.rpt"
    wiring = [re.fullmatch(r"wiring faults (\d+)", line) for line in read_lines(wiring_report)]
    if len(wiring) != 1 or not wiring[0]:
        fail(f"unparsed {wiring_report}")
    wiring_faults = int(wiring[0][1])

    # router violations, from its metrics and its own report
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    drc_uncounted = metric(route, "detailedroute__route__drc_errors_not_counted", route_path)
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
        ("wiring faults", str(wiring_faults)),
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
    if set(periods) - {CLOCK}:
        problems.append(f"clocks other than {CLOCK}: {' '.join(sorted(set(periods) - {CLOCK}))}")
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
    problems += [f"no path timed at {c}" for c in CORNERS if max(abs(value) for value in slack[c]) >= UNTIMED]
    problems += [f"negative setup slack at {c}" for c in CORNERS if slack[c][0] < 0]
    problems += [f"negative hold slack at {c}" for c in CORNERS if slack[c][1] < 0]
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if wiring_faults:
        problems.append(f"{wiring_faults} wiring faults")
    if drc:
        problems.append(f"{int(drc)} router DRC violations")
    if drc_uncounted:
        problems.append(f"{int(drc_uncounted)} router DRC violations not counted")
    if macros != args.macros:
        problems.append(f"{int(macros)} macros placed, expected {args.macros}")
    if problems:
        fail(", ".join(problems))
    print("pnr: layout met")


if __name__ == "__main__":
    main()
