import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "geom"
ALL = frozenset(range(7))


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=500_000, tck_period_ps=21700, tap_pause_rate=0.05)
    await bench.start()
    return bench


def late_faults(bench, row_last):
    """One stuck-at cell near the end of every macro's range, so that every lane's start
    cycle shows in the stamps."""
    faults = {}
    for macro in ALL:
        addresses = bench.addresses(macro, 0, row_last)
        faults[macro] = [Fault(FaultKind.STUCK, addresses[-1], 0, value=1)]
    return faults


@cocotb.test()
async def budgets(dut):
    """Every controller's lanes under budgets that run all, some, one at a time, and a budget
    below the heaviest weight, which then runs alone."""
    bench = await bring_up(dut)
    row_last = 7
    for budget in (0xFFFF, 12, 9, 5, 1):
        settings = RunSettings(algo=1, bg=0, row_last=row_last, budget=budget, select=ALL)
        result, _ = await bench.run_and_check(settings, faults=late_faults(bench, row_last))
        starts = {m: lane.start for m, lane in result.lanes.items()}
        bench.log.info("budget %d: lane starts %s, RUN_CYCLES %d", budget, starts, result.run_cycles)
    bench.finish()


@cocotb.test()
async def budget_captured_at_start(dut):
    """A BUDGET, RUN_CFG or RUN_SEL write during a run acts on the next run only."""
    bench = await bring_up(dut)
    first = RunSettings(algo=0, bg=1, row_last=5, budget=6, select=ALL)
    second = RunSettings(algo=1, bg=2, row_last=3, budget=3, select=frozenset({0, 3, 4}))
    prediction = bench.predict(first, late_faults(bench, 5))
    await bench.prepare(first, late_faults(bench, 5))
    await bench.start_run()
    await bench.clk_cycles(200)
    await bench.configure(second)
    await bench.wait_done()
    ctrls = sorted({bench.table[m]["ctrl"] for m in ALL})
    seen = await bench.read_results(ctrls)
    bench.scoreboard.compare_result(prediction, seen)
    bench.check_status(seen, prediction)
    bench.scoreboard.check_equal("BUDGET after the run", await bench.reg.read(Reg.BUDGET), 3)

    result, seen = await bench.run_and_check(second, faults=late_faults(bench, 3))
    bench.finish()
