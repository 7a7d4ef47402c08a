import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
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
