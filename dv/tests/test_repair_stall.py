import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench  # noqa: E402

TABLE = "small"


async def wait_stall_low(bench, macros, limit=5000):
    for _ in range(limit):
        if all(bench.func.stall(m) == 0 for m in macros):
            return
        await FallingEdge(bench.dut.clk)
    raise TimeoutError(f"func_stall of {sorted(macros)} still high after {limit} cycles")


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=200_000)
    await bench.start()
    return bench


@cocotb.test()
async def func_rst_n_stall(dut):
    """After func_rst_n[c] alone the stalls of controller c's macros are high until the repair
    is loaded, and only those."""
    bench = await bring_up(dut)
    await FallingEdge(dut.clk)
    dut.func_rst_n.value = 0xFD
    await bench.clk_cycles(3)
    await FallingEdge(dut.clk)
    bench.scoreboard.check_equal("stall of macro 2 in func_rst_n[1]", bench.func.stall(2), 1)
    bench.scoreboard.check_equal("stall of macro 0 in func_rst_n[1]", bench.func.stall(0), 0)
    dut.func_rst_n.value = 0xFF
    await wait_stall_low(bench, {0, 1, 2})
    bench.finish()
