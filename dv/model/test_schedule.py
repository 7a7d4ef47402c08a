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
    # b0 (rank 2, weight 8, 7680 ops, RL 2)
    result = run(small_table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})))
    assert timings(result) == {0: (0, 1289, 1293), 1: (1, 329, 333), 2: (1293, 8982, 8986)}
    assert result.run_cycles == 8986
    assert result.ctrl_done_cycle[0] == 1293 and result.ctrl_done_cycle[1] == 8986


def test_heavy_macro_waits_and_later_rank_passes_it():
    table = small_macros(6, 8, 2)
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})))
    assert timings(result) == {0: (0, 328, 332), 2: (1, 329, 333), 1: (333, 661, 665)}
    assert result.run_cycles == 665


def test_link_stages_move_the_return():
    table = small_macros(6, 8, 2)
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})), link_stages=0)
    assert timings(result) == {0: (0, 328, 330), 2: (1, 329, 331), 1: (331, 659, 661)}
    result = run(table, RunSettings(algo=ALGO_MARCH_X, budget=8, select=frozenset({0, 1, 2})), link_stages=3)
    assert result.lanes[0].weight_return == 328 + 8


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
    assert (lane.start, lane.last_issue, lane.finish, lane.weight_return) == (0, 1, 8, 12)
    assert result.run_cycles == 12 and result.ctrl_pass[0]


def test_no_selected_macro():
    result = run(small_macros(1), RunSettings())
    assert result.run_cycles == 0
    assert result.ctrl_done == (True,) * 8 and result.ctrl_pass == (True,) * 8
    assert result.ctrl_done_cycle[0] is None


def test_refused_settings():
    table = small_macros(1)
    for settings in (RunSettings(algo=3), RunSettings(bg=6), RunSettings(row_first=5, row_last=4)):
        with pytest.raises(ValueError):
            run(table, settings)
