import pytest

from model import Fault, FaultKind, MacroMemory, Repair, Table, UndefinedRead

MACRO = Table.from_entries(
    [{"ctrl": 0, "depth": 64, "width": 8, "col_mux": 4, "spare_rows": 2, "spare_cols": 2}]
)[0]


def memory(*faults, initial=0, repair=None):
    return MacroMemory(MACRO, faults=faults, initial=initial, repair=repair)


def test_fault_free():
    mem = memory()
    mem.write(3, 0x1A5)
    assert mem.read(3) == 0xA5
    assert mem.words[3] == 0xA5


def test_stuck_at():
    mem = memory(Fault(FaultKind.STUCK_AT, 3, 2, value=1))
    assert mem.read(3) == 0x04
    mem.write(3, 0x00)
    assert mem.read(3) == 0x04
    mem.write(3, 0xFF)
    assert mem.read(3) == 0xFF


def test_transitions():
    mem = memory(Fault(FaultKind.TRANSITION_UP, 3, 0), Fault(FaultKind.TRANSITION_DOWN, 3, 1))
    mem.write(3, 0x03)
    assert mem.read(3) == 0x02
    mem = memory(Fault(FaultKind.TRANSITION_DOWN, 3, 1), initial=0x02)
    mem.write(3, 0x00)
    assert mem.read(3) == 0x02


def test_transition_from_undefined_takes_value():
    mem = memory(Fault(FaultKind.TRANSITION_UP, 3, 0), initial=None)
    mem.write(3, 0x01)
    assert mem.read(3) == 0x01


@pytest.mark.parametrize(
    "kind,old,new,victim",
    [
        (FaultKind.INVERSION_RISE, 0, 1, 1),
        (FaultKind.INVERSION_RISE, 1, 0, 0),
        (FaultKind.INVERSION_FALL, 1, 0, 1),
        (FaultKind.INVERSION_FALL, 0, 1, 0),
        (FaultKind.IDEMPOTENT_RISE, 0, 1, 1),
        (FaultKind.IDEMPOTENT_FALL, 1, 0, 1),
        (FaultKind.IDEMPOTENT_FALL, 0, 0, 0),
    ],
)
def test_coupling(kind, old, new, victim):
    mem = memory(Fault(kind, 5, 7, 9, 4, value=1), initial=old << 7)
    mem.write(9, 0)
    mem.write(5, new << 7)
    assert mem.read(9) == victim << 4


def test_coupling_inside_word_follows_bit_order():
    # the victim bit above the aggressor is written after the coupling acts
    upper = memory(Fault(FaultKind.IDEMPOTENT_RISE, 5, 1, 5, 6, value=1))
    upper.write(5, 0x02)
    assert upper.read(5) == 0x02
    lower = memory(Fault(FaultKind.IDEMPOTENT_RISE, 5, 6, 5, 1, value=1))
    lower.write(5, 0x40)
    assert lower.read(5) == 0x42


def test_stuck_victim_holds():
    mem = memory(Fault(FaultKind.INVERSION_RISE, 5, 0, 9, 0), Fault(FaultKind.STUCK_AT, 9, 0, value=0))
    mem.write(5, 1)
    assert mem.read(9) == 0


def test_decoder_alias():
    mem = memory(Fault(FaultKind.DECODER_ALIAS, 5, addr_v=9), initial=0x11)
    mem.write(5, 0x22)
    assert mem.words[5] == 0x11 and mem.words[9] == 0x22
    mem.write(9, 0x33)
    assert mem.read(5) == 0x33


def test_decoder_multiple():
    mem = memory(Fault(FaultKind.DECODER_MULTIPLE, 5, addr_v=9), initial=0x11)
    mem.write(5, 0x22)
    assert mem.words[5] == 0x22 and mem.words[9] == 0x22
    mem.write(9, 0x33)
    assert mem.read(5) == 0x22


def test_read_destructive():
    mem = memory(Fault(FaultKind.READ_DESTRUCTIVE, 5, 3))
    mem.write(5, 0x00)
    assert mem.read(5) == 0x08
    assert mem.read(5) == 0x00
    assert mem.words[5] == 0x00


def test_retention():
    mem = memory(Fault(FaultKind.RETENTION, 5, 3, value=0, cycles=100))
    mem.write(5, 0xFF, now=10)
    assert mem.read(5, now=110) == 0xFF
    assert mem.read(5, now=111) == 0xF7
    mem.write(5, 0xFF, now=200)
    assert mem.read(5, now=250) == 0xFF


def test_retention_of_initial_contents():
    mem = MacroMemory(MACRO, faults=[Fault(FaultKind.RETENTION, 5, 0, value=0, cycles=50)], initial=1, initial_write_clk=-20)
    assert mem.read(5, now=30) == 1
    assert mem.read(5, now=31) == 0


def test_spare_row_hides_faults():
    row, _ = MACRO.physical(5)
    mem = memory(Fault(FaultKind.STUCK_AT, 5, 0, value=1), repair=Repair(rows=(row,)))
    for addr in range(64):
        mem.write(addr, 0)
    for addr in range(64):
        assert mem.read(addr) == 0
    assert mem.words[5] == 1
    assert set(mem.spare_row_words[0]) == {MACRO.logical(row, c) for c in range(4)}


def test_spare_column_hides_faults():
    mem = memory(Fault(FaultKind.STUCK_AT, 5, 6, value=1), repair=Repair(cols=(6,)))
    mem.write(5, 0x00)
    assert mem.read(5) == 0x00
    assert mem.words[5] == 0x40


def test_spare_storage_starts_undefined():
    row, _ = MACRO.physical(7)
    mem = memory(repair=Repair(rows=(row,), cols=(2,)))
    with pytest.raises(UndefinedRead):
        mem.read(7)
    with pytest.raises(UndefinedRead):
        mem.read(0 if MACRO.physical(0)[0] != row else 63)


def test_undefined_read():
    mem = memory(initial=None)
    with pytest.raises(UndefinedRead):
        mem.read(0)
    mem.write(0, 5)
    assert mem.read(0) == 5


def test_fault_limits():
    with pytest.raises(ValueError):
        memory(Fault(FaultKind.STUCK_AT, 64, 0))
    with pytest.raises(ValueError):
        memory(Fault(FaultKind.STUCK_AT, 0, 8))
    with pytest.raises(ValueError):
        memory(*[Fault(FaultKind.STUCK_AT, a, 0) for a in range(17)])
    with pytest.raises(ValueError):
        memory(repair=Repair(rows=(0, 1, 2)))


def test_replaced_victim_is_not_disturbed():
    fault = Fault(FaultKind.INVERSION_RISE, 5, 0, 9, 4)
    mem = memory(fault, repair=Repair(cols=(4,)))
    mem.write(5, 1)
    assert mem.words[9] == 0
    row, _ = MACRO.physical(9)
    mem = memory(fault, repair=Repair(rows=(row,)))
    mem.write(5, 1)
    assert mem.words[9] == 0
    mem = memory(fault)
    mem.write(5, 1)
    assert mem.words[9] == 0x10
