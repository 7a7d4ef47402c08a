import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import DATA_W, _bit, _field  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "small"
UNDER_TEST = 0
LEFT_ALONE = 1
FUNC_MASK = 0x0F0F


class PinMonitor:
    """Watches one macro's pins every clk cycle: a write with the functional mask while the
    stall is high, and the cycles of the first stall and of the first test operation."""

    def __init__(self, bench, macro):
        self.bench = bench
        self.dut = bench.dut
        self.macro = macro
        self.leaks = []
        self.first_stall = None
        self.first_test_op = None
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle()
            stall = _bit(dut.func_stall.value, self.macro)
            ce = _bit(dut.mem_ce.value, self.macro)
            we = _bit(dut.mem_we.value, self.macro)
            mask = _field(dut.mem_mask.value, self.macro, DATA_W)
            if stall == 1 and self.first_stall is None:
                self.first_stall = cycle
            func_ce = _bit(dut.func_ce.value, self.macro)
            if ce == 1 and func_ce == 0 and self.first_test_op is None:
                self.first_test_op = cycle
            if stall == 1 and ce == 1 and we == 1 and mask == FUNC_MASK:
                self.leaks.append(cycle)

    def stop(self):
        self.running = False


@cocotb.test()
async def functional_access_in_test_mode(dut):
    """A functional write to a macro under test is stalled, never reaches its pins and is
    performed once the lane finishes; a macro left out of the run keeps its functional path."""
    bench = Bench(dut, TABLE, watchdog_cycles=800_000)
    await bench.start()
    address = bench.addresses(UNDER_TEST)[40]
    faults = {UNDER_TEST: [Fault(FaultKind.STUCK, bench.addresses(UNDER_TEST)[7], 0, value=1)]}
    settings = RunSettings(algo=0, bg=0, select=frozenset({UNDER_TEST, 2}))
    result = bench.predict(settings, faults)
    await bench.prepare(settings, faults)

    monitor = PinMonitor(bench, UNDER_TEST)
    await bench.faults.poke(LEFT_ALONE, 9, 0)
    start = await bench.start_run()
    await bench.clk_cycles(100)

    held_write = cocotb.start_soon(bench.func.write(UNDER_TEST, address, 0xFFFF_FFFF, mask=FUNC_MASK))
    for value in (0x11, 0x22, 0x33):
        held = await bench.func.write(LEFT_ALONE, 9, value)
        bench.scoreboard.check_equal("stall of a macro left out of the run", held, 0)
        _, data = await bench.func.read(LEFT_ALONE, 9)
        bench.scoreboard.check_equal("functional read of a macro left out of the run", data, value)

    held = await held_write
    monitor.stop()
    bench.log.info(
        "functional write held %d cycles; stall first seen %s, first test operation %s, START write returned %d",
        held, monitor.first_stall, monitor.first_test_op, start,
    )
    bench.scoreboard.check_equal("functional writes seen on the pins in test mode", monitor.leaks, [])
    if monitor.first_stall is None or monitor.first_test_op is None or monitor.first_stall > monitor.first_test_op:
        bench.scoreboard.error(
            f"func_stall rose at {monitor.first_stall}, first test operation at {monitor.first_test_op}"
        )
    bench.scoreboard.check_equal("lane still running when the write was accepted", held > 0, True)

    # March C- leaves 0 everywhere; the held write then sets the masked bits
    await FallingEdge(dut.clk)
    word = await bench.faults.peek(UNDER_TEST, address)
    bench.scoreboard.check_equal("word after the held write", word, FUNC_MASK)

    await bench.wait_done()
    seen = await bench.read_results([0, 1])
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.finish()
