import random

import pytest

from model import (
    ALGO_MARCH_CM,
    ALGO_MARCH_CM_2P,
    ALGO_PROG,
    MARCH_CM,
    MARCH_CM_2P,
    MARCH_CM_2P_WORDS,
    Element,
    Fault,
    FaultKind,
    LanePlan,
    LogEntry,
    MacroMemory,
    MacroSetup,
    RunSettings,
    Table,
    decode_program,
    encode_program,
    failing_cells,
    find_repair,
    has_concurrent_reads,
    parse_program,
    run,
)
from model.lane import Fail

PORT_READ_DISTURB = 12
PORT_WRITE_DISTURB = 13


def two_port_table(**extra):
    entry = {"ctrl": 0, "depth": 64, "width": 8, "read_latency": 2, "ports": 2, "weight": 4}
    entry.update(extra)
    return Table.from_entries([entry])


def concurrent_reads(plan):
    """(write position, read position, elem, op) of every concurrent read in issue order."""
    return [
        ((a.row, a.col), (a.concurrent.row, a.concurrent.col), a.elem, a.op)
        for a in plan.accesses()
        if a.concurrent is not None
    ]


def plan_for(table, program, col_fast=False, either_down=False, first=0, last=0x3FFF, bg=0, walk=0):
    return LanePlan(table[0], parse_program(program), bg, walk, col_fast, either_down, first, last)


# program words


def test_march_cm_2p_words():
    assert encode_program(MARCH_CM_2P) == list(MARCH_CM_2P_WORDS)
    assert decode_program(MARCH_CM_2P_WORDS) == MARCH_CM_2P
    assert Element.parse("up(r0,w1:r0)").encode() == 0x0080_0C40
    assert Element.parse("up(r1,w0:r1)").encode() == 0x00C0_0940
    assert Element.parse("down(r0,w1:r0)").encode() == 0x0080_0C41
    assert Element.parse("down(r1,w0:r1)").encode() == 0x00C0_0941
    assert str(Element.decode(0x00C0_0941)) == "down(r1,w0:r1)"
    assert " ".join(str(e) for e in MARCH_CM_2P) == (
        "either(w0) up(r0,w1:r0) up(r1,w0:r1) down(r0,w1:r0) down(r1,w0:r1) either(r0)"
    )
    assert [len(e.ops) for e in MARCH_CM_2P] == [len(e.ops) for e in MARCH_CM]


def test_concurrent_read_fields():
    # operation k: enable in word bit 2k+21, polarity in bit 2k+20
    element = Element.parse("up(w0:r1,w1:r0,r0,w1,w0,w1:r1)")
    word = element.encode()
    assert (word >> 20) & 0xFFF == 0b11_00_00_00_10_11
    assert Element.decode(word) == element
    only_enable = Element.decode((1 << 21) | (0b10 << 8) | (1 << 5))
    assert str(only_enable) == "up(w0:r0)"
    # fields of reads and of operations beyond op_count are ignored
    ignored = Element.decode((0xFFF << 20) | (0b1000 << 8) | (2 << 5))
    assert str(ignored) == "up(r0,w0:r1)"
    assert not Element.decode((0xFFF << 20) | (0b0001 << 8) | (2 << 5)).ops[0].concurrent
    with pytest.raises(ValueError):
        Element.parse("up(r0:r1)")
    with pytest.raises(ValueError):
        Element.parse("up(w0:w1)")


def test_has_concurrent_reads():
    assert has_concurrent_reads(MARCH_CM_2P)
    assert not has_concurrent_reads(MARCH_CM)
    assert has_concurrent_reads(parse_program("up(w0) pause(5) down(r0,w1:r1)"))
    assert not has_concurrent_reads(decode_program([0x0000_0220, (0xFFF << 20) | 0x0000_0040]))
    # a pause whose length has the bits of a concurrent read
    assert not has_concurrent_reads(decode_program([0x0000_0220, (0xFFF << 20) | 3]))


