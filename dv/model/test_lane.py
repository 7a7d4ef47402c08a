import random

import pytest

from model import (
    ALGO_MARCH_CM,
    ALGO_MARCH_X,
    ALGO_PROG,
    Fault,
    FaultKind,
    LanePlan,
    LogEntry,
    MacroMemory,
    MacroSetup,
    Repair,
    RunSettings,
    UndefinedRead,
    encode_program,
    parse_program,
    run,
)

A1 = 1


def run_a1(small_table, faults=(), algo=ALGO_MARCH_CM, program=None, **settings):
    words = encode_program(parse_program(program)) if program else None
    return run(
        small_table,
        RunSettings(algo=algo, select=frozenset({A1}), programs=words, **settings),
        setups={A1: MacroSetup(faults=faults)},
    )


def entry(stamp, addr, elem, op, fail_bits, bg=0, walk=0):
    return LogEntry(A1, stamp, addr, addr, 0, elem, op, bg, walk, fail_bits)


def test_march_cm_stuck_at_0(small_table):
    # r1 of element 2 issues at 2 + 192 + 2 * 5, r1 of element 4 at 2 + 448 + 2 * 58
    result = run_a1(small_table, [Fault(FaultKind.STUCK_AT, 5, 3, value=0)])
    assert result.logs[0] == [entry(210, 5, 2, 0, 0x08), entry(572, 5, 4, 0, 0x08)]
    lane = result.lanes[A1]
    assert (lane.start, lane.first_issue, lane.last_issue, lane.finish, lane.weight_return) == (0, 2, 641, 648, 653)
    assert result.run_cycles == 653
    assert result.macro_fail == {A1} and result.macro_done == {A1}
    assert result.ctrl_pass == (False, True)
    assert result.memories[A1].words == [0] * 64


def test_march_cm_stuck_at_1(small_table):
    # the r0 reads of elements 1, 3 and 5
    result = run_a1(small_table, [Fault(FaultKind.STUCK_AT, 5, 7, value=1)])
    assert result.logs[0] == [
        entry(2 + 64 + 10 + 6, 5, 1, 0, 0x80),
        entry(2 + 320 + 116 + 6, 5, 3, 0, 0x80),
        entry(2 + 576 + 5 + 6, 5, 5, 0, 0x80),
    ]
    assert result.memories[A1].words[5] == 0x80


def test_coupling_caught_in_down_element(small_table):
    # aggressor below the victim: only down(r0,w1) sets the victim after it was read,
    # and down(r1,w0) reads it before the aggressor
    fault = Fault(FaultKind.IDEMPOTENT_RISE, 9, 0, 10, 0, value=0)
    result = run_a1(small_table, [fault])
    assert result.logs[0] == [entry(2 + 448 + 2 * 53 + 6, 10, 4, 0, 0x01)]


def test_coupling_caught_in_up_element(small_table):
    fault = Fault(FaultKind.IDEMPOTENT_RISE, 10, 0, 9, 0, value=0)
    result = run_a1(small_table, [fault])
    assert result.logs[0] == [entry(2 + 192 + 18 + 6, 9, 2, 0, 0x01)]


def test_retention_with_pause(small_table):
    program = "up(w1) pause(1000) up(r1)"
    fault = Fault(FaultKind.RETENTION, 7, 2, value=0, cycles=1063)
    result = run_a1(small_table, [fault], algo=ALGO_PROG, program=program)
    # w1 at 9, r1 at 2 + 1064 + 7 = 1073
    assert result.logs[0] == [entry(1079, 7, 2, 0, 0x04)]
    assert result.lanes[A1].last_issue == 1129
    assert result.lanes[A1].finish == 1136
    assert result.run_cycles == 1141

    held = Fault(FaultKind.RETENTION, 7, 2, value=0, cycles=1064)
    assert run_a1(small_table, [held], algo=ALGO_PROG, program=program).logs[0] == []


def test_walking_passes(small_table):
    result = run_a1(small_table, [Fault(FaultKind.STUCK_AT, 5, 3, value=0)], algo=ALGO_MARCH_X, bg=4)
    expected = []
    for walk in range(8):
        base = 2 + 320 * walk
        if walk == 3:
            expected.append(entry(base + 74 + 6, 5, 1, 0, 0x08, 4, walk))
        else:
            expected.append(entry(base + 202 + 6, 5, 2, 0, 0x08, 4, walk))
    assert result.logs[0] == expected
    assert result.lanes[A1].length == 8 * 320

    three = run_a1(small_table, [Fault(FaultKind.STUCK_AT, 5, 3, value=0)], algo=ALGO_MARCH_X, bg=4, walk_passes=3)
    assert three.logs[0] == expected[:3]


def test_walking_0_final_contents(small_table):
    result = run_a1(small_table, algo=ALGO_MARCH_X, bg=5, walk_passes=2)
    assert result.memories[A1].words == [0xFD] * 64


def test_read_destructive_under_march_cm(small_table):
    result = run_a1(small_table, [Fault(FaultKind.READ_DESTRUCTIVE, 20, 1)])
    stamps = [e.stamp for e in result.logs[0]]
    assert [(e.elem, e.op) for e in result.logs[0]] == [(1, 0), (2, 0), (3, 0), (4, 0), (5, 0)]
    assert stamps == sorted(stamps)


