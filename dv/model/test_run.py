import time

from model import (
    ALGO_PROG,
    LOG_BITS,
    Fault,
    FaultKind,
    LogEntry,
    MacroSetup,
    RunSettings,
    Table,
    encode_program,
    parse_program,
    run,
)


def test_same_stamp_in_macro_order():
    # macro 1 (RL 2) starts at 0, macro 0 (RL 1) at 1, so both compares of address 5 share a stamp
    table = Table.from_entries(
        [
            {"ctrl": 0, "depth": 64, "width": 8, "read_latency": 1, "rank": 1},
            {"ctrl": 0, "depth": 64, "width": 8, "read_latency": 2, "rank": 0},
        ]
    )
    stuck = MacroSetup(faults=[Fault(FaultKind.STUCK_AT, 5, 3, value=0)])
    result = run(table, RunSettings(select=frozenset({0, 1})), setups={0: stuck, 1: stuck})
    assert [(e.stamp, e.macro) for e in result.logs[0]] == [(211, 0), (211, 1), (573, 0), (573, 1)]


def test_absent_controllers_read_0():
    table = Table.from_entries(
        [
            {"ctrl": 1, "depth": 64, "width": 8},
            {"ctrl": 0, "depth": 64, "width": 8},
            {"ctrl": 2, "depth": 64, "width": 8},
        ]
    )
    stuck = MacroSetup(faults=[Fault(FaultKind.STUCK_AT, 5, 3, value=0)])
    result = run(table, RunSettings(select=frozenset({0})), setups={0: stuck})
    assert result.ctrl_done_bits() == 0b111
    assert result.ctrl_pass_bits() == 0b101
    result = run(table, RunSettings())
    assert result.ctrl_done_bits() == 0b111 and result.ctrl_pass_bits() == 0b111


def test_logs_split_by_controller(small_table):
    stuck = [Fault(FaultKind.STUCK_AT, 0, 0, value=1)]
    result = run(
        small_table,
        RunSettings(select=frozenset({0, 1, 2})),
        setups={2: MacroSetup(faults=stuck)},
    )
    assert result.logs[0] == []
    assert {e.macro for e in result.logs[1]} == {2}
    assert result.ctrl_pass[:2] == (True, False)
    assert result.macro_fail_words() == [0b100, 0, 0, 0]
    assert result.macro_done_words() == [0b111, 0, 0, 0]
    assert result.ctrl_pass_bits() == 0b01


def test_log_entry_packing():
    entry = LogEntry(
        macro=0x55, stamp=0x89ABCDEF, addr=0x2345, row=0x1234, col=5, elem=6, op=3, bg=4, walk=0xA7,
        fail_bits=(0xBEEF << 128) | 0x0123456789ABCDEF,
    )
    packed = entry.pack()
    assert LOG_BITS == 244
    assert packed >> 237 == 0x55
    assert (packed >> 224) & 0x1FFF == 0
    assert (packed >> 192) & 0xFFFFFFFF == 0x89ABCDEF
    assert packed & ((1 << 144) - 1) == entry.fail_bits
    assert LogEntry.unpack(packed) == entry
    words = entry.head_words()
    assert words[0] == 1 | (0x55 << 1) | (6 << 8) | (3 << 11) | (4 << 14) | (0xA7 << 24)
    assert words[1] == 0x1234 | (5 << 14) | (0x2345 << 18)
    assert words[7] == 0xBEEF
    assert LogEntry.from_head_words(words) == entry

    concurrent = LogEntry(**{**entry.as_dict(), "concurrent": 1})
    assert concurrent.pack() == packed | (1 << 224)
    assert concurrent.head_words()[0] == words[0] | (1 << 17)
    assert LogEntry.unpack(concurrent.pack()) == concurrent
    assert LogEntry.from_head_words(concurrent.head_words()) == concurrent

    coded = LogEntry(**{**entry.as_dict(), "fail_bits": 0x5A, "syndrome": 0x1A5, "ecc_class": 2, "info": 1})
    packed = coded.pack()
    assert (packed >> 225) & 0x1FF == 0x1A5
    assert (packed >> 234) & 3 == 2
    assert (packed >> 236) & 1 == 1
    assert packed >> 237 == 0x55
    words = coded.head_words()
    assert (words[0] >> 18) & 7 == 0b110
    assert words[7] == 0x1A5 << 16
    assert LogEntry.unpack(packed) == coded
    assert LogEntry.from_head_words(words) == coded


