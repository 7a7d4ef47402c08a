#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv and run them against their tests.

Every mutant is a deliberate test bug. It is applied to a copy of rtl/ under build/mutants/
and never to the product.
"""

import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
TOTAL = 30
PLANNED_LINES = 17500
SEED = "gerbil-mbist"
COLUMNS = ("id", "unit", "class", "operator", "file", "line", "old", "new", "test", "note")
TABLE_HEAD = (
    "# Deliberate test bugs, not part of the design. scripts/mutants.py applies each row to a\n"
    "# copy of rtl/ under build/mutants/ and runs the test named in the row against it.\n"
    "# Rows are only added by later draws. A row is removed only when its mutant does not\n"
    "# build or its line is gone, and the commit that removes it gives the reason.\n"
)


# units

@dataclass(frozen=True)
class Unit:
    files: tuple
    test: str


UNITS = {
    "issue": Unit(
        ("gmb_issue", "gmb_sequencer", "gmb_addr_gen", "gmb_data_gen"),
        "unit:issue",
    ),
    "lane": Unit(
        ("gmb_lane", "gmb_compare", "gmb_fail_fifo", "gmb_collar", "gmb_mem_wrap"),
        "unit:lane",
    ),
    "diag_log": Unit(
        ("gmb_diag_log", "gmb_fail_slots", "gmb_diag_group", "gmb_log_fifo", "gmb_controller",
         "gmb_algo_store", "gmb_ram_2p"),
        "unit:diag_log",
    ),
    "access": Unit(
        ("gmb_tap", "gmb_tck_bridge", "gmb_regs", "gmb_tdr_shift", "gmb_tdr_reg_access",
         "gmb_tdr_log", "gmb_access"),
        "unit:access",
    ),
    "scheduler": Unit(
        ("gmb_scheduler", "gmb_hub"),
        "suite:sched",
    ),
    "infra": Unit(
        ("gmb_pkg", "gmb_pipe", "gmb_sync", "gmb_reset_sync", "gmb_top_prod"),
        "suite:run_control",
    ),
}


def committed(path):
    """Text of a file as committed: a draw never sees work in progress."""
    relative = path.relative_to(ROOT).as_posix()
    result = subprocess.run(["git", "show", f"HEAD:{relative}"], cwd=ROOT, capture_output=True,
                            text=True)
    if result.returncode != 0:
        sys.exit(f"mutants: {relative} is not committed")
    return result.stdout


def tracked_rtl():
    result = subprocess.run(["git", "ls-tree", "--name-only", "HEAD", "rtl/"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    return [Path(name).stem for name in result.stdout.split()]


def unit_size(unit):
    """Committed lines of the unit's files and of their checkers and binds."""
    names = [name for name in tracked_rtl()
             if re.fullmatch(r"(gmb_\w+?)(_chk|_checker|_bind)?", name)
             and re.fullmatch(r"(gmb_\w+?)(_chk|_checker|_bind)?", name).group(1) in unit.files]
    return sum(len(committed(ROOT / "rtl" / f"{name}.sv").splitlines()) for name in names)


# tests: a build step, then a run step; {rtl} and {build} are filled in per mutant

TESTS = {
    "unit:issue": (
        ["python3", "dv/unit/issue/run_issue_test.py", "--rtl-root", "{rtl}", "--build-dir",
         "{build}", "--build-only"],
        ["python3", "dv/unit/issue/run_issue_test.py", "--rtl-root", "{rtl}", "--build-dir",
         "{build}", "--skip-build"],
    ),
    "unit:lane": (
        ["make", "-s", "-C", "dv/unit/lane", "build", "RTL_ROOT={rtl}", "BUILD={build}"],
        ["make", "-s", "-C", "dv/unit/lane", "test", "RTL_ROOT={rtl}", "BUILD={build}"],
    ),
    "unit:access": (
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "python3",
         "dv/unit/access/test_runner.py"],
        ["env", "RTL_ROOT={rtl}", "GMB_BUILD_DIR={build}", "python3", "-m", "pytest", "-q",
         "-p", "no:cacheprovider", "dv/unit/access/test_runner.py"],
    ),
    # with no seed the loop of make all builds every configuration and runs none
    "unit:diag_log": (
        ["make", "-s", "-C", "dv/unit/diag_log", "all", "RTL_ROOT={rtl}", "BUILD={build}",
         "SEEDS="],
        ["make", "-s", "-C", "dv/unit/diag_log", "all", "RTL_ROOT={rtl}", "BUILD={build}"],
    ),
}

