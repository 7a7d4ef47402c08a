#!/usr/bin/env python3
"""Run, prove and check the mutants of dv/mutants/mutants.tsv, each applied to a copy of rtl/."""

import argparse
import csv
import json
import re
import shutil
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "tools"))
from run_tests import run_command  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
TIMES = BUILD / "times.json"
COLUMNS = ("id", "unit", "class", "operator", "file", "line", "old", "new", "test", "note")

# unit benches: a build step, a run step, the line by which the run names a failed test, and
# the logs besides the run's own output where that line can appear; {rtl} and {build} are
# filled in per mutant, and {narrow} by what the row names after the bench
MAKE_FAIL = r"^FAIL (?P<name>.+?) \((?P<log>\S+)\)$"
COCOTB_FAIL = r"cocotb\.regression\s+(?P<name>\S+) failed\b|(?P<assertion>Assertion failed.*)"
PYTEST = ["python3", "-m", "pytest", "-q", "-x", "-s", "-p", "no:cacheprovider"]
BIRA = ("import sys\nsys.path.insert(0, 'dv/unit/bira')\nimport test_runner as bench\n"
        "for name in sys.argv[2].split(','):\n"
        "    counts = bench.build_config(name) if sys.argv[1] == 'build' else bench.run_config(name)\n"
        "    if sys.argv[1] == 'run' and (counts[1] or not counts[0]):\n"
        "        sys.exit(f'{name}: {counts[1]} of {counts[0]} failed')\n")


def make_bench(bench, build, run, *settings):
    """Steps of a bench run by its Makefile; make all with no seed builds and runs nothing."""
    base = ["make", "-s", "-C", f"dv/unit/{bench}", "RTL_ROOT={rtl}", "BUILD={build}", *settings, "{narrow}"]
    return [*base, build] + (["SEEDS="] if build == "all" else []), [*base, run], MAKE_FAIL, ()


ISSUE = ["python3", "dv/unit/issue/run_issue_test.py", "--rtl-root", "{rtl}", "--build-dir", "{build}"]
TESTS = {
    "issue": (ISSUE + ["--build-only"], ISSUE + ["--skip-build"],
              r"^(?P<name>case \d+) \(.*first difference|tb_gmb_issue: (?P<limit>case \d+ timed out)"
              r"|(?P<assertion>Assertion failed.*)", ()),
    "lane": make_bench("lane", "build", "test"),
    "online": make_bench("online", "build", "test", "LINKS=1 2"),
    "repair": make_bench("repair", "all", "all", "CONFIGS=small:1:4 geom:2:3", "SEEDS=1 2"),
    "diag_log": make_bench("diag_log", "all", "all"),
    "shell": make_bench("shell", "build", "all"),
    "ecc": make_bench("ecc", "build", "all"),
    "ecc_record": (
        ["true"],
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "COCOTB_MAX_FAILURES=1", *PYTEST,
         "dv/unit/ecc_record/test_runner.py", "{narrow}"],
        COCOTB_FAIL, ()),
    "access": (
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "python3", "dv/unit/access/test_runner.py"],
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "COCOTB_MAX_FAILURES=1", *PYTEST,
         "dv/unit/access/test_runner.py", "{narrow}"],
        COCOTB_FAIL, ()),
    "bira": (
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "GMB_BUILD_ONLY=1", "python3",
         "dv/unit/bira/test_runner.py"],
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "GMB_JOBS=1", "COCOTB_MAX_FAILURES=1",
         *PYTEST, "dv/unit/bira/test_runner.py"],
        COCOTB_FAIL, ("build/*/sim.log",)),
}
# a row can name after its bench: make variables (VAR=value;VAR=value), a pytest -k expression,
# or analyzer configurations (a,b), which then run through the bench's own functions
NARROW = {"lane": "make", "online": "make", "repair": "make", "diag_log": "make", "shell": "make",
          "ecc": "make", "ecc_record": "pytest", "access": "pytest",
          "bira": "config"}
