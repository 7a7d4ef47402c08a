import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import ValueChange  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.repair import RepairBench  # noqa: E402
from model import RunSettings, SpareState, analyze, must_repair_steps  # noqa: E402
from test_cycles import MUST_REPAIR_PATTERNS, TABLE, last_read_faults, measure_spares, measure_with_fail  # noqa: E402


@cocotb.test()
async def march_cm_cycle_target_must_repair_at_end(dut):
    """The worst end of run for the analyzer: the last reads of March C- force must-repair
    allocations of both spare rows and both spare columns, on the 64-word and the 1,024-word
    macro at RL 2. ctrl_done must still rise within 10N + 32 clk cycles of START, and the
    verdict must match the model's exhaustive search. The analyzer's verdict comes Q cycles
    after that of the run whose last read fails without an allocation, where Q is at most
    spare_rows + spare_cols and is not the number of allocations, so ctrl_done may come no
    earlier than in that run and at most Q cycles later."""
    bench = Bench(dut, TABLE, watchdog_cycles=800_000)
    await bench.start()
    repair = RepairBench(bench)
    figures = []
    for macro in (4, 5):
        config = bench.mtable[macro]
        # the same run with one fail on the last read and no allocation: the last fail leaves
        # the compare in the same clk cycle, so ctrl_done may come later only by the cycles in
        # which the analyzer keeps its head for an allocation
        baseline = await measure_with_fail(bench, repair, macro)
        for what, pattern in MUST_REPAIR_PATTERNS.items():
            faults = {macro: last_read_faults(config, pattern)}
            measured, result = await measure_spares(bench, repair, macro, faults, what, len(pattern))
            steps = must_repair_steps(result.fails[macro], config.spare_rows, config.spare_cols)
            kinds = sorted(kind for _, kind, address in steps if address is not None)
            bench.scoreboard.check_equal(f"N={config.depth} {what}: must-repair allocations", kinds,
                                         ["col", "col", "row", "row"])
            bench.scoreboard.check_equal(f"N={config.depth} {what}: allocations past the spares",
                                         [s for s in steps if s[2] is None], [])
            bench.scoreboard.check_equal(
                f"N={config.depth} {what}: clk cycles after the run with one fail within 0 to the spares",
                0 <= measured - baseline <= config.spare_rows + config.spare_cols, True,
            )
            figures.append((config.depth, what, measured, 10 * config.depth + 32, steps))
    for depth, what, measured, limit, steps in figures:
        bench.log.info("N=%d %s: %d of %d clk, must-repair %s", depth, what, measured, limit, steps)
    bench.finish()


# failing data bits of the last 16 reads of March C-: a bit failing in twelve rows takes a
# spare column, and the four rows left share two bits among the other spares
LAST_16_PATTERN = ((3,),) * 12 + ((5,), (5,), (9,), (9,))


@cocotb.test()
async def march_cm_cycle_target_last_16_reads_failing(dut):
    """The last 16 reads of March C- fail back to back on the 64-word and the 1,024-word macro
    with two spare rows and two spare columns at RL 2. The lane sends one fail entry in every
    run cycle, so ctrl_done may come later than in the run whose last read fails only by the
    cycles in which the analyzer keeps its head for an allocation, and within 10N + 32."""
    bench = Bench(dut, TABLE, watchdog_cycles=800_000)
    await bench.start()
    repair = RepairBench(bench)
    figures = []
    for macro in (4, 5):
        config = bench.mtable[macro]
        baseline = await measure_with_fail(bench, repair, macro)
        faults = {macro: last_read_faults(config, LAST_16_PATTERN)}
        assert len(faults[macro]) <= 16, f"{len(faults[macro])} faults do not fit the fault table"
        what = "the last 16 reads failing"
        measured, result = await measure_spares(bench, repair, macro, faults, what, len(LAST_16_PATTERN))
        bench.scoreboard.check_equal(f"N={config.depth} {what}: fails", len(result.fails[macro]),
                                     len(LAST_16_PATTERN))
        steps = must_repair_steps(result.fails[macro], config.spare_rows, config.spare_cols)
        bench.scoreboard.check_equal(f"N={config.depth} {what}: allocations past the spares",
                                     [s for s in steps if s[2] is None], [])
        bench.scoreboard.check_equal(
            f"N={config.depth} {what}: clk cycles after the run with one fail at most the spares",
            measured - baseline <= config.spare_rows + config.spare_cols, True,
        )
        figures.append((config.depth, measured, baseline, 10 * config.depth + 32))
    for depth, measured, baseline, limit in figures:
        bench.log.info("N=%d last 16 reads failing: %d of %d clk, %d with one fail", depth, measured, limit, baseline)
    bench.finish()


