#!/usr/bin/env python3
"""Add up the closing lines of several test runs into one summary; a missing or unreadable
part counts as a failure."""

import re
import sys
from pathlib import Path

COUNT_RE = re.compile(r"^(\d+) passed, (\d+) failed(?:, (\d+) skipped)?$")
KNOWN_RE = re.compile(r"^known issues: (\d+) failed$")


def read_part(path):
    try:
        lines = Path(path).read_text().splitlines()
    except OSError:
        return None
    counts = known = None
    for line in lines:
        if match := COUNT_RE.match(line):
            counts = tuple(int(value or 0) for value in match.groups())
        elif match := KNOWN_RE.match(line):
            known = int(match.group(1))
    if counts is None or known is None:
        return None
    return counts, known


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: test_summary.py SUMMARY PART...")
    passed = failed = skipped = known = 0
    lines = []
    for path in sys.argv[2:]:
        part = read_part(path)
        if part is None:
            lines.append(f"FAIL {path}: missing or without its closing lines")
            failed += 1
            continue
        (part_passed, part_failed, part_skipped), part_known = part
        lines.append(f"{path}: {part_passed} passed, {part_failed} failed, {part_skipped} skipped, "
                     f"{part_known} known-issue failures")
        passed += part_passed
        failed += part_failed
        skipped += part_skipped
        known += part_known
    lines.append(f"known issues: {known} failed")
    lines.append(f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    text = "\n".join(lines) + "\n"
    print(text, end="")
    Path(sys.argv[1]).write_text(text)
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
