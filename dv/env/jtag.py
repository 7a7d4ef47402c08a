import logging
import random

from cocotb.handle import Immediate
from cocotbext.jtag import JTAGBus, JTAGDevice, JTAGDriver

from model.log import LogEntry

from .bench import Bench
from .log import LOG_TDR_LEN, LogDrain
from .regs import (
    IR_IDCODE,
    IR_LOG,
    IR_REG_ACCESS,
    IR_STATUS,
    REG_ACCESS_LEN,
    STATUS_LEN,
    Reg,
    RegError,
    RegStatus,
    StatusSnapshot,
)

IDCODE = 0x1B150001
IR_LEN = 4
TCK_PERIOD_NS = 20

REGISTERS = {
    "IDCODE": (IR_IDCODE, 32),
    "REG_ACCESS": (IR_REG_ACCESS, REG_ACCESS_LEN),
    "STATUS": (IR_STATUS, STATUS_LEN),
    "LOG": (IR_LOG, LOG_TDR_LEN),
}
# BYPASS is one bit long, so a longer scan comes out behind its captured 0
BYPASS_SCAN_LEN = 17
BYPASS_CODES = (0x0, 0x5, 0x6, 0x7, 0x8, 0x9, 0xA, 0xB, 0xC, 0xD, 0xE, 0xF)


class JtagPort:
    """cocotbext-jtag on the TAP of gmb_tb_prod. The driver owns its own gated tck on jtag_tck,
    which the testbench takes instead of its free-running tck once jtag_mode is set, so tck
    runs only during a scan. Its constructor reseeds Python's global random generator, whose
    state is put back so that the tests draw the same numbers with the driver as without."""

    def __init__(self, dut, period_ns=TCK_PERIOD_NS):
        self.dut = dut
        dut.jtag_mode.set(Immediate(1))
        state = random.getstate()
        try:
            bus = JTAGBus(dut, signals={"tck": "jtag_tck", "tms": "tms", "tdi": "tdi", "tdo": "tdo"})
            self.driver = JTAGDriver(bus, period=period_ns, unit="ns", logging_enabled=False)
        finally:
            random.setstate(state)
        self.driver.log.setLevel(logging.WARNING)
        device = JTAGDevice("gmb", idcode=IDCODE, ir_len=IR_LEN, init=False)
        for name, (code, length) in REGISTERS.items():
            device.add_jtag_reg(name, length, code, write=True)
        for code in BYPASS_CODES:
            device.add_jtag_reg(f"BYPASS_{code:X}", BYPASS_SCAN_LEN, code, write=True)
        self.driver.add_device(device)
        self.device = device

    async def scan(self, name, value=0):
        """One DR scan of the named register, with an IR scan first when the driver's last
        instruction differs; returns the captured bits."""
        state = random.getstate()
        try:
            await self.driver.write(name, value)
        finally:
            random.setstate(state)
        return self.driver.ret_val

    async def scan_ir_explicit(self, name, value=0):
        """A DR scan preceded by an IR scan in any case; returns (IR capture, DR capture)."""
        self.driver.explict_ir = True
        try:
            captured = await self.scan(name, value)
        finally:
            self.driver.explict_ir = False
        return self.driver.capture_ir(), captured

    async def scan_current(self, length):
        """A DR scan of length zeros through the present instruction, with no IR scan."""
        return await self.driver.shift_dr(length)

    async def reset_by_tms(self, cycles=5):
        """tms high for the given tck cycles; the driver then takes the TAP as in
        Test-Logic-Reset, with no instruction known."""
        await self.driver.reset_fsm(cycles)


class JtagReg(Reg):
    """Register access over the REG_ACCESS TDR through cocotbext-jtag. The driver cannot take
    GO from the bits a scan has just captured, so GO is always shifted in: Update-DR drops an
    access whose scan captured BUSY, and a scan that captured BUSY is repeated."""

    def __init__(self, port, poll_limit=64):
        super().__init__(tap=None, poll_limit=poll_limit)
        self.port = port

    async def scan(self, address=0, write=False, data=0, go=False):
        captured = await self.port.scan("REG_ACCESS", self.word(address, write, data, go))
        return RegStatus((captured >> 32) & 3), captured & 0xFFFFFFFF

    async def _issue(self, address, write, data):
        for _ in range(self.poll_limit):
            status, _ = await self.scan(address, write, data, go=True)
            if status != RegStatus.BUSY:
                return
        raise RegError(f"bridge BUSY after {self.poll_limit} polls", RegStatus.BUSY)

    async def access(self, address, write=False, data=0):
        await self._issue(address, write, data)
        status, rdata = await self.poll()
        self.last_status = status
        return status, rdata

    async def status_tdr(self):
        return StatusSnapshot(await self.port.scan("STATUS", 0))


class JtagLogDrain(LogDrain):
    """LOG TDR drain through cocotbext-jtag. POP is shifted in on every scan after the select:
    Update-DR pops only when the same scan captured VALID with a status other than BUSY."""

    def __init__(self, reg, table):
        super().__init__(reg, table)
        self.port = reg.port
        # the driver's tck runs only inside its scans, so there is no idle to wait in
        self.pop_settle = 0

    async def _select(self, ctrl):
        await self.port.scan("LOG", ctrl & 7)
        self.selected = ctrl

    async def tdr_scan(self, ctrl, pop):
        captured = await self.port.scan("LOG", (ctrl & 7) | (int(pop) << 3))
        status = RegStatus(captured & 3)
        valid = (captured >> 2) & 1
        entry = LogEntry.unpack(captured >> 3) if valid else None
        return status, valid, entry


class JtagBench(Bench):
    """The production bench with the TAP driven by cocotbext-jtag instead of the bit-banging
    master: register accesses, the STATUS TDR and the LOG TDR drain all go through it."""

    def __init__(self, dut, table, **kwargs):
        super().__init__(dut, table, **kwargs)
        self.jtag = JtagPort(dut)
        self.reg = JtagReg(self.jtag)
        self.drain = JtagLogDrain(self.reg, self.table)

    async def reset_tap(self):
        await self.jtag.reset_by_tms()
