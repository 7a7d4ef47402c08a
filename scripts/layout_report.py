#!/usr/bin/env python3
"""Print the figures of a layout run and check them against the layout targets.

Reads 6_layout_figures.rpt, which syn/layout/final_report.tcl writes into the flow's
reports folder with the count of signal nets that the router left without a wire, and from the logs folder the router's metrics file 5_2_route.json and
the power grid step's log. A missing file or figure fails the run, and so does a missed
target or any warning of the power grid step.
"""

import argparse
import json
import re
import sys
from pathlib import Path

# name, corner, label, unit, target: the least value that passes, or None
FIGURES = [
    ("setup_worst", "WC", "setup worst slack, WC", "ps", 0.0),
    ("setup_total", "WC", "setup total negative slack, WC", "ps", 0.0),
    ("hold_worst", "BC", "hold worst slack, BC", "ps", 0.0),
    ("recovery_worst", "WC", "recovery worst slack, WC", "ps", 0.0),
    ("removal_worst", "BC", "removal worst slack, BC", "ps", 0.0),
    ("setup_worst", "BC", "setup worst slack, BC", "ps", 0.0),
    ("hold_worst", "WC", "hold worst slack, WC", "ps", 0.0),
    ("cell_area", "all", "cell area, macros included", "um2", None),
    ("std_cell_area", "all", "standard cell area", "um2", None),
    ("core_area", "all", "core area", "um2", None),
    ("utilization", "all", "utilization", "%", None),
    ("std_cells", "all", "standard cells", "", None),
    ("macros", "all", "macros", "", None),
    ("signal_nets", "all", "signal nets of two or more pins", "", 1.0),
    ("async_ends", "all", "asynchronous set and reset pins timed", "", None),
    ("xor_inputs", "all", "XOR2 and XNOR2 inputs", "", None),
    ("power_grid_joined", "VDD", "VDD shapes all joined after routing", "", 1.0),
    ("power_grid_joined", "VSS", "VSS shapes all joined after routing", "", 1.0),
]

DRC_METRIC = "detailedroute__route__drc_errors"

# the power grid step's log; every warning or error of the grid builder or the grid check
# counts against the layout
PDN_LOG = "2_4_floorplan_pdn.log"
PDN_MESSAGE = re.compile(r"^\[(WARNING|ERROR) (PDN|PSM)-\d+\]")


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if len(words) != 3:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        name, corner, value = words
        if value == "none":
            raise ReportError(f"{path}:{number}: no value for {name} at {corner}")
        try:
            figures[(name, corner)] = float(value)
        except ValueError as error:
            raise ReportError(f"{path}:{number}: unparsed value '{value}'") from error
    return figures


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing router metrics {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if DRC_METRIC not in metrics:
        raise ReportError(f"{path}: no {DRC_METRIC}")
    return int(metrics[DRC_METRIC])


def read_pdn_messages(path):
    if not path.is_file():
        raise ReportError(f"missing power grid log {path}")
    text = path.read_text()
    if "PDN-0001" not in text:
        raise ReportError(f"{path}: the grid builder did not run")
    return [line for line in text.splitlines() if PDN_MESSAGE.match(line)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("reports", type=Path, help="the flow's reports folder")
    parser.add_argument("logs", type=Path, help="the flow's logs folder")
    args = parser.parse_args()

    try:
        figures = read_figures(args.reports / "6_layout_figures.rpt")
        drc = read_drc(args.logs / "5_2_route.json")
        pdn_messages = read_pdn_messages(args.logs / PDN_LOG)
        rows = []
        for name, corner, label, unit, target in FIGURES:
            if (name, corner) not in figures:
                raise ReportError(f"no figure {name} at {corner}")
            rows.append((label, figures[(name, corner)], unit, target))
        if ("unrouted_nets", "all") not in figures:
            raise ReportError("no figure unrouted_nets at all")
        if figures[("xor_inputs", "all")] > 0:
            if ("hold_worst_xor", "BC") not in figures:
                raise ReportError("no figure hold_worst_xor at BC")
            rows.append(("hold worst slack through XOR2 and XNOR2, BC", figures[("hold_worst_xor", "BC")], "ps", 0.0))
    except ReportError as error:
        print(f"layout report: FAIL, {error}")
        return 1

    misses = []
    for label, value, unit, target in rows:
        text = f"{value:,.0f}" if value == int(value) else f"{value:,.1f}"
        verdict = ""
        if target is not None:
            verdict = "met" if value >= target else "MISSED"
            if value < target:
                misses.append(label)
        print(f"{label:42s} {text:>12s} {unit:4s} {verdict}")
    unrouted = int(figures[("unrouted_nets", "all")])
    print(f"{'signal nets without a wire after routing':42s} {unrouted:>12,d}      {'met' if unrouted == 0 else 'MISSED'}")
    if unrouted != 0:
        misses.append("signal nets without a wire after routing")
    print(f"{'DRC violations after routing':42s} {drc:>12,d}      {'met' if drc == 0 else 'MISSED'}")
    if drc != 0:
        misses.append("DRC violations after routing")
    count = len(pdn_messages)
    print(f"{'power grid step warnings and errors':42s} {count:>12,d}      {'met' if count == 0 else 'MISSED'}")
    for line in pdn_messages[:20]:
        print(f"  {line}")
    if count:
        misses.append("power grid step warnings and errors")

    if misses:
        print(f"layout report: FAIL, missed: {', '.join(misses)}")
        return 1
    print("layout report: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
