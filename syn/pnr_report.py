#!/usr/bin/env python3
"""Sign-off figures of a layout run: pnr_report.py PNR_DIR [DESIGN MACROS]"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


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


def metric(data, key, path):
    value = data.get(key)
    if not isinstance(value, (int, float)):
        fail(f"no {key} in {path}")
    return value


def main():
    if len(sys.argv) not in (2, 4):
        fail("usage: pnr_report.py PNR_DIR [DESIGN MACROS]")
    run = Path(sys.argv[1])
    design = sys.argv[2] if len(sys.argv) == 4 else "sfu_top"
    expected_macros = int(sys.argv[3]) if len(sys.argv) == 4 else None
    reports = run / f"reports/asap7/{design}/base"
    logs = run / f"logs/asap7/{design}/base"

    # slack per corner and unrouted nets
    signoff = reports / "6_signoff.rpt"
    if not signoff.is_file():
        fail(f"missing {signoff}")
    slack = {}
    unrouted = None
    for line in signoff.read_text().splitlines():
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        count = re.fullmatch(r"unrouted nets (\d+)", line)
        if corner:
            try:
                slack[corner[1]] = (float(corner[2]), float(corner[3]))
            except ValueError:
                fail(f"unparsed line in {signoff}: {line}")
        elif count:
            unrouted = int(count[1])
        else:
            fail(f"unparsed line in {signoff}: {line}")
    for corner in CORNERS:
        if corner not in slack:
            fail(f"no slack for corner {corner} in {signoff}")
    if unrouted is None:
        fail(f"no unrouted net count in {signoff}")

    # every port timed but the reset, which the constraints leave untimed
    delays = reports / "6_port_delays.rpt"
    if not delays.is_file():
        fail(f"missing {delays}")
    untimed = [line.strip() for line in delays.read_text().splitlines() if line.startswith("  ")]
    extra = [port for port in untimed if port != "rst_n"]
    if extra:
        fail(f"ports without delays: {' '.join(extra)}")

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
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    cell_area = metric(final, "finish__design__instance__area__stdcell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)
    macro_area = metric(final, "finish__design__instance__area__macros", final_path)
    core_area = metric(final, "finish__design__core__area", final_path)

    rows = [(f"setup slack {corner} (ps)", f"{slack[corner][0]:.1f}") for corner in CORNERS]
    rows += [(f"hold slack {corner} (ps)", f"{slack[corner][1]:.1f}") for corner in CORNERS]
    rows += [
        ("unrouted nets", str(unrouted)),
        ("router DRC violations", str(int(drc))),
        ("standard cells", str(int(cells))),
        ("standard cell area (um2)", f"{cell_area:.0f}"),
        ("macros", str(int(macros))),
        ("macro area (um2)", f"{macro_area:.0f}"),
        ("core area (um2)", f"{core_area:.0f}"),
    ]
    for name, value in rows:
        print(f"{name:28s} {value}")

    problems = [f"negative setup slack at {c}" for c in CORNERS if slack[c][0] < 0]
    problems += [f"negative hold slack at {c}" for c in CORNERS if slack[c][1] < 0]
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc:
        problems.append(f"{int(drc)} router DRC violations")
    # The baseband must have placed its macros, and a design that names its
    # count must have placed exactly that many.
    if expected_macros is None and macros == 0:
        problems.append("no macros placed")
    if expected_macros is not None and macros != expected_macros:
        problems.append(f"{int(macros)} macros placed, expected {expected_macros}")
    if problems:
        fail(", ".join(problems))
    print("pnr: layout met")


if __name__ == "__main__":
    main()