def test_decoder_alias_under_march_cm(small_table):
    result = run_a1(small_table, [Fault(FaultKind.DECODER_ALIAS, 3, addr_v=40)])
    assert result.logs[0]
    assert all(e.addr in (3, 40) for e in result.logs[0])


def test_undefined_read_is_reported(small_table):
    with pytest.raises(UndefinedRead):
        run_a1(small_table, algo=ALGO_PROG, program="up(r0)")


def test_initial_contents_are_read(small_table):
    initial = [0] * 64
    initial[12] = 0x81
    result = run(
        small_table,
        RunSettings(algo=ALGO_PROG, select=frozenset({A1}), programs=encode_program(parse_program("down(r0)"))),
        setups={A1: MacroSetup(initial=initial)},
    )
    assert result.logs[0] == [entry(2 + 51 + 6, 12, 0, 0, 0x81)]


def test_checkerboard_column_fast_final_contents(small_table):
    a0 = small_table.by_name("a0")
    result = run(small_table, RunSettings(algo=ALGO_MARCH_X, bg=1, col_fast=True, select=frozenset({0})))
    words = result.memories[0].words
    for addr in range(a0.depth):
        row, col = a0.physical(addr)
        expected = sum((((bit * 4 + col + row) & 1) << bit) for bit in range(32))
        assert words[addr] == expected


def compare_paths(macro, program, bg, col_fast, either_down, first, last, initial, repair, walk=0):
    plan = LanePlan(macro, program, bg, walk, col_fast, either_down, first, last)
    fast = MacroMemory(macro, initial=initial, repair=repair)
    slow = MacroMemory(macro, initial=initial, repair=repair)
    fast_fails = plan._run_independent(fast, 7)
    slow_fails = plan._run_in_order(slow, 7, 0)
    assert fast_fails == slow_fails
    assert fast.words == slow.words
    assert fast.spare_row_words == slow.spare_row_words
    assert fast.spare_col_bits == slow.spare_col_bits
    return fast_fails


def test_word_by_word_path_matches_in_order_path(small_table):
    rng = random.Random(7)
    texts = ["r0", "r1", "w0", "w1"]
    found = 0
    compared = 0
    for trial in range(48):
        macro = small_table[trial % 3]
        elements = []
        for _ in range(rng.randint(1, 5)):
            if rng.random() < 0.15:
                elements.append(f"pause({rng.randint(0, 9)})")
            else:
                ops = ",".join(rng.choice(texts) for _ in range(rng.randint(1, 6)))
                elements.append(f"{rng.choice(['up', 'down', 'either'])}({ops})")
        program = parse_program(" ".join(elements))
        initial = [rng.getrandbits(macro.width) for _ in range(macro.depth)]
        rows = macro.rows
        first = rng.randint(0, rows - 1)
        last = rng.randint(first, rows + 3)
        repair = None
        if trial % 4 == 0:
            repair = Repair(rows=tuple(rng.sample(range(rows), macro.spare_rows)))
        elif trial % 4 == 1:
            repair = Repair(cols=tuple(rng.sample(range(macro.width), macro.spare_cols)))
        try:
            fails = compare_paths(
                macro, program, rng.randint(0, 5), rng.random() < 0.5, rng.random() < 0.5,
                first, last, initial, repair, walk=rng.randint(0, 3),
            )
        except UndefinedRead:
            continue
        compared += 1
        found += len(fails)
    assert compared >= 24 and found > 0


def test_accesses_follow_the_issue_order(small_table):
    macro = small_table.by_name("a0")
    plan = LanePlan(macro, parse_program("up(w1) pause(3) down(r1,w0)"), 1, 0, True, False, 2, 3)
    accesses = list(plan.accesses(start=10))
    assert len(accesses) == plan.operations == 8 + 16
    assert [a.cycle for a in accesses[:8]] == list(range(12, 20))
    assert [a.cycle for a in accesses[8:]] == list(range(23, 39))
    assert [(a.row, a.col) for a in accesses[:5]] == [(2, 0), (2, 1), (2, 2), (2, 3), (3, 0)]
    assert (accesses[8].row, accesses[8].col, accesses[8].write) == (3, 3, False)
    assert all(a.addr == macro.logical(a.row, a.col) for a in accesses)
    assert accesses[9].data == accesses[8].data ^ macro.width_mask
    assert plan.last_issue(10) == 38 and plan.finish(10) == 38 + 2 + 6


def test_either_down_reverses_first_and_last_elements(small_table):
    result = run_a1(small_table, [Fault(FaultKind.STUCK_AT, 5, 7, value=1)], either_down=True)
    assert result.logs[0] == [
        entry(2 + 64 + 10 + 6, 5, 1, 0, 0x80),
        entry(2 + 320 + 116 + 6, 5, 3, 0, 0x80),
        entry(2 + 576 + 58 + 6, 5, 5, 0, 0x80),
    ]


def test_scrambled_column_fast_fail_position(small_table):
    # a0 at column-fast order visits (row, col) at position 4 * row + col
    a0 = small_table.by_name("a0")
    addr = a0.logical(13, 2)
    result = run(
        small_table,
        RunSettings(algo=ALGO_MARCH_X, col_fast=True, select=frozenset({0})),
        setups={0: MacroSetup(faults=[Fault(FaultKind.STUCK_AT, addr, 31, value=1)])},
    )
    position = 4 * 13 + 2
    assert result.logs[0] == [LogEntry(0, 2 + 256 + 2 * position + 7, addr, 13, 2, 1, 0, 0, 0, 1 << 31)]