# a failed case of a make bench counts once its own log shows the bench's failure
CASE_FAILED = re.compile(r"TEST FAILED|%Error|Assertion failed|ERROR|watchdog|\b[1-9]\d* failed")

# a top-level suite runs in a copy of the tree whose rtl/ holds the mutant, because the
# suite runner reads rtl/ from its own tree
TREE = ("dv", "tools")
SUITE_COMMAND = ["python3", "tools/run_tests.py", "--jobs", "1", "--fail-fast", "--suite"]
SUITE_BUILD_ERROR = re.compile(r"^FAIL .*\(suite\): (set-up|compile exit code)", re.MULTILINE)
SUITE_TIMEOUT = re.compile(r"^FAIL .*\(suite\): (compile )?timed out", re.MULTILINE)
SUITE_FAIL = re.compile(r"^FAIL(?: \(known issue\))? +\S+: (?P<name>\S+)(?:: (?P<detail>.*))?$",
                        re.MULTILINE)

# wall seconds of the clean build and run of each test in a make mutants held to two cores,
# for the order of a fresh build folder
EXPECTED_SECONDS = {
    "suite:powerup": 239,
    "unit:lane:BUILDS=5:3 6:1 7:3 8:0 5:1;FAULTS=0 1 2 3 4": 152,
    "unit:ecc": 80,
    "unit:lane": 63,
    "suite:fail_credit": 56,
    "unit:access:clk10_tck50": 52,
    "unit:issue": 51,
    "unit:repair:CONFIGS=small:1:4;SEEDS=1": 46,
    "unit:repair:CONFIGS=geom:2:3;SEEDS=1": 36,
    "suite:sched:budgets": 36,
    "unit:lane:BUILDS=3:3 4:1;SEEDS=1": 36,
    "unit:online:LINKS=1;TESTS=basic": 34,
    "unit:lane:BUILDS=3:2:1 4:0:1;SEEDS=1": 34,
    "suite:two_port:march_algorithms": 30,
    "unit:diag_log:CONFIGS=4_0;SEEDS=1": 30,
    "unit:bira:r0_c1_w144": 28,
    "unit:shell": 25,
    "unit:lane:BUILDS=0:3;SEEDS=1": 20,
    "suite:repair:wafer_sort_flow": 16,
    "suite:powerup:start_while_held_in_reset": 12,
    "unit:online:LINKS=1;TESTS=resets": 12,
    "suite:powerup:rst_n_alone_keeps_owners_running": 10,
    "unit:ecc_record": 10,
    "unit:bira:r1_c0_w32": 9,
}

# a test runner's own wall-clock limit
TIMEOUT_EXIT = 124


def execute(command, log, timeout, cwd=ROOT, watch=None):
    """Exit code, None when wall-clock time ran out, or the failed test at which watch stopped it."""
    code = run_command(command, cwd, None, log, timeout, watch)
    return None if code == TIMEOUT_EXIT else code


def read_table():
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


def first_failure(dest, pattern, logs):
    """Name of the first failed test in a bench's output and logs, or None."""
    paths = [dest / "test.log"] + sorted(path for name in logs for path in dest.glob(name))
    for path in paths:
        for match in re.finditer(pattern, path.read_text(errors="replace"), re.MULTILINE):
            case_log = match.groupdict().get("log")
            if case_log and not CASE_FAILED.search(Path(case_log).read_text(errors="replace")):
                continue
            return next(value for value in match.groups() if value).strip()
    return None


