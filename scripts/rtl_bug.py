#!/usr/bin/env python3
"""Writes a copy of the sources of a file list with one deliberate test bug of
dv/gate/rtl_bugs.tsv planted in it, for the paired job of equivalence-rtl to find, or lists
the ids of the table. Each source goes to OUTPUT/<its path>, and OUTPUT/files.f lists the
copies in the order of the list. The bug is placed by rule, never by line number, and the
script stops where its rule does not find its place exactly once. The RTL is never changed.

Kinds:
  invert_assign  the one continuous assignment 'assign TARGET = EXPR;' of the file becomes
                 'assign TARGET = !(EXPR);'
  invert_choice  the one choice 'TARGET ? A : B' of the file, whose condition is the name
                 TARGET, becomes '!(TARGET) ? A : B'
  replace_name   the one assignment to TARGET that begins a line (assign, = or <=, with or
                 without a select on the left) and whose right side holds the name NAME
                 exactly once; that NAME becomes the text REPLACEMENT (the row's columns name
                 and replacement)"""

import argparse
import re
import sys
from pathlib import Path

from bug_table import read_table

NAME_END = r"(?![A-Za-z0-9_$])"
NAME_START = r"(?<![A-Za-z0-9_$.\\])"


def read_file_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith(("-", "+")):
            raise SystemExit(f"rtl_bug: {path} holds the option {line}, which this script does not copy")
        files.append(line)
    return files


def plant(text, kind, target, name="", replacement=""):
    """The text with the bug, and the line of the place that it changed."""
    if kind == "replace_name":
        if not name or not replacement:
            raise SystemExit("rtl_bug: kind replace_name needs the columns name and replacement")
        pattern = re.compile(r"^[ \t]*(assign\s+)?" + re.escape(target) + NAME_END
                             + r"(\s*\[[^\]=;]*\])?\s*<?=(?!=)\s*([^;]*?)\s*;", re.S | re.M)
        use = re.compile(NAME_START + re.escape(name) + NAME_END)
        found = [match for match in pattern.finditer(text) if len(use.findall(match.group(3))) == 1]
        if len(found) != 1:
            raise SystemExit(f"rtl_bug: {len(found)} assignments to {target} that use {name} once, expected one")
        match = found[0]
        start, end = match.span(3)
        changed = match.group(0)[:start - match.start()] + use.sub(lambda _: replacement, match.group(3)) + match.group(0)[end - match.start():]
    elif kind == "invert_assign":
        pattern = re.compile(r"(\bassign\s+" + re.escape(target) + NAME_END + r"\s*=\s*)([^;]*?)(\s*;)", re.S)
        found = list(pattern.finditer(text))
        if len(found) != 1:
            raise SystemExit(f"rtl_bug: {len(found)} assignments 'assign {target} = ...;', expected one")
        match = found[0]
        changed = f"{match.group(1)}!({match.group(2)}){match.group(3)}"
    elif kind == "invert_choice":
        pattern = re.compile(NAME_START + r"(" + re.escape(target) + r")" + NAME_END + r"(\s*\?)")
        found = list(pattern.finditer(text))
        if len(found) != 1:
            raise SystemExit(f"rtl_bug: {len(found)} choices '{target} ? ...', expected one")
        match = found[0]
        changed = f"!({match.group(1)}){match.group(2)}"
    else:
        raise SystemExit(f"rtl_bug: unknown kind {kind}")
    line = text.count("\n", 0, match.start()) + 1
    return text[:match.start()] + changed + text[match.end():], line, match.group(0), changed


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("table")
    parser.add_argument("--list", action="store_true", help="only print the ids of the table")
    parser.add_argument("bug", nargs="?")
    parser.add_argument("file_list", nargs="?", help="the file list of the build, paths from the current folder")
    parser.add_argument("output", nargs="?", help="the folder of the copy")
    args = parser.parse_args()

    rows = read_table(args.table, "rtl_bug")
    if args.list:
        print(" ".join(rows))
        return 0
    if args.output is None:
        parser.error("BUG, FILE_LIST and OUTPUT are needed unless --list is given")
    if args.bug not in rows:
        raise SystemExit(f"rtl_bug: no row {args.bug} in {args.table}")
    row = rows[args.bug]
    files = read_file_list(args.file_list)
    if row["file"] not in files:
        raise SystemExit(f"rtl_bug: {row['file']} is not in {args.file_list}")

    output = Path(args.output)
    listed = []
    for name in files:
        source = Path(name)
        if source.is_absolute() or ".." in source.parts:
            raise SystemExit(f"rtl_bug: {name} does not lie below the current folder")
        copy = output / source
        copy.parent.mkdir(parents=True, exist_ok=True)
        text = source.read_text()
        if name == row["file"]:
            text, line, before, after = plant(text, row["kind"], row["target"], row.get("name", ""),
                                              row.get("replacement", ""))
            note = f"{name}:{line}: '{' '.join(before.split())}' became '{' '.join(after.split())}'"
        copy.write_text(text)
        listed.append(str(copy))
    (output / "files.f").write_text("\n".join(listed) + "\n")
    print(f"{args.bug}: {note}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
