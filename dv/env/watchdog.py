import cocotb
from cocotb.triggers import Timer

from .clocks import CLK_PERIOD_PS


class WatchdogExpired(Exception):
    pass


class Watchdog:
    """Fails the test when it runs longer than a clk cycle limit."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        # one timer of the whole limit: the clk period is fixed, and counting edges would
        # wake Python on every clk cycle of the test
        await Timer(self.cycles * CLK_PERIOD_PS, unit="ps")
        raise WatchdogExpired(f"watchdog ended the test after {self.cycles} clk cycles")

    def stop(self):
        self.task.cancel()