def commands(test, fill):
    """Build step, run step, failure line and logs of a unit bench row."""
    _, name, *rest = test.split(":", 2)
    build, run, pattern, logs = TESTS[name]
    narrow = rest[0] if rest else ""
    if narrow and NARROW.get(name) == "config":
        script = ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "COCOTB_MAX_FAILURES=1",
                  "python3", "-c", BIRA]
        build, run = script + ["build", narrow], script + ["run", narrow]
    words = {"make": narrow.split(";"), "pytest": ["-k", narrow]}.get(NARROW.get(name), [])
    words = words if narrow else []
    steps = []
    for step in (build, run):
        expanded = []
        for word in step:
            expanded += [value for value in words if value] if word == "{narrow}" else [word]
        steps.append([re.sub("{rtl}|{build}", lambda key: fill[key[0]], word) for word in expanded])
    return steps[0], steps[1], pattern, logs


def known_test(test):
    kind, name, *rest = test.split(":", 2) + [""]
    unit = kind == "unit" and name in TESTS and (not rest[0] or name in NARROW)
    return bool(name) if kind == "suite" else unit


def run_one(row, test, dest, timeout, build_timeout=None):
    """Verdict of one mutant, or of the unmutated copy when row is None, and the run time."""
    try:
        return run_copy(row, test, dest, timeout, build_timeout)
    finally:
        tidy(dest)


def tidy(dest):
    """Delete the copied sources and the builds of a finished run and keep its logs."""
    for copy in ("rtl", "tree/rtl", "tree/dv", "tree/tools"):
        shutil.rmtree(dest / copy, ignore_errors=True)
    if not dest.is_dir():
        return
    # deepest paths first, so that a folder is empty once its files are gone
    for path in sorted(dest.rglob("*"), reverse=True):
        if path.is_dir() and not path.is_symlink():
            if not any(path.iterdir()):
                path.rmdir()
        elif path.suffix != ".log":
            path.unlink()


def run_copy(row, test, dest, timeout, build_timeout):
    if not known_test(test):
        return "no test", 0.0
    if not apply(row, dest):
        return "line gone", 0.0
    log = dest / "test.log"
    log.unlink(missing_ok=True)
    if test.startswith("suite:"):
        _, name, *cases = test.split(":", 2)
        command = SUITE_COMMAND + [name] + (["--testcase", cases[0]] if cases else [])
        return run_suite(command, dest, log, timeout)

    fill = {"{rtl}": str(dest / "rtl"), "{build}": str(dest / "build")}
    build_cmd, run_cmd, pattern, logs = commands(test, fill)
    code = execute(build_cmd, dest / "build.log", build_timeout or timeout)
    if code is None:
        return "time-out", 0.0
    if code != 0:
        return "build error", 0.0
    start = time.monotonic()
    code = execute(run_cmd, log, timeout, watch=lambda: first_failure(dest, pattern, logs))
    seconds = time.monotonic() - start
    if code is None:
        return "time-out", seconds
    if code == 0:
        return "survived", seconds
    failure = code if isinstance(code, str) else first_failure(dest, pattern, logs)
    return (f"killed by {failure}" if failure else "failed without a failed test"), seconds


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
    # a crash of the simulator or a missing results file is no failed test
    for match in SUITE_FAIL.finditer(output):
        if match["name"] != "(suite)" and not (match["detail"] or "").startswith("exit code"):
            return f"killed by {match['name']}", seconds
    return "failed without a failed test", seconds


def accounted(row, states=("equivalent", "waived")):
    return row.get("note", "").startswith(states)