def test_settings_accept_algo_3():
    settings = RunSettings.from_registers(run_cfg=3 | (1 << 2))
    assert settings.algo == ALGO_MARCH_CM_2P and settings.run_cfg() & 3 == 3
    assert settings.program(0) == MARCH_CM_2P
    assert settings.concurrent(0)
    assert not RunSettings(algo=ALGO_MARCH_CM).concurrent(0)
    assert not RunSettings(algo=ALGO_PROG).concurrent(0)
    loaded = RunSettings(algo=ALGO_PROG, programs={0: list(MARCH_CM_2P_WORDS), 1: encode_program(MARCH_CM)})
    assert loaded.concurrent(0) and not loaded.concurrent(1)


# positions read


def test_positions_row_fast_with_wrap():
    # 64 words at column mux 4: rows 2 to 4 give 12 positions, wraps after rows 4 of columns 0 to 2
    table = two_port_table(col_mux=4)
    plan = plan_for(table, "up(w1:r0)", first=2, last=4)
    assert concurrent_reads(plan) == [
        ((2, 0), (3, 0), 0, 0), ((3, 0), (4, 0), 0, 0), ((4, 0), (2, 1), 0, 0),
        ((2, 1), (3, 1), 0, 0), ((3, 1), (4, 1), 0, 0), ((4, 1), (2, 2), 0, 0),
        ((2, 2), (3, 2), 0, 0), ((3, 2), (4, 2), 0, 0), ((4, 2), (2, 3), 0, 0),
        ((2, 3), (3, 3), 0, 0), ((3, 3), (4, 3), 0, 0),
    ]
    down = plan_for(table, "down(r0,w1:r0)", first=2, last=4)
    assert concurrent_reads(down) == [
        ((4, 3), (3, 3), 0, 1), ((3, 3), (2, 3), 0, 1), ((2, 3), (4, 2), 0, 1),
        ((4, 2), (3, 2), 0, 1), ((3, 2), (2, 2), 0, 1), ((2, 2), (4, 1), 0, 1),
        ((4, 1), (3, 1), 0, 1), ((3, 1), (2, 1), 0, 1), ((2, 1), (4, 0), 0, 1),
        ((4, 0), (3, 0), 0, 1), ((3, 0), (2, 0), 0, 1),
    ]


def test_positions_column_fast_with_wrap():
    table = two_port_table(col_mux=4)
    plan = plan_for(table, "up(w1:r0)", col_fast=True, first=2, last=3)
    assert concurrent_reads(plan) == [
        ((2, 0), (2, 1), 0, 0), ((2, 1), (2, 2), 0, 0), ((2, 2), (2, 3), 0, 0), ((2, 3), (3, 0), 0, 0),
        ((3, 0), (3, 1), 0, 0), ((3, 1), (3, 2), 0, 0), ((3, 2), (3, 3), 0, 0),
    ]
    down = plan_for(table, "down(w1:r0)", col_fast=True, first=2, last=3)
    assert concurrent_reads(down) == [
        ((3, 3), (3, 2), 0, 0), ((3, 2), (3, 1), 0, 0), ((3, 1), (3, 0), 0, 0), ((3, 0), (2, 3), 0, 0),
        ((2, 3), (2, 2), 0, 0), ((2, 2), (2, 1), 0, 0), ((2, 1), (2, 0), 0, 0),
    ]


def test_positions_either():
    table = two_port_table(col_mux=2)
    up = plan_for(table, "either(w0:r0)", first=7, last=8)
    down = plan_for(table, "either(w0:r0)", either_down=True, first=7, last=8)
    assert concurrent_reads(up) == [((7, 0), (8, 0), 0, 0), ((8, 0), (7, 1), 0, 0), ((7, 1), (8, 1), 0, 0)]
    assert concurrent_reads(down) == [((8, 1), (7, 1), 0, 0), ((7, 1), (8, 0), 0, 0), ((8, 0), (7, 0), 0, 0)]


