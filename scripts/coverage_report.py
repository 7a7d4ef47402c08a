#!/usr/bin/env python3
"""Line, branch and cover group figures of the design RTL from the merged Verilator coverage of the
suites, alone and with the unit benches' data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
DESIGN_LISTS = ("rtl/gmb_top_prod.f", "rtl/gmb_top_safety.f")
CHECKER_LIST = "rtl/gmb_chk.f"
WAIVERS = "dv/README.rst"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# the two tables of the coverage section that this script reads
EXCLUDED_TITLE = "Excluded points"
UNREACHED_TITLE = "Unreached points"
BINS_TITLE = "Bins not hit"

# the cover groups that dv/tb binds under GMB_COVER; a group missing from the data fails
COVER_GROUPS = ("fault_read_cg", "log_stop_cg", "budget_cg", "mode_change_cg", "window_cg", "log_entry_cg",
                "cread_boundary_cg", "cread_stop_cg", "window_port_cg", "ecc_entry_cg", "ecc_inject_cg",
                "ecc_stop_cg", "ecc_event_cg", "ecc_overflow_cg", "ecc_count_cg")

POINT_RE = re.compile(r"^C '(.*)' (\d+)\s*$")


class ReportError(Exception):
    pass


def read_list(path):
    names = []
    for line in (REPO / path).read_text().splitlines():
        line = re.sub(r"(//|#).*$", "", line).strip()
        if line and not line.startswith(("+", "-")):
            names.append(line)
    return names


def design_files():
    design = set()
    for path in DESIGN_LISTS:
        design.update(name for name in read_list(path) if name.startswith("rtl/"))
    return design - set(read_list(CHECKER_LIST))


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def expand_lines(spec, first):
    """Source lines named by a point's S field, such as 135,137-138."""
    lines = set()
    for part in filter(None, (spec or "").split(",")):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def read_points(path, design):
    """Line and branch points of the design, summed over instances, and every cover group bin."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    bins = defaultdict(int)
    try:
        text = Path(path).read_text(errors="replace").splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error}") from error
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a Verilator coverage file")
    for number, row in enumerate(text[1:], start=2):
        match = POINT_RE.match(row)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        fields = parse_key(match.group(1))
        count = int(match.group(2))
        kind = fields.get("t", "")
        if kind == "covergroup":
            bins[fields.get("h", "?")] += count
            continue
        name = relative(fields.get("f", ""))
        if name not in design:
            continue
        first = int(fields.get("l", "0"))
        if kind == "line":
            # a line is hit when any point over it was hit, whatever the instance
            for line in expand_lines(fields.get("S"), first):
                lines[(name, line)] = max(lines[(name, line)], count)
        elif kind == "branch":
            branches[(name, first, fields.get("n", ""), fields.get("o", ""))] += count
        else:
            raise ReportError(f"{path}:{number}: unknown point type {kind!r}")
    return lines, branches, bins


def merge_points(first, second):
    """Points of two runs together: a line is hit where either hit it, branch counts add up."""
    lines = defaultdict(int, first[0])
    branches = defaultdict(int, first[1])
    for key, count in second[0].items():
        lines[key] = max(lines[key], count)
    for key, count in second[1].items():
        branches[key] += count
    return lines, branches


def read_unit_list(path):
    """Name and data file count of each unit bench, as the test runner wrote them."""
    units = {}
    try:
        text = Path(path).read_text().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error}") from error
    for number, row in enumerate(text, start=1):
        match = re.fullmatch(r"(\S+) (\d+)", row.strip())
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        units[match.group(1)] = int(match.group(2))
    if not units:
        raise ReportError(f"{path}: lists no unit bench")
    return units


def relative(name):
    try:
        return str(Path(name).resolve().relative_to(REPO))
    except ValueError:
        return name


def read_table(title):
    """Rows of the list-table that follows the heading title in the coverage section."""
    text = (REPO / WAIVERS).read_text().splitlines()
    try:
        start = next(i for i, line in enumerate(text) if line.strip() == title)
    except StopIteration as error:
        raise ReportError(f"{WAIVERS}: no table {title!r}") from error
    rows, row = [], None
    for line in text[start + 2:]:
        if re.match(r"^\S", line) and rows:
            break
        if line.startswith(("   * - ", "   *  - ")):
            row = [line.split("- ", 1)[1].strip()]
            rows.append(row)
        elif line.startswith("     - ") and row is not None:
            row.append(line[7:].strip())
        elif line.startswith("       ") and row is not None and line.strip():
            row[-1] += " " + line.strip()
    if not rows:
        raise ReportError(f"{WAIVERS}: table {title!r} has no rows")
    header, body = rows[0], rows[1:]
    for entry in body:
        if len(entry) != len(header) or not entry[-1]:
            raise ReportError(f"{WAIVERS}: row {entry} of {title!r} needs {len(header)} cells and a reason")
    return body


def unquote(cell):
    return cell.strip().strip("`")


class Waivers:
    """Points named by file and a line, a line range, a pattern of the source line, a function
    (every line of it) or a block (the line that the pattern finds through the end that closes
    its begin)."""

    def __init__(self, rows):
        self.rows = rows
        self.rules = []
        self.sources = {}
        for row in rows:
            name, spec = unquote(row[0]), unquote(row[1])
            if not (REPO / name).is_file():
                raise ReportError(f"{WAIVERS}: row {row[0]} {row[1]}: no such file")
            self.rules.append((name, self.lines_of(name, spec, row)))
        self.used = set()

    def source(self, name, line=None):
        if name not in self.sources:
            self.sources[name] = (REPO / name).read_text(errors="replace").splitlines()
        lines = self.sources[name]
        if line is None:
            return lines
        return lines[line - 1] if 0 < line <= len(lines) else ""

    def lines_of(self, name, spec, row):
        text = self.source(name)
        if re.fullmatch(r"\d+(-\d+)?", spec):
            low, _, high = spec.partition("-")
            return set(range(int(low), int(high or low) + 1))
        kind, _, rest = spec.partition(" ")
        lines = set()
        if kind == "function":
            opening = re.compile(rf"\bfunction\b.*\b{re.escape(rest.strip())}\s*\(")
            for index, line in enumerate(text):
                if opening.search(line):
                    end = next((j for j in range(index, len(text)) if re.search(r"\bendfunction\b", text[j])),
                               index)
                    lines.update(range(index + 1, end + 2))
        elif kind == "block":
            pattern = re.compile(rest.strip())
            for index, line in enumerate(text):
                if pattern.search(line):
                    depth, end = 0, index
                    for j in range(index, len(text)):
                        code = re.sub(r"//.*", "", text[j])
                        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
                        end = j
                        if depth <= 0:
                            break
                    lines.update(range(index + 1, end + 2))
        else:
            pattern = re.compile(spec)
            lines = {index + 1 for index, line in enumerate(text) if pattern.search(line)}
        return lines

    def match(self, name, line):
        for index, (rule_name, lines) in enumerate(self.rules):
            if rule_name == name and line in lines:
                self.used.add(index)
                return True
        return False

    def unused(self):
        return [row for index, row in enumerate(self.rows) if index not in self.used]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figures(points, excluded):
    total = hit = 0
    for key, count in points.items():
        if excluded(key):
            continue
        total += 1
        hit += count > 0
    return hit, total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=Path, help="merged coverage.dat")
    parser.add_argument("--units", type=Path, help="merged unit bench data, with units.txt beside it")
    parser.add_argument("--uncovered", type=Path, help="write every uncovered design point here")
    args = parser.parse_args()

    try:
        design = design_files()
        suite_lines, suite_branches, bins = read_points(args.data, design)
        unit_counts = {}
        lines, branches = suite_lines, suite_branches
        if args.units:
            unit_counts = read_unit_list(args.units.parent / "units.txt")
            unit_lines, unit_branches, _ = read_points(args.units, design)
            lines, branches = merge_points((suite_lines, suite_branches), (unit_lines, unit_branches))
        excluded = Waivers(read_table(EXCLUDED_TITLE))
        unreached = Waivers(read_table(UNREACHED_TITLE))
        bins_listed = {unquote(row[0]): row[-1] for row in read_table(BINS_TITLE)}
    except (OSError, ReportError) as error:
        print(f"coverage: {error}")
        return 1
    if not suite_lines or not suite_branches:
        print(f"coverage: {args.data} holds no line or branch point of the design")
        return 1

    line_key = {key: key for key in lines}
    branch_key = {key: (key[0], key[1]) for key in branches}
    line_out = lambda key: excluded.match(*line_key[key])  # noqa: E731
    branch_out = lambda key: excluded.match(*branch_key[key])  # noqa: E731

    # per file, exclusions applied
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for key, count in lines.items():
        if not line_out(key):
            per_file[key[0]][0] += count > 0
            per_file[key[0]][1] += 1
    for key, count in branches.items():
        if not branch_out(key):
            per_file[key[0]][2] += count > 0
            per_file[key[0]][3] += 1

    # uncovered points that no table names
    missed = sorted({(key[0], key[1], "line") for key, count in lines.items() if not count and not line_out(key)} |
                    {(key[0], key[1], "branch") for key, count in branches.items()
                     if not count and not branch_out(key)})
    unlisted = [point for point in missed if not unreached.match(point[0], point[1])]
    if args.uncovered:
        args.uncovered.parent.mkdir(parents=True, exist_ok=True)
        args.uncovered.write_text("".join(
            f"{name}:{line}: {kind}{'' if (name, line, kind) in unlisted else ' (listed)'}: "
            f"{unreached.source(name, line).strip()}\n" for name, line, kind in missed))

    print(f"design files: {len(design)}, with points: {len(per_file)}")
    sets = [("suites alone", suite_lines, suite_branches)]
    if args.units:
        with_data = sum(count > 0 for count in unit_counts.values())
        sets.append((f"suites and unit benches ({with_data} of {len(unit_counts)} benches with data)",
                     lines, branches))
    below = []
    for title, set_lines, set_branches in sets:
        print(f"{title}:")
        for label, points, out, target in (("lines", set_lines, line_out, LINE_TARGET),
                                           ("branches", set_branches, branch_out, BRANCH_TARGET)):
            hit, total = figures(points, out)
            raw_hit, raw_total = figures(points, lambda key: False)
            print(f"  {label:8} {hit}/{total} = {percent(hit, total):.1f} % (target {target:.0f} %; "
                  f"{raw_hit}/{raw_total} = {percent(raw_hit, raw_total):.1f} % before exclusions)")
            if percent(hit, total) < target:
                below.append(f"{label} of the {title.split(' (')[0]}")
    for name, count in unit_counts.items():
        if not count:
            print(f"  unit bench {name} wrote no coverage data")
    low = [(name, v) for name, v in sorted(per_file.items())
           if percent(v[0], v[1]) < LINE_TARGET or (v[3] and percent(v[2], v[3]) < BRANCH_TARGET)]
    if low:
        print("files below 90 % (lines, branches):")
        for name, (lh, lt, bh, bt) in low:
            print(f"  {name:32} {lh:5}/{lt:<5} {percent(lh, lt):5.1f} %   {bh:5}/{bt:<5} "
                  f"{percent(bh, bt):5.1f} %")
    print(f"uncovered points: {len(missed)}, of which {len(missed) - len(unlisted)} listed with a "
          f"reason and {len(unlisted)} not listed")
    for row in excluded.unused() + unreached.unused():
        print(f"note: no point matches the row {row[0]} {row[1]}")

    # cover group bins
    hit_bins = sorted(name for name, count in bins.items() if count)
    missed_bins = sorted(name for name, count in bins.items() if not count)
    unknown_bins = [name for name in missed_bins if name not in bins_listed]
    print(f"cover bins {len(hit_bins)}/{len(bins)} hit, {len(missed_bins) - len(unknown_bins)} listed "
          f"with a reason, {len(unknown_bins)} neither")
    for name in unknown_bins:
        print(f"  not hit and not listed: {name}")
    for name in sorted(set(bins_listed) - set(bins)):
        print(f"note: listed bin {name} is not in the coverage data")
    for name in sorted(set(bins_listed) & set(hit_bins)):
        print(f"note: listed bin {name} was hit")

    status = 0
    if any(count == 0 for count in unit_counts.values()):
        print("coverage: a unit bench wrote no coverage data")
        status = 1
    missing_groups = [group for group in COVER_GROUPS if not any(name.startswith(group + ".") for name in bins)]
    if missing_groups:
        print(f"coverage: no bin of {', '.join(missing_groups)} in the data")
        status = 1
    if below:
        print(f"coverage: below target: {', '.join(below)}")
        status = 1
    if unknown_bins:
        print("coverage: cover bins neither hit nor listed")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
