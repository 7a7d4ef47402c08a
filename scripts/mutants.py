#!/usr/bin/env python3
"""Run the one-line RTL mutants of dv/mutants/mutants.tsv against their tests, prove a survivor
equivalent, and check the table.

Every mutant is a deliberate test bug. It is applied to a copy of rtl/ under build/mutants/
and never to the product.
"""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
COLUMNS = ("id", "unit", "class", "operator", "file", "line", "old", "new", "test", "note")
UNITS = ("issue", "lane", "diag_log", "access", "scheduler", "infra", "bira", "repair", "online",
         "apb", "powerup", "core")
OPERATORS = ("eq-ne", "ne-eq", "lt-le", "le-lt", "gt-ge", "ge-gt", "and-or", "or-and", "bitand-bitor",
             "bitor-bitand", "add-sub", "sub-add", "drop-not", "invert-if", "flip-bit", "const-inc",
             "stuck-zero")

# unit tests: a build step, then a run step; {rtl} and {build} are filled in per mutant
TESTS = {
    "unit:issue": (
        ["python3", "dv/unit/issue/run_issue_test.py", "--rtl-root", "{rtl}", "--build-dir", "{build}",
         "--build-only"],
        ["python3", "dv/unit/issue/run_issue_test.py", "--rtl-root", "{rtl}", "--build-dir", "{build}",
         "--skip-build"],
    ),
    "unit:lane": (
        ["make", "-s", "-C", "dv/unit/lane", "build", "RTL_ROOT={rtl}", "BUILD={build}"],
        ["make", "-s", "-C", "dv/unit/lane", "test", "RTL_ROOT={rtl}", "BUILD={build}"],
    ),
    "unit:access": (
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "python3", "dv/unit/access/test_runner.py"],
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "python3", "-m", "pytest", "-q",
         "-p", "no:cacheprovider", "dv/unit/access/test_runner.py"],
    ),
    "unit:online": (
        ["make", "-s", "-C", "dv/unit/online", "build", "RTL_ROOT={rtl}", "BUILD={build}", "LINKS=1 2"],
        ["make", "-s", "-C", "dv/unit/online", "test", "RTL_ROOT={rtl}", "BUILD={build}", "LINKS=1 2"],
    ),
    "unit:repair": (
        ["make", "-s", "-C", "dv/unit/repair", "build", "RTL_ROOT={rtl}", "BUILD={build}", "TABLE=small",
         "LINK_STAGES=1", "ACK_MAX=4"],
        ["make", "-s", "-C", "dv/unit/repair", "all", "RTL_ROOT={rtl}", "BUILD={build}",
         "CONFIGS=small:1:4 geom:2:3", "SEEDS=1 2"],
    ),
    "unit:bira": (
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "GMB_BUILD_ONLY=1", "python3",
         "dv/unit/bira/test_runner.py"],
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "python3", "-m", "pytest", "-q",
         "-p", "no:cacheprovider", "dv/unit/bira/test_runner.py"],
    ),
    # with no seed the loop of make all builds every configuration and runs none
    "unit:diag_log": (
        ["make", "-s", "-C", "dv/unit/diag_log", "all", "RTL_ROOT={rtl}", "BUILD={build}", "SEEDS="],
        ["make", "-s", "-C", "dv/unit/diag_log", "all", "RTL_ROOT={rtl}", "BUILD={build}"],
    ),
}

# a top-level suite runs in a copy of the tree whose rtl/ holds the mutant, because the
# suite runner reads rtl/ from its own tree
TREE = ("dv", "tools")
SUITE_COMMAND = ["python3", "tools/run_tests.py", "--jobs", "1", "--suite"]
SUITE_BUILD_ERROR = re.compile(r"^FAIL .*\(suite\): (set-up|compile exit code)", re.MULTILINE)
SUITE_TIMEOUT = re.compile(r"^FAIL .*\(suite\): (compile )?timed out", re.MULTILINE)

# a test runner's own wall-clock limit
TIMEOUT_EXIT = 124


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        body = (line for line in handle if not line.startswith("#"))
        return list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))


def same_text(text, old):
    # the formatter may realign a line, which does not make it another line
    return " ".join(text.split()) == " ".join(old.split())


def locate(row, lines):
    """Index of the row's line: its own number, or the one line that still holds its text."""
    index = int(row["line"]) - 1
    if index < len(lines) and same_text(lines[index], row["old"]):
        return index
    found = [number for number, text in enumerate(lines) if same_text(text, row["old"])]
    return found[0] if len(found) == 1 else None


def apply(row, dest):
    """Copy rtl/ to dest/rtl and put the mutant in; False when its line is gone."""
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT / "rtl", dest / "rtl")
    if row is None:
        return True
    target = dest / row["file"]
    if not target.is_file():
        return False
    lines = target.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def execute(command, log, timeout, cwd=ROOT):
    """Exit code of command, or None when wall-clock time ran out."""
    with log.open("a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\nwall-clock time-out after {timeout} s\n")
            return None
    return None if code == TIMEOUT_EXIT else code


