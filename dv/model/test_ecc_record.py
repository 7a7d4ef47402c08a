import pytest

from model import Fault, FaultKind, Table
from model.ecc import CLASS_CORRECTED, CLASS_NONE, CLASS_UNCORRECTABLE, columns, encode
from model.ecc_record import (
    COUNT_MAX,
    EccEvent,
    EccMacro,
    ErrorRecord,
    FaultReport,
    RecordBank,
    replay,
)

C = CLASS_CORRECTED
U = CLASS_UNCORRECTABLE


def event(macro, cls=C, addr=0, syndrome=0x07):
    return EccEvent(macro, cls, addr, syndrome)


def bank(*ctrls):
    return RecordBank(dict(enumerate(ctrls)), max(ctrls) + 1)


# counts and the first event


def test_first_event_and_counts():
    record = ErrorRecord()
    record.step([event(3, C, 0x12, 0x0E)])
    assert (record.corrected, record.uncorrectable) == (1, 0)
    assert (record.valid, record.overflow, record.cls, record.macro, record.addr, record.syndrome) == (
        True, False, C, 3, 0x12, 0x0E)
    record.step([event(1, U, 0x20, 0x0C)])
    assert (record.corrected, record.uncorrectable) == (1, 1)
    assert record.overflow
    assert (record.cls, record.macro, record.addr, record.syndrome) == (C, 3, 0x12, 0x0E)


def test_counts_saturate_at_16_bits():
    record = ErrorRecord(corrected=COUNT_MAX - 1, uncorrectable=COUNT_MAX - 2, valid=True, cls=C)
    for _ in range(3):
        record.step([event(0, C), event(1, U)])
    assert (record.corrected, record.uncorrectable) == (0xFFFF, 0xFFFF)
    record.step([event(0, C)])
    assert record.count_word() == 0xFFFF_FFFF


def test_same_cycle_takes_uncorrectable_before_lower_macro():
    record = ErrorRecord()
    record.step([event(0, C, 5), event(3, U, 9)])
    assert (record.cls, record.macro, record.addr) == (U, 3, 9)
    assert record.overflow
    assert (record.corrected, record.uncorrectable) == (1, 1)


@pytest.mark.parametrize("cls", [C, U])
def test_same_cycle_same_class_takes_lowest_macro(cls):
    record = ErrorRecord()
    record.step([event(5, cls, 1), event(2, cls, 7), event(9, cls, 3)])
    assert (record.macro, record.addr, record.overflow) == (2, 7, True)
    assert record.corrected + record.uncorrectable == 3


def test_single_event_sets_no_overflow():
    record = ErrorRecord()
    record.step([event(4, U)])
    assert record.valid and not record.overflow


def test_first_event_is_never_replaced():
    record = ErrorRecord()
    record.step([event(7, C, 1)])
    record.step([event(0, U, 2)])
    record.step([event(0, U, 3), event(1, U, 4)])
    assert (record.cls, record.macro, record.addr) == (C, 7, 1)
    assert (record.corrected, record.uncorrectable, record.overflow) == (1, 3, True)


def test_non_event_is_refused():
    with pytest.raises(ValueError):
        ErrorRecord().step([event(0, CLASS_NONE)])


# clear and resets


def test_clear_empties_the_record():
    record = ErrorRecord()
    record.step([event(1, C), event(2, U)])
    record.step(clear=True)
    assert record == ErrorRecord()
    assert record.words() == (0, 0, 0)


def test_clear_in_the_cycle_of_events_loses_none():
    record = ErrorRecord()
    record.step([event(1, C, 1)])
    record.step([event(2, C, 2), event(0, U, 3)], clear=True)
    assert (record.corrected, record.uncorrectable) == (1, 1)
    assert (record.valid, record.cls, record.macro, record.addr, record.overflow) == (True, U, 0, 3, True)


def test_clear_acts_per_controller_and_ignores_absent_ones():
    records = bank(0, 0, 1)
    records.step([event(0), event(2, U)])
    before = [r.words() for r in records.records]
    records.step(clear=0xFC)
    assert [r.words() for r in records.records] == before
    records.step(clear=0x02)
    assert records[1].words() == (0, 0, 0)
    assert records[0].words() == before[0]


def test_events_go_to_their_controller():
    records = bank(0, 1, 1)
    records.step([event(0, C, 4), event(2, U, 5), event(1, C, 6)])
    assert records[0].words() == (1, 1 | (C << 2) | (0x07 << 16), 4)
    assert (records[1].corrected, records[1].uncorrectable) == (1, 1)
    assert (records[1].macro, records[1].cls, records[1].overflow) == (2, U, True)


def test_rst_n_clears_every_record():
    records = bank(0, 1)
    records.step([event(0), event(1, U)])
    records.reset()
    assert all(r == ErrorRecord() for r in records.records)


# register words


def test_register_words_by_hand():
    record = ErrorRecord(corrected=0x1234, uncorrectable=0x00AB, valid=True, overflow=True, cls=U, macro=0x55,
                         addr=0x2ACE, syndrome=0x1F3)
    count, event_word, addr = record.words()
    assert count == 0x00AB_1234
    assert event_word == 0x01F3_0000 | (0x55 << 4) | (2 << 2) | 2 | 1 == 0x01F3_055B
    assert addr == 0x2ACE
    assert ErrorRecord.from_words(count, event_word, addr) == record


