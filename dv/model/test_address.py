import json
from pathlib import Path

import pytest

from model import Backgrounds, Table, background_word


def test_scramble_hand_values(small_table):
    a0 = small_table.by_name("a0")
    assert a0.logical(1, 1) == 4
    assert a0.logical(0, 0) == 22
    assert a0.logical(13, 2) == 47
    assert a0.physical(47) == (13, 2)


@pytest.mark.parametrize("name", ["b0"])
def test_1536_word_scramble_is_bijection(small_table, name):
    macro = small_table.by_name(name)
    assert macro.depth == 1536 and macro.col_mux == 8 and macro.rows == 192
    assert macro.scramble.row_bits == 6
    addresses = [macro.logical(r, c) for r in range(macro.rows) for c in range(macro.col_mux)]
    assert sorted(addresses) == list(range(1536))
    for addr in range(1536):
        row, col = macro.physical(addr)
        assert macro.logical(row, col) == addr
    # rows above the 64-row block keep their high bits
    assert {macro.row_map[r] // 64 for r in range(128, 192)} == {2}


def test_full_table_scrambles_are_bijections(full_table):
    for macro in full_table:
        addresses = {macro.logical(r, c) for r in range(macro.rows) for c in range(macro.col_mux)}
        assert len(addresses) == macro.depth and max(addresses) == macro.depth - 1, macro.name


def test_orders():
    macro = Table.from_entries([{"ctrl": 0, "depth": 64, "width": 8, "col_mux": 4}])[0]
    row_fast = [(r, c) for r, c, _ in macro.order(2, 4, False)]
    col_fast = [(r, c) for r, c, _ in macro.order(2, 4, True)]
    assert row_fast[:4] == [(2, 0), (3, 0), (4, 0), (2, 1)]
    assert row_fast[-1] == (4, 3) and len(row_fast) == 12
    assert col_fast[:5] == [(2, 0), (2, 1), (2, 2), (2, 3), (3, 0)]
    assert col_fast[-1] == (4, 3)


def test_range_clipping():
    macro = Table.from_entries([{"ctrl": 0, "depth": 64, "width": 8, "col_mux": 4}])[0]
    assert len(macro.order(10, 0x3FFF, False)) == (16 - 10) * 4
    assert macro.order(16, 0x3FFF, False) == []
    assert len(macro.order(15, 15, True)) == 4


def test_backgrounds():
    # 4 bits at mux 2: bit lines b = 2i + c
    assert background_word(0, 3, 1, 4, 2, 0) == 0
    assert background_word(1, 0, 0, 4, 2, 0) == 0b0000
    assert background_word(1, 0, 1, 4, 2, 0) == 0b1111
    assert background_word(1, 1, 0, 4, 2, 0) == 0b1111
    assert background_word(1, 0, 0, 4, 1, 0) == 0b1010
    assert background_word(1, 1, 0, 4, 1, 0) == 0b0101
    assert background_word(2, 1, 0, 4, 2, 0) == 0b1111
    assert background_word(2, 2, 1, 4, 2, 0) == 0
    assert background_word(3, 5, 0, 4, 1, 0) == 0b1010
    assert background_word(3, 5, 1, 4, 2, 0) == 0b1111
    assert background_word(4, 0, 0, 4, 1, 2) == 0b0100
    assert background_word(5, 0, 0, 4, 1, 2) == 0b1011


def test_background_cache_matches_direct():
    cache = Backgrounds(1, 9, 4)
    for row in range(6):
        for col in range(4):
            assert cache.word(row, col, 0) == background_word(1, row, col, 9, 4, 0)


def test_entries_in_either_form(small_table):
    path = Path(__file__).resolve().parents[1] / "tables" / "small.json"
    source = json.loads(path.read_text())["macros"]
    short = [
        {"ctrl": 1, "depth": 1536, "width": 72, "col_mux": 8, "spare_rows": 2, "spare_cols": 2,
         "read_latency": 2, "weight": 8,
         "scramble": {"row_bits": 6, "row_sel": [5, 0, 4, 1, 3, 2], "row_inv": 33, "col_sel": [2, 0, 1], "col_inv": 5}}
    ]
    assert Table.from_entries(source).macros == small_table.macros
    assert Table.from_entries(short)[0].scramble == small_table[2].scramble
