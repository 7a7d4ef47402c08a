import json
from dataclasses import dataclass
from functools import cached_property
from pathlib import Path

from . import ecc

CTRL_MAX = 8
MACRO_MAX = 128
DATA_W = 144


def default_weight_concurrent(ports, weight):
    return min(2 * weight, 255) if ports == 2 else weight


@dataclass(frozen=True)
class Scramble:
    row_bits: int = 0
    row_sel: tuple = (0, 1, 2, 3, 4, 5, 6, 7)
    row_inv: int = 0
    col_sel: tuple = (0, 1, 2)
    col_inv: int = 0

    @classmethod
    def from_json(cls, entry):
        return cls(
            row_bits=int(entry["row_bits"]),
            row_sel=tuple(int(v) for v in entry["row_sel"]),
            row_inv=int(entry["row_inv"]),
            col_sel=tuple(int(v) for v in entry["col_sel"]),
            col_inv=int(entry["col_inv"]),
        )


@dataclass(frozen=True)
class MacroConfig:
    index: int
    name: str
    ctrl: int
    depth: int
    width: int
    col_mux: int
    spare_rows: int
    spare_cols: int
    read_latency: int
    weight: int
    powerup: int
    rank: int
    scramble: Scramble
    ports: int = 1
    weight_concurrent: int = 0
    data_width: int = 0

    def __post_init__(self):
        if not self.weight_concurrent:
            object.__setattr__(self, "weight_concurrent", default_weight_concurrent(self.ports, self.weight))
        if self.data_width and self.width != self.data_width + ecc.check_bits(self.data_width):
            raise ValueError(f"{self.name}: an ECC entry's width is data_width plus its check bits")

    @classmethod
    def from_json(cls, index, entry):
        return cls(
            index=index,
            name=entry.get("name", f"m{index}"),
            ctrl=int(entry["ctrl"]),
            depth=int(entry["depth"]),
            width=int(entry["width"]),
            col_mux=int(entry["col_mux"]),
            spare_rows=int(entry["spare_rows"]),
            spare_cols=int(entry["spare_cols"]),
            read_latency=int(entry["read_latency"]),
            weight=int(entry["weight"]),
            powerup=int(entry.get("powerup", 1)),
            rank=int(entry["rank"]),
            scramble=Scramble.from_json(entry["scramble"]),
            ports=int(entry.get("ports", 1)),
            weight_concurrent=int(entry.get("weight_concurrent", 0)),
            data_width=int(entry.get("data_width", 0)),
        )

    @property
    def two_port(self):
        return self.ports == 2

    @property
    def ecc(self):
        return self.data_width != 0

    @property
    def data_mask(self):
        """Data bits of an ECC entry, every bit of any other entry."""
        return (1 << self.data_width) - 1 if self.ecc else self.width_mask

    @property
    def test_latency(self):
        """Read latency of the test path: the decode register of an ECC entry adds a cycle."""
        return self.read_latency + int(self.ecc)

    @property
    def rows(self):
        return self.depth // self.col_mux

    @property
    def col_bits(self):
        return self.col_mux.bit_length() - 1

    @property
    def width_mask(self):
        return (1 << self.width) - 1

    @cached_property
    def row_map(self):
        """Logical row of every physical row."""
        scramble = self.scramble
        low_mask = (1 << scramble.row_bits) - 1
        result = []
        for row in range(self.rows):
            low = 0
            for j in range(scramble.row_bits):
                bit = ((row >> scramble.row_sel[j]) & 1) ^ ((scramble.row_inv >> j) & 1)
                low |= bit << j
            result.append((row & ~low_mask) | low)
        return tuple(result)

    @cached_property
    def col_map(self):
        """Logical column of every column select."""
        scramble = self.scramble
        result = []
        for col in range(self.col_mux):
            logical = 0
            for j in range(self.col_bits):
                bit = ((col >> scramble.col_sel[j]) & 1) ^ ((scramble.col_inv >> j) & 1)
                logical |= bit << j
            result.append(logical)
        return tuple(result)

    def logical(self, row, col):
        return self.row_map[row] * self.col_mux + self.col_map[col]

    @cached_property
    def physical_map(self):
        """(row, col) of every logical address."""
        result = [None] * self.depth
        for row in range(self.rows):
            for col in range(self.col_mux):
                result[self.logical(row, col)] = (row, col)
        return tuple(result)

    def physical(self, addr):
        return self.physical_map[addr]

    def row_range(self, row_first, row_last):
        """Rows of the run range clipped to the macro, empty when it misses the macro."""
        return range(row_first, min(row_last, self.rows - 1) + 1)

    def order(self, row_first, row_last, col_fast):
        """Up order as (row, col, addr) tuples."""
        rows = self.row_range(row_first, row_last)
        if col_fast:
            positions = [(row, col) for row in rows for col in range(self.col_mux)]
        else:
            positions = [(row, col) for col in range(self.col_mux) for row in rows]
        return [(row, col, self.logical(row, col)) for row, col in positions]


class Table:
    def __init__(self, macros, name="table"):
        self.name = name
        self.macros = tuple(macros)
        if not 1 <= len(self.macros) <= MACRO_MAX:
            raise ValueError("a table holds 1 to 128 macros")

    @classmethod
    def load(cls, path):
        data = json.loads(Path(path).read_text())
        macros = [MacroConfig.from_json(i, entry) for i, entry in enumerate(data["macros"])]
        return cls(macros, data.get("name", Path(path).stem))

    @classmethod
    def from_entries(cls, entries, name="table"):
        """Table from macro-list style dicts, ranks in list order as the generator gives them."""
        macros = []
        for index, entry in enumerate(entries):
            entry = dict(entry)
            col_mux = int(entry.get("col_mux", 1))
            col_bits = col_mux.bit_length() - 1
            scramble = dict(entry.get("scramble", {}))
            row_bits = int(scramble.get("row_bits", 0))
            row_sel = [int(v) for v in scramble.get("row_sel", range(row_bits))][:row_bits]
            col_sel = [int(v) for v in scramble.get("col_sel", range(col_bits))][:col_bits]
            entry.setdefault("col_mux", 1)
            entry.setdefault("spare_rows", 0)
            entry.setdefault("spare_cols", 0)
            entry.setdefault("read_latency", 1)
            entry.setdefault("weight", 1)
            entry.setdefault("rank", index)
            entry["scramble"] = {
                "row_bits": row_bits,
                "row_sel": row_sel + list(range(row_bits, 8)),
                "row_inv": int(scramble.get("row_inv", 0)),
                "col_sel": col_sel + list(range(col_bits, 3)),
                "col_inv": int(scramble.get("col_inv", 0)),
            }
            macros.append(MacroConfig.from_json(index, entry))
        return cls(macros, name)

    def __len__(self):
        return len(self.macros)

    @property
    def num_ctrls(self):
        """Controllers built for the table: its highest controller index plus one."""
        return max(macro.ctrl for macro in self.macros) + 1

    def __getitem__(self, index):
        return self.macros[index]

    def __iter__(self):
        return iter(self.macros)

    def by_name(self, name):
        for macro in self.macros:
            if macro.name == name:
                return macro
        raise KeyError(name)
