import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.program import MARCH_SS, program  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "small"
ALL = frozenset({0, 1, 2})
ALGO_PROG = 2


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=1_500_000)
    await bench.start()
    return bench


async def load_everywhere(bench, words):
    for ctrl in bench.table.ctrls():
        await bench.load_program(ctrl, words)
    return {ctrl: list(words) for ctrl in bench.table.ctrls()}


@cocotb.test()
async def march_ss_loaded(dut):
    """March SS written as loadable words, with read-destructive, transition and coupling faults."""
    bench = await bring_up(dut)
    programs = await load_everywhere(bench, MARCH_SS)
    rng = bench.rng
    faults = {}
    for macro in sorted(ALL):
        addresses = bench.addresses(macro)
        width = bench.table[macro]["width"]
        a, v = rng.sample(addresses, 2)
        faults[macro] = [
            Fault(FaultKind.READ_DESTRUCTIVE, a, rng.randrange(width)),
            Fault(FaultKind.TRANS_DOWN, v, rng.randrange(width)),
            Fault(FaultKind.CFIN_FALL, v, 0, a, width - 1),
        ]
    result, _ = await bench.run_and_check(
        RunSettings(algo=ALGO_PROG, bg=1, select=ALL, programs=programs), faults=faults
    )
    assert result.entries(), "the model predicts no fail for March SS on the faults placed"
    bench.finish()


@cocotb.test()
async def longest_program(dut):
    """Eight elements, six operations in one element, a pause of 0 that counts as 1."""
    bench = await bring_up(dut)
    words = program(
        "up(w0) up(r0,w1,r1,w0,r0,w1) pause(0) down(r1,w0,r0) either(w1) "
        "down(r1,r1) pause(7) up(r1,w0,r0)"
    )
    programs = await load_everywhere(bench, words)
    faults = {2: [Fault(FaultKind.STUCK, bench.addresses(2)[-1], 70, value=1)]}
    await bench.run_and_check(
        RunSettings(algo=ALGO_PROG, bg=3, col_fast=True, select=ALL, programs=programs), faults=faults
    )
    bench.finish()


@cocotb.test()
async def pause_and_retention(dut):
    """A retention cell fails after a long pause and holds over a short one. Both pauses
    are far from the retention time, so the result does not depend on the clk offset."""
    bench = await bring_up(dut)
    retention = 3000
    for pause, expect_fail in ((300, False), (6000, True)):
        words = program(f"up(w0) pause({pause}) up(r0,w1) pause({pause}) down(r1)")
        programs = await load_everywhere(bench, words)
        faults = {}
        for macro in sorted(ALL):
            address = bench.rng.choice(bench.addresses(macro))
            faults[macro] = [
                Fault(FaultKind.RETENTION, address, 3, value=1, cycles=retention),
                Fault(FaultKind.RETENTION, (address + 5) % bench.table[macro]["depth"], 1, value=0,
                      cycles=retention),
            ]
        result, _ = await bench.run_and_check(
            RunSettings(algo=ALGO_PROG, bg=0, select=ALL, programs=programs), faults=faults
        )
        assert bool(result.entries()) == expect_fail, (
            f"pause {pause}: the model predicts {len(result.entries())} fails"
        )
    bench.finish()


@cocotb.test()
async def walking_backgrounds(dut):
    """Walking 1 and walking 0 over several passes, on good and on faulty macros. The runs
    over every macro keep to the first 16 rows, so that the passes stay short."""
    bench = await bring_up(dut)
    rows = 15
    await bench.run_and_check(RunSettings(algo=0, bg=4, walk_passes=3, row_last=rows, select=ALL))
    await bench.run_and_check(RunSettings(algo=1, bg=5, walk_passes=0, select=frozenset({1})))

    faults = {
        0: [Fault(FaultKind.STUCK, bench.addresses(0, 0, rows)[9], 2, value=1)],
        1: [Fault(FaultKind.CFID_RISE, 3, 0, 40, 5, value=1), Fault(FaultKind.STUCK, 13, 7, value=0)],
        2: [Fault(FaultKind.TRANS_UP, bench.addresses(2, 0, rows)[100], 1)],
    }
    for bg, passes, select in ((4, 3, ALL), (5, 2, ALL), (5, 200, frozenset({1}))):
        result, _ = await bench.run_and_check(
            RunSettings(algo=1, bg=bg, walk_passes=passes, col_fast=True, row_last=rows, select=select),
            faults={m: f for m, f in faults.items() if m in select},
        )
        walks = {entry.walk for entry in result.entries()}
        assert len(walks) > 1, f"background {bg}: the model logs fails in walking positions {walks} only"
    bench.finish()
