import json
import os
from pathlib import Path

from .pkg import REPO

TABLE_DIRS = (REPO / "dv" / "tables", REPO / "rtl" / "cfg")


def table_path(name):
    for folder in TABLE_DIRS:
        path = folder / f"{name}.json"
        if path.exists():
            return path
    raise FileNotFoundError(f"no table JSON named {name}")


def load_table(default):
    name = os.environ.get("GMB_TABLE", default)
    if name != default:
        raise RuntimeError(f"test expects table {default}, suite gives {name}")
    path = table_path(name)
    return Table(name, json.loads(path.read_text()), path)


class Table:
    def __init__(self, name, data, path):
        self.name = name
        self.path = path
        self.data = data
        self.macros = data["macros"]

    def __len__(self):
        return len(self.macros)

    @property
    def num_ctrls(self):
        """NUM_CTRLS of the table package: its highest controller index plus one."""
        return max(m["ctrl"] for m in self.macros) + 1

    def __getitem__(self, index):
        return self.macros[index]

    def ctrl_macros(self, ctrl):
        return [i for i, m in enumerate(self.macros) if m["ctrl"] == ctrl]

    def ctrls(self):
        return sorted({m["ctrl"] for m in self.macros})

    def rows(self, index):
        macro = self.macros[index]
        return macro["depth"] // macro["col_mux"]