async def watch_stall(bench, macro, events):
    while True:
        await ValueChange(bench.dut.func_stall)
        value = bench.dut.func_stall.value
        events.append((bench.cycle(), (int(value) >> macro) & 1 if value.is_resolvable else None))


@cocotb.test()
async def ctrl_done_after_the_verdict_of_the_last_fail(dut):
    """March C- on the 64-word and the 1,024-word macro with two spare rows and two spare
    columns at RL 2, whose last read fails in one cell and forces no allocation (Q = 0).
    ctrl_done must not rise before clk cycle t + 6 + L, t being the clk cycle in which the
    last fail leaves the compare. The run clock runs throughout, so t lies F - stamp clk
    cycles before the lane finishes in run cycle F, the first clk cycle in which func_stall
    is low, with the stamp and F of the last read from the model."""
    bench = Bench(dut, TABLE, watchdog_cycles=400_000)
    await bench.start()
    repair = RepairBench(bench)
    figures = []
    for macro in (4, 5):
        config = bench.mtable[macro]
        ctrl = config.ctrl
        address = config.order(0, 0x3FFF, False)[-1][2]
        faults = {macro: [Fault(FaultKind.STUCK, address, config.width - 1, value=1)]}
        settings = RunSettings(algo=0, bg=0, select=frozenset({macro}))

        await bench.configure(RunSettings())
        await bench.start_run()
        await bench.wait_done(max_cycles=2000)

        stall = []
        watcher = cocotb.start_soon(watch_stall(bench, macro, stall))
        marker = len(bench.done_events)
        result, _ = await bench.run_and_check(settings, faults=faults)
        watcher.cancel()

        lane = result.lanes[macro]
        last = result.fails[macro][-1]
        reads = [a.cycle for a in result.plans[macro].accesses(lane.start) if not a.write]
        bench.scoreboard.check_equal(f"N={config.depth} last read fails", last.stamp,
                                     reads[-1] + config.read_latency + 5)
        bench.scoreboard.check_equal(f"N={config.depth} no allocation", must_repair_steps(
            result.fails[macro], config.spare_rows, config.spare_cols), [])

        events = bench.done_events[marker:]
        fall = next((c for c, v in events if v is not None and not (v >> ctrl) & 1), None)
        rise = next((c for c, v in events if fall is not None and c > fall and v is not None and (v >> ctrl) & 1),
                    None)
        assert fall is not None and rise is not None, f"ctrl_done[{ctrl}] events: {events}"
        finish = [c for c, v in stall if v == 0 and fall < c <= rise]
        assert finish, f"func_stall[{macro}] events: {stall}"
        t = finish[-1] - (lane.finish - last.stamp)
        earliest = t + 6 + bench.link_stages
        message = (f"N={config.depth} fail on the last read: ctrl_done {rise - t} clk cycles after the last fail "
                   f"left the compare, earliest t + 6 + L = {earliest - t}")
        bench.log.info(message)
        print(message)
        if rise < earliest:
            bench.scoreboard.error(f"N={config.depth}: ctrl_done[{ctrl}] rose in clk cycle {rise}, "
                                   f"before t + 6 + L = {earliest} (t = {t})")

        verdicts = {macro: analyze(result.fails[macro], config.spare_rows, config.spare_cols)}
        start = {macro: SpareState.blank(config.spare_rows, config.spare_cols)}
        await repair.check_analyzer(result, verdicts, start)
        figures.append((config.depth, rise - t, rise - fall))
    for depth, after, total in figures:
        bench.log.info("N=%d: ctrl_done t + %d, START to ctrl_done %d clk", depth, after, total)
    bench.finish()