def run(args):
    rows = read_table()
    waived = sum(row["note"].startswith("waived") for row in rows)
    if waived > 2:
        sys.exit(f"mutants: {waived} rows waived, two at most")
    from mutant_draw import UNITS
    unknown = sorted(set(args.units or []) - set(UNITS))
    if unknown:
        sys.exit(f"mutants: unknown unit {unknown}")
    rows = [row for row in rows if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        sys.exit("mutants: no row selected")
    results = []
    for row in (row for row in rows if accounted(row, "proved")):
        results.append(check_proof(row) is None)
        state = "PASS" if results[-1] else "FAIL"
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['test']:<18} {state} proved, not run",
              flush=True)
    # a waived row passes whatever its test does, so its run would only cost time
    for row in (row for row in rows if accounted(row, "waived")):
        results.append(True)
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['test']:<18} PASS waived, not run",
              flush=True)
    rows = [row for row in rows if not accounted(row, ("proved", "waived"))]

    # each test first runs on the unmutated copy, which must pass
    def clean(test):
        verdict, seconds = run_one(None, test, BUILD / "base" / re.sub(r"\W", "_", test), args.timeout)
        took = f" in {seconds:.0f} s" if verdict == "survived" else ""
        print(f"test {test}: {'passes' if verdict == 'survived' else verdict} on rtl/{took}", flush=True)
        return verdict, seconds

    def one(row, state, seconds):
        if state != "survived":
            return f"not run, {row['test']} does not pass on rtl/", 0.0
        # other jobs share the machine, so a mutant gets twenty times the clean run, at least
        # five minutes, before a time-out is called
        limit = max(300, int(20 * seconds))
        start = time.monotonic()
        verdict, _ = run_one(row, row["test"], BUILD / f"m{row['id']}", limit, args.timeout)
        return verdict, time.monotonic() - start

    def record(row, verdict, seconds):
        passed = verdict.startswith("killed") or (verdict == "survived" and accounted(row))
        if verdict == "survived" and accounted(row):
            verdict = "survived, " + row["note"].split(":", 1)[0]
        # a survivor listed in doc/known_issues.rst is reported and does not fail the run
        known = not passed and row.get("note", "").startswith("known issue")
        results.append(passed or known)
        state = "PASS" if passed else ("KNOWN" if known else "FAIL")
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['test']:<18} {state} {verdict} "
              f"({seconds:.0f} s)", flush=True)

    schedule(rows, clean, one, record, max(1, args.jobs), expected_times())
    failed = len(results) - sum(results)
    print(f"{sum(results)} passed, {failed} failed")
    return 0 if failed == 0 else 1


def expected_times():
    """Wall seconds of the clean build and run of each test in the last run in this build folder,
    else of the table above."""
    try:
        times = json.loads(TIMES.read_text())
    except (OSError, ValueError):
        times = {}
    times = {test: float(seconds) for test, seconds in times.items() if isinstance(seconds, (int, float))}
    return dict(EXPECTED_SECONDS, **times)


