#!/usr/bin/env python3
"""Compare the gmb_issue operation stream with a reference model of the interface rules."""

import argparse
import json
import os
import random
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
# table name: single-port macros of the release, and two-port macros with one single-port
TABLES = ("small", "twoport")
SOURCES = [
    "rtl/gmb_pkg.sv",
    "rtl/gmb_chk_pkg.sv",
    "rtl/gmb_data_gen.sv",
    "rtl/gmb_addr_gen.sv",
    "rtl/gmb_sequencer.sv",
    "rtl/gmb_issue.sv",
    "rtl/gmb_issue_chk.sv",
    "dv/unit/issue/tb_gmb_issue.sv",
]
SIM_TIMEOUT = 600
# set by the test runner for coverage: line and branch points, data written into this folder
COVERAGE_DIR = os.environ.get("GMB_COVERAGE_DIR", "")
# exit code of a run that ran out of wall-clock time, which is no test result
TIMEOUT_EXIT = 124


def source_paths(rtl_root, table):
    paths = [rtl_root / "gmb_pkg.sv", ROOT / f"dv/tables/gmb_table_{table}_pkg.sv"]
    for source in SOURCES[1:]:
        if source.startswith("rtl/"):
            paths.append(rtl_root / source.removeprefix("rtl/"))
        else:
            paths.append(ROOT / source)
    return paths

UP, DOWN, EITHER, PAUSE = range(4)
SOLID, CHECKER, ROW_STRIPE, COL_STRIPE, WALK1, WALK0 = range(6)
OPS = {"r0": (0, 0), "r1": (0, 1), "w0": (1, 0), "w1": (1, 1)}
CREAD_LSB = 12


def element(direction, ops=(), pause=0):
    """An operation "w1:r0" carries a concurrent read of the background; "r0:r1" sets the
    concurrent-read field of a read, which has no effect."""
    if direction == PAUSE:
        return PAUSE | (pause << 8)
    arg = 0
    for index, name in enumerate(ops):
        base, _, cread = name.partition(":")
        write, invert = OPS[base]
        arg |= (write << 1 | invert) << (2 * index)
        if cread:
            arg |= (2 | OPS[cread][1]) << (CREAD_LSB + 2 * index)
    return direction | (len(ops) << 5) | (arg << 8)


MARCH_CM = [
    element(EITHER, ["w0"]),
    element(UP, ["r0", "w1"]),
    element(UP, ["r1", "w0"]),
    element(DOWN, ["r0", "w1"]),
    element(DOWN, ["r1", "w0"]),
    element(EITHER, ["r0"]),
]
MARCH_CM_2P = [
    element(EITHER, ["w0"]),
    element(UP, ["r0", "w1:r0"]),
    element(UP, ["r1", "w0:r1"]),
    element(DOWN, ["r0", "w1:r0"]),
    element(DOWN, ["r1", "w0:r1"]),
    element(EITHER, ["r0"]),
]
MARCH_X = [
    element(UP, ["w0"]),
    element(UP, ["r0", "w1"]),
    element(UP, ["r1", "w0"]),
]


def positions(first, last, col_mux, down, col_fast):
    if col_fast:
        order = [(r, c) for r in range(first, last + 1) for c in range(col_mux)]
    else:
        order = [(r, c) for c in range(col_mux) for r in range(first, last + 1)]
    return order[::-1] if down else order


def scramble(macro, row, col):
    table = macro["scramble"]
    logical_row = row
    for j in range(table["row_bits"]):
        bit = (row >> table["row_sel"][j] & 1) ^ (table["row_inv"] >> j & 1)
        logical_row = logical_row & ~(1 << j) | bit << j
    logical_col = 0
    for j in range(macro["col_mux"].bit_length() - 1):
        logical_col |= ((col >> table["col_sel"][j] & 1) ^ (table["col_inv"] >> j & 1)) << j
    return logical_row * macro["col_mux"] + logical_col


