import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env.functional import _bit  # noqa: E402
from env.repair import FUSE_LOAD, RepairBench  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import SpareState  # noqa: E402
from model import fuse as fuse_model  # noqa: E402
from model.online import window_addresses  # noqa: E402

TABLE = "layout"
CTRL = 0
MACRO = 3
WORDS = 64
INTERVAL = 10
STALL_LIMIT = 20_000
WATCH_LIMIT = 6000
# The load of this table's chain takes about 590 clk cycles. Started this long before the
# engine is enabled, its update lands near the middle of the first window, between the
# reads of physical row 0 in elements 1 and 2.
LOAD_LEAD = 170


@cocotb.test()
async def load_during_window(dut):
    """A fused spare row of macro 3 (physical row 0) in use, the owner's words in the first
    window, the eFuse block blanked, then FUSE_CMD LOAD, whose update lands in the first of
    back-to-back 64-word windows on the macro. That window reads and writes every word
    through the repair it opened with, so no window reports a fault and every released
    window is counted."""
    bench = SafetyBench(dut, TABLE, watchdog_cycles=4_000_000)
    await bench.start()
    repair = RepairBench(bench)
    rng = random.Random(bench.seed)

    config = bench.mtable[MACRO]
    blank = SpareState.blank(config.spare_rows, config.spare_cols)
    fused = SpareState(((True, 0),) + blank.rows[1:], blank.cols)
    await bench.fuse.clear()
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(bench.mtable, {MACRO: fused}))))
    await repair.power_on()
    await repair.wait_loaded([MACRO], STALL_LIMIT)
    await bench.wait_powerup([CTRL])

    addresses = window_addresses(config, 0, WORDS)
    words = dict(zip(addresses, rng.sample(range(1 << config.width), len(addresses))))
    for address, word in words.items():
        await bench.func.write(MACRO, address, word)
    for address, word in words.items():
        _, seen = await bench.func.read(MACRO, address)
        bench.scoreboard.check_equal(f"word {address:#x} before the windows", seen, word)
    await bench.fuse.clear()

    await bench.write(REG["FUSE_CMD"], FUSE_LOAD)
    written = bench.cycle()
    await bench.clk_cycles(LOAD_LEAD)
    bench.granter.set_delay(MACRO, None)
    dut.win_gnt.value = 1 << MACRO
    await bench.online_setup(enable=1 << CTRL, words=WORDS, interval=INTERVAL, timeout=0, macros=(MACRO,))
    while _bit(dut.func_stall.value, MACRO) != 1:
        await FallingEdge(dut.clk)
    stall_rise = bench.cycle()

    # the load ends within a window, then one more window runs on the blank repair
    releases = []
    busy = True
    request = 1
    for _ in range(WATCH_LIMIT):
        await FallingEdge(dut.clk)
        now = _bit(dut.win_req.value, MACRO)
        if request and not now:
            releases.append(bench.cycle())
            if busy:
                busy = (await bench.read(REG["FUSE_STATUS"])) & 1
            elif len(releases) >= 2:
                break
        request = now
    dut.win_gnt.value = 0
    await bench.write(REG["ONLINE_CTRL"], 0)
    await bench.clk_cycles(40)

    bench.log.info("LOAD written by %d, first window's stall rose %d, releases at %s", written, stall_rise,
                   releases)
    bench.scoreboard.check_equal("load ended", busy, 0)
    bench.scoreboard.check_equal("safety_error", int(dut.safety_error.value), 0)
    count, timeouts = await bench.online_count(CTRL)
    bench.scoreboard.check_equal("ONLINE_COUNT", (count, timeouts), (len(releases), 0))
    bench.finish()
