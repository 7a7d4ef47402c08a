import logging
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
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


@dataclass(frozen=True)
class ApbTransfer:
    setup: int
    ready: int
    write: bool
    address: int
    data: object
    error: bool
    idle_before: int

    @property
    def wait_states(self):
        return self.ready - self.setup - 1


class ApbTrace:
    """Follows the APB pins at every falling edge while it runs and keeps one record per
    completed transfer: the clk cycles of its setup phase and of PREADY, its data (PWDATA of
    a write, PRDATA of a read), PSLVERR and the idle cycles ahead of it. Cycles with PREADY
    high while rst_n is low are kept apart."""

    def __init__(self, dut):
        self.dut = dut
        self.transfers = []
        self.ready_in_reset = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        idle = 0
        setup = None
        while True:
            await FallingEdge(dut.clk)
            cycle = _cycle()
            if _one(dut.PREADY) and not _one(dut.rst_n):
                self.ready_in_reset.append(cycle)
            if not _one(dut.PSEL):
                idle += 1
                setup = None
                continue
            if not _one(dut.PENABLE):
                write = _one(dut.PWRITE)
                setup = (cycle, write, int(dut.PADDR.value), int(dut.PWDATA.value) if write else None)
                continue
            if setup is None or not _one(dut.PREADY):
                continue
            start, write, address, wdata = setup
            if write:
                data = wdata
            else:
                value = dut.PRDATA.value
                data = int(value) if value.is_resolvable else None
            error = dut.PSLVERR.value
            failed = not error.is_resolvable or int(error) != 0
            self.transfers.append(ApbTransfer(start, cycle, write, address, data, failed, idle))
            idle = 0
            setup = None

    def take(self):
        transfers, self.transfers = self.transfers, []
        return transfers

    def stop(self):
        self.task.cancel()


class ApbPins:
    """Drives the APB pins directly, for setup phases placed on a chosen cycle. Like the
    host, it changes the pins just after a rising edge; the cocotbext host must be idle
    meanwhile."""

    def __init__(self, dut):
        self.dut = dut

    def setup(self, write, address, data=0, strb=ALL_BYTES, prot=0):
        dut = self.dut
        dut.PSEL.value = 1
        dut.PENABLE.value = 0
        dut.PWRITE.value = int(write)
        dut.PADDR.value = address
        dut.PWDATA.value = data & DATA_MASK if write else 0
        dut.PSTRB.value = strb if write else 0
        dut.PPROT.value = prot

    def idle(self):
        for name in ("PSEL", "PENABLE", "PWRITE", "PADDR", "PWDATA", "PSTRB", "PPROT"):
            getattr(self.dut, name).value = 0

    async def complete(self, limit=1000):
        """From a setup phase: raises PENABLE at the next rising edge and holds it until the
        rising edge that samples PREADY high; returns the access cycles."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.PENABLE.value = 1
        for cycles in range(1, limit + 1):
            await FallingEdge(dut.clk)
            if _one(dut.PREADY):
                await RisingEdge(dut.clk)
                return cycles
        raise TimeoutError(f"no PREADY within {limit} clk")


def _one(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


def _cycle():
    return int(get_sim_time("ps")) // CLK_PERIOD_PS