# replay of flags and clears


def test_replay_places_clear_against_arrival():
    flags = [(100, event(0, C, 1)), (101, event(0, C, 2)), (102, event(1, U, 3))]
    # the clear acts in cycle 104: with skew 3 the event of cycle 101 arrives in it and stays
    records = replay(bank(0, 0), flags, [(104, 1)], skew=3)
    assert (records[0].corrected, records[0].uncorrectable) == (1, 1)
    assert (records[0].macro, records[0].addr, records[0].overflow) == (0, 2, True)
    records = replay(bank(0, 0), flags, [(104, 1)], skew=1)
    assert (records[0].corrected, records[0].uncorrectable, records[0].valid) == (0, 0, False)
    records = replay(bank(0, 0), flags, [(104, 1)], skew=6)
    assert (records[0].corrected, records[0].uncorrectable, records[0].addr) == (2, 1, 1)


# fault report


def test_fault_report_cause_priority():
    uncorrectable = [event(6, U, 0x40), event(5, U, 0x41), event(1, C, 0x42)]
    report = FaultReport()
    report.step(powerup=(2, 3, 0x10), online=(4, 1, 0x20), events=uncorrectable)
    assert (report.cause, report.macro, report.elem, report.where) == (1, 2, 3, 0x10)
    report = FaultReport()
    report.step(online=(4, 1, 0x20), events=uncorrectable)
    assert (report.cause, report.macro, report.elem, report.where) == (2, 4, 1, 0x20)
    report = FaultReport()
    report.step(events=uncorrectable)
    assert (report.cause, report.macro, report.elem, report.where) == (3, 5, 0, 0x41)
    assert report.info_word() == 1 | (3 << 1) | (5 << 4) == 0x57
    assert report.where_word() == 0x41


def test_corrected_reads_raise_no_fault():
    report = FaultReport()
    report.step(events=[event(0, C), event(3, C)])
    assert not report.safety_error
    assert report.info_word() == 0 and report.where_word() == 0


def test_fault_report_keeps_its_first_fault():
    report = FaultReport()
    report.step(events=[event(3, U, 7)])
    report.step(powerup=(1, 0, 2))
    assert (report.cause, report.macro, report.where) == (3, 3, 7)
    report.step(powerup=(1, 0, 2), clear=True)
    assert (report.cause, report.macro, report.where) == (1, 1, 2)
    report.step(clear=True)
    assert not report.safety_error


# the owner's reads through the code


def ecc_table():
    return Table.from_entries([
        {"ctrl": 0, "depth": 16, "width": 13},
        {"ctrl": 0, "depth": 16, "width": 72, "col_mux": 2},
    ])


def test_worked_example_through_stuck_cells():
    table = ecc_table()
    macro = EccMacro(table[0], 8)
    assert macro.write(3, 0xA5) == 0x6A5
    clean = macro.read(3)
    assert (clean.data, clean.syndrome, clean.cls) == (0xA5, 0, CLASS_NONE)
    assert macro.event(3, clean) is None

    # raw bit 3 is 0 in 0x6A5; held at 1 the read is 0x6AD
    macro = EccMacro(table[0], 8, faults=[Fault(FaultKind.STUCK_AT, addr_a=3, bit_a=3, value=1)])
    macro.write(3, 0xA5)
    read = macro.read(3)
    assert (read.data, read.syndrome, read.cls, read.corrected, read.uncorrectable) == (0xA5, 0b01110, C, 1, 0)
    assert macro.event(3, read) == EccEvent(0, C, 3, 0b01110)

    # raw bits 0 and 1 flipped: 0x6A6
    faults = [Fault(FaultKind.STUCK_AT, addr_a=3, bit_a=0, value=0),
              Fault(FaultKind.STUCK_AT, addr_a=3, bit_a=1, value=1)]
    macro = EccMacro(table[0], 8, faults=faults)
    macro.write(3, 0xA5)
    read = macro.read(3)
    assert (read.data, read.syndrome, read.cls, read.corrected, read.uncorrectable) == (0xA6, 0b01100, U, 0, 1)


def test_check_bit_error_keeps_the_data():
    table = ecc_table()
    data = 0x0123_4567_89AB_CDEF
    raw = encode(64, data)
    bit = 64 + 5
    value = ((raw >> bit) & 1) ^ 1
    macro = EccMacro(table[1], 64, faults=[Fault(FaultKind.STUCK_AT, addr_a=9, bit_a=bit, value=value)])
    macro.write(9, data)
    read = macro.read(9)
    assert (read.data, read.syndrome, read.cls) == (data, 1 << 5, C)
    assert columns(64)[bit] == 1 << 5


def test_width_must_match_the_code():
    table = Table.from_entries([{"ctrl": 0, "depth": 16, "width": 14}])
    with pytest.raises(ValueError):
        EccMacro(table[0], 8)
