import random

from cocotb.triggers import FallingEdge, First, Lock, ReadOnly, Timer, ValueChange

from .apb import ALL_BYTES, ApbPins
from .bench import Bench
from .clocks import CLK_PERIOD_PS
from .regs import RegError, RegStatus
from .safety import Granter, SafetyBench



class ApbPinMaster:
    """APB4 master that wakes on clk only while a transfer is out. Every pin changes at a
    falling edge, and PREADY, PRDATA and PSLVERR are read once the design has settled in
    that same time step, which is what the next rising edge samples."""

    def __init__(self, dut, ready_limit=1000):
        self.dut = dut
        self.pins = ApbPins(dut)
        self.ready_limit = ready_limit
        self.lock = Lock()
        self.transfers = 0
        self.wait_states = 0
        self.pins.idle()

    async def _access(self, address):
        dut = self.dut
        dut.PENABLE.value = 1
        for waited in range(self.ready_limit):
            await ReadOnly()
            ready = dut.PREADY.value
            if ready.is_resolvable and int(ready) == 1:
                value = dut.PRDATA.value
                error = dut.PSLVERR.value
                self.wait_states += waited
                await FallingEdge(dut.clk)
                data = int(value) if value.is_resolvable else None
                return data, not error.is_resolvable or int(error) != 0
            await FallingEdge(dut.clk)
        raise TimeoutError(f"APB 0x{address:03x}: no PREADY within {self.ready_limit} clk")

    async def burst(self, transfers):
        """Back-to-back transfers, each (write, address, data, strb, prot); returns their
        (data, error) in order. Read data is None where a bit is unknown, and an unknown
        PSLVERR counts as an error."""
        async with self.lock:
            results = []
            await FallingEdge(self.dut.clk)
            for write, address, data, strb, prot in transfers:
                self.pins.setup(write, address, data, strb, prot)
                await FallingEdge(self.dut.clk)
                results.append(await self._access(address))
                self.transfers += 1
            self.pins.idle()
            return results

    async def access(self, address, write=False, data=0, strb=ALL_BYTES, prot=0):
        (result,) = await self.burst([(write, address, data, strb, prot)])
        return result

    async def read(self, address, prot=0):
        return await self.access(address, False, 0, ALL_BYTES, prot)

    async def write(self, address, data, strb=ALL_BYTES, prot=0):
        return await self.access(address, True, data, strb, prot)


class ApbReg:
    """The read and write calls of Reg carried over APB, for code written against the TAP's
    register access. PSLVERR stands for the bridge's ERROR status."""

    def __init__(self, apb):
        self.apb = apb
        self.settle = 0
        self.last_status = None

    async def access(self, address, write=False, data=0):
        rdata, error = await self.apb.access(address, write, data)
        self.last_status = RegStatus.ERROR if error else RegStatus.READY
        if not write and rdata is None and not error:
            raise RegError(f"read 0x{address:03x}: unknown PRDATA", self.last_status)
        return self.last_status, rdata

    async def read(self, address, expect=RegStatus.READY):
        status, data = await self.access(address)
        if expect is not None and status != expect:
            raise RegError(f"read 0x{address:03x}: {status.name}, expected {expect.name}", status, data)
        return data

    async def write(self, address, data, expect=RegStatus.READY):
        status, _ = await self.access(address, True, data)
        if expect is not None and status != expect:
            raise RegError(f"write 0x{address:03x}: {status.name}, expected {expect.name}", status)
        return 0


class GateBench(SafetyBench):
    """SafetyBench for a netlist, with nothing that wakes on every clk edge: the APB master
    above in place of cocotbext-apb, whose host waits on each rising edge while idle, the
    register calls over APB, and waits on ctrl_done or on timers."""

    def __init__(self, dut, table, grant_delay=1, **kwargs):
        Bench.__init__(self, dut, table, **kwargs)
        self.tap_reg = self.reg
        self.apb = ApbPinMaster(dut)
        self.reg = ApbReg(self.apb)
        self.granter = Granter(dut, len(self.table), grant_delay)
        self.rng_data = random.Random(self.seed + 7)

    async def tap_status(self):
        return await self.tap_reg.status_tdr()

    async def configure(self, settings):
        await self.configure_apb(settings)

    def done(self, mask=0xFF):
        mask &= self.all_ctrls
        value = self.dut.ctrl_done.value
        return value.is_resolvable and (int(value) & mask) == mask

    async def sleep(self, cycles):
        """Sleeps for up to cycles clk cycles, and wakes early on a change of ctrl_done."""
        await First(ValueChange(self.dut.ctrl_done), Timer(max(cycles, 1) * CLK_PERIOD_PS, unit="ps"))

    async def wait_done(self, ctrl_mask=0xFF, max_cycles=None):
        ctrl_mask &= self.all_ctrls
        begin = self.cycle()
        while not self.done(ctrl_mask):
            waited = self.cycle() - begin
            if max_cycles is not None and waited > max_cycles:
                raise TimeoutError(f"ctrl_done {self.dut.ctrl_done.value} after {waited} cycles, "
                                   f"waiting for {ctrl_mask:#04x}")
            if max_cycles is None:
                await ValueChange(self.dut.ctrl_done)
            else:
                await self.sleep(max_cycles - waited + 1)
        return self.cycle()
