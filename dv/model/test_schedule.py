import dataclasses

import pytest

from model import ALGO_MARCH_X, RunSettings, Table, run


def small_macros(*weights, read_latency=1):
    return Table.from_entries(
        [{"ctrl": i % 8, "depth": 64, "width": 8, "weight": w, "read_latency": read_latency} for i, w in enumerate(weights)]
    )


def timings(result):
    return {index: (lane.start, lane.finish, lane.weight_return) for index, lane in result.lanes.items()}


def test_three_macros_small_budget(small_table):
    # a0 (rank 0, weight 4, 1280 ops, RL 2), a1 (rank 1, weight 1, 320 ops, RL 1),
    # b0 (rank 2, weight 8, 7680 ops, RL 2); the ranks are set here, because the generator
    # ranks the small table for its power-up run
    table = Table([dataclasses.replace(macro, rank=index) for index, macro in enumerate(small_table)])
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})))
    assert timings(result) == {0: (0, 1289, 1294), 1: (1, 329, 334), 2: (1294, 8983, 8988)}
    assert result.run_cycles == 8988
    assert result.ctrl_done_cycle[0] == 1294 and result.ctrl_done_cycle[1] == 8988


def test_heavy_macro_waits_and_later_rank_passes_it():
    table = small_macros(6, 8, 2)
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})))
    assert timings(result) == {0: (0, 328, 333), 2: (1, 329, 334), 1: (334, 662, 667)}
    assert result.run_cycles == 667


def test_link_stages_move_the_return():
    table = small_macros(6, 8, 2)
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})), link_stages=0)
    assert timings(result) == {0: (0, 328, 331), 2: (1, 329, 332), 1: (332, 660, 663)}
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})), link_stages=3)
    assert result.lanes[0].weight_return == 328 + 9


def test_weight_above_budget_runs_alone():
    table = small_macros(200, 1)
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=50, select=frozenset({0, 1})))
    assert result.lanes[0].effective_weight == 50
    assert result.lanes[1].start == result.lanes[0].weight_return


def test_one_start_per_cycle():
    table = small_macros(1, 1, 1, 1)
    result = run(table, RunSettings(algo=ALGO_MARCH_X, select=frozenset(range(4))))
    assert [result.lanes[i].start for i in range(4)] == [0, 1, 2, 3]


def test_zero_budget_starts_everything():
    table = small_macros(9, 9, 9)
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=0, select=frozenset(range(3))))
    assert [result.lanes[i].start for i in range(3)] == [0, 1, 2]


def test_rank_order_not_index_order():
    table = Table.from_entries(
        [
            {"ctrl": 0, "depth": 64, "width": 8, "rank": 2},
            {"ctrl": 0, "depth": 64, "width": 8, "rank": 0},
            {"ctrl": 0, "depth": 64, "width": 8, "rank": 1},
        ]
    )
    result = run(table, RunSettings(algo=ALGO_MARCH_X, select=frozenset(range(3))))
    assert [result.lanes[i].start for i in range(3)] == [2, 0, 1]


def test_empty_range_lane():
    table = small_macros(1)
    result = run(table, RunSettings(row_first=100, row_last=200, select=frozenset({0})))
    lane = result.lanes[0]
    assert (lane.start, lane.last_issue, lane.finish, lane.weight_return) == (0, 1, 8, 13)
    assert result.run_cycles == 13 and result.ctrl_pass[0]


def test_no_selected_macro():
    result = run(small_macros(1), RunSettings())
    assert result.run_cycles == 0
    assert result.ctrl_done == (True,) and result.ctrl_pass == (True,)
    assert result.ctrl_done_cycle[0] is None


def test_refused_settings():
    table = small_macros(1)
    for settings in (RunSettings(bg=6), RunSettings(bg=7), RunSettings(row_first=5, row_last=4)):
        with pytest.raises(ValueError):
            run(table, settings)


def brute_force_starts(table, lengths, budget, link_stages):
    pending = sorted(lengths, key=lambda i: (table[i].rank, i))
    returns = {}
    starts = {}
    cycle = 0
    while pending:
        free = budget - sum(min(table[i].weight, budget) for i, ret in returns.items() if ret > cycle)
        for index in pending:
            if min(table[index].weight, budget) <= free:
                starts[index] = cycle
                finish = cycle + 1 + lengths[index] + table[index].read_latency + 6
                returns[index] = finish + 2 * link_stages + 3
                pending.remove(index)
                break
        cycle += 1
    return starts


def test_schedule_matches_cycle_by_cycle_rule():
    import random

    rng = random.Random(11)
    for trial in range(30):
        count = rng.randint(1, 12)
        ranks = rng.sample(range(count), count)
        entries = [
            {
                "ctrl": rng.randint(0, 7),
                "depth": rng.choice([64, 128, 192]),
                "width": 8,
                "weight": rng.randint(1, 40),
                "read_latency": rng.randint(1, 2),
                "rank": ranks[i],
            }
            for i in range(count)
        ]
        table = Table.from_entries(entries)
        select = frozenset(rng.sample(range(count), rng.randint(1, count)))
        settings = RunSettings(
            algo=rng.randint(0, 1), budget=rng.randint(0, 80), select=select, row_last=rng.randint(0, 200)
        )
        link_stages = rng.randint(0, 3)
        result = run(table, settings, link_stages=link_stages)
        lengths = {i: result.plans[i].length for i in select}
        starts = brute_force_starts(table, lengths, settings.budget, link_stages)
        assert {i: lane.start for i, lane in result.lanes.items()} == starts

        for cycle in range(result.run_cycles + 1):
            active = [lane for lane in result.lanes.values() if lane.start <= cycle < lane.weight_return]
            assert sum(lane.effective_weight for lane in active) <= settings.budget
        assert result.run_cycles == max(lane.weight_return for lane in result.lanes.values())
