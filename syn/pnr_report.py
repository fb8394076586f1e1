#!/usr/bin/env python3
"""Print the layout figures of each unit run by make pnr, and fail unless every unit is clean."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CROSSING_GROUPS = ("rx_stamp_pointer", "tx_stamp_pointer", "rx_read_pointer", "tx_write_pointer",
                   "handshake", "rx_storage", "tx_storage", "all")


def fifo_units(build):
    """Units whose module instantiates icn_cdc_fifo, from the copy of the tree the layout used"""
    modules = set()
    for path in (build / "src" / "rtl").rglob("*.v"):
        text = path.read_text()
        for match in re.finditer(r"^module\s+(\w+)(.*?)^endmodule", text, re.M | re.S):
            if re.search(r"^\s*icn_cdc_fifo\b", match[2], re.M):
                modules.add(match[1])
    units = set()
    for line in (build / "src" / "syn" / "layout_units").read_text().splitlines():
        fields = line.split("#")[0].split()
        if len(fields) >= 2 and fields[1] in modules:
            units.add(fields[0])
    if not units:
        raise ValueError("no unit of syn/layout_units holds an icn_cdc_fifo")
    return units


def layout_units(build):
    """Unit and module of every line of syn/layout_units"""
    units = {}
    for line in (build / "src" / "syn" / "layout_units").read_text().splitlines():
        fields = line.split("#")[0].split()
        if len(fields) >= 2:
            units[fields[0]] = fields[1]
    return units


def unlisted_modules(build, units):
    """Modules instantiated by icn_switch that no line of syn/layout_units lays out"""
    text = (build / "src" / "rtl" / "top" / "icn_switch.v").read_text()
    used = set(re.findall(r"^\s*(icn_\w+)\s*(?:#|\w+\s*\()", text, re.M))
    # The core reset synchronizer is two flops, which synthesis flattens into the top.
    used.discard("icn_reset_sync")
    if not used:
        raise ValueError("no unit instance found in icn_switch")
    return sorted(used - set(units.values()))


def slack(text):
    """A slack in ps. The sign is taken from the text, so -0.000 counts as negative."""
    value = float(text)
    if abs(value) >= 1e20:
        raise ValueError("a corner has no timed path")
    return -abs(value) - 1e-9 if text.startswith("-") else value


def figures(run, unit, crossings):
    base = Path(run)
    # The flow must have ended well, so that no report of an earlier run is read.
    status = (base / "flow.rc").read_text().strip()
    if status != "0":
        raise ValueError(f"the flow ended with status {status}, see {base / 'flow.log'}")
    logs = base / "logs" / "asap7" / f"icn_{unit}" / "base"
    reports = base / "reports" / "asap7" / f"icn_{unit}" / "base"
    route = json.loads((logs / "5_2_route.json").read_text())
    final = json.loads((logs / "6_report.json").read_text())
    lines = (reports / "6_layout_summary.rpt").read_text().splitlines()

    row = {"drc": int(route["detailedroute__route__drc_errors"])}
    # The standard-cell count holds the tap cells but not the fill.
    cells = final["finish__design__instance__count__stdcell"]
    row["cells"] = int(cells - final.get("finish__design__instance__count__class:tap_cell", 0))
    row["macros"] = int(final["finish__design__instance__count__macros"])
    row["area"] = float(final["finish__design__instance__area"])
    row["util"] = 100.0 * float(final["finish__design__instance__utilization"])

    match = re.fullmatch(r"nets (\d+) routed (\d+)", lines[0])
    if not match:
        raise ValueError(f"cannot parse '{lines[0]}'")
    row["nets"], row["routed"] = int(match[1]), int(match[2])
    row["crossing"] = {}
    for line in lines[1:]:
        match = re.fullmatch(
            r"corner (\w+) setup_ws (-?[\d.e+]+) setup_tns (-?[\d.e+]+) hold_ws (-?[\d.e+]+)", line)
        if match:
            row[match[1]] = tuple(slack(value) for value in match.group(2, 3, 4))
            continue
        match = re.fullmatch(r"untimed (.*)", line)
        if match:
            raise ValueError(f"untimed: {match[1]}")
        match = re.fullmatch(r"crossing (\w+) (\w+) ends (\d+) unbounded (\d+) ws (-?[\d.e+]+)",
                             line)
        if not match:
            raise ValueError(f"cannot parse '{line}'")
        if int(match[4]):
            raise ValueError(f"{match[4]} paths of {match[2]} at {match[1]} miss their bound")
        row["crossing"][match[1], match[2]] = slack(match[5])
    for corner in CORNERS:
        if corner not in row:
            raise ValueError(f"no figures for corner {corner}")
        if crossings:
            missing = [group for group in CROSSING_GROUPS if (corner, group) not in row["crossing"]]
            if missing:
                raise ValueError(f"no crossing slack at {corner} for {' '.join(missing)}")
    return row


def main():
    build = Path(sys.argv[1])
    print(f"{'unit':<12} {'cells':>7} {'macros':>6} {'area um2':>9} {'util %':>6} "
          f"{'nets':>7} {'routed':>7} {'DRC':>4}  "
          + "  ".join(f"{c} setup ws/tns, hold ws, crossing ws (ps)" for c in CORNERS))
    try:
        with_fifos = fifo_units(build)
    except (OSError, ValueError) as error:
        print(f"cannot tell the units with clock-crossing FIFOs: {type(error).__name__} {error}")
        sys.exit(1)
    clean = True
    try:
        units = layout_units(build)
        unlisted = unlisted_modules(build, units)
    except (OSError, ValueError) as error:
        print(f"cannot read the unit list: {type(error).__name__} {error}")
        sys.exit(1)
    if unlisted:
        print(f"not laid out by any unit: {' '.join(unlisted)}")
        clean = False
    for unit in sys.argv[2:]:
        try:
            row = figures(build / unit, unit, unit in with_fifos)
        except (OSError, StopIteration, KeyError, ValueError, IndexError) as error:
            print(f"{unit:<12} no result: {type(error).__name__} {error}")
            clean = False
            continue
        crossing = {c: min((ws for (corner, _), ws in row["crossing"].items() if corner == c),
                           default=None) for c in CORNERS}
        slacks = "  ".join(f"{row[c][0]:9.1f} {row[c][1]:10.1f} {row[c][2]:7.1f} "
                           + (f"{crossing[c]:9.1f}" if crossing[c] is not None else f"{'-':>9}")
                           for c in CORNERS)
        print(f"{unit:<12} {row['cells']:7d} {row['macros']:6d} {row['area']:9.1f} "
              f"{row['util']:6.1f} {row['nets']:7d} {row['routed']:7d} {row['drc']:4d}  {slacks}")
        if row["drc"] or row["routed"] != row["nets"] or \
                any(min(row[c][0], row[c][2]) < 0 for c in CORNERS) or \
                any(ws < 0 for ws in row["crossing"].values()):
            clean = False
    missing = [unit for unit in units if unit not in sys.argv[2:]]
    if missing:
        print(f"partial run, not laid out: {' '.join(missing)}")
        clean = False
    sys.exit(0 if clean else 1)


if __name__ == "__main__":
    main()
