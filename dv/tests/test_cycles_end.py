import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.repair import RepairBench  # noqa: E402
from model import must_repair_steps  # noqa: E402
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
