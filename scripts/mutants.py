#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants.

The mutants are deliberate test bugs. Each is applied to a copy of rtl/, never to the
product, and run against the suite named in its table row.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TOTAL = 30
COLUMNS = ("id", "unit", "file", "line", "kind", "old", "new", "suite")

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|state|valid|enable|_en\b|_en_|start|done|busy|full|empty|ready|"
    r"credit|abort|clear|pop|push|stop|last|finish|grant|req|ack)\b|_en\b|_q\b.*<=.*\?"
)

# fixed operator list, tried in this order from a rotating start
OPERATORS = (
    ("flip equality", r"==", "!="),
    ("flip inequality", r"!=", "=="),
    ("flip less-equal", r"<=(?=\s*[^=])", None),
    ("flip greater-equal", r">=", "<"),
    ("flip less", r"(?<![<=!])<(?![<=])", ">="),
    ("flip greater", r"(?<![>=-])>(?![>=])", "<="),
    ("swap and-or", r"&&", "||"),
    ("swap or-and", r"\|\|", "&&"),
    ("invert condition", r"\bif \((.*)\)", None),
    ("off by one", r"(?<![\w'])(\d+)(?![\w'])", None),
    ("swap add-subtract", r"(?<=\w|\))\s\+\s(?=\w|\()", " - "),
    ("swap subtract-add", r"(?<=\w|\))\s-\s(?=\w|\()", " + "),
    ("stuck at zero", r"<=\s*([^;]+);", None),
    ("drop negation", r"!(?=[a-z(])", ""),
)


def rtl_units():
    units = {}
    for path in sorted((ROOT / "rtl").glob("gmb_*.sv")):
        name = path.stem
        if name.endswith("_chk") or name in ("gmb_pkg",) or name.startswith("gmb_table"):
            continue
        units[name] = path
    return units


def logic_lines(path):
    lines = []
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(input|output|inout|import|module|endmodule|parameter|localparam|"
                    r"typedef|end|begin|`|logic|\);|\)|\(|assert|cover|property)\b", stripped):
            continue
        if not re.search(r"[=<>&|!+\-?]", stripped):
            continue
        lines.append((number, text))
    return lines


def mutate(text, start):
    code, _, _comment = text.partition("//")
    for step in range(len(OPERATORS)):
        kind, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, code)
        if not match:
            continue
        if kind == "flip less-equal":
            if re.match(r"\s*\w+(\[[^\]]*\])*\s*<=", code):
                continue
            new_code = code[: match.start()] + ">" + code[match.end():]
        elif kind == "invert condition":
            new_code = code[: match.start()] + f"if (!({match.group(1)}))" + code[match.end():]
        elif kind == "off by one":
            value = int(match.group(1))
            new_code = code[: match.start()] + str(value + 1) + code[match.end():]
        elif kind == "stuck at zero":
            new_code = code[: match.start()] + "<= '0;" + code[match.end():]
        else:
            new_code = code[: match.start()] + replacement + code[match.end():]
        if new_code != code:
            return kind, new_code.rstrip()
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/ by "
                     "scripts/mutants.py, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    drawn_units = {row["unit"] for row in rows}
    units = {name: path for name, path in rtl_units().items() if name in args.units}
    missing = set(args.units) - set(units)
    if missing:
        sys.exit(f"mutants: no RTL file for {sorted(missing)}")
    new_units = [name for name in args.units if name not in drawn_units]
    if not new_units:
        sys.exit("mutants: every named unit has rows already; later draws only add units")

    # each unit's share of the 30 follows its size against the planned size of the block
    sizes = {name: len(units[name].read_text().splitlines()) for name in units}
    share = {name: max(1, round(args.total * sizes[name] / args.planned_lines))
             for name in new_units}
    suites = dict(item.split("=", 1) for item in args.suite)

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for name in new_units:
        candidates = logic_lines(units[name])
        control = [c for c in candidates if CONTROL_WORDS.search(c[1])]
        data = [c for c in candidates if not CONTROL_WORDS.search(c[1])]
        want_control = (share[name] + 1) // 2
        picked = shuffled(control, args.seed, name + "-control")[:want_control]
        picked += shuffled(data or control, args.seed, name + "-data")[
            : share[name] - len(picked)]
        for position, (number, text) in enumerate(sorted(picked)):
            result = mutate(text, next_id + position)
            if result is None:
                continue
            kind, new_text = result
            rows.append({
                "id": str(next_id),
                "unit": name,
                "file": units[name].relative_to(ROOT).as_posix(),
                "line": str(number),
                "kind": kind,
                "old": text.strip(),
                "new": new_text.strip(),
                "suite": suites.get(name, suites.get("*", "")),
            })
            next_id += 1
    write_table(rows)


def shuffled(items, seed, salt):
    lines = "\n".join(f"{number}\t{text}" for number, text in items)
    source = ROOT / "build" / "mutants" / f"seed-{seed}-{salt}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"{seed}-{salt}" * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input=lines,
                            capture_output=True, text=True, check=True)
    out = []
    for line in result.stdout.splitlines():
        number, _, text = line.partition("\t")
        out.append((int(number), text))
    return out


def apply(row, dest):
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT / "rtl", dest / "rtl")
    target = dest / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    results = []
    for row in rows:
        dest = ROOT / "build" / "mutants" / f"m{row['id']}"
        if not row["suite"]:
            results.append((row, "no test"))
            continue
        if not apply(row, dest):
            results.append((row, "line gone"))
            continue
        env = dict(os.environ)
        try:
            proc = subprocess.run(
                ["make", "-s", "sim", f"SUITE={row['suite']}", f"RTL_ROOT={dest}",
                 f"SIM_BUILD=build/mutants/m{row['id']}/sim"],
                cwd=ROOT, capture_output=True, text=True, env=env, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            results.append((row, "wall-clock time-out"))
            print(f"mutant {row['id']:>3} {row['unit']:<16} wall-clock time-out", flush=True)
            continue
        if proc.returncode == 0:
            verdict = "survived"
        elif proc.returncode == 2:
            verdict = "build error"
        else:
            verdict = "killed"
        results.append((row, verdict))
        print(f"mutant {row['id']:>3} {row['unit']:<16} {verdict}", flush=True)

    killed = sum(verdict == "killed" for _, verdict in results)
    other = len(results) - killed
    print(f"{killed} passed, {other} failed")
    return 0 if other == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("units", nargs="+")
    draw_cmd.add_argument("--seed", default="gerbil")
    draw_cmd.add_argument("--total", type=int, default=TOTAL)
    draw_cmd.add_argument("--planned-lines", type=int, default=17500)
    draw_cmd.add_argument("--suite", action="append", default=[],
                          help="unit=suite, or *=suite for the rest")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("ids", nargs="*")
    run_cmd.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