def test_ranges_of_one_and_two_positions():
    one = two_port_table()
    assert concurrent_reads(plan_for(one, "up(w1:r0) down(r1,w0:r1)", first=5, last=5)) == []
    two_rows = plan_for(one, "up(w1:r0) down(r1,w0:r1)", first=5, last=6)
    assert concurrent_reads(two_rows) == [((5, 0), (6, 0), 0, 0), ((6, 0), (5, 0), 1, 1)]
    # two column selects in one row, row-fast and column-fast give the same order
    two_cols = two_port_table(col_mux=2)
    for col_fast in (False, True):
        plan = plan_for(two_cols, "up(w1:r0) down(r1,w0:r1)", col_fast=col_fast, first=31, last=40)
        assert concurrent_reads(plan) == [((31, 0), (31, 1), 0, 0), ((31, 1), (31, 0), 1, 1)]
    # an empty range has none either
    assert concurrent_reads(plan_for(one, "up(w1:r0)", first=64, last=70)) == []


def test_no_concurrent_read_on_reads_pauses_or_single_port():
    table = two_port_table()
    words = [
        0x0000_0220,
        (0xFFF << 20) | (0b0100 << 8) | (2 << 5),  # up(r0,r1) with every field set
        (0xFFF << 20) | 3,  # pause with the same bits
    ]
    plan = LanePlan(table[0], decode_program(words), 0, 0, False, False, 0, 0x3FFF)
    assert concurrent_reads(plan) == []
    assert not plan.concurrent_reads
    single = Table.from_entries([{"ctrl": 0, "depth": 64, "width": 8, "weight": 4}])
    plan = LanePlan(single[0], MARCH_CM_2P, 0, 0, False, False, 0, 0x3FFF)
    assert concurrent_reads(plan) == []
    assert not plan.concurrent_reads


def test_expected_word_and_scramble():
    # checkerboard at column mux 2: bit i at (r, c) is (2i + c + r) mod 2 = (c + r) mod 2
    table = two_port_table(col_mux=2, scramble={"row_bits": 2, "row_sel": [1, 0], "row_inv": 1, "col_inv": 1})
    plan = plan_for(table, "up(w1:r1) down(w0:r0)", first=0, last=1, bg=1)
    reads = [a for a in plan.accesses() if a.concurrent is not None]
    macro = table[0]
    seen = [(a.concurrent.row, a.concurrent.col, a.concurrent.addr, a.concurrent.data) for a in reads]
    assert seen == [
        (1, 0, macro.logical(1, 0), 0x00),  # up: (0,0) reads (1,0), background ones, inverted
        (0, 1, macro.logical(0, 1), 0x00),
        (1, 1, macro.logical(1, 1), 0xFF),
        (0, 1, macro.logical(0, 1), 0xFF),  # down: (1,1) reads (0,1), background ones
        (1, 0, macro.logical(1, 0), 0xFF),
        (0, 0, macro.logical(0, 0), 0x00),
    ]
    # logical rows 3 and 1 for rows 1 and 0, column selects inverted
    assert [macro.logical(1, 0), macro.logical(0, 1)] == [7, 2]


def test_walking_pass_background():
    table = two_port_table()
    plan = plan_for(table, "up(w0:r1)", first=0, last=1, bg=4, walk=3)
    assert [(a.walk, a.concurrent.data) for a in plan.accesses() if a.concurrent] == [
        (0, 0xFE), (1, 0xFD), (2, 0xFB),
    ]


# fail entries