def test_settings_from_registers():
    run_cfg = 2 | (5 << 2) | (17 << 5) | (1 << 13) | (1 << 14)
    settings = RunSettings.from_registers(run_cfg, 0x0030_0004, 0x1234, (0x3, 0, 0, 0x8000_0000))
    assert (settings.algo, settings.bg, settings.walk_passes) == (2, 5, 17)
    assert settings.col_fast and settings.either_down
    assert (settings.row_first, settings.row_last, settings.budget) == (4, 0x30, 0x1234)
    assert settings.select == {0, 1, 127}
    assert settings.run_cfg() == run_cfg and settings.run_range() == 0x0030_0004
    assert settings.run_sel() == [0x3, 0, 0, 0x8000_0000]


def test_programs_per_controller(small_table):
    programs = {0: encode_program(parse_program("up(w1) up(r0)")), 1: encode_program(parse_program("up(w0)"))}
    result = run(small_table, RunSettings(algo=ALGO_PROG, select=frozenset({1, 2}), programs=programs))
    assert len(result.logs[0]) == 64 and result.logs[1] == []
    assert result.lanes[1].length == 128 and result.lanes[2].length == 1536


def test_clk_limit(small_table, full_table):
    assert run(small_table, RunSettings(select=frozenset({0}))).clk_limit == 10 * 256 + 32
    assert run(small_table, RunSettings(select=frozenset({1}))).clk_limit is None
    assert run(small_table, RunSettings(algo=1, select=frozenset({0}))).clk_limit is None
    assert run(small_table, RunSettings(row_last=3, select=frozenset({0}))).clk_limit == 10 * 16 + 32


def test_largest_march_cm_is_fast(full_table):
    index = next(m.index for m in full_table if m.depth == 16384)
    stuck = MacroSetup(faults=[Fault(FaultKind.STUCK_AT, 100, 0, value=1)])
    began = time.perf_counter()
    result = run(full_table, RunSettings(select=frozenset({index})), setups={index: stuck})
    elapsed = time.perf_counter() - began
    assert len(result.entries()) == 3
    assert result.lanes[index].length == 163840
    assert elapsed < 10.0


def test_log_invariants_on_random_faults(small_table):
    import random

    rng = random.Random(5)
    kinds = [k for k in FaultKind if k not in (FaultKind.NONE, FaultKind.RETENTION)]
    for trial in range(12):
        setups = {}
        for index, macro in enumerate(small_table):
            faults = []
            for _ in range(rng.randint(0, 4)):
                faults.append(
                    Fault(
                        rng.choice(kinds),
                        rng.randrange(macro.depth),
                        rng.randrange(macro.width),
                        rng.randrange(macro.depth),
                        rng.randrange(macro.width),
                        rng.randint(0, 1),
                    )
                )
            setups[index] = MacroSetup(faults=faults)
        settings = RunSettings(algo=rng.randint(0, 1), bg=rng.randint(0, 3), budget=rng.randint(1, 12),
                               select=frozenset({0, 1, 2}), col_fast=rng.random() < 0.5)
        result = run(small_table, settings, setups=setups)
        for ctrl, entries in result.logs.items():
            keys = [(e.stamp, e.macro) for e in entries]
            assert keys == sorted(keys) and len(set(keys)) == len(keys)
            for entry in entries:
                macro = small_table[entry.macro]
                lane = result.lanes[entry.macro]
                assert macro.ctrl == ctrl
                assert lane.first_issue + macro.read_latency + 5 <= entry.stamp < lane.finish
                assert (entry.row, entry.col) == macro.physical(entry.addr)
                assert entry.fail_bits and entry.fail_bits >> macro.width == 0
        for index in range(3):
            assert (index in result.macro_fail) == bool(result.fails[index])
        assert result.ctrl_pass[0] == (not result.logs[0]) and result.ctrl_pass[1] == (not result.logs[1])