def schedule(rows, clean, one, record, jobs, expected):
    """Run the clean copy of each test, then the rows of that test, on jobs workers. A row starts
    as soon as its own test has passed on the clean copy, not after every clean run. The clean
    runs start in the order of the work that hangs on them, the test's time (build and run) once
    for the clean run and once for each row, and the rows in the order of their tests' times."""
    tests = {}
    for row in rows:
        tests.setdefault(row["test"], []).append(row)
    # a test of unknown time starts early, since it may be a long one
    unknown = max(expected.values(), default=600.0)
    ready = [(-expected.get(test, unknown) * (1 + len(members)), "clean", test)
             for test, members in tests.items()]
    waiting = len(ready)
    measured = {}
    lock = threading.Condition()

    def worker():
        nonlocal waiting
        while True:
            with lock:
                while not ready and waiting:
                    lock.wait()
                if not ready:
                    return
                ready.sort(key=lambda item: item[0])
                _, kind, what = ready.pop(0)
            if kind == "clean":
                start = time.monotonic()
                try:
                    state, seconds = clean(what)
                except Exception as error:  # the test's rows then fail, and the others go on
                    state, seconds = f"error {error}", 0.0
                took = time.monotonic() - start
                with lock:
                    if state == "survived":
                        measured[what] = took
                    ready.extend((-took, "row", (row, state, seconds)) for row in tests[what])
                    waiting -= 1
                    lock.notify_all()
            else:
                row, state, seconds = what
                try:
                    verdict, took = one(row, state, seconds)
                except Exception as error:  # counts as failed
                    verdict, took = f"not run, error {error}", 0.0
                with lock:
                    record(row, verdict, took)

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    times = dict(expected_times(), **{test: round(seconds, 1) for test, seconds in measured.items()
                                      if seconds is not None})
    try:
        TIMES.parent.mkdir(parents=True, exist_ok=True)
        TIMES.write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")
    except OSError as error:
        print(f"mutants: {TIMES} not written: {error}")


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
    if args.miter:
        return prove_miter(args, row)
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
    if args.merge:
        sections.append("[partition *]\n" + "".join(f"merge {names}\n" for names in args.merge))
    # yosys sat clears the plain partitions without starting a solver process for each
    sections.append(f"[strategy sat]\nuse sat\ndepth {args.depth}\n")
    sections.append(f"[strategy sby]\nuse sby\ndepth {args.depth}\nengine {args.engine}\n")
    config.write_text("\n".join(sections))
    command = ["eqy", "-c" if args.resume else "-f", "-j", str(args.jobs), "-d", str(folder / "work")]
    command.append(str(config))
    code = execute(command, folder / "eqy.log", args.timeout)
    if code is None:
        print(f"mutant {row['id']}: eqy time-out, see {folder / 'eqy.log'}")
        return 1
    verdict = "equivalent" if code == 0 else "not proved"
    table = f", table {args.table}" if args.table else ""
    print(f"mutant {row['id']}: {verdict} at {top}{table} (eqy exit {code}, "
          f"see {folder / 'eqy.log'})")
    return 0 if code == 0 else 1


def prove_miter(args, row):
    """Equivalence of one mutant by a SymbiYosys miter of dv/formal, under the assumptions
    that the given dv/formal tasks prove of the rest of the design."""
    sys.path.insert(0, str(ROOT / "dv" / "formal"))
    from run_formal import run_task
    module = Path(row["file"]).stem
    folder = BUILD / f"miter{row['id']}"
    if not apply(None, folder / "gold") or not apply(row, folder / "gate"):
        sys.exit(f"mutants: row {row['id']}: line gone")
    if args.top or args.table or args.blackbox or args.nomatch or args.merge or args.param:
        sys.exit("mutants: --miter takes the harness's own module and parameters")

    # the mutated module keeps its ports under a name of its own beside the unchanged one
    gate = folder / "gate" / row["file"]
    text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant",
                          gate.read_text(), flags=re.MULTILINE)
    if count != 1:
        sys.exit(f"mutants: module {module} not found once in {row['file']}")
    renamed = folder / f"{module}_mutant.sv"
    renamed.write_text(text)

    gold = folder / "gold" / "rtl"
    files = [gold / name for name in args.files] if args.files else map(Path, design_files(gold))
    harness = [(ROOT / name).resolve() for name in args.miter]
    sources = [*files, renamed, *harness]
    names = [source.name for source in sources]
    if len(set(names)) != len(names):
        sys.exit("mutants: two sources of the miter share a file name")
    top = harness[0].stem
    job = folder / "miter.sby"
    job.write_text(
        "[tasks]\nprove\ncover\n\n"
        f"[options]\nprove: mode prove\nprove: depth {args.depth}\n"
        f"cover: mode cover\ncover: depth {args.cover_depth}\n\n"
        f"[engines]\nprove: {args.engine}\ncover: smtbmc yices\n\n"
        f"[script]\nread_slang --top {top} {' '.join(names)}\nprep -top {top}\n\n"
        "[files]\n" + "".join(f"{source}\n" for source in sources))

    # the miter, its covers and every task it rests on, the last on the unmutated copy
    runs = [(f"miter {task}", job, task, folder / task) for task in ("prove", "cover")]
    for given in args.given:
        stem, _, task = given.partition(":")
        runs.append((given, ROOT / "dv" / "formal" / f"{stem}.sby", task,
                     folder / "given" / f"{stem}_{task}"))
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, sby, task, work, gold, args.timeout)
                   for _, sby, task, work in runs]
        outcome = []
        for (name, *_), future in zip(runs, futures):
            try:
                status, seconds, log, detail = future.result()
            except Exception as error:  # a job that cannot be set up fails
                status, seconds, log, detail = "ERROR", 0.0, None, str(error)
            outcome.append(status == "PASS")
            print(f"{status:8s} {name:32s} {seconds:7.1f} s  {detail or log}", flush=True)
    seconds = time.monotonic() - start
    proved = all(outcome)
    given = f", given {', '.join(args.given)}" if args.given else ""
    verdict = "equivalent" if proved else "not proved"
    print(f"mutant {row['id']}: {verdict} at {module} by miter {top}{given} ({sum(outcome)} of "
          f"{len(outcome)} tasks passed in {seconds:.0f} s, see {folder.relative_to(ROOT)})")
    return 0 if proved else 1


