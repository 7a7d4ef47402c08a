import pytest

from model import Fail, SpareState, Table, analyze, uncovered_cells
from model.fuse import (
    FUSE_MARKER,
    AnalyzerResult,
    blank_states,
    chain,
    fuse_count_word,
    fuse_status_word,
    image_words,
    load,
    parity,
    program,
    record_valid,
    record_word,
    soft_repair,
    verify,
)
from model.repair import SpareStuck, spare_memory


@pytest.fixture(scope="module")
def table():
    return Table.from_entries(
        [
            {"name": "s11", "ctrl": 0, "depth": 256, "width": 32, "col_mux": 4, "spare_rows": 1, "spare_cols": 1},
            {"name": "plain", "ctrl": 0, "depth": 64, "width": 8},
            {"name": "s22", "ctrl": 1, "depth": 1024, "width": 72, "col_mux": 8, "spare_rows": 2, "spare_cols": 2},
            {"name": "s02", "ctrl": 2, "depth": 128, "width": 16, "col_mux": 2, "spare_cols": 2},
        ]
    )


def fail(row, bits):
    return Fail(stamp=0, addr=0, row=row, col=0, elem=0, op=0, walk=0, fail_bits=bits)


def test_record_layout():
    assert record_word(False, 77) == 0
    word = record_word(True, 5)
    assert word & 1 and (word >> 1) & 0x3FFF == 5
    assert bin(word).count("1") % 2 == 0
    assert record_valid(word) and record_valid(0)
    assert not record_valid(word ^ (1 << 31))
    assert not record_valid(word | (1 << 20) | (1 << 31))
    assert parity(0x7FFF_FFFF) == 1


def test_chain_order(table):
    slots = [(s.macro, s.kind, s.slot) for s in chain(table)]
    assert slots == [
        (0, "row", 0), (0, "col", 0),
        (2, "row", 0), (2, "row", 1), (2, "col", 0), (2, "col", 1),
        (3, "col", 0), (3, "col", 1),
    ]


def test_image_and_load_round_trip(table):
    states = blank_states(table)
    states[0] = SpareState(((True, 61),), ((True, 30),))
    states[2] = SpareState(((False, 0), (True, 127)), ((True, 71), (False, 0)))
    words = image_words(table, states)
    assert words[0] == FUSE_MARKER and len(words) == 9
    assert words[3] == 0 and words[4] == record_word(True, 127)
    outcome = load(table, dict(enumerate(words)))
    assert outcome.marker and outcome.parity_errors == 0
    assert outcome.states[0] == states[0] and outcome.states[2] == states[2]
    assert outcome.states[3] == SpareState((), ((False, 0), (False, 0)))


def test_load_without_marker_takes_records_as_blank(table):
    image = {1: record_word(True, 3), 2: 0x1234}
    outcome = load(table, image)
    assert not outcome.marker and not outcome.parity_err
    assert outcome.states == blank_states(table)


def test_load_counts_parity_errors(table):
    image = {0: FUSE_MARKER, 1: record_word(True, 3) ^ (1 << 31), 2: record_word(True, 9), 3: 1 << 16}
    outcome = load(table, image)
    assert outcome.marker and outcome.parity_errors == 2 and outcome.parity_err
    assert outcome.states[0] == SpareState(((False, 0),), ((True, 9),))
    assert outcome.states[2].rows[0] == (False, 0)


def test_load_reads_stuck_one_bits(table):
    image = {0: FUSE_MARKER, 1: record_word(True, 3)}
    outcome = load(table, image, read_one={1: 1 << 5})
    assert outcome.parity_errors == 1


def test_load_of_some_macros(table):
    image = {0: FUSE_MARKER, 1: record_word(True, 3), 3: record_word(True, 100)}
    outcome = load(table, image, macros={2})
    assert set(outcome.states) == {2}
    assert outcome.states[2].rows[0] == (True, 100)


def test_soft_repair_takes_done_repairable_results(table):
    outputs = blank_states(table)
    alloc = SpareState(((True, 4),), ((False, 0),))
    results = {
        0: AnalyzerResult(True, True, alloc),
        2: AnalyzerResult(True, False, SpareState(((True, 1), (False, 0)), ((False, 0), (False, 0)))),
    }
    after = soft_repair(outputs, results)
    assert after[0] == alloc and after[2] == outputs[2]


def test_program_blank_eFuse(table):
    wanted = blank_states(table)
    wanted[0] = SpareState(((True, 61),), ((False, 0),))
    wanted[3] = SpareState((), ((True, 15), (False, 0)))
    outcome = program(table, {}, wanted)
    assert outcome.programmed == 2 and outcome.conflicts == 0 and not outcome.conflict
    assert outcome.stored[0] == FUSE_MARKER
    assert outcome.stored[1] == record_word(True, 61) and outcome.stored[7] == record_word(True, 15)
    expected_pulses = bin(FUSE_MARKER).count("1") + bin(record_word(True, 61)).count("1")
    expected_pulses += bin(record_word(True, 15)).count("1")
    assert len(outcome.pulses) == expected_pulses
    assert verify(table, outcome.stored, wanted).mismatches == 0


def test_second_insertion_adds_only_blank_records(table):
    first = blank_states(table)
    first[0] = SpareState(((True, 61),), ((False, 0),))
    stored = program(table, {}, first).stored
    second = dict(first)
    second[0] = SpareState(((True, 61),), ((True, 7),))
    outcome = program(table, stored, second)
    assert outcome.programmed == 1 and outcome.conflicts == 0
    assert [a for a, _ in outcome.pulses] == [2] * bin(record_word(True, 7)).count("1")
    assert verify(table, outcome.stored, second).mismatches == 0