# a top-level suite runs in a copy of the tree whose rtl/ holds the mutant, because the
# suite runner reads rtl/ from its own tree
TREE = ("dv", "tools")
SUITE_COMMAND = ["python3", "tools/run_tests.py", "--jobs", "1", "--suite", "{suite}"]
SUITE_BUILD_ERROR = re.compile(r"^FAIL .*\(suite\): (set-up|compile exit code)", re.MULTILINE)
SUITE_TIMEOUT = re.compile(r"^FAIL .*\(suite\): (compile )?timed out", re.MULTILINE)

# a test runner's own wall-clock limit
TIMEOUT_EXIT = 124

# simulator for top-level suites when not the runner's default, set by run --sim
SUITE_SIMULATOR = []


def test_commands(test):
    if test in TESTS:
        return TESTS[test]
    if test.startswith("suite:"):
        suite = test.split(":", 1)[1]
        return None, [word.replace("{suite}", suite) for word in SUITE_COMMAND]
    return None


# line selection

CONTROL_NAME = re.compile(
    r"(valid|_en$|_en_|enable|start|stop|done|busy|last|first|final|clear|abort|load|step|"
    r"pause|wrap|state|ready|full|empty|push|pop|req|ack|grant|credit|count|cnt|ptr|level|"
    r"mask|sel|down|wait|hold|flush|finish|prepare|active|idle|pending|stall|run|mode|"
    r"phase|kill|lock|shift|capture|update)", re.IGNORECASE)

SKIP_START = re.compile(
    r"(input|output|inout|import|export|module|endmodule|parameter|localparam|typedef|logic|"
    r"bit|int|genvar|function|endfunction|task|endtask|struct|enum|union|package|endpackage|"
    r"always\w*|initial|final|generate|endgenerate|for|foreach|while|repeat|begin|case|"
    r"unique|priority|endcase|return|assert|assume|cover|property|sequence|bind)\b"
    r"|default\s*:\s*begin|[`$.(){}]")

BINARY = re.compile(r" (==|!=|<|>|<=|>=|&&|\|\||&|\||\^|\+|-|\?) ")
ASSIGN = re.compile(r"(?<![<>=!])(<=|=)(?!=)")


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def assignment(code):
    """Span of the first assignment operator outside brackets, or None."""
    depth = 0
    index = 0
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            match = ASSIGN.match(code, index)
            if match and not (index > 0 and code[index - 1] in "<>=!"):
                return match.span()
        index += 1
    return None


def logic_lines(path):
    """(line number, text) of lines that hold an expression worth mutating."""
    lines = []
    in_block_comment = False
    for number, text in enumerate(committed(path).splitlines(), start=1):
        stripped = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        code = code_of(stripped)
        if not code:
            continue
        body = re.sub(r"^end\s+else\s+", "else ", code)
        body = re.sub(r"^else\s+", "", body)
        if SKIP_START.match(body):
            continue
        # reset branches and clock edges are left alone: a flipped reset fails every test
        if re.search(r"rst_n\b|\bposedge\b|\bnegedge\b", code):
            continue
        # declarations and argument lists carry no expression
        if not (assignment(code) or re.match(r"(end\s+)?(else\s+)?if \(", code)
                or BINARY.search(code)):
            continue
        lines.append((number, text))
    return lines


