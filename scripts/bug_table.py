"""The tables of deliberate test bugs in dv/gate, read by rtl_bug.py and netlist_bug.py."""

from pathlib import Path


def read_table(path, program):
    """Rows of a tab-separated table by id, each a dict keyed by the header line."""
    rows = {}
    header = None
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            header = fields
            continue
        if header is None:
            raise SystemExit(f"{program}: no header line in {path}")
        rows[fields[0]] = dict(zip(header, fields))
    return rows