def data_word(macro, bg, row, col, walk, invert):
    word = 0
    for i in range(macro["width"]):
        line = i * macro["col_mux"] + col
        value = {
            SOLID: 0,
            CHECKER: (line + row) % 2,
            ROW_STRIPE: row % 2,
            COL_STRIPE: line % 2,
            WALK1: int(i == walk),
            WALK0: int(i != walk),
        }[bg]
        word |= (value ^ invert) << i
    return word


def expected_trace(macro, case):
    col_mux = macro["col_mux"]
    rows = macro["depth"] // col_mux
    first = case["row_first"]
    last = min(case["row_last"], rows - 1)
    walking = case["bg"] in (WALK1, WALK0)
    passes = 1
    if walking:
        passes = case["walk_passes"]
        if passes == 0 or passes > macro["width"]:
            passes = macro["width"]

    cycles = []
    for walk in range(passes):
        for index, word in enumerate(case["elems"][: case["elem_count"]]):
            direction = word & 3
            op_count = word >> 5 & 7
            arg = word >> 8
            if direction == PAUSE:
                cycles += [f"0 {index}"] * max(arg, 1)
                continue
            down = direction == DOWN or (direction == EITHER and case["either_down"])
            order = positions(first, last, col_mux, down, case["col_fast"])
            for number, (row, col) in enumerate(order):
                addr = scramble(macro, row, col)
                for op in range(op_count):
                    write = arg >> (2 * op + 1) & 1
                    invert = arg >> (2 * op) & 1
                    data = data_word(macro, case["bg"], row, col, walk if walking else 0, invert)
                    # concurrent read of the next position of the order, two-port only
                    cread = "-"
                    cread_field = arg >> (CREAD_LSB + 2 * op) & 3
                    if (macro["ports"] == 2 and write and cread_field & 2
                            and number + 1 < len(order)):
                        next_row, next_col = order[number + 1]
                        cread_data = data_word(macro, case["bg"], next_row, next_col,
                                               walk if walking else 0, cread_field & 1)
                        cread = (f"{next_row} {next_col} {scramble(macro, next_row, next_col)} "
                                 f"{cread_data:x}")
                    cycles.append(
                        f"1 {index} {op} {walk if walking else 0} {case['bg']} {write} "
                        f"{invert} {row} {col} {addr} {data:x} {cread}"
                    )

    lines = [f"1 {int(not cycles)} 0 -"]
    for number, text in enumerate(cycles):
        flag, rest = text.split(" ", 1)
        lines.append(f"{number + 2} {int(number == len(cycles) - 1)} {flag} {rest}")
    lines.append(f"end {len(cycles) + 2}")

    abort_at = case["abort_at"]
    if abort_at:
        lines = lines[: abort_at - 1] + [f"abort {abort_at}", f"end {abort_at + 1}"]
    return lines