def classify(text):
    """control: a line that decides or drives a control signal; data: the rest."""
    code = code_of(text).strip()
    if re.match(r"(end\s+)?(else\s+)?if\b", code):
        return "control"
    span = assignment(code)
    rhs = code[span[1]:] if span else code
    if re.search(r"\?|&&|\|\||==|!=| < | > | <= | >= ", rhs):
        return "control"
    if span is None:
        return "data"
    target = re.sub(r"^(assign\s+|[A-Za-z_]\w*\s*:\s*)", "", code[: span[0]].strip())
    # the field that is written names the signal: op.valid is control, op.row is data
    field = re.sub(r"\[[^\]]*\]", "", target).split(".")[-1]
    return "control" if CONTROL_NAME.search(field) else "data"


# operators, in this fixed order

def balanced_end(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def invert_condition(code, region):
    match = re.search(r"\bif \(", code[region:])
    if not match:
        return None
    open_at = region + match.end() - 1
    close_at = balanced_end(code, open_at)
    if close_at is None:
        return None
    condition = code[open_at + 1: close_at]
    if re.fullmatch(r"!\w+", condition):
        return code[: open_at + 1] + condition[1:] + code[close_at:]
    return code[: open_at + 1] + f"!({condition})" + code[close_at:]


def stuck_zero(code, span):
    if span is None or not code.endswith(";"):
        return None
    rhs = code[span[1]: -1].strip()
    if not rhs:
        return None
    value = "'1" if rhs in ("'0", "1'b0") else "'0"
    return code[: span[1]] + f" {value};"


def replace_first(pattern, replacement):
    def apply(code, protected):
        for match in re.finditer(pattern, code):
            if protected[0] < match.end() and match.start() < protected[1]:
                continue
            new = replacement(match) if callable(replacement) else replacement
            return code[: match.start()] + new + code[match.end():]
        return None
    return apply


OPERATORS = (
    ("eq-ne", replace_first(r" == ", " != ")),
    ("ne-eq", replace_first(r" != ", " == ")),
    ("lt-le", replace_first(r" < ", " <= ")),
    ("le-lt", replace_first(r" <= ", " < ")),
    ("gt-ge", replace_first(r" > ", " >= ")),
    ("ge-gt", replace_first(r" >= ", " > ")),
    ("and-or", replace_first(r" && ", " || ")),
    ("or-and", replace_first(r" \|\| ", " && ")),
    ("bitand-bitor", replace_first(r" & ", " | ")),
    ("bitor-bitand", replace_first(r" \| ", " & ")),
    ("add-sub", replace_first(r" \+ ", " - ")),
    ("sub-add", replace_first(r" - ", " + ")),
    ("drop-not", replace_first(r"[!~](?=[\w(|&^])", "")),
    ("invert-if", None),
    ("flip-bit", replace_first(r"1'b[01]|(?<![\w'])'[01]\b",
                               lambda m: {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1",
                                          "'1": "'0"}[m.group(0)])),
    ("const-inc", replace_first(r"(?<![\w'$.])\d+(?![\w'.])",
                                lambda m: str(int(m.group(0)) + 1))),
    ("stuck-zero", None),
)
OPERATOR_NAMES = tuple(name for name, _ in OPERATORS)


def protected_span(code):
    """The assigned name and the assignment operator, which no operator touches."""
    span = assignment(code)
    if span is None:
        return span, (0, 0)
    start = 0
    match = re.match(r"(end\s+)?(else\s+)?if \(", code)
    if match:
        close_at = balanced_end(code, match.end() - 1)
        start = close_at + 1 if close_at is not None else 0
    return span, (start, span[1])


def mutations(text):
    """Every (operator, new line) the fixed list gives for one line, in list order."""
    indent = text[: len(text) - len(text.lstrip())]
    code = code_of(text).strip()
    span, protected = protected_span(code)
    result = []
    for name, apply in OPERATORS:
        if name == "stuck-zero":
            new = stuck_zero(code, span)
        elif name == "invert-if":
            new = invert_condition(code, 0)
        else:
            new = apply(code, protected)
        if new and new != code:
            result.append((name, indent + new))
    return result


def syntax_ok(path, number, new_text):
    lines = committed(path).splitlines(keepends=True)
    lines[number - 1] = new_text + "\n"
    with tempfile.NamedTemporaryFile("w", suffix=".sv", dir=BUILD, delete=False) as handle:
        handle.write("".join(lines))
        name = handle.name
    try:
        result = subprocess.run(["verible-verilog-syntax", name], capture_output=True)
    finally:
        os.unlink(name)
    return result.returncode == 0


# random order: shuf with a fixed random source per seed and unit

def random_source(seed, salt):
    path = BUILD / "random" / hashlib.sha256(f"{seed}/{salt}".encode()).hexdigest()[:16]
    if not path.exists():
        path.parent.mkdir(parents=True, exist_ok=True)
        blocks = (hashlib.sha256(f"{seed}/{salt}/{count}".encode()).digest()
                  for count in range(4096))
        path.write_bytes(b"".join(blocks))
    return path


def shuffled(items, seed, salt):
    if not items:
        return []
    result = subprocess.run(["shuf", f"--random-source={random_source(seed, salt)}"],
                            input="".join(f"{index}\n" for index in range(len(items))),
                            capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


# table

def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        body = (line for line in handle if not line.startswith("#"))
        return list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    for row in rows:
        for column in COLUMNS:
            if "\t" in row.get(column, "") or "\n" in row.get(column, ""):
                sys.exit(f"mutants: row {row['id']} column {column} holds a tab or newline")
    with TABLE.open("w", newline="") as handle:
        handle.write(TABLE_HEAD)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n", quoting=csv.QUOTE_NONE, escapechar=None,
                                quotechar=None)
        writer.writeheader()
        writer.writerows(rows)


def apportion(total, sizes):
    whole = sum(sizes.values())
    exact = {name: total * size / whole for name, size in sizes.items()}
    share = {name: int(value) for name, value in exact.items()}
    rest = sorted(sizes, key=lambda name: (share[name] - exact[name], name))
    for name in rest[: total - sum(share.values())]:
        share[name] += 1
    return share


# draw

def draw(args):
    rows = read_table()
    unknown = sorted(set(args.units) - set(UNITS))
    if unknown:
        sys.exit(f"mutants: unknown unit {unknown}, known: {sorted(UNITS)}")
    drawn = {row["unit"] for row in rows}
    again = sorted(set(args.units) & drawn)
    if again:
        sys.exit(f"mutants: {again} drawn already; a later draw only adds units")
    BUILD.mkdir(parents=True, exist_ok=True)

    # this draw's share of the total follows the RTL lines of its units
    sizes = {name: unit_size(UNITS[name]) for name in args.units}
    total = round(args.total * sum(sizes.values()) / args.planned_lines)
    share = apportion(total, sizes)

    # odd shares give their extra row to control and data in turn
    control_share = {}
    extra_to_control = True
    for name in args.units:
        control_share[name] = share[name] // 2
        if share[name] % 2:
            control_share[name] += int(extra_to_control)
            extra_to_control = not extra_to_control

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    added = []
    for name in args.units:
        unit = UNITS[name]
        candidates = {"control": [], "data": []}
        for module in unit.files:
            path = ROOT / "rtl" / f"{module}.sv"
            for number, text in logic_lines(path):
                if mutations(text):
                    candidates[classify(text)].append((path, number, text))
        want = {"control": control_share[name], "data": share[name] - control_share[name]}
        for kind in ("control", "data"):
            picked = 0
            for path, number, text in shuffled(candidates[kind], args.seed, f"{name}/{kind}"):
                if picked == want[kind]:
                    break
                options = mutations(text)
                order = shuffled(options, args.seed, f"{name}/{path.name}/{number}")
                choice = next((option for option in order
                               if syntax_ok(path, number, option[1])), None)
                if choice is None:
                    continue
                operator, new_text = choice
                added.append({
                    "unit": name,
                    "class": kind,
                    "operator": operator,
                    "file": path.relative_to(ROOT).as_posix(),
                    "line": str(number),
                    "old": text.strip(),
                    "new": new_text.strip(),
                    "test": unit.test,
                    "note": "",
                })
                picked += 1
            if picked < want[kind]:
                sys.exit(f"mutants: {name} has {picked} {kind} lines, {want[kind]} wanted")

    added.sort(key=lambda row: (args.units.index(row["unit"]), row["file"], int(row["line"])))
    for row in added:
        row["id"] = str(next_id)
        next_id += 1
    write_table(rows + added)
    for row in added:
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['class']:<7} "
              f"{row['file']}:{row['line']} {row['operator']}")
    print(f"{len(added)} rows added for {', '.join(args.units)} "
          f"({sum(sizes.values())} of {args.planned_lines} planned lines)")
    return 0


