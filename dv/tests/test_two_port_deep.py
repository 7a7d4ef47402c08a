import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.program import program  # noqa: E402
from env.two_port import (  # noqa: E402
    PORT_READ_DISTURB,
    PORT_WRITE_DISTURB,
    pair_fault,
    up_order,
    wrap_indices,
)
from model import RunSettings  # noqa: E402

TABLE = "twoport_deep"
ALL = frozenset(range(4))
TWO_PORT = frozenset({0, 1, 2})
DEEP = 0
MARCH_CM_ALGO = 0
MARCH_X_ALGO = 1
ALGO_PROG = 2
ALGO_2P = 3


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=3_000_000)
    await bench.start()
    return bench


async def check(bench, settings, faults=None):
    predicted = bench.predict(settings, faults)
    if max(len(entries) for entries in predicted.logs.values()) < bench.log_depth:
        result, _ = await bench.run_and_check(settings, faults=faults)
    else:
        result, _, _ = await bench.run_with_drain(settings, faults=faults, gap_cycles=(100, 1500))
    return result


@cocotb.test()
async def top_rows_every_algorithm(dut):
    """March C-, March X and the two-port March C- over the top rows of the deep macros,
    where the highest addresses and the last wraps of the order sit, with a port fault at
    the wrap into the last column select or row."""
    bench = await bring_up(dut)
    runs = (
        (MARCH_CM_ALGO, False, 2044, 2047),
        (MARCH_X_ALGO, True, 996, 999),
        (ALGO_2P, False, 1496, 1499),
        (ALGO_2P, True, 2044, 2047),
        (ALGO_2P, False, 996, 999),
    )
    for algo, col_fast, first, last in runs:
        settings = RunSettings(algo=algo, bg=bench.rng.randrange(4), col_fast=col_fast,
                               either_down=bench.rng.random() < 0.5, row_first=first, row_last=last, select=ALL)
        faults = {}
        for macro in sorted(TWO_PORT):
            config = bench.mtable[macro]
            positions = up_order(config, settings)
            if len(positions) < 2:
                continue
            wraps = wrap_indices(positions, col_fast)
            index = wraps[-1] if wraps else len(positions) - 2
            faults[macro] = [
                pair_fault(bench.rng, PORT_READ_DISTURB, config, positions, index),
                Fault(FaultKind.STUCK, positions[-1][2], bench.rng.randrange(config.width), value=1),
            ]
        result = await check(bench, settings, faults)
        with_faults = {e.macro for e in result.entries() if e.concurrent}
        if algo == ALGO_2P:
            assert with_faults == set(faults), f"port faults found on {sorted(with_faults)} of {sorted(faults)}"
        else:
            assert not with_faults
    bench.finish()


@cocotb.test()
async def loaded_program_wraps(dut):
    """A loaded program with concurrent reads over rows across the middle of every macro,
    with port write disturbs at wraps, under a budget that the second weight fills."""
    bench = await bring_up(dut)
    words = program("either(w1) up(r1,w0:r1) pause(20) down(r0,w1:r0) either(r1)")
    programs = {0: words, 1: words}
    for ctrl, ctrl_words in programs.items():
        await bench.load_program(ctrl, ctrl_words)
    settings = RunSettings(algo=ALGO_PROG, bg=1, col_fast=False, row_first=700, row_last=702, budget=13,
                           select=ALL, programs=programs)
    faults = {}
    for macro in sorted(TWO_PORT):
        config = bench.mtable[macro]
        positions = up_order(config, settings)
        wraps = wrap_indices(positions, False)
        faults[macro] = [
            pair_fault(bench.rng, PORT_WRITE_DISTURB, config, positions, index) for index in wraps[:3:2]
        ]
    result = await check(bench, settings, faults)
    assert {e.macro for e in result.entries()} == TWO_PORT
    weights = {index: lane.effective_weight for index, lane in result.lanes.items()}
    assert weights == {0: 12, 1: 9, 2: 8, 3: 3}, weights
    bench.finish()


@cocotb.test()
async def whole_deep_macro(dut):
    """The two-port March C- over the whole 16,384-word macro, with a port read disturb at
    the wrap from the last row of column select 3 to column select 4 and a stuck cell on
    the last address of the order."""
    bench = await bring_up(dut)
    settings = RunSettings(algo=ALGO_2P, bg=3, select=frozenset({DEEP}))
    config = bench.mtable[DEEP]
    positions = up_order(config, settings)
    wrap = wrap_indices(positions, False)[3]
    faults = {
        DEEP: [
            pair_fault(bench.rng, PORT_READ_DISTURB, config, positions, wrap, backwards=False),
            Fault(FaultKind.STUCK, positions[-1][2], 15, value=0),
        ]
    }
    result = await check(bench, settings, faults)
    victim = positions[wrap + 1][:2]
    at_victim = [(e.elem, e.op) for e in result.entries() if e.concurrent and (e.row, e.col) == victim]
    assert at_victim == [(1, 1), (2, 1)], at_victim
    single = await check(bench, replace(settings, algo=MARCH_CM_ALGO), faults)
    assert not any(e.concurrent for e in single.entries())
    bench.finish()