def run_cycles(macro, case):
    col_mux = macro["col_mux"]
    last = min(case["row_last"], macro["depth"] // col_mux - 1)
    addresses = max(last - case["row_first"] + 1, 0) * col_mux
    passes = 1
    if case["bg"] in (WALK1, WALK0):
        passes = case["walk_passes"]
        if passes == 0 or passes > macro["width"]:
            passes = macro["width"]
    cycles = 0
    for word in case["elems"][: case["elem_count"]]:
        if word & 3 == PAUSE:
            cycles += max(word >> 8, 1)
        else:
            cycles += addresses * (word >> 5 & 7)
    return passes * cycles


def random_cases(macros, seed, count, cycle_limit=40000, creads=False):
    rng = random.Random(seed)
    cases = []
    while len(cases) < count:
        elems = []
        for _ in range(8):
            direction = rng.choice([UP, DOWN, EITHER, EITHER, PAUSE])
            if direction == PAUSE:
                elems.append(element(PAUSE, pause=rng.choice([0, 1, 2, 5])))
            else:
                ops = [rng.choice(list(OPS)) for _ in range(rng.randint(1, 6))]
                if creads:
                    ops = [name + rng.choice(["", "", ":r0", ":r1"]) for name in ops]
                elems.append(element(direction, ops))
        first = rng.choice([0, 1, 7, 30, 62, 63, 120, 191])
        case = {
            "macro": rng.randrange(len(macros)),
            "elem_count": rng.randint(1, 8),
            "elems": elems,
            "bg": rng.randrange(6),
            "walk_passes": rng.choice([0, 1, 2, 3, 9, 255]),
            "col_fast": rng.randrange(2),
            "either_down": rng.randrange(2),
            "row_first": first,
            "row_last": first + rng.choice([0, 1, 2, 5, 13, 300]),
            "gap": rng.choice([0, 0, 20, 60]),
            "abort_at": 0,
        }
        if run_cycles(macros[case["macro"]], case) <= cycle_limit:
            cases.append(case)
    return cases


def make_cases(macros, seed):
    base = {
        "elem_count": 6,
        "elems": MARCH_CM,
        "bg": SOLID,
        "walk_passes": 0,
        "col_fast": 0,
        "either_down": 0,
        "row_first": 0,
        "row_last": 0x3FFF,
        "gap": 0,
        "abort_at": 0,
    }
    pause_prog = [
        element(PAUSE, pause=3),
        element(UP, ["w0"]),
        element(PAUSE, pause=0),
        element(DOWN, ["r0", "w1", "r1"]),
        element(PAUSE, pause=1),
        element(EITHER, ["r1", "w0", "r0", "w1", "r1", "w0"]),
    ]
    single_ops = [element(UP, ["w1"]), element(DOWN, ["r1"]), element(UP, ["w0"])]
    cases = []

    def add(macro, **changes):
        case = dict(base, macro=macro, **changes)
        case["elems"] = (list(case["elems"]) + [0] * 8)[:8]
        cases.append(case)

    march_x = {"elem_count": 3, "elems": MARCH_X}
    pause = {"elem_count": 6, "elems": pause_prog}
    # full range, both programs, every macro
    for macro in range(3):
        add(macro)
        add(macro, bg=CHECKER, col_fast=1, gap=30, **march_x)
        add(macro, bg=COL_STRIPE, either_down=1, gap=10)
    # sub-ranges, clipped ranges and both orders
    add(2, row_first=60, row_last=70, col_fast=1, either_down=1, bg=ROW_STRIPE)
    add(2, row_first=180, row_last=1000, bg=CHECKER, gap=40)
    add(0, row_first=10, row_last=40, bg=ROW_STRIPE, either_down=1, col_fast=1)
    add(0, row_first=63, row_last=63, bg=COL_STRIPE)
    add(1, row_first=5, row_last=5, col_fast=1, elem_count=3, elems=single_ops, gap=50)
    add(1, row_first=62, row_last=200, elem_count=3, elems=single_ops)
    # walking passes
    add(1, row_first=5, row_last=9, bg=WALK1, **march_x)
    add(1, row_first=0, row_last=2, bg=WALK0, walk_passes=200, gap=20, **march_x)
    add(0, row_first=0, row_last=3, bg=WALK0, walk_passes=3, col_fast=1)
    add(2, row_first=100, row_last=101, bg=WALK1, walk_passes=5, **pause)
    # pause elements, empty ranges and nothing to issue
    add(0, row_first=2, row_last=6, **pause)
    add(1, row_first=3, row_last=4, col_fast=1, either_down=1, gap=25, **pause)
    add(1, row_first=100, row_last=200, **pause)
    add(0, row_first=64, row_last=64, bg=WALK1, walk_passes=2, **pause)
    add(2, row_first=500, row_last=600)
    add(1, row_first=70, row_last=80, bg=WALK0, gap=30, **march_x)
    add(1, row_first=0, row_last=0, elem_count=1, elems=[element(PAUSE, pause=0)])
    # abort part way
    add(2, row_first=10, row_last=20, gap=20, abort_at=57)
    add(0, abort_at=1)
    add(0, abort_at=2)
    return cases + random_cases(macros, seed, 40)


def make_twoport_cases(macros, seed):
    """Concurrent reads on the two-port macros of table twoport (macro 1 is single-port)."""
    base = {
        "elem_count": 6,
        "elems": MARCH_CM_2P,
        "bg": SOLID,
        "walk_passes": 0,
        "col_fast": 0,
        "either_down": 0,
        "row_first": 0,
        "row_last": 0x3FFF,
        "gap": 0,
        "abort_at": 0,
    }
    cases = []

    def add(macro, **changes):
        case = dict(base, macro=macro, **changes)
        case["elems"] = (list(case["elems"]) + [0] * 8)[:8]
        cases.append(case)

    mixed = [
        element(UP, ["w0:r1", "w1:r0", "r1:r0", "w0"]),
        element(PAUSE, pause=0x2001),
        element(DOWN, ["r0:r1", "w1:r1"]),
        element(EITHER, ["w0:r0"]),
        element(UP, ["r0", "w1", "w0:r0", "r0"]),
        element(DOWN, ["w1:r0", "r1"]),
    ]
    single_write = [element(UP, ["w1:r0"]), element(DOWN, ["w0:r1"]), element(EITHER, ["r0"])]
    # built-in program on every macro, both orders and directions
    for macro in range(len(macros)):
        add(macro, bg=CHECKER)
        add(macro, bg=COL_STRIPE, col_fast=1, either_down=1, gap=20)
    # one row, one column, two rows, one position, clipped ranges
    add(3, row_first=17, row_last=17, bg=ROW_STRIPE)
    add(3, row_first=17, row_last=17, col_fast=1, bg=CHECKER, gap=30)
    add(0, row_first=40, row_last=41, bg=CHECKER)
    add(0, row_first=40, row_last=41, col_fast=1, either_down=1)
    add(0, row_first=9, row_last=9, bg=CHECKER)
    add(0, row_first=63, row_last=900, col_fast=1)
    add(5, row_first=30, row_last=31, col_fast=1, bg=ROW_STRIPE)
    add(4, row_first=94, row_last=200, bg=CHECKER, elem_count=3, elems=single_write)
    add(2, row_first=120, row_last=500, bg=COL_STRIPE, col_fast=1, elem_count=3,
        elems=single_write, gap=40)
    # walking passes, polarities, reads with the field set, a long pause with the field set
    add(5, row_first=0, row_last=3, bg=WALK1, walk_passes=3)
    add(4, row_first=5, row_last=6, bg=WALK0, walk_passes=2, col_fast=1, elem_count=6,
        elems=mixed)
    add(3, row_first=10, row_last=12, bg=CHECKER, elem_count=6, elems=mixed, gap=10)
    add(1, row_first=10, row_last=12, bg=CHECKER, elem_count=6, elems=mixed)
    add(0, row_first=0, row_last=3, bg=WALK0, walk_passes=8, elem_count=3, elems=single_write)
    # abort part way
    add(5, row_first=4, row_last=20, gap=20, abort_at=77)
    add(0, abort_at=3)
    return cases + random_cases(macros, seed, 40, creads=True)


def case_line(case):
    words = " ".join(f"{word:08x}" for word in case["elems"])
    fields = [
        case["macro"],
        case["elem_count"],
        words,
        case["bg"],
        case["walk_passes"],
        case["col_fast"],
        case["either_down"],
        case["row_first"],
        case["row_last"],
        case["gap"],
        case["abort_at"],
    ]
    return " ".join(str(field) for field in fields)


def split_cases(lines):
    cases = []
    for line in lines:
        if line.startswith("case "):
            cases.append([])
        elif cases:
            cases[-1].append(line)
    return cases


def build_table(table, build, args):
    compile_cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", "4",
        "-Wno-fatal", "--top-module", "tb_gmb_issue", "--Mdir", str(build / "obj"),
        "-o", "tb_gmb_issue", f"+define+GMB_ISSUE_TABLE=gmb_table_{table}_pkg",
    ] + [str(path) for path in source_paths(args.rtl_root.resolve(), table)]
    if COVERAGE_DIR:
        compile_cmd.append("--coverage-line")
    # a build stopped part way can leave a precompiled header that make takes as current
    shutil.rmtree(build / "obj", ignore_errors=True)
    result = subprocess.run(compile_cmd, cwd=build, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        sys.exit(f"run_issue_test: compile failed for table {table}")

    # the run needs only the binary, and the precompiled headers alone take about 150 MB
    for path in (build / "obj").iterdir():
        if path.name != "tb_gmb_issue" and path.is_file():
            path.unlink()


def run_table(table, build, cases, macros, args):
    """Runs the cases of one table and returns the number that failed."""
    trace = build / "trace.txt"
    run_cmd = [
        str(build / "obj/tb_gmb_issue"),
        f"+cases={build / 'cases.txt'}",
        f"+trace={trace}",
        f"+verilator+seed+{args.seed}",
    ]
    if COVERAGE_DIR:
        name = f"issue_s{args.seed}" if table == "small" else f"issue_{table}_s{args.seed}"
        run_cmd.append(f"+verilator+coverage+file+{Path(COVERAGE_DIR) / f'{name}.dat'}")
    try:
        result = subprocess.run(run_cmd, cwd=build, capture_output=True, text=True,
                                timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired:
        print(f"run_issue_test: wall-clock time-out after {SIM_TIMEOUT} s")
        sys.exit(TIMEOUT_EXIT)
    output = result.stdout + result.stderr
    (build / "sim.log").write_text(output)
    assertion_lines = [line for line in output.splitlines() if "Assertion failed" in line]
    if result.returncode != 0 or assertion_lines or "cases run" not in output:
        print(output[-4000:])
        sys.exit(f"run_issue_test: simulation failed for table {table}")

    got = split_cases(trace.read_text().splitlines())
    if len(got) != len(cases):
        sys.exit(f"run_issue_test: {len(got)} traces for {len(cases)} cases of table {table}")

    failed = 0
    for index, case in enumerate(cases):
        want = expected_trace(macros[case["macro"]], case)
        if got[index] == want:
            continue
        failed += 1
        for number, (line_got, line_want) in enumerate(zip(got[index], want)):
            if line_got != line_want:
                break
        else:
            number = min(len(got[index]), len(want))
        print(f"case {index} ({table}: {case_line(case)}): first difference at line {number}")
        print(f"  got  {got[index][number] if number < len(got[index]) else '<none>'}")
        print(f"  want {want[number] if number < len(want) else '<none>'}")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl-root", type=Path,
                        default=Path(os.environ.get("RTL_ROOT", ROOT / "rtl")),
                        help="folder that stands for rtl/ (default: $RTL_ROOT or rtl/)")
    stage = parser.add_mutually_exclusive_group()
    stage.add_argument("--build-only", action="store_true")
    stage.add_argument("--skip-build", action="store_true", help="run the existing build")
    args = parser.parse_args()

    total = 0
    failed = 0
    for table in TABLES:
        macros = json.loads((ROOT / f"dv/tables/{table}.json").read_text())["macros"]
        build = args.build_dir.resolve() / table
        build.mkdir(parents=True, exist_ok=True)
        if table == "small":
            cases = make_cases(macros, args.seed)
        else:
            cases = make_twoport_cases(macros, args.seed)
        (build / "cases.txt").write_text("".join(case_line(case) + "\n" for case in cases))
        if not args.skip_build:
            build_table(table, build, args)
        if args.build_only:
            print(f"run_issue_test: built in {build / 'obj'}")
            continue
        if not (build / "obj/tb_gmb_issue").is_file():
            sys.exit(f"run_issue_test: no build to run for table {table}")
        total += len(cases)
        failed += run_table(table, build, cases, macros, args)

    if args.build_only:
        sys.exit(0)
    print(f"run_issue_test: {total - failed} passed, {failed} failed, seed {args.seed}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
