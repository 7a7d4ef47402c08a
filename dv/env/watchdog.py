import cocotb
from cocotb.triggers import ClockCycles


class WatchdogExpired(Exception):
    pass


class Watchdog:
    """Fails the test when it runs longer than a clk cycle limit."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        await ClockCycles(self.dut.clk, self.cycles)
        raise WatchdogExpired(f"watchdog ended the test after {self.cycles} clk cycles")

    def stop(self):
        self.task.cancel()