def run_one(row, test, dest, timeout, sim=None, build_timeout=None):
    """Verdict of one mutant, or of the unmutated copy when row is None, and the run time."""
    if test not in TESTS and not test.startswith("suite:"):
        return "no test", 0.0
    if not apply(row, dest):
        return "line gone", 0.0
    log = dest / "test.log"
    log.unlink(missing_ok=True)
    if test.startswith("suite:"):
        command = SUITE_COMMAND + [test.split(":", 1)[1]] + (["--sim", sim] if sim else [])
        return run_suite(command, dest, log, timeout)

    fill = {"{rtl}": str(dest / "rtl"), "{build}": str(dest / "build")}
    build_cmd, run_cmd = ([substitute(word, fill) for word in step] for step in TESTS[test])
    code = execute(build_cmd, log, build_timeout or timeout)
    if code is None:
        return "time-out", 0.0
    if code != 0:
        return "build error", 0.0
    start = time.monotonic()
    code = execute(run_cmd, log, timeout)
    seconds = time.monotonic() - start
    if code is None:
        return "time-out", seconds
    return ("survived" if code == 0 else "killed"), seconds


def substitute(word, fill):
    for key, value in fill.items():
        word = word.replace(key, value)
    return word


def run_suite(command, dest, log, timeout):
    tree = dest / "tree"
    tree.mkdir()
    shutil.move(dest / "rtl", tree / "rtl")
    for folder in TREE:
        shutil.copytree(ROOT / folder, tree / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "sim_build", "*.pyc"))
    start = time.monotonic()
    code = execute(command, log, timeout, cwd=tree)
    seconds = time.monotonic() - start
    if code is None:
        return "time-out", seconds
    if code == 0:
        return "survived", seconds
    output = log.read_text()
    if SUITE_BUILD_ERROR.search(output):
        return "build error", seconds
    if SUITE_TIMEOUT.search(output):
        return "time-out", seconds
    return "killed", seconds


def accounted(row):
    return row.get("note", "").startswith(("equivalent", "waived"))


