import json
from pathlib import Path

from model import Fault, FaultKind, MacroSetup, RunSettings, Table, run
from model.powerup import (
    BOUND_FACTOR,
    lower_bound,
    march_time,
    powerup_ctrls,
    powerup_macros,
    run_powerup,
    strict_length,
)

REPO = Path(__file__).resolve().parents[2]


def macros(*specs):
    return Table.from_entries(
        [{"ctrl": ctrl, "depth": depth, "width": 8, "weight": weight, "powerup": powerup}
         for ctrl, depth, weight, powerup in specs]
    )


def test_selection_by_due_controllers():
    table = macros((0, 64, 1, 1), (0, 64, 1, 0), (1, 64, 1, 1), (2, 64, 1, 0), (3, 128, 2, 1))
    assert powerup_macros(table, {0, 1, 2}) == [0, 2]
    assert powerup_ctrls(table, {0, 2, 3}) == [0, 3]
    result = run_powerup(table, {0, 3}, 0xFFFF)
    assert sorted(result.run.lanes) == [0, 4]
    assert result.done_bits() == 0x09 and result.pass_bits() == 0x09 and result.safety_error_bits() == 0


def test_fixed_settings_ignore_nothing_of_march_cm():
    table = macros((0, 96, 3, 1), (1, 64, 2, 1))
    result = run_powerup(table, {0, 1}, 0xFFFF)
    reference = run(table, RunSettings(algo=0, bg=0, select=frozenset({0, 1})))
    assert result.run_cycles == reference.run_cycles
    assert {i: lane.start for i, lane in result.run.lanes.items()} == {0: 0, 1: 1}


def test_strict_order_blocks_later_ranks():
    # weights 6, 8, 2 under budget 8: first-fit starts the third beside the first, the strict
    # rule holds it behind the second, which takes the whole budget
    table = macros((0, 64, 6, 1), (0, 64, 8, 1), (0, 64, 2, 1))
    first_fit = run(table, RunSettings(algo=0, budget=8, select=frozenset({0, 1, 2})))
    strict = run_powerup(table, {0}, 8)
    assert first_fit.lanes[2].start == 1
    assert strict.run.lanes[1].start == strict.run.lanes[0].weight_return
    assert strict.run.lanes[2].start == strict.run.lanes[1].weight_return
    assert strict.run_cycles > first_fit.run_cycles


def test_fault_record_is_the_first_log_entry():
    table = macros((0, 64, 1, 1), (0, 128, 1, 1))
    setups = {
        0: MacroSetup(faults=(Fault(FaultKind.STUCK_AT, addr_a=40, bit_a=2, value=1),)),
        1: MacroSetup(faults=(Fault(FaultKind.STUCK_AT, addr_a=3, bit_a=0, value=1),)),
    }
    result = run_powerup(table, {0}, 0xFFFF, setups=setups)
    first = min(result.run.logs[0], key=lambda entry: (entry.stamp, entry.macro))
    record = result.fault_records()[0]
    assert (record.cause, record.macro, record.elem, record.where) == (1, first.macro, first.elem, first.addr)
    assert record.macro == 1 and record.elem == 1
    assert record.info_word() == 1 | (1 << 1) | (1 << 4) | (1 << 12)
    assert result.safety_error_bits() == 1 and result.pass_bits() == 0


def test_lower_bound():
    table = macros((0, 64, 10, 1), (0, 640, 1, 1))
    times = [march_time(table[i], 1) for i in range(2)]
    assert times[0] == 640 + 2 - 1 + 1 + 6 + 5
    assert lower_bound(table, [0, 1], 0xFFFF) == max(times)
    assert lower_bound(table, [0, 1], 1) == times[0] + times[1]
    assert lower_bound(table, [0, 1], 10) == max(times[1], (times[0] * 10 + times[1]) / 10)


def test_mix_meets_the_bound_and_length_order_misses_it():
    path = REPO / "dv" / "tables" / "powerup32.json"
    table = Table.load(path)
    budget = json.loads(path.read_text())["budget"]
    everything = [macro.index for macro in table]
    assert len(everything) == 32 and all(macro.powerup for macro in table)
    assert len({macro.depth for macro in table}) > 20 and len({macro.ctrl for macro in table}) >= 6
    assert {macro.read_latency for macro in table} == {1, 2} and len({macro.col_mux for macro in table}) == 4
    bound = lower_bound(table, everything, budget)
    result = run_powerup(table, set(range(8)), budget)
    assert result.run_cycles <= BOUND_FACTOR * bound
    assert result.bound == bound

    by_length = sorted(everything, key=lambda i: (-march_time(table[i], 1), i))
    entries = []
    for rank, index in enumerate(by_length):
        macro = table[index]
        entries.append({"ctrl": macro.ctrl, "depth": macro.depth, "width": macro.width, "col_mux": macro.col_mux,
                        "read_latency": macro.read_latency, "weight": macro.weight, "rank": rank})
    reordered = Table.from_entries(entries)
    assert strict_length(reordered, everything, budget) > BOUND_FACTOR * bound
    assert strict_length(reordered, everything, budget, strict=False) > BOUND_FACTOR * bound


def strict_starts_by_cycle(table, lengths, budget, link_stages):
    """The strict rule run cycle by cycle: only the first pending macro may start."""
    pending = sorted(lengths, key=lambda i: (table[i].rank, i))
    returns = {}
    starts = {}
    cycle = 0
    while pending:
        free = budget - sum(min(table[i].weight, budget) for i, ret in returns.items() if ret > cycle)
        index = pending[0]
        if min(table[index].weight, budget) <= free:
            starts[index] = cycle
            finish = cycle + 1 + lengths[index] + table[index].read_latency + 6
            returns[index] = finish + 2 * link_stages + 3
            pending.pop(0)
        cycle += 1
    return starts


def test_strict_schedule_matches_cycle_by_cycle_rule():
    import random

    rng = random.Random(5)
    for _ in range(30):
        count = rng.randint(1, 12)
        ranks = rng.sample(range(count), count)
        entries = [
            {"ctrl": rng.randint(0, 7), "depth": rng.choice([64, 96, 128]), "width": 8,
             "weight": rng.randint(1, 40), "read_latency": rng.randint(1, 2), "rank": ranks[i]}
            for i in range(count)
        ]
        table = Table.from_entries(entries)
        budget = rng.randint(0, 80)
        link_stages = rng.randint(0, 3)
        result = run_powerup(table, set(range(8)), budget, link_stages)
        lengths = {i: result.run.plans[i].length for i in result.run.lanes}
        assert {i: lane.start for i, lane in result.run.lanes.items()} == strict_starts_by_cycle(
            table, lengths, budget, link_stages
        )