# run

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


def substitute(word, fill):
    for key, value in fill.items():
        word = word.replace(key, value)
    return word


def run_one(row, test, dest, timeout, build_timeout=None):
    """Verdict of one mutant, or of the unmutated copy when row is None."""
    commands = test_commands(test)
    if commands is None:
        return "no test", 0.0
    if not apply(row, dest):
        return "line gone", 0.0
    log = dest / "test.log"
    log.unlink(missing_ok=True)
    if commands[0] is None:
        command = commands[1] + (["--sim", SUITE_SIMULATOR[0]] if SUITE_SIMULATOR else [])
        return run_suite(command, dest, log, timeout)

    fill = {"{rtl}": str(dest / "rtl"), "{build}": str(dest / "build")}
    build_cmd, run_cmd = ([substitute(word, fill) for word in command] for command in commands)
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
    note = row.get("note", "")
    return note.startswith("equivalent") or note.startswith("waived")


def run(args):
    rows = read_table()
    if not rows:
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} has no rows")
    waived = sum(row["note"].startswith("waived") for row in rows)
    if waived > 2:
        sys.exit(f"mutants: {waived} rows waived, two at most")
    if args.units:
        unknown = sorted(set(args.units) - set(UNITS))
        if unknown:
            sys.exit(f"mutants: unknown unit {unknown}")
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no row selected")
    if args.sim:
        SUITE_SIMULATOR.append(args.sim)

    # each test first runs on the unmutated copy, which must pass
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        dest = BUILD / "base" / re.sub(r"\W", "_", test + (f"_{args.sim}" if args.sim else ""))
        verdict, seconds = run_one(None, test, dest, args.timeout)
        baseline[test] = (verdict, seconds)
        print(f"test {test}: {'passes' if verdict == 'survived' else verdict} on rtl/"
              f"{f' in {seconds:.0f} s' if verdict == 'survived' else ''}", flush=True)

    def one(row):
        state, seconds = baseline[row["test"]]
        if state != "survived":
            return row, f"not run, {row['test']} does not pass on rtl/"
        # other jobs share the machine, so a mutant gets twenty times the clean run, at least
        # five minutes, before a time-out is called
        limit = max(300, int(20 * seconds))
        verdict, _ = run_one(row, row["test"], BUILD / f"m{row['id']}", limit, args.timeout)
        return row, verdict

    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, verdict in pool.map(one, rows):
            passed = verdict == "killed" or (verdict == "survived" and accounted(row))
            if verdict == "survived" and accounted(row):
                verdict = "survived, " + row["note"].split(":", 1)[0]
            results.append(passed)
            print(f"mutant {row['id']:>3} {row['unit']:<10} {row['test']:<18} "
                  f"{'PASS' if passed else 'FAIL'} {verdict}", flush=True)

    print(f"{sum(results)} passed, {len(results) - sum(results)} failed")
    return 0 if all(results) else 1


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
        if row["operator"] not in OPERATOR_NAMES:
            problems.append("unknown operator")
        if row["class"] not in ("control", "data"):
            problems.append("unknown class")
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.is_file() else []
        index = locate(row, lines)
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
    draw_cmd = sub.add_parser("draw", help="add rows for units drawn for the first time")
    draw_cmd.add_argument("units", nargs="+", help=f"of {', '.join(UNITS)}")
    draw_cmd.add_argument("--seed", default=SEED)
    draw_cmd.add_argument("--total", type=int, default=TOTAL)
    draw_cmd.add_argument("--planned-lines", type=int, default=PLANNED_LINES)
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
    commands = {"draw": draw, "run": run, "prove": prove, "check": check}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
