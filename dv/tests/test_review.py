import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import _bit  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "logstop"
DENSE = (0, 1)
ROWS = (0, 3)


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=3_000_000)
    await bench.start()
    return bench


@cocotb.test()
async def dense_fails_fill_lane_fifos(dut):
    """Two lanes of one controller fail on every r0 read, so the final either(r0) pushes one
    entry per run cycle into each fail FIFO while the merge writes one per clk. The FIFOs
    fill, the run clock stops, and draining the log lets both lanes drain and resume."""
    bench = await bring_up(dut)
    assert bench.log_depth <= 8, f"LOG_DEPTH {bench.log_depth}: this suite needs a small log"
    faults = {}
    for macro in DENSE:
        words = bench.addresses(macro, row_first=ROWS[0], row_last=ROWS[1])
        assert len(words) <= 16, f"macro {macro}: {len(words)} words exceed the fault table"
        faults[macro] = [Fault(FaultKind.STUCK, address, 0, value=1) for address in words]
    settings = RunSettings(algo=0, bg=0, row_first=ROWS[0], row_last=ROWS[1], select=frozenset(DENSE))
    prediction = bench.predict(settings, faults)
    stamps = [entry.stamp for entry in prediction.logs[0]]
    bench.log.info("%d entries predicted, %d in run cycles shared by both lanes",
                   len(stamps), len(stamps) - len(set(stamps)))
    assert len(stamps) > 4 * bench.log_depth, "too few fails to fill the lane FIFOs"

    result, seen, stopped = await bench.run_with_drain(settings, faults, gap_cycles=(50, 800))
    bench.log.info("RUN_STATUS.STOPPED seen in %d snapshots", stopped)
    bench.scoreboard.check_equal("STOPPED seen during the run", stopped > 0, True)
    bench.finish()


class StallMonitor:
    """Per macro: the first clk cycle with the stall high, every later cycle with it low, and
    the first and last cycle with a test operation on the macro pins."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = macros
        self.first_high = {macro: None for macro in macros}
        self.low = {macro: [] for macro in macros}
        self.first_op = {macro: None for macro in macros}
        self.last_op = {macro: None for macro in macros}
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while self.running:
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle()
            for macro in self.macros:
                stall = _bit(dut.func_stall.value, macro)
                if stall == 1 and self.first_high[macro] is None:
                    self.first_high[macro] = cycle
                elif stall != 1 and self.first_high[macro] is not None:
                    self.low[macro].append(cycle)
                if _bit(dut.mem_ce.value, macro) == 1:
                    if self.first_op[macro] is None:
                        self.first_op[macro] = cycle
                    self.last_op[macro] = cycle

    def stop(self):
        self.running = False


@cocotb.test()
async def pending_macros_stalled_from_start(dut):
    """A budget that lets one macro run at a time keeps the others pending in the scheduler.
    Every selected macro must be stalled from START, pending time included, through its own
    last test operation, so an owner never writes data that the test later overwrites."""
    bench = await bring_up(dut)
    select = (0, 1, 3)
    settings = RunSettings(algo=1, bg=0, budget=1, select=frozenset(select))
    prediction = bench.predict(settings)
    starts = sorted(lane.start for lane in prediction.lanes.values())
    bench.log.info("lane starts in run cycles: %s", starts)
    assert starts[-1] > starts[0] + 100, "the budget should serialise the lanes"

    await bench.prepare(settings)
    monitor = StallMonitor(bench, select)
    await bench.start_run()
    await bench.wait_done()
    monitor.stop()
    seen = await bench.read_results()
    bench.scoreboard.compare_result(prediction, seen)

    rise = [monitor.first_high[macro] for macro in select]
    bench.scoreboard.check_equal("every selected macro stalled", None in rise, False)
    if None not in rise:
        spread = max(rise) - min(rise)
        bench.log.info("stalls rose within %d clk of each other", spread)
        bench.scoreboard.check_equal("pending macros stalled together with the first",
                                     spread <= bench.link_stages + 4, True)
    for macro in select:
        first_op, last_op = monitor.first_op[macro], monitor.last_op[macro]
        bench.scoreboard.check_equal(f"macro {macro} tested", last_op is not None, True)
        if last_op is None or monitor.first_high[macro] is None:
            continue
        bench.scoreboard.check_equal(f"macro {macro} stalled before its first test operation",
                                     monitor.first_high[macro] < first_op, True)
        early = [cycle for cycle in monitor.low[macro] if cycle <= last_op]
        bench.scoreboard.check_equal(f"macro {macro} stall low before its last test operation", early[:4], [])
    bench.finish()
