import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env.faults import Fault, FaultKind  # noqa: E402
from model import ECC_RAW, ECC_THROUGH, RunSettings, must_repair_steps  # noqa: E402
from test_cycles import MUST_REPAIR_PATTERNS, last_read_faults  # noqa: E402
from test_ecc import MODE_NAMES, bring_up, expect, macro_index  # noqa: E402

ALGO_MARCH_CM = 0
BG_SOLID = 0
ENTRIES = ("c64", "c1024")
LONG_ENTRY = "c16384"


class Figures:
    """One line per measured run, logged together at the end of a test."""

    def __init__(self, bench):
        self.bench = bench
        self.rows = []

    def add(self, depth, mode, what, measured, run_cycles):
        self.rows.append((depth, mode, what, measured, 10 * depth + 32, run_cycles))

    def log(self):
        for depth, mode, what, measured, limit, run_cycles in self.rows:
            line = (f"figure: L={self.bench.link_stages} N={depth} {MODE_NAMES[mode]} {what}: {measured} of {limit} "
                    f"clk, RUN_CYCLES {run_cycles}")
            self.bench.log.info(line)
            print(line)


async def measure(bench, repair, figures, macro, mode, faults=None, what="fault-free"):
    """clk cycles from the fall of ctrl_done after START to its rise for March C- on one RL 2
    ECC entry, against 10N + 32 and against the model's run, whose RUN_CYCLES the run is
    compared with. Every run cycle takes a clk cycle, so the figure is never below the
    model's run cycle count."""
    config = bench.mtable[macro]
    ctrl = config.ctrl
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_SOLID, select=frozenset({macro}), ecc=mode)

    # an empty run first so that ctrl_done is high and its fall marks START
    await bench.configure(RunSettings())
    await bench.start_run()
    await bench.wait_done(max_cycles=2000)

    marker = len(bench.done_events)
    result, verdicts, start, _ = await repair.run(settings, faults or {})
    events = bench.done_events[marker:]
    fall = next((c for c, v in events if v is not None and not (v >> ctrl) & 1), None)
    rise = next((c for c, v in events if fall is not None and c > fall and v is not None and (v >> ctrl) & 1), None)
    assert fall is not None and rise is not None, f"ctrl_done[{ctrl}] events: {events}"
    measured = rise - fall
    limit = 10 * config.depth + 32
    name = f"L={bench.link_stages} N={config.depth} {MODE_NAMES[mode]} {what}"
    score = bench.scoreboard
    score.check_equal(f"{name}: model's clk limit", result.clk_limit, limit)
    score.check_equal(f"{name}: {measured} clk within 10N + 32 = {limit}", measured <= limit, True)
    score.check_equal(f"{name}: {measured} clk not below the model's {result.run_cycles} run cycles",
                      measured >= result.run_cycles, True)
    bench.log.info("%s: START to ctrl_done %d clk, target %d, model run cycles %d", name, measured, limit,
                   result.run_cycles)
    figures.add(config.depth, mode, what, measured, result.run_cycles)
    await repair.check_analyzer(result, verdicts, start)
    return measured, result


def last_read(config):
    return config.order(0, 0x3FFF, False)[-1][2]


def expect_last_read_logs(bench, config, result, what):
    plan = result.plans[config.index]
    reads = [a.cycle for a in plan.accesses(result.lanes[config.index].start) if not a.write]
    fails = result.fails[config.index]
    expect(bench, f"N={config.depth} {what}: the last read logs",
           fails and fails[-1].stamp == reads[-1] + config.read_latency + 6)


@cocotb.test()
async def ecc_cycle_target(dut):
    """March C- on ECC entries of 64 and 1,024 words at RL 2, raw and through mode, within
    10N + 32 clk cycles and with the model's RUN_CYCLES."""
    bench, repair = await bring_up(dut, watchdog_cycles=800_000)
    figures = Figures(bench)
    for name in ENTRIES:
        for mode in (ECC_RAW, ECC_THROUGH):
            await measure(bench, repair, figures, macro_index(bench, name), mode)
    figures.log()
    bench.finish()


