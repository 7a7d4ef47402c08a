import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from test_cycles import TABLE, measure  # noqa: E402


@cocotb.test()
async def march_cm_cycle_target_16384(dut):
    """The longest macro: 16,384 words."""
    bench = Bench(dut, TABLE, watchdog_cycles=400_000)
    await bench.start()
    await measure(bench, 3)
    bench.finish()
