import random

from model import Fault, FaultKind, MacroMemory, Table
from model.online import (
    Engine,
    Window,
    offline_cycles,
    offline_limit,
    operation_count,
    transparent_window,
    window_addresses,
)


def table():
    return Table.from_entries(
        [
            {"ctrl": 1, "depth": 200, "width": 16, "col_mux": 2},
            {"ctrl": 1, "depth": 64, "width": 8, "col_mux": 4,
             "scramble": {"row_bits": 2, "row_sel": [1, 0], "row_inv": 1, "col_sel": [1, 0], "col_inv": 2}},
            {"ctrl": 2, "depth": 96, "width": 9},
        ]
    )


def filled(macro, faults=(), seed=1):
    rng = random.Random(seed)
    return MacroMemory(macro, faults=faults, initial=[rng.getrandbits(macro.width) for _ in range(macro.depth)])


def test_positions_are_column_fast_through_the_scramble():
    macro = table()[1]
    assert window_addresses(macro, 0, 8) == [macro.logical(p // 4, p % 4) for p in range(8)]
    assert window_addresses(macro, 60, 16) == [macro.logical(15, c) for c in range(4)]
    assert sorted(window_addresses(macro, 0, 64)) == list(range(64))


def test_window_order_with_a_short_last_window():
    tab = table()
    engine = Engine(tab, 1)
    windows = [engine.take({0, 1, 2}, 64) for _ in range(8)]
    assert windows == [
        Window(0, 0, 64), Window(1, 0, 64), Window(0, 64, 64), Window(1, 0, 64),
        Window(0, 128, 64), Window(1, 0, 64), Window(0, 192, 8), Window(1, 0, 64),
    ]
    assert engine.take({0, 2}, 16) == Window(0, 0, 16)
    assert engine.take({0, 2}, 16) == Window(0, 16, 16)
    assert Engine(tab, 1).take({2}, 16) is None


def test_good_window_restores_every_word():
    macro = table()[0]
    memory = filled(macro)
    before = list(memory.words)
    addresses = window_addresses(macro, 192, 16)
    outcome = transparent_window(memory, addresses)
    assert not outcome.mismatch and memory.words == before
    assert len(outcome.accesses) == operation_count(8) == 80
    assert [a.addr for a in outcome.accesses[:8]] == addresses
    assert offline_limit(16) == 288


def test_stuck_at_and_transition_faults_are_found_in_their_element():
    macro = table()[0]
    addresses = window_addresses(macro, 0, 16)
    target = addresses[5]
    word = filled(macro).words[target]
    stuck_bit = next(b for b in range(16) if not (word >> b) & 1)
    outcome = transparent_window(filled(macro, (Fault(FaultKind.STUCK_AT, target, stuck_bit, value=0),)), addresses)
    assert outcome.mismatch_elem == 1
    outcome = transparent_window(filled(macro, (Fault(FaultKind.TRANSITION_UP, target, stuck_bit),)), addresses)
    assert outcome.mismatch_elem == 1
    one_bit = next(b for b in range(16) if (word >> b) & 1)
    outcome = transparent_window(filled(macro, (Fault(FaultKind.TRANSITION_UP, target, one_bit),)), addresses)
    assert outcome.mismatch_elem == 2
    outcome = transparent_window(filled(macro, (Fault(FaultKind.READ_DESTRUCTIVE, target, 0),)), addresses)
    assert outcome.mismatch_elem == 0


def test_fault_outside_the_window_is_not_seen_and_coupling_reaches_outside():
    macro = table()[0]
    addresses = window_addresses(macro, 16, 16)
    outside = window_addresses(macro, 100, 1)[0]
    memory = filled(macro, (Fault(FaultKind.STUCK_AT, outside, 0, value=1),))
    assert not transparent_window(memory, addresses).mismatch

    # the aggressor rises twice in every window, so an inversion cancels and a set sticks
    inside = addresses[3]
    memory = filled(macro, (Fault(FaultKind.INVERSION_RISE, inside, 2, outside, 4),))
    before = memory.words[outside]
    assert not transparent_window(memory, addresses).mismatch
    assert memory.words[outside] == before
    memory = filled(macro, (Fault(FaultKind.IDEMPOTENT_RISE, inside, 2, outside, 4, value=1),))
    assert not transparent_window(memory, addresses).mismatch
    assert memory.words[outside] == before | (1 << 4)


def test_retention_without_hold_time_is_found():
    macro = table()[2]
    addresses = window_addresses(macro, 0, 8)
    memory = filled(macro, (Fault(FaultKind.RETENTION, addresses[2], 1, value=0, cycles=0),))
    outcome = transparent_window(memory, addresses, now=1000)
    assert outcome.mismatch_elem in (0, 1)
    assert (memory.words[addresses[2]] >> 1) & 1 == 0


def test_offline_time_within_the_limit():
    assert offline_cycles(64, 2, 3) == 652
    assert offline_cycles(1, 2, 3) == 33
    for words in range(1, 65):
        for latency in (1, 2):
            for stages in range(4):
                assert offline_cycles(words, latency, stages) + words + stages + 2 <= offline_limit(words)