def check(args):
    """Every row names a known unit, operator and test, and its line is still there."""
    from mutant_draw import OPERATOR_NAMES, UNITS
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
        if row["operator"] not in OPERATOR_NAMES:
            problems.append("unknown operator")
        if row["class"] not in ("control", "data"):
            problems.append("unknown class")
        if not known_test(row["test"]):
            problems.append("unknown test")
        proof_problem = check_proof(row) if accounted(row, "proved") else None
        if proof_problem:
            problems.append(proof_problem)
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


def check_proof(row):
    """None when a proved row's note names the command that proved it and its result."""
    note = row["note"]
    if f"scripts/mutants.py prove {row['id']}" not in note or f"mutant {row['id']}: equivalent" not in note:
        return "proof command or result missing from the note"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    run_cmd = sub.add_parser("run", help="apply each row to a copy and run its test")
    run_cmd.add_argument("ids", nargs="*")
    run_cmd.add_argument("--unit", dest="units", action="append")
    run_cmd.add_argument("--jobs", type=int, default=2)
    run_cmd.add_argument("--timeout", type=int, default=1800,
                         help="wall-clock seconds for any build and for the unmutated run")
    prove_cmd = sub.add_parser("prove", help="prove one mutant equivalent with eqy")
    prove_cmd.add_argument("id")
    prove_cmd.add_argument("--top", help="module to compare (default: the row's file)")
    prove_cmd.add_argument("--table", help="dv/tables table in place of the full one")
    prove_cmd.add_argument("--files", nargs="+", help="rtl/ files to read (default: production)")
    prove_cmd.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    prove_cmd.add_argument("--nomatch", action="append", default=[],
                           help="name pattern eqy does not match between the two sides")
    prove_cmd.add_argument("--blackbox", action="append", default=[],
                           help="module kept as a black box on both sides")
    prove_cmd.add_argument("--merge", action="append", default=[],
                           help="comma-separated names whose partitions are proved as one")
    prove_cmd.add_argument("--depth", type=int, default=4)
    prove_cmd.add_argument("--engine", default="smtbmc yices", help="sby engine, e.g. abc pdr")
    prove_cmd.add_argument("--jobs", type=int, default=4)
    prove_cmd.add_argument("--timeout", type=int, default=3600)
    prove_cmd.add_argument("--resume", action="store_true", help="go on with the partitions left open")
    prove_cmd.add_argument("--miter", nargs="+", default=[],
                           help="SymbiYosys harness of the unchanged module and <module>_mutant, "
                           "then its helper files, in place of eqy")
    prove_cmd.add_argument("--given", action="append", default=[],
                           help="dv/formal task (<sby>:<task>) that proves the miter's assumptions")
    prove_cmd.add_argument("--cover-depth", type=int, default=16)
    sub.add_parser("check", help="check the table against rtl/")
    args = parser.parse_args()
    return {"run": run, "prove": prove, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
