import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench  # noqa: E402
from env.repair import PinMonitor, RepairBench  # noqa: E402
from env.resets import set_func_rst  # noqa: E402
from model import SpareState  # noqa: E402
from model import fuse as fuse_model  # noqa: E402

TABLE = "small"
A0, A1, B0 = range(3)
CTRL0_MACROS = (A0, A1)


def programmed_states(table):
    states = fuse_model.blank_states(table)
    states[A0] = SpareState(((True, 41),), ((True, 17),))
    states[B0] = SpareState(((True, 7), (True, 150)), ((False, 0), (True, 66)))
    return states


async def wait_stall_low(bench, macros, limit=5000):
    for _ in range(limit):
        if all(bench.func.stall(m) == 0 for m in macros):
            return
        await FallingEdge(bench.dut.clk)
    raise TimeoutError(f"func_stall of {sorted(macros)} still high after {limit} cycles")


def check_stall_until_loaded(repair, monitor, macros, start, what):
    """Each macro's func_stall was high and fell once, no earlier than the cycle in which
    its expected repair reached its outputs."""
    score = repair.bench.scoreboard
    for macro in macros:
        stall = monitor.stall_of(macro)
        falls = [cycle for cycle, value in stall[1:] if value == 0]
        changes = monitor.changes[macro]
        on_pins = changes[-1][0] if changes else start
        fell = falls[-1] if falls else None
        repair.bench.log.info("%s: macro %d stall %s, repair on its outputs at %d", what, macro, stall, on_pins)
        score.check_equal(f"{what}: func_stall of macro {macro} high before the load",
                          any(value == 1 for _, value in stall), True)
        score.check_equal(f"{what}: falls of func_stall of macro {macro}", len(falls), 1)
        score.check_equal(f"{what}: repair of macro {macro} on its outputs when its stall falls",
                          fell is not None and on_pins <= fell, True)


async def bring_up(dut, programmed=False):
    """Bench out of reset with the power-on load finished. When programmed, the eFuse block
    is given an image and a second power-on loads it."""
    bench = Bench(dut, TABLE, watchdog_cycles=200_000)
    await bench.start()
    repair = RepairBench(bench)
    await repair.wait_loaded()
    if not programmed:
        return bench, repair

    image = fuse_model.image_words(repair.mtable, programmed_states(repair.mtable))
    await bench.fuse.write_image(dict(enumerate(image)))
    monitor = PinMonitor(repair)
    monitor.start()
    start = bench.cycle()
    await repair.power_on()
    waited = await repair.wait_loaded()
    bench.log.info("power-on load of the programmed image took %s cycles after the reset", waited)
    repair.expect_load(dict(enumerate(image)))
    repair.check_pins("programmed power-on load")
    check_stall_until_loaded(repair, monitor, repair.spared, start, "programmed power-on load")
    monitor.stop()
    return bench, repair


async def func_rst_n_1(bench, repair):
    """func_rst_n[1] for a few cycles: the stall of macro 2 is high from then until its repair
    is loaded again, the stalls of controller 0's macros stay low."""
    dut = bench.dut
    monitor = PinMonitor(repair)
    monitor.start()
    start = bench.cycle()
    await FallingEdge(dut.clk)
    set_func_rst(dut, 0xFD)
    await bench.clk_cycles(3)
    await FallingEdge(dut.clk)
    bench.scoreboard.check_equal("stall of macro 2 in func_rst_n[1]", bench.func.stall(2), 1)
    bench.scoreboard.check_equal("stall of macro 0 in func_rst_n[1]", bench.func.stall(0), 0)
    release = bench.cycle()
    set_func_rst(dut, 0xFF)
    await wait_stall_low(bench, {0, 1, 2})
    repair.check_pins("after the reload of controller 1")

    check_stall_until_loaded(repair, monitor, (B0,), start, "reload of controller 1")
    falls = [cycle for cycle, value in monitor.stall_of(B0)[1:] if value == 0]
    bench.scoreboard.check_equal("func_stall of macro 2 falls after the release of func_rst_n[1]",
                                 bool(falls) and falls[-1] > release, True)
    for macro in CTRL0_MACROS:
        bench.scoreboard.check_equal(f"changes of func_stall of macro {macro} in the reload of controller 1",
                                     monitor.stall_of(macro)[1:], [])
        bench.scoreboard.check_equal(f"changes of the repair outputs of macro {macro} in the reload of controller 1",
                                     monitor.changes[macro], [])
    monitor.stop()
    return monitor


@cocotb.test()
async def func_rst_n_stall(dut):
    """After func_rst_n[c] alone the stalls of controller c's macros are high until the repair
    is loaded, and only those."""
    bench, repair = await bring_up(dut)
    await func_rst_n_1(bench, repair)
    bench.finish()


@cocotb.test()
async def func_rst_n_stall_programmed(dut):
    """The same with programmed fuses, whose loads take about ten times as long: the stalls
    stay high through the power-on load and through controller 1's reload, and fall only
    once the programmed repair is on the outputs."""
    bench, repair = await bring_up(dut, programmed=True)
    monitor = await func_rst_n_1(bench, repair)
    blank = fuse_model.blank_states(repair.mtable)[B0]
    cleared = [cycle for cycle, state in monitor.changes[B0] if state == blank]
    bench.scoreboard.check_equal("repair of macro 2 cleared by func_rst_n[1]", bool(cleared), True)
    bench.finish()
