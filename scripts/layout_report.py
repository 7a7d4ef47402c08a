#!/usr/bin/env python3
"""Print the figures of a layout run and check them against the layout targets.

Reads 6_layout_figures.rpt, which syn/layout/final_report.tcl writes into the flow's
reports folder, and the router's metrics file 5_2_route.json from the logs folder. A
missing file or figure fails the run, and so does a missed target.
"""

import argparse
import json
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
    ("async_ends", "all", "asynchronous set and reset pins timed", "", None),
]

DRC_METRIC = "detailedroute__route__drc_errors"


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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("reports", type=Path, help="the flow's reports folder")
    parser.add_argument("logs", type=Path, help="the flow's logs folder")
    args = parser.parse_args()

    try:
        figures = read_figures(args.reports / "6_layout_figures.rpt")
        drc = read_drc(args.logs / "5_2_route.json")
        rows = []
        for name, corner, label, unit, target in FIGURES:
            if (name, corner) not in figures:
                raise ReportError(f"no figure {name} at {corner}")
            rows.append((label, figures[(name, corner)], unit, target))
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
    print(f"{'DRC violations after routing':42s} {drc:>12,d}      {'met' if drc == 0 else 'MISSED'}")
    if drc != 0:
        misses.append("DRC violations after routing")

    if misses:
        print(f"layout report: FAIL, missed: {', '.join(misses)}")
        return 1
    print("layout report: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
