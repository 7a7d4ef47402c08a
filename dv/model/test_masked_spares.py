import random

import pytest

from model import MacroMemory, Repair, SpareState, Table, UndefinedRead
from model.repair import spare_memory

ENTRY = {"ctrl": 0, "depth": 64, "width": 8, "col_mux": 4, "spare_rows": 2, "spare_cols": 2}
MACROS = {ports: Table.from_entries([dict(ENTRY, ports=ports)])[0] for ports in (1, 2)}

# spare rows on physical rows 5 and 11 (words 20 to 23 and 44 to 47), spare columns on
# data bits 2 and 6
ROWS = (5, 11)
COLS = (2, 6)
STATE = SpareState(((True, ROWS[0]), (True, ROWS[1])), ((True, COLS[0]), (True, COLS[1])))

# (address, bit) of each kind of cell
CELLS = {
    "plain": (9, 0),
    "row": (21, 0),
    "column": (9, 2),
    "crossing": (21, 2),
    "second crossing": (46, 6),
    "mixed crossing": (22, 6),
}

# a neighbour that the read port reads while the write port writes the cell
BESIDE = {9: 10, 21: 23, 46: 45, 22: 20}


def memories(ports):
    macro = MACROS[ports]
    return {
        "repair": MacroMemory(macro, initial=0, repair=Repair(rows=ROWS, cols=COLS)),
        "spares": spare_memory(macro, STATE, initial=0),
    }


def write(mem, addr, data, mask):
    """A masked write; on a two-port macro with a read of a neighbour in the same cycle,
    which must return the neighbour as it was before the edge."""
    if mem.ports == 1:
        mem.write_masked(addr, data, mask)
        return
    beside = BESIDE[addr]
    before = mem.read(beside)
    assert mem.read_write(beside, addr, data, mask=mask) == before


def contents(mem):
    return [mem.peek(addr) for addr in range(64)]


@pytest.mark.parametrize("kind", ["repair", "spares"])
@pytest.mark.parametrize("ports", [1, 2])
@pytest.mark.parametrize("cell", sorted(CELLS))
def test_masked_write_changes_only_its_bits(kind, ports, cell):
    addr, bit = CELLS[cell]
    mem = memories(ports)[kind]
    for each in range(64):
        mem.write(each, 0x00)
    others = [a for a in range(64) if a != addr]

    write(mem, addr, 0xFF, 1 << bit)
    assert mem.read(addr) == 1 << bit
    assert [mem.read(a) for a in others] == [0] * len(others)

    mem.write(addr, 0xFF)
    write(mem, addr, 0x00, 0xFF & ~(1 << bit))
    assert mem.read(addr) == 1 << bit

    write(mem, addr, 0x00, 1 << bit)
    assert mem.read(addr) == 0x00

    # every other spare bit of the word written alone
    write(mem, addr, 0xFF, (1 << COLS[0]) | (1 << COLS[1]))
    assert mem.read(addr) == 0x44
    assert [mem.read(a) for a in others] == [0] * len(others)


@pytest.mark.parametrize("kind", ["repair", "spares"])
@pytest.mark.parametrize("ports", [1, 2])
def test_masked_write_into_unwritten_spares(kind, ports):
    mem = memories(ports)[kind]
    for addr in (9, 10, 20, 23):
        mem.write_masked(addr, 0xA5, 0x0F)
    # word 9 keeps its array bits and gets spare column bit 2, bit 6 was never written
    assert mem.peek(9) == (0x05, 0xBF)
    with pytest.raises(UndefinedRead):
        mem.read(9)
    # word 20 is in spare row 0: its crossing with spare column 0 is written, nothing else
    # above bit 3 is
    assert mem.peek(20) == (0x05, 0x0F)
    with pytest.raises(UndefinedRead):
        mem.read(20)
    mem.write_masked(20, 0x5A, 0xF0)
    assert mem.read(20) == 0x55


def test_crossing_is_a_cell_of_its_own():
    """A crossing cell is written apart from the spare row's own cell under it: a masked
    write reaches the crossing even where that cell of the spare row is stuck."""
    from model.repair import SpareStuck

    macro = MACROS[2]
    stuck = (SpareStuck(False, 0, 21, COLS[0], 1),)
    mem = spare_memory(macro, STATE, initial=0, spare_stuck=stuck)
    mem.write(21, 0x00)
    mem.write(22, 0x00)
    assert mem.read(21) == 0x00
    mem.read_write(22, 21, 0xFF, mask=1 << COLS[0])
    assert mem.read(21) == 1 << COLS[0]
    mem.read_write(22, 21, 0x00, mask=1 << COLS[0])
    assert mem.read(21) == 0x00


@pytest.mark.parametrize("ports", [1, 2])
def test_both_memories_agree_on_random_masked_writes(ports):
    """The memory with its spares as a Repair and the one behind slot-by-slot repair
    outputs return the same words for random masked writes, reads and two-port cycles."""
    entry = dict(ENTRY, ports=ports, depth=128, width=16, scramble={"row_bits": 3, "row_sel": [2, 0, 1], "row_inv": 5})
    macro = Table.from_entries([entry])[0]
    rng = random.Random(7)
    rows = (3, 30)
    cols = (0, 15)
    plain = MacroMemory(macro, initial=0x1234, repair=Repair(rows=rows, cols=cols))
    spares = spare_memory(
        macro, SpareState(((True, rows[0]), (True, rows[1])), ((True, cols[0]), (True, cols[1]))), initial=0x1234
    )
    hot = [macro.logical(r, c) for r in rows for c in range(4)] + rng.sample(range(128), 8)
    for addr in hot:
        word = rng.getrandbits(16)
        plain.write(addr, word)
        spares.write(addr, word)
    for _ in range(2000):
        addr = rng.choice(hot)
        data = rng.getrandbits(16)
        mask = rng.getrandbits(16) | rng.choice((0, 1 << cols[0], 1 << cols[1]))
        if ports == 2 and rng.random() < 0.5:
            beside = rng.choice([a for a in hot if a != addr])
            assert plain.read_write(beside, addr, data, mask=mask) == spares.read_write(beside, addr, data, mask=mask)
        else:
            plain.write_masked(addr, data, mask)
            spares.write_masked(addr, data, mask)
        check = rng.choice(hot)
        assert plain.read(check) == spares.read(check)
    assert contents(plain) == contents(spares)
