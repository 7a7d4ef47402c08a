import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from env.safety import REG  # noqa: E402
from env.resets import set_func_rst  # noqa: E402
from model.online import window_addresses  # noqa: E402
from test_online import INTERVAL, RELEASED, TIMEOUT, Online, bring_up, ctrl_of  # noqa: E402

TABLE = "safety"
MACRO = 2
WORDS = 16
ELEMENT = 1


async def pulse(bench, kind, ctrl, cycles=4):
    dut = bench.dut
    if kind == "rst_n":
        dut.rst_n.value = 0
    else:
        set_func_rst(dut, RELEASED & ~(1 << ctrl))
    await bench.clk_cycles(cycles)
    dut.rst_n.value = 1
    set_func_rst(dut, RELEASED)


async def event_in_restore(bench, online, first, second, offset):
    """A reset of kind first in element 1 of a window starts the write-back; offset clk after
    it ends, a second reset or an owner read begins. Every word of the window must hold its
    old value after the release, and the owner's read must return it."""
    dut = bench.dut
    ctrl = ctrl_of(bench, MACRO)
    what = f"{first} then {second} {offset} clk later"
    before = len(online.tracker.opened(MACRO))
    expected = online.engines[ctrl].take({MACRO}, WORDS)
    await bench.online_setup(enable=1 << ctrl, words=WORDS, interval=INTERVAL, timeout=TIMEOUT, macros=(MACRO,))
    threshold = WORDS + 2 * WORDS * ELEMENT + 3
    trace = await online.tracker.reach(MACRO, before, threshold)
    if trace is None:
        bench.scoreboard.error(f"{what}: the window did not reach element {ELEMENT}")
        await bench.write(REG["ONLINE_CTRL"], 0)
        return
    addresses = window_addresses(bench.mtable[MACRO], expected.start, expected.length)

    await Timer(700, unit="ps")
    await pulse(bench, first, ctrl)
    await bench.clk_cycles(offset)
    reader = None
    if second == "burst":
        reader = cocotb.start_soon(bench.func.read(MACRO, addresses[-1]))
    else:
        await pulse(bench, second, ctrl)

    waited = 0
    while trace.stall_fall is None and waited < 5000:
        await FallingEdge(dut.clk)
        waited += 1
    await bench.write(REG["ONLINE_CTRL"], 0)
    if trace.stall_fall is None:
        bench.scoreboard.error(f"{what}: window never released")
    memory = online.memories[MACRO]
    if reader is not None:
        _, data = await reader
        bench.scoreboard.check_equal(f"{what}: owner read data", data, memory.words[addresses[-1]])
    seen = await bench.dump_words(MACRO, addresses)
    wrong = [(a, s, memory.words[a]) for a, s in zip(addresses, seen) if s != memory.words[a]]
    bench.scoreboard.check_equal(f"{what}: words not restored", wrong, [])
    bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
    await bench.clk_cycles(40)
    online.windows = {c: 0 for c in range(8)}
    bench.forget_settings()


@cocotb.test()
async def events_during_write_back(dut):
    """rst_n or func_rst_n in an open window, then a second rst_n, a func_rst_n or an owner
    read at several points of the write-back that follows."""
    bench = await bring_up(dut, watchdog_cycles=2_000_000)
    online = Online(bench)
    await online.load(MACRO)
    for first in ("rst_n", "func_rst_n"):
        for second in ("rst_n", "func_rst_n", "burst"):
            for offset in (0, 3, 8):
                await event_in_restore(bench, online, first, second, offset)
    online.tracker.stop()
    bench.finish()
