#!/usr/bin/env python3
"""Draw one-line RTL mutants of newly built units, or of the lines changed since a commit, into
dv/mutants/mutants.tsv."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

from mutants import BUILD, COLUMNS, ROOT, TABLE, read_table

SEED = "gerbil-mbist"
TABLE_HEAD = (
    "# Deliberate test bugs, not part of the design. scripts/mutants.py applies each row to a\n"
    "# copy of rtl/ under build/mutants/ and runs the test named in the row against it.\n"
    "# Rows are only added by later draws. A row is removed only when its mutant does not\n"
    "# build or its line is gone, and the commit that removes it gives the reason.\n"
)


# RTL files and test of each unit
UNITS = {
    "issue": (("gmb_issue", "gmb_sequencer", "gmb_addr_gen", "gmb_data_gen"), "unit:issue"),
    "lane": (("gmb_lane", "gmb_compare", "gmb_fail_fifo", "gmb_collar", "gmb_mem_wrap"), "unit:lane"),
    "diag_log": (("gmb_diag_log", "gmb_fail_slots", "gmb_diag_group", "gmb_log_fifo", "gmb_controller",
                  "gmb_algo_store", "gmb_ram_2p"), "unit:diag_log"),
    "access": (("gmb_tap", "gmb_tck_bridge", "gmb_regs", "gmb_regs_stage", "gmb_regs_run", "gmb_regs_log",
                "gmb_regs_safety", "gmb_tdr_shift", "gmb_tdr_reg_access", "gmb_tdr_log", "gmb_access"), "unit:access"),
    "scheduler": (("gmb_scheduler", "gmb_hub"), "suite:sched"),
    "infra": (("gmb_pkg", "gmb_pipe", "gmb_sync", "gmb_reset_sync", "gmb_top_prod"), "suite:run_control"),
    "bira": (("gmb_bira", "gmb_bira_encode", "gmb_bira_queue", "gmb_bira_loop", "gmb_bira_search"),
             "unit:bira"),
    "repair": (("gmb_repair_seg", "gmb_fuse_ctrl", "gmb_fuse_port"), "unit:repair"),
    "online": (("gmb_online", "gmb_online_seq", "gmb_online_sig"), "unit:online"),
    "apb": (("gmb_apb",), "suite:apb"),
    "powerup": (("gmb_powerup", "gmb_fault_report"), "suite:powerup"),
    "core": (("gmb_core",), "suite:repair"),
    "shell": (("layout/gmb_repair_shell", "layout/gmb_repair_shell_2p", "layout/gmb_repair_row",
               "layout/gmb_repair_col"), "unit:shell"),
    "pool": (("gmb_fail_pool",), "unit:diag_log"),
    "ecc": (("gmb_ecc_enc", "gmb_ecc_dec"), "unit:ecc"),
    "record": (("gmb_ecc_record",), "unit:ecc_record"),
}


def committed(path):
    """Text of a file as committed: a draw never sees work in progress."""
    relative = path.relative_to(ROOT).as_posix()
    result = subprocess.run(["git", "show", f"HEAD:{relative}"], cwd=ROOT, capture_output=True,
                            text=True)
    if result.returncode != 0:
        sys.exit(f"mutant_draw: {relative} is not committed")
    return result.stdout


def unit_size(unit):
    return sum(len(committed(ROOT / "rtl" / f"{name}.sv").splitlines()) for name in unit[0])


def changed_lines(rev):
    """Line numbers in HEAD of every rtl/ line that is new or changed since rev, by file."""
    command = ["git", "diff", "-U0", "--no-color", "--src-prefix=a/", "--dst-prefix=b/", rev,
               "HEAD", "--", "rtl/"]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"mutant_draw: git diff against {rev} failed: {result.stderr.strip()}")
    changed = {}
    lines = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            name = text[4:]
            lines = changed.setdefault(name[2:], set()) if name.startswith("b/") else None
            continue
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and lines is not None:
            start = int(match.group(1))
            lines.update(range(start, start + int(match.group(2) or 1)))
    return {name: numbers for name, numbers in changed.items() if numbers}


def unit_files(names):
    return {f"rtl/{module}.sv" for name in names for module in UNITS[name][0]}


def parse_part(text):
    """Unit and area of one draw argument: unit, or unit@file:lines[@file:lines] where lines
    are first-last or single numbers, separated by commas."""
    unit, *places = text.split("@")
    if unit not in UNITS or not places:
        return unit, None
    area = {}
    for place in places:
        name, _, spans = place.rpartition(":")
        if name not in unit_files([unit]):
            sys.exit(f"mutant_draw: {name} is not a file of unit {unit}")
        numbers = area.setdefault(name, set())
        for span in spans.split(","):
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                sys.exit(f"mutant_draw: {place}: lines are first-last or single numbers")
            first = int(match.group(1))
            numbers.update(range(first, int(match.group(2) or first) + 1))
    return unit, area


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


# builds that elaborate a changed file, the first that lists it, with their extra sources
ELABORATION = (
    ("rtl/gmb_top_prod.f", "gmb_top_prod", ()),
    ("rtl/gmb_top_safety.f", "gmb_top_safety", ()),
    ("rtl/layout/gmb_top_layout.f", "gmb_top_layout", ("lint/fakeram7_blackbox.sv",)),
)


def committed_tree():
    """A copy of the committed rtl/ and lint/ under build/, made again when HEAD moves."""
    tree = BUILD / "draw_tree"
    head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    ready = tree / "ready"
    if not ready.exists() or ready.read_text() != head:
        shutil.rmtree(tree, ignore_errors=True)
        tree.mkdir(parents=True)
        archive = subprocess.run(["git", "archive", "HEAD", "rtl", "lint"], cwd=ROOT,
                                 capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(tree)], input=archive.stdout, check=True)
        ready.write_text(head)
    return tree


def elaborates(path, number, new_text):
    """The changed file in its build: slang refuses what a simulator would not build, such as
    a plain 0 assigned to an enum or a width check that fires."""
    relative = path.relative_to(ROOT).as_posix()
    tree = committed_tree()
    build = next((build for build in ELABORATION
                  if relative in (tree / build[0]).read_text().split()), None)
    if build is None:
        sys.exit(f"mutant_draw: {relative} is in no build's file list")
    filelist, top, extra = build
    original = committed(path)
    lines = original.splitlines(keepends=True)
    lines[number - 1] = new_text + "\n"
    (tree / relative).write_text("".join(lines))
    try:
        result = subprocess.run(["slang", "--top", top, "-q", "-f", filelist, *extra], cwd=tree,
                                capture_output=True)
    finally:
        (tree / relative).write_text(original)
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

def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    for row in rows:
        for column in COLUMNS:
            if "\t" in row.get(column, "") or "\n" in row.get(column, ""):
                sys.exit(f"mutant_draw: row {row['id']} column {column} holds a tab or newline")
    with TABLE.open("w", newline="") as handle:
        handle.write(TABLE_HEAD)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n", quoting=csv.QUOTE_NONE, escapechar=None,
                                quotechar=None)
        writer.writeheader()
        writer.writerows(rows)


def used_ids(rows):
    """Ids of the table and of every committed version of it, since a removed id is never reused."""
    history = subprocess.run(["git", "log", "-p", "--format=", "--", TABLE.relative_to(ROOT).as_posix()],
                             cwd=ROOT, capture_output=True, text=True, check=True).stdout
    ids = {int(match) for match in re.findall(r"^[+-](\d+)\t", history, re.MULTILINE)}
    return ids | {int(row["id"]) for row in rows}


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
    if len(set(args.units)) != len(args.units):
        sys.exit("mutant_draw: a unit or area is named twice")
    parts = {part: parse_part(part) for part in args.units}
    unknown = sorted({unit for unit, _ in parts.values()} - set(UNITS))
    if unknown:
        sys.exit(f"mutant_draw: unknown unit {unknown}, known: {sorted(UNITS)}")
    drawn = {row["unit"] for row in rows}
    again = sorted({unit for unit, _ in parts.values()} & drawn)
    if again and not args.changed_since:
        sys.exit(f"mutant_draw: {again} drawn already; a later draw only adds units")
    BUILD.mkdir(parents=True, exist_ok=True)

    # a draw since a commit sees only the lines that are new or changed since then
    changed = changed_lines(args.changed_since) if args.changed_since else None
    if changed is not None:
        outside = sorted(name for name in changed
                         if name.endswith(".sv") and name not in unit_files(UNITS)
                         and not re.search(r"_(chk|bind)\.sv$", name))
        for name in outside:
            print(f"mutant_draw: {name} changed since {args.changed_since} but is in no unit",
                  file=sys.stderr)

    # this draw's rows are shared out by the RTL lines of its units; an area of a unit
    # counts as its whole unit
    sizes = {part: unit_size(UNITS[parts[part][0]]) for part in args.units}
    share = apportion(args.rows, sizes)

    # odd shares give their extra row to control and data in turn; a row drawn in place of a
    # removed one keeps that row's class
    control_share = {}
    extra_to_control = True
    for part in args.units:
        control_share[part] = share[part] // 2
        if share[part] % 2:
            control_share[part] += int(extra_to_control)
            extra_to_control = not extra_to_control
        if args.kind:
            control_share[part] = share[part] if args.kind == "control" else 0

    taken = {re.sub(r"\s+", " ", row["old"]) for row in rows}
    next_id = 1 + max(used_ids(rows), default=0)
    added = []
    for part in args.units:
        name, area = parts[part]
        files, test = UNITS[name]
        candidates = {"control": [], "data": []}
        for module in files:
            path = ROOT / "rtl" / f"{module}.sv"
            relative = path.relative_to(ROOT).as_posix()
            if area is not None and relative not in area:
                continue
            for number, text in logic_lines(path):
                if changed is not None and number not in changed.get(relative, ()):
                    continue
                if area is not None and number not in area[relative]:
                    continue
                # a line that already has a row, even under an earlier file name, is not drawn again
                if re.sub(r"\s+", " ", text.strip()) in taken or not mutations(text):
                    continue
                candidates[classify(text)].append((path, number, text))
        want = {"control": control_share[part], "data": share[part] - control_share[part]}
        for kind in ("control", "data"):
            picked = 0
            for path, number, text in shuffled(candidates[kind], args.seed, f"{name}/{kind}"):
                if picked == want[kind]:
                    break
                options = mutations(text)
                order = shuffled(options, args.seed, f"{name}/{path.name}/{number}")
                choice = next((option for option in order
                               if syntax_ok(path, number, option[1])
                               and elaborates(path, number, option[1])), None)
                if choice is None:
                    continue
                operator, new_text = choice
                taken.add(re.sub(r"\s+", " ", text.strip()))
                added.append({
                    "part": part,
                    "unit": name,
                    "class": kind,
                    "operator": operator,
                    "file": path.relative_to(ROOT).as_posix(),
                    "line": str(number),
                    "old": text.strip(),
                    "new": new_text.strip(),
                    "test": test,
                    "note": "",
                })
                picked += 1
            if picked < want[kind]:
                sys.exit(f"mutant_draw: {part} has {picked} {kind} lines, {want[kind]} wanted")

    added.sort(key=lambda row: (args.units.index(row["part"]), row["file"], int(row["line"])))
    for row in added:
        del row["part"]
        row["id"] = str(next_id)
        next_id += 1
    write_table(rows + added)
    for row in added:
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['class']:<7} "
              f"{row['file']}:{row['line']} {row['operator']}")
    since = f", lines changed since {args.changed_since}" if args.changed_since else ""
    units = {unit: unit_size(UNITS[unit]) for unit, _ in parts.values()}
    print(f"{len(added)} rows added for {', '.join(args.units)} "
          f"({sum(units.values())} lines{since})")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+",
                        help="units drawn for the first time, or any units with --changed-since; "
                        "unit@file:lines[@file:lines] draws on those lines of the unit only")
    parser.add_argument("--rows", type=int, required=True, help="rows this draw adds in all")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--class", dest="kind", choices=("control", "data"),
                        help="every row of this draw in one class, for rows in place of removed ones")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only lines of rtl/ that are new or changed since this commit")
    return draw(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