@cocotb.test()
async def ecc_cycle_target_16384(dut):
    """The same on the 16,384-word ECC entry."""
    bench, repair = await bring_up(dut, watchdog_cycles=800_000)
    figures = Figures(bench)
    for mode in (ECC_RAW, ECC_THROUGH):
        await measure(bench, repair, figures, macro_index(bench, LONG_ENTRY), mode)
    figures.log()
    bench.finish()


@cocotb.test()
async def ecc_cycle_target_worst_end(dut):
    """The worst ends of run on ECC entries of 64 and 1,024 words with two spare rows and
    two spare columns: in raw mode a fail on the last read and must-repair allocations of
    every spare on the last reads, so that the analyzer's verdict comes last; in through
    mode two faulty cells in the last word read (uncorrectable) and one (an info entry on
    the last read, pass kept)."""
    bench, repair = await bring_up(dut, watchdog_cycles=800_000)
    figures = Figures(bench)
    for name in ENTRIES:
        macro = macro_index(bench, name)
        config = bench.mtable[macro]
        last = last_read(config)
        cases = [
            (ECC_RAW, [Fault(FaultKind.STUCK, last, config.width - 1, value=1)], "fail on the last read"),
            (ECC_THROUGH, [Fault(FaultKind.STUCK, last, 1, value=1), Fault(FaultKind.STUCK, last, 2, value=1)],
             "two cells in the last word"),
            (ECC_THROUGH, [Fault(FaultKind.STUCK, last, config.width - 1, value=1)], "one cell in the last word"),
        ]
        for mode, cells, what in cases:
            _, result = await measure(bench, repair, figures, macro, mode, {macro: cells}, what)
            expect_last_read_logs(bench, config, result, what)
            if what == "one cell in the last word":
                expect(bench, f"{name}: only info entries", all(f.info for f in result.fails[macro]))
                bench.scoreboard.check_equal(f"{name}: ctrl_pass after only info entries (model)",
                                             result.ctrl_pass[config.ctrl], True)
        for what, pattern in MUST_REPAIR_PATTERNS.items():
            faults = {macro: last_read_faults(config, pattern)}
            _, result = await measure(bench, repair, figures, macro, ECC_RAW, faults, what)
            expect_last_read_logs(bench, config, result, what)
            reads = [a.cycle for a in result.plans[macro].accesses(result.lanes[macro].start) if not a.write]
            stamps = {read + config.read_latency + 6 for read in reads[-len(pattern):]}
            expect(bench, f"N={config.depth} {what}: fails only on the last {len(pattern)} reads",
                   all(f.stamp in stamps for f in result.fails[macro]))
            steps = must_repair_steps(result.fails[macro], config.spare_rows, config.spare_cols)
            bench.scoreboard.check_equal(f"N={config.depth} {what}: must-repair allocations (model)",
                                         sorted(kind for _, kind, address in steps if address is not None),
                                         ["col", "col", "row", "row"])
    figures.log()
    bench.finish()


@cocotb.test()
async def ecc_cycle_target_worst_end_16384(dut):
    """Through mode on the 16,384-word ECC entry, which has no spares, with two faulty cells
    and with one in the last word read."""
    bench, repair = await bring_up(dut, watchdog_cycles=800_000)
    figures = Figures(bench)
    macro = macro_index(bench, LONG_ENTRY)
    config = bench.mtable[macro]
    last = last_read(config)
    cases = [
        ([Fault(FaultKind.STUCK, last, 1, value=1), Fault(FaultKind.STUCK, last, 2, value=1)],
         "two cells in the last word"),
        ([Fault(FaultKind.STUCK, last, config.width - 1, value=1)], "one cell in the last word"),
    ]
    for cells, what in cases:
        _, result = await measure(bench, repair, figures, macro, ECC_THROUGH, {macro: cells}, what)
        expect_last_read_logs(bench, config, result, what)
    figures.log()
    bench.finish()