def run(args):
    rows = read_table()
    if not rows:
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} has no rows")
    waived = sum(row["note"].startswith("waived") for row in rows)
    if waived > 2:
        sys.exit(f"mutants: {waived} rows waived, two at most")
    unknown = sorted(set(args.units or []) - set(UNITS))
    if unknown:
        sys.exit(f"mutants: unknown unit {unknown}")
    rows = [row for row in rows if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        sys.exit("mutants: no row selected")

    # each test first runs on the unmutated copy, which must pass
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        dest = BUILD / "base" / re.sub(r"\W", "_", test + (f"_{args.sim}" if args.sim else ""))
        verdict, seconds = run_one(None, test, dest, args.timeout, args.sim)
        baseline[test] = (verdict, seconds)
        took = f" in {seconds:.0f} s" if verdict == "survived" else ""
        print(f"test {test}: {'passes' if verdict == 'survived' else verdict} on rtl/{took}", flush=True)

    def one(row):
        state, seconds = baseline[row["test"]]
        if state != "survived":
            return row, f"not run, {row['test']} does not pass on rtl/"
        # other jobs share the machine, so a mutant gets twenty times the clean run, at least
        # five minutes, before a time-out is called
        limit = max(300, int(20 * seconds))
        verdict, _ = run_one(row, row["test"], BUILD / f"m{row['id']}", limit, args.sim, args.timeout)
        return row, verdict

    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, verdict in pool.map(one, rows):
            passed = verdict == "killed" or (verdict == "survived" and accounted(row))
            if verdict == "survived" and accounted(row):
                verdict = "survived, " + row["note"].split(":", 1)[0]
            # a survivor listed in doc/known_issues.rst is reported and does not fail the run
            known = not passed and row.get("note", "").startswith("known issue")
            results.append(passed or known)
            state = "PASS" if passed else ("KNOWN" if known else "FAIL")
            print(f"mutant {row['id']:>3} {row['unit']:<10} {row['test']:<18} {state} {verdict}",
                  flush=True)

    failed = len(results) - sum(results)
    print(f"{sum(results)} passed, {failed} failed")
    return 0 if failed == 0 else 1


def design_files(rtl):
    """Design sources of the production file list, taken from the copy at rtl."""
    files = []
    for line in (rtl / "gmb_top_prod.f").read_text().splitlines():
        name = line.split("//", 1)[0].split("#", 1)[0].strip()
        if name:
            files.append(str(rtl / name.removeprefix("rtl/")))
    return files


def prove(args):
    """Equivalence of one mutant with rtl/ by eqy, at the module that holds its line."""
    rows = {row["id"]: row for row in read_table()}
    if args.id not in rows:
        sys.exit(f"mutants: no row {args.id}")
    row = rows[args.id]
    top = args.top or Path(row["file"]).stem
    folder = BUILD / f"eqy{row['id']}"
    if not apply(None, folder / "gold") or not apply(row, folder / "gate"):
        sys.exit(f"mutants: row {row['id']}: line gone")
    if args.table:
        # a smaller macro table stands in for the full one under the full table's name
        source = ROOT / "dv" / "tables" / f"gmb_table_{args.table}_pkg.sv"
        text = source.read_text().replace(f"gmb_table_{args.table}_pkg", "gmb_table_full_pkg")
        for side in ("gold", "gate"):
            (folder / side / "rtl" / "cfg" / "gmb_table_full_pkg.sv").write_text(text)
    config = folder / "mutant.eqy"
    params = " ".join([f"-G {param}" for param in args.param]
                      + [f"--blackboxed-module {module}" for module in args.blackbox])
    sections = []
    for side in ("gold", "gate"):
        rtl = folder / side / "rtl"
        files = [str(rtl / name) for name in args.files] if args.files else design_files(rtl)
        sections.append(f"[{side}]\nread_slang --top {top} {params} {' '.join(files)}\n"
                        f"prep -top {top}\nasync2sync\n")
    # names that carry the changed value are left unmatched, so the proof runs to the
    # next point that must agree
    if args.nomatch:
        sections.append("[match *]\n" + "".join(f"{side}-nomatch {pattern}\n"
                                                 for pattern in args.nomatch
                                                 for side in ("gold", "gate")))
    sections.append(f"[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc yices\n")
    config.write_text("\n".join(sections))
    shutil.rmtree(folder / "work", ignore_errors=True)
    (folder / "eqy.log").unlink(missing_ok=True)
    command = ["eqy", "-f", "-j", str(args.jobs), "-d", str(folder / "work"), str(config)]
    code = execute(["yosys", "-m", "slang", "-p", "help read_slang"], folder / "eqy.log", 60)
    if code != 0:
        sys.exit("mutants: yosys cannot load the slang front end")
    code = execute(command, folder / "eqy.log", args.timeout)
    if code is None:
        print(f"mutant {row['id']}: eqy time-out, see {folder / 'eqy.log'}")
        return 1
    verdict = "equivalent" if code == 0 else "not proved"
    table = f", table {args.table}" if args.table else ""
    print(f"mutant {row['id']}: {verdict} at {top}{table} (eqy exit {code}, "
          f"see {folder / 'eqy.log'})")
    return 0 if code == 0 else 1


def check(args):
    """Every row names a known unit, operator and test, and its line is still there."""
    rows = read_table()
    bad = 0
    ids = set()
    for row in rows:
        problems = []
        if set(row) != set(COLUMNS):
            problems.append("columns")
        if row["id"] in ids:
            problems.append("duplicate id")
        ids.add(row["id"])
        if row["unit"] not in UNITS:
            problems.append("unknown unit")
        if row["operator"] not in OPERATORS:
            problems.append("unknown operator")
        if row["class"] not in ("control", "data"):
            problems.append("unknown class")
        if row["test"] not in TESTS and not row["test"].startswith("suite:"):
            problems.append("unknown test")
        path = ROOT / row["file"]
        index = locate(row, path.read_text().splitlines() if path.is_file() else [])
        if index is None:
            problems.append("line gone")
        elif index + 1 != int(row["line"]):
            print(f"mutant {row['id']:>3} {row['file']}: line {row['line']} is now {index + 1}")
        if problems:
            bad += 1
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']}: {', '.join(problems)}")
    waived = sum(row["note"].startswith("waived") for row in rows)
    if waived > 2:
        bad += 1
        print(f"mutants: {waived} rows waived, two at most")
    print(f"{len(rows) - bad} rows in order, {bad} not")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    run_cmd = sub.add_parser("run", help="apply each row to a copy and run its test")
    run_cmd.add_argument("ids", nargs="*")
    run_cmd.add_argument("--unit", dest="units", action="append")
    run_cmd.add_argument("--jobs", type=int, default=2)
    run_cmd.add_argument("--sim", help="simulator for top-level suites (default: the runner's)")
    run_cmd.add_argument("--timeout", type=int, default=1800,
                         help="wall-clock seconds for any build and for the unmutated run")
    prove_cmd = sub.add_parser("prove", help="prove one mutant equivalent with eqy")
    prove_cmd.add_argument("id")
    prove_cmd.add_argument("--top", help="module to compare (default: the row's file)")
    prove_cmd.add_argument("--table", help="dv/tables table in place of the full one")
    prove_cmd.add_argument("--files", nargs="+", help="rtl/ files to read (default: the "
                           "production list)")
    prove_cmd.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    prove_cmd.add_argument("--nomatch", action="append", default=[],
                           help="name pattern eqy does not match between the two sides")
    prove_cmd.add_argument("--blackbox", action="append", default=[],
                           help="module kept as a black box on both sides")
    prove_cmd.add_argument("--depth", type=int, default=4)
    prove_cmd.add_argument("--jobs", type=int, default=4)
    prove_cmd.add_argument("--timeout", type=int, default=3600)
    sub.add_parser("check", help="check the table against rtl/")
    args = parser.parse_args()
    return {"run": run, "prove": prove, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