def entry(stamp, addr, elem, op, bits=0x08, concurrent=0, macro=0, bg=0, walk=0, col_mux=1):
    return LogEntry(macro, stamp, addr, addr // col_mux, addr % col_mux, elem, op, bg, walk, bits, concurrent)


def test_stuck_at_under_algo_3():
    # 64 words at RL 2, bit 3 of address 10 stuck at 1. Element 1 starts at run cycle 66 and
    # its write of 9 in cycle 85 reads 10, element 3 starts at 322 and its write of 11 in
    # cycle 322 + 2 * 52 + 1 reads 10.
    table = two_port_table()
    setups = {0: MacroSetup(faults=[Fault(FaultKind.STUCK_AT, addr_a=10, bit_a=3, value=1)])}
    result = run(table, RunSettings(algo=ALGO_MARCH_CM_2P, select=frozenset({0})), setups=setups)
    assert result.logs[0] == [
        entry(92, 10, 1, 1, concurrent=1),
        entry(93, 10, 1, 0),
        entry(434, 10, 3, 1, concurrent=1),
        entry(435, 10, 3, 0),
        entry(595, 10, 5, 0),
    ]
    march_cm = run(table, RunSettings(algo=ALGO_MARCH_CM, select=frozenset({0})), setups=setups)
    assert [e for e in result.logs[0] if not e.concurrent] == march_cm.logs[0]
    assert result.lanes[0].finish == march_cm.lanes[0].finish == 2 + 640 - 1 + 2 + 6
    assert result.run_cycles == march_cm.run_cycles


def test_concurrent_fail_at_wrap_rl1():
    # column mux 4 at RL 1, rows 0 to 15 row-fast: the write of (15, 1) in element 1 reads
    # (0, 2), logical address 2, which holds bit 0 stuck at 1
    table = two_port_table(col_mux=4, read_latency=1)
    setups = {0: MacroSetup(faults=[Fault(FaultKind.STUCK_AT, addr_a=2, bit_a=0, value=1)])}
    result = run(table, RunSettings(algo=ALGO_MARCH_CM_2P, select=frozenset({0})), setups=setups)
    concurrent = [e for e in result.logs[0] if e.concurrent]
    # position 31 of the up order, write in cycle 2 + 64 + 2 * 31 + 1; in the down order
    # (0, 2) follows (1, 2) at index 30
    assert concurrent == [
        LogEntry(0, 2 + 64 + 63 + 6, 2, 0, 2, 1, 1, 0, 0, 1, 1),
        LogEntry(0, 2 + 320 + 61 + 6, 2, 0, 2, 3, 1, 0, 0, 1, 1),
    ]


def test_concurrent_reads_of_unwritten_words():
    # every write reads the next word, which still holds the contents from before the run
    table = two_port_table()
    result = run(
        table,
        RunSettings(algo=ALGO_PROG, select=frozenset({0}), programs=encode_program(parse_program("up(w1:r1)"))),
        setups={0: MacroSetup(initial=0)},
    )
    assert result.logs[0] == [
        LogEntry(0, 2 + i + 2 + 5, i + 1, i + 1, 0, 0, 0, 0, 0, 0xFF, 1) for i in range(63)
    ]
    assert result.memories[0].words == [0xFF] * 64


def test_good_macro_passes_every_order_and_background():
    table = Table.from_entries([
        {"ctrl": 0, "depth": 192, "width": 16, "col_mux": 2, "read_latency": 1, "ports": 2, "weight": 2},
        {"ctrl": 0, "depth": 128, "width": 9, "col_mux": 4, "read_latency": 2, "ports": 2, "weight": 3,
         "scramble": {"col_sel": [1, 0], "col_inv": 1}},
    ])
    for bg in range(6):
        for col_fast in (False, True):
            for either_down in (False, True):
                settings = RunSettings(
                    algo=ALGO_MARCH_CM_2P, bg=bg, walk_passes=2, col_fast=col_fast, either_down=either_down,
                    select=frozenset({0, 1}),
                )
                result = run(table, settings, setups={0: MacroSetup(initial=0x1234), 1: MacroSetup(initial=5)})
                assert result.entries() == []


def test_port_read_disturb():
    # the write of 9 reads 10 in both ascending elements, bit 5 of the read word inverted
    table = two_port_table()
    setups = {0: MacroSetup(faults=[Fault(PORT_READ_DISTURB, addr_a=9, bit_a=2, addr_v=10, bit_v=5)])}
    result = run(table, RunSettings(algo=ALGO_MARCH_CM_2P, select=frozenset({0})), setups=setups)
    assert result.logs[0] == [entry(92, 10, 1, 1, 0x20, 1), entry(220, 10, 2, 1, 0x20, 1)]
    # descending: the write of 11 reads 10
    setups = {0: MacroSetup(faults=[Fault(PORT_READ_DISTURB, addr_a=11, bit_a=0, addr_v=10, bit_v=7)])}
    result = run(table, RunSettings(algo=ALGO_MARCH_CM_2P, select=frozenset({0})), setups=setups)
    assert result.logs[0] == [entry(434, 10, 3, 1, 0x80, 1), entry(562, 10, 4, 1, 0x80, 1)]
    assert run(table, RunSettings(algo=ALGO_MARCH_CM, select=frozenset({0})), setups=setups).entries() == []


def test_port_write_disturb():
    # the read of 10 beside the write of 9 inverts bit 5 of 10, which the next cycle's
    # operation read finds in both ascending elements
    table = two_port_table()
    setups = {0: MacroSetup(faults=[Fault(PORT_WRITE_DISTURB, addr_a=9, bit_a=2, addr_v=10, bit_v=5)])}
    result = run(table, RunSettings(algo=ALGO_MARCH_CM_2P, select=frozenset({0})), setups=setups)
    assert result.logs[0] == [entry(93, 10, 1, 0, 0x20), entry(221, 10, 2, 0, 0x20)]
    assert run(table, RunSettings(algo=ALGO_MARCH_CM, select=frozenset({0})), setups=setups).entries() == []


def test_repair_takes_the_position_read():
    table = two_port_table(depth=256, col_mux=4, spare_rows=1)
    setups = {0: MacroSetup(faults=[Fault(PORT_READ_DISTURB, addr_a=9, bit_a=0, addr_v=10, bit_v=1)])}
    result = run(table, RunSettings(algo=ALGO_MARCH_CM_2P, col_fast=True, select=frozenset({0})), setups=setups)
    assert len(result.entries()) == 2 and all(e.concurrent for e in result.entries())
    row, col = table[0].physical(10)
    assert failing_cells(result.entries()) == {(row, 1)}
    plan = find_repair(result.entries(), 1, 0)
    assert plan.repairable and plan.rows == (row,)


# charged weights


def weight_table():
    return Table.from_entries([
        {"ctrl": 0, "depth": 64, "width": 8, "ports": 2, "weight": 4, "weight_concurrent": 10},
        {"ctrl": 0, "depth": 64, "width": 8, "weight": 3},
        {"ctrl": 1, "depth": 64, "width": 8, "ports": 2, "weight": 200},
    ])


def test_table_fields():
    table = weight_table()
    assert [m.ports for m in table] == [2, 1, 2]
    assert [m.weight_concurrent for m in table] == [10, 3, 255]
    assert two_port_table().macros[0].weight_concurrent == 8


def test_charged_weight():
    table = weight_table()
    cm_2p = list(MARCH_CM_2P_WORDS)
    cases = [
        (RunSettings(algo=ALGO_MARCH_CM), (4, 3, 200)),
        (RunSettings(algo=1), (4, 3, 200)),
        (RunSettings(algo=ALGO_MARCH_CM_2P), (10, 3, 255)),
        (RunSettings(algo=ALGO_PROG), (4, 3, 200)),
        (RunSettings(algo=ALGO_PROG, programs=cm_2p), (10, 3, 255)),
        (RunSettings(algo=ALGO_PROG, programs={0: cm_2p, 1: list(encode_program(MARCH_CM))}), (10, 3, 200)),
        (RunSettings(algo=ALGO_PROG, programs={0: [0x0000_0220, (0xFFF << 20) | 0x40], 1: cm_2p}), (4, 3, 255)),
    ]
    for settings, weights in cases:
        result = run(table, RunSettings(**{**settings.__dict__, "select": frozenset({0, 1, 2})}))
        assert tuple(result.lanes[i].effective_weight for i in range(3)) == weights, settings


def test_charged_weight_in_the_schedule():
    # budget 12: under ALGO 3 macro 0 (10) and macro 1 (3) cannot run together, and macro 2
    # is clipped to the budget
    table = weight_table()
    result = run(table, RunSettings(algo=ALGO_MARCH_CM_2P, budget=12, select=frozenset({0, 1, 2})))
    lanes = result.lanes
    assert (lanes[0].start, lanes[0].effective_weight) == (0, 10)
    assert lanes[1].start == lanes[0].weight_return
    assert lanes[2].effective_weight == 12
    assert lanes[2].start == lanes[1].weight_return
    plain = run(table, RunSettings(algo=ALGO_MARCH_CM, budget=12, select=frozenset({0, 1, 2})))
    assert (plain.lanes[0].start, plain.lanes[1].start) == (0, 1)
    # the single-port lane runs exactly March C-
    assert lanes[1].length == plain.lanes[1].length == 640


# fast paths


def random_program(rng, concurrent):
    texts = ["r0", "r1", "w0", "w1"] + (["w0:r0", "w0:r1", "w1:r0", "w1:r1"] if concurrent else [])
    elements = []
    for _ in range(rng.randint(1, 5)):
        if rng.random() < 0.15:
            elements.append(f"pause({rng.randint(0, 9)})")
        else:
            ops = ",".join(rng.choice(texts) for _ in range(rng.randint(1, 6)))
            elements.append(f"{rng.choice(['up', 'down', 'either'])}({ops})")
    return parse_program(" ".join(elements))


def replay(plan, memory, start):
    """Fails of a lane replayed from its accesses, one memory cycle per access."""
    stamp_delay = plan.macro.read_latency + 5
    fails = []
    for access in plan.accesses(start):
        if access.concurrent is not None:
            read = access.concurrent
            got = memory.read_write(read.addr, access.addr, access.data, access.cycle)
            if got != read.data:
                fails.append(Fail(access.cycle + stamp_delay, read.addr, read.row, read.col, access.elem,
                                  access.op, access.walk, got ^ read.data, 1))
        elif access.write:
            memory.write(access.addr, access.data, access.cycle)
        else:
            got = memory.read(access.addr, access.cycle)
            if got != access.data:
                fails.append(Fail(access.cycle + stamp_delay, access.addr, access.row, access.col, access.elem,
                                  access.op, access.walk, got ^ access.data))
    return fails


def test_paths_agree_on_two_port_macros():
    table = Table.from_entries([
        {"ctrl": 0, "depth": 192, "width": 16, "col_mux": 2, "read_latency": 1, "ports": 2, "weight": 2},
        {"ctrl": 0, "depth": 128, "width": 9, "col_mux": 4, "read_latency": 2, "ports": 2, "weight": 3,
         "scramble": {"col_sel": [1, 0], "col_inv": 1}},
        {"ctrl": 0, "depth": 64, "width": 8, "read_latency": 2, "ports": 2, "weight": 3},
    ])
    rng = random.Random(11)
    concurrent_fails = 0
    for trial in range(60):
        macro = table[trial % 3]
        concurrent = trial % 2 == 0
        program = random_program(rng, concurrent)
        first = rng.randint(0, macro.rows - 1)
        last = rng.randint(first, min(first + 6, macro.rows + 2))
        bg, col_fast, either_down, walk = rng.randint(0, 5), rng.random() < 0.5, rng.random() < 0.5, rng.randint(0, 2)
        plan = LanePlan(macro, program, bg, walk, col_fast, either_down, first, last)
        initial = [rng.getrandbits(macro.width) for _ in range(macro.depth)]
        faults = []
        if trial % 3 == 0:
            a, v = rng.sample(range(macro.depth), 2)
            faults = [Fault(rng.choice((PORT_READ_DISTURB, PORT_WRITE_DISTURB)), a, 0, v, 1)]
        memories = [MacroMemory(macro, faults=faults, initial=initial) for _ in range(2)]
        fails = plan.run(memories[0], 3)
        assert fails == replay(plan, memories[1], 3)
        assert memories[0].words == memories[1].words
        concurrent_fails += sum(f.concurrent for f in fails)
        if not plan.concurrent_reads and not faults:
            fast = MacroMemory(macro, initial=initial)
            slow = MacroMemory(macro, initial=initial)
            assert plan._run_independent(fast, 3) == plan._run_in_order(slow, 3, 0)
            assert fast.words == slow.words
    assert concurrent_fails > 0


def test_powerup_charges_weight():
    from model.powerup import run_powerup

    table = Table.from_entries([
        {"ctrl": 0, "depth": 64, "width": 8, "ports": 2, "weight": 5, "weight_concurrent": 9, "powerup": 1},
        {"ctrl": 0, "depth": 64, "width": 8, "ports": 2, "weight": 4, "powerup": 1},
    ])
    result = run_powerup(table, {0}, 9)
    assert {i: lane.effective_weight for i, lane in result.run.lanes.items()} == {0: 5, 1: 4}
    assert result.run.lanes[1].start == 1
    assert not any(e.concurrent for e in result.run.entries())
