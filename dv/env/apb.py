import logging
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, FallingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbHost

from .clocks import CLK_PERIOD_PS

ALL_BYTES = 0xF
DATA_MASK = 0xFFFF_FFFF


@dataclass(frozen=True)
class ApbResponse:
    data: object
    error: bool
    cycle: int


class Apb:
    """Register accesses over the APB4 port. cocotbext-apb drives the requests; PSLVERR is
    left out of its bus, because the driver raises on an error response it was not told to
    expect, and the response is sampled here instead."""

    def __init__(self, dut, seed=0, timeout_cycles=1_000_000):
        self.dut = dut
        bus = Apb4Bus(dut, optional_signals=["penable", "pstrb", "pprot"])
        self.host = ApbHost(bus, dut.clk, timeout_max=timeout_cycles, seednum=seed)
        self.host.log.setLevel(logging.WARNING)
        self.responses = deque()
        self.pending = 0
        self.unsampled = 0
        self.last = None
        self.history = []
        self.wake = Event()
        self.task = cocotb.start_soon(self._monitor())

    async def _monitor(self):
        # samples only while a transfer is out, so an idle port costs no simulation time
        dut = self.dut
        while True:
            if not self.unsampled:
                self.wake.clear()
                await self.wake.wait()
            await FallingEdge(dut.clk)
            if not (_one(dut.PSEL) and _one(dut.PENABLE) and _one(dut.PREADY)):
                continue
            self.unsampled -= 1
            value = dut.PRDATA.value
            data = int(value) if value.is_resolvable else None
            error = dut.PSLVERR.value
            self.responses.append(ApbResponse(data, not error.is_resolvable or int(error) != 0, _cycle()))

    async def _collect(self, count):
        # the monitor samples at the same falling edge as the driver, so give it that time step
        while len(self.responses) < count:
            await Timer(1, unit="ps")
        return [self.responses.popleft() for _ in range(count)]

    def queue(self, write, address, data=0, strb=ALL_BYTES, prot=0):
        """Queues one transfer; queued transfers follow each other with no idle cycle."""
        if write:
            self.host.write_nowait(address, data & DATA_MASK, strb=strb, prot=prot)
        else:
            self.host.read_nowait(address, prot=prot)
        self.pending += 1
        self.unsampled += 1
        self.wake.set()

    async def wait_all(self):
        count = self.pending
        self.pending = 0
        await self.host.wait()
        results = await self._collect(count)
        if results:
            self.last = results[-1]
        self.history = (self.history + results)[-256:]
        return [(r.data, r.error) for r in results]

    async def access(self, address, write=False, data=0, strb=ALL_BYTES, prot=0):
        """One transfer; returns (read data, error)."""
        self.queue(write, address, data, strb, prot)
        (result,) = await self.wait_all()
        return result

    async def read(self, address, prot=0):
        return await self.access(address, False, 0, ALL_BYTES, prot)

    async def write(self, address, data, strb=ALL_BYTES, prot=0):
        return await self.access(address, True, data, strb, prot)

    async def burst(self, transfers):
        """Back-to-back transfers, each (write, address, data, strb, prot); returns their
        (data, error) in order."""
        for transfer in transfers:
            self.queue(*transfer)
        return await self.wait_all()


def _one(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


def _cycle():
    return int(get_sim_time("ps")) // CLK_PERIOD_PS