def test_conflict_leaves_record(table):
    first = blank_states(table)
    first[0] = SpareState(((True, 61),), ((False, 0),))
    stored = program(table, {}, first).stored
    other = dict(first)
    other[0] = SpareState(((True, 62),), ((False, 0),))
    outcome = program(table, stored, other)
    assert outcome.conflict and outcome.conflicts == 1 and outcome.programmed == 0
    assert outcome.stored == stored
    check = verify(table, outcome.stored, other)
    assert check.mismatches == 1 and check.verify_err and check.words == [1]


def test_record_in_fuses_but_not_wanted_is_a_conflict(table):
    first = blank_states(table)
    first[0] = SpareState(((True, 61),), ((False, 0),))
    stored = program(table, {}, first).stored
    outcome = program(table, stored, blank_states(table))
    assert outcome.conflicts == 1 and outcome.programmed == 0


def test_foreign_marker_ends_program(table):
    wanted = blank_states(table)
    wanted[0] = SpareState(((True, 61),), ((False, 0),))
    outcome = program(table, {0: 0x1234_5678}, wanted)
    assert outcome.conflict and outcome.programmed == 0 and outcome.pulses == []


def test_bit_that_does_not_program(table):
    wanted = blank_states(table)
    wanted[2] = SpareState(((True, 100), (False, 0)), ((False, 0), (False, 0)))
    outcome = program(table, {}, wanted, no_program={3: 1 << 3})
    assert outcome.programmed == 1
    assert outcome.stored[3] == record_word(True, 100) & ~(1 << 3)
    check = verify(table, outcome.stored, wanted)
    assert check.words == [3] and check.verify_err


def test_stuck_one_bit_makes_blank_record_a_conflict(table):
    wanted = blank_states(table)
    wanted[0] = SpareState(((True, 61),), ((False, 0),))
    outcome = program(table, {}, wanted, read_one={1: 1 << 20})
    assert outcome.conflicts == 1 and outcome.programmed == 0


def test_register_words():
    assert fuse_status_word(loaded=True, marker=True) == 0b110
    assert fuse_count_word(1, 2, 3, 4) == 0x0403_0201


def test_analyze_without_spares():
    assert analyze([], 0, 0).repairable
    assert not analyze([fail(3, 1)], 0, 0).repairable


def test_analyze_uses_free_spares_only():
    start = SpareState(((True, 9), (False, 0)), ((False, 0), (False, 0)))
    plan = analyze([fail(9, 0b11)], 2, 2, start)
    assert plan.repairable and plan.cols == (0, 1) and plan.rows == ()
    assert not analyze([fail(9, 0b111)], 2, 2, start).repairable


def test_uncovered_cells():
    start = SpareState(((True, 9),), ((False, 0),))
    fails = [fail(9, 1 << 4), fail(20, 1 << 4)]
    good = SpareState(((True, 9),), ((True, 4),))
    assert uncovered_cells(fails, start, good) == []
    bad = SpareState(((True, 20),), ((False, 0),))
    assert uncovered_cells(fails, start, bad) == [(9, 4), (20, 4)]


def test_with_new_fills_free_slots():
    start = SpareState(((False, 0), (True, 3)), ((False, 0),))
    assert start.with_new(rows=(8,)) == SpareState(((True, 8), (True, 3)), ((False, 0),))
    with pytest.raises(ValueError):
        start.with_new(rows=(8, 9))


def test_spare_memory_crossing_cells(table):
    macro = table[2]
    row = 5
    state = SpareState(((True, row), (False, 0)), ((True, 3), (False, 0)))
    addr = macro.logical(row, 2)
    stuck = (SpareStuck(False, 0, addr, 3, 1), SpareStuck(False, 0, addr, 6, 1), SpareStuck(True, 0, addr, 3, 1))
    memory = spare_memory(macro, state, spare_stuck=stuck)
    memory.write(addr, 0)
    # bit 3 of the spare row lies where it crosses the spare column, so only bit 6 shows
    assert memory.read(addr) == 1 << 6
    other = macro.logical(row, 1)
    memory.write(other, 0)
    assert memory.read(other) == 0


def test_spare_row_covers_a_fail_in_a_spare_column(table):
    macro = table[2]
    addr = macro.logical(9, 0)
    stuck = (SpareStuck(True, 1, addr, 40, 1),)
    memory = spare_memory(macro, SpareState(((False, 0), (False, 0)), ((False, 0), (True, 40))), spare_stuck=stuck)
    memory.write(addr, 0)
    assert memory.read(addr) == 1 << 40
    memory = spare_memory(macro, SpareState(((True, 9), (False, 0)), ((False, 0), (True, 40))), spare_stuck=stuck)
    memory.write(addr, 0)
    assert memory.read(addr) == 0


def test_spare_memory_stuck_column_cell(table):
    macro = table[2]
    state = SpareState(((False, 0), (False, 0)), ((False, 0), (True, 40)))
    memory = spare_memory(macro, state, spare_stuck=(SpareStuck(True, 1, 17, 40, 1),))
    memory.write(17, 0)
    memory.write(18, 0)
    assert memory.read(17) == 1 << 40 and memory.read(18) == 0


def test_spare_memory_reads_spare_column_0_where_both_name_one_bit(table):
    macro = table[2]
    state = SpareState(((False, 0), (False, 0)), ((True, 40), (True, 40)))
    memory = spare_memory(macro, state, spare_stuck=(SpareStuck(True, 1, 17, 40, 1),))
    memory.write(17, 0)
    assert memory.read(17) == 0
    memory = spare_memory(macro, state, spare_stuck=(SpareStuck(True, 0, 17, 40, 1),))
    memory.write(17, 0)
    assert memory.read(17) == 1 << 40
