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


def two_port(*faults, initial=0, repair=None, ports=2):
    return MacroMemory(MACRO, faults=faults, initial=initial, repair=repair, ports=ports)


def test_read_write_reads_before_the_write():
    mem = two_port(initial=0x11)
    assert mem.read_write(4, 9, 0x22) == 0x11
    assert mem.words[9] == 0x22 and mem.words[4] == 0x11
    assert mem.read_write(9, 4, 0x33) == 0x22
    assert mem.read(4) == 0x33


def test_read_write_of_one_address():
    mem = two_port(initial=0x11)
    with pytest.raises(UndefinedRead):
        mem.read_write(5, 5, 0x22)
    assert mem.read(5) == 0x22


def test_read_write_masked():
    mem = two_port(initial=0x0F)
    assert mem.read_write(3, 5, 0xF0, mask=0x3C) == 0x0F
    assert mem.read(5) == 0x33
    mem = two_port(initial=None)
    mem.write(3, 0x66)
    assert mem.read_write(3, 5, 0xA5, mask=0x0F) == 0x66
    with pytest.raises(UndefinedRead):
        mem.read(5)
    assert mem.read_write(3, 5, 0x5A, mask=0xF0) == 0x66
    assert mem.read(5) == 0x55


def test_read_write_keeps_the_read_effect():
    mem = two_port(Fault(FaultKind.READ_DESTRUCTIVE, 5, 3), initial=0)
    assert mem.read_write(5, 9, 0xFF) == 0x08
    assert mem.words[5] == 0x08 and mem.words[9] == 0xFF


def test_read_write_coupling_lands_after_the_read():
    mem = two_port(Fault(FaultKind.INVERSION_RISE, 5, 0, 9, 4))
    assert mem.read_write(9, 5, 0x01) == 0x00
    assert mem.read(9) == 0x10


def test_read_write_decoder_lands_after_the_read():
    mem = two_port(Fault(FaultKind.DECODER_ALIAS, 5, addr_v=9), initial=0x11)
    assert mem.read_write(9, 5, 0x22) == 0x11
    assert mem.read(9) == 0x22 and mem.words[5] == 0x11


def test_port_read_disturb():
    mem = two_port(Fault(FaultKind.PORT_READ_DISTURB, 5, 2, 9, 4))
    # writing the aggressor means its mask bit, whatever the data
    assert mem.read_write(9, 5, 0x04) == 0x10
    assert mem.read_write(9, 5, 0x00) == 0x10
    assert mem.words[9] == 0x00
    assert mem.read_write(9, 5, 0xFF, mask=0xFB) == 0x00
    assert mem.read_write(8, 5, 0x04) == 0x00
    assert mem.read_write(9, 6, 0x04) == 0x00
    assert mem.read(9) == 0x00


def test_port_write_disturb():
    mem = two_port(Fault(FaultKind.PORT_WRITE_DISTURB, 5, 2, 9, 4), initial=0x01)
    assert mem.read_write(9, 5, 0x04) == 0x01
    assert mem.words[9] == 0x11
    assert mem.read_write(9, 5, 0x04) == 0x11
    assert mem.read(9) == 0x01
    assert mem.read_write(9, 5, 0x00, mask=0x04) == 0x01
    assert mem.read(9) == 0x11


def test_port_faults_ignored_on_single_port():
    mem = two_port(
        Fault(FaultKind.PORT_READ_DISTURB, 5, 2, 9, 4), Fault(FaultKind.PORT_WRITE_DISTURB, 5, 2, 9, 5), ports=1
    )
    assert mem.read_write(9, 5, 0x04) == 0x00
    assert mem.read(9) == 0x00


def test_port_faults_ignored_on_one_address():
    mem = two_port(Fault(FaultKind.PORT_READ_DISTURB, 5, 2, 5, 4), Fault(FaultKind.PORT_WRITE_DISTURB, 5, 2, 5, 5))
    assert mem.read_write(9, 5, 0x04) == 0x00
    assert mem.read_write(5, 9, 0x04) == 0x04
    assert mem.read(5) == 0x04


def test_port_faults_in_table_order():
    mem = two_port(
        Fault(FaultKind.PORT_READ_DISTURB, 5, 2, 9, 4),
        Fault(FaultKind.PORT_READ_DISTURB, 5, 3, 9, 4),
        Fault(FaultKind.PORT_READ_DISTURB, 5, 2, 9, 6),
    )
    assert mem.read_write(9, 5, 0xFF) == 0x40
    assert mem.read_write(9, 5, 0xFF, mask=0x08) == 0x10


def test_port_write_disturb_on_stuck_victim():
    mem = two_port(Fault(FaultKind.PORT_WRITE_DISTURB, 5, 2, 9, 4), Fault(FaultKind.STUCK_AT, 9, 4, value=0))
    assert mem.read_write(9, 5, 0x04) == 0x00
    assert mem.read(9) == 0x00


def test_port_write_disturb_after_the_write():
    # a decoder fault sends the write to the victim word, whose bit is then inverted
    mem = two_port(Fault(FaultKind.DECODER_ALIAS, 5, addr_v=9), Fault(FaultKind.PORT_WRITE_DISTURB, 5, 0, 9, 0))
    assert mem.read_write(9, 5, 0x01) == 0x00
    assert mem.read(9) == 0x00


@pytest.mark.parametrize("kind", [FaultKind.PORT_READ_DISTURB, FaultKind.PORT_WRITE_DISTURB])
def test_port_faults_hidden_by_spares(kind):
    fault = Fault(kind, 5, 2, 9, 4)
    row_a, _ = MACRO.physical(5)
    row_v, _ = MACRO.physical(9)
    for repair in (Repair(cols=(4,)), Repair(cols=(2,)), Repair(rows=(row_v,)), Repair(rows=(row_a,))):
        mem = two_port(fault, repair=repair)
        for addr in (5, 9):
            mem.write(addr, 0)
        assert mem.read_write(9, 5, 0x04) == 0x00
        assert mem.read(9) == 0x00
    mem = two_port(fault, repair=Repair(cols=(3,)))
    mem.write(9, 0)
    assert mem.read_write(9, 5, 0x04) ^ mem.read(9) == 0x10


def test_masked_write_to_spare_row():
    row, _ = MACRO.physical(7)
    mem = two_port(repair=Repair(rows=(row,)))
    mem.read_write(3, 7, 0xA5, mask=0x0F)
    with pytest.raises(UndefinedRead):
        mem.read(7)
    mem.read_write(3, 7, 0x5A, mask=0xF0)
    assert mem.read(7) == 0x55
    mem.read_write(3, 7, 0x00, mask=0x01)
    assert mem.read(7) == 0x54
    mem.read_write(3, 7, 0xFF)
    assert mem.read(7) == 0xFF


def test_masked_write_to_spare_column():
    mem = two_port(repair=Repair(cols=(6,)))
    mem.write(3, 0x00)
    mem.write(5, 0x00)
    mem.read_write(3, 5, 0xFF, mask=0x0F)
    assert mem.read(5) == 0x0F
    mem.read_write(3, 5, 0xFF, mask=0x40)
    assert mem.read(5) == 0x4F and mem.words[5] == 0x0F


def test_write_masked():
    mem = memory(Fault(FaultKind.TRANSITION_UP, 3, 0), initial=0x30)
    mem.write_masked(3, 0xCF, 0x0F)
    assert mem.read(3) == 0x3E
    mem.write_masked(3, 0x00, 0xFF)
    assert mem.read(3) == 0x00
