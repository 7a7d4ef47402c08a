from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, First, ValueChange

from .functional import ADDR_W, DATA_W, _bit, _field
from .pkg import CONST
from .regs import RegStatus

ECC_SEL = CONST["REG_ECC_SEL"]
ECC_CLEAR = CONST["REG_ECC_CLEAR"]
ECC_COUNT = CONST["REG_ECC_COUNT"]
ECC_EVENT = CONST["REG_ECC_EVENT"]
ECC_ADDR = CONST["REG_ECC_ADDR"]
ECC_REGS = (ECC_COUNT, ECC_EVENT, ECC_ADDR)

RUN_CFG_ECC_SHIFT = 15


def data_width(table, macro):
    return int(table[macro].get("data_width", 0))


def ecc_macros(table):
    return [index for index in range(len(table)) if data_width(table, index)]


@dataclass
class Op:
    """One cycle of the owner on one macro: a write, a read, or on a two-port macro a write
    and a read together. data is the D-bit word of an ECC entry, mask what func_mask carries."""

    macro: int
    write_addr: int = None
    data: int = 0
    read_addr: int = None
    mask: int = 0


@dataclass
class ReadSample:
    """What the owner saw RL + 1 cycles after a functional read of an ECC entry, or RL cycles
    after one of a plain macro: data and both flags."""

    macro: int
    addr: int
    cycle: int
    data: object
    corrected: object
    uncorrectable: object


@dataclass
class FlagSample:
    cycle: int
    macro: int
    corrected: int
    uncorrectable: int


class FlagMonitor:
    """Every clk cycle in which a func_ecc_corrected or func_ecc_uncorrectable bit is high
    or unknown, sampled at the falling edge; it wakes on a change of the flags only."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.count = len(bench.table)
        self.samples = []
        self.unknown = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        corrected = dut.func_ecc_corrected
        uncorrectable = dut.func_ecc_uncorrectable
        while True:
            await First(ValueChange(corrected), ValueChange(uncorrectable))
            while True:
                await FallingEdge(dut.clk)
                cycle = self.bench.cycle()
                low = True
                for macro in range(self.count):
                    c = _bit(corrected.value, macro)
                    u = _bit(uncorrectable.value, macro)
                    if c is None or u is None:
                        self.unknown.append((cycle, macro))
                        low = False
                    elif c or u:
                        self.samples.append(FlagSample(cycle, macro, c, u))
                        low = False
                if low:
                    break

    def since(self, cycle):
        return [s for s in self.samples if s.cycle >= cycle]

    def between(self, first, last):
        return [s for s in self.samples if first <= s.cycle <= last]

    def stop(self):
        self.task.cancel()


class EccOwner:
    """Cycle-exact owner of the functional ports, beside the bench's FuncDriver, whose
    request state it shares. issue drives a set of operations at the next falling edge of
    clk, so that they are performed on the rising edge that follows when func_stall is low,
    and samples every read's data and flags RL + 1 cycles later."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.func = bench.func
        self.table = bench.table
        self.reads = []
        self.stalled = []
        self.driven = set()
        self._pending = 0

    def _clear(self):
        func = self.func
        for macro in self.driven:
            func.ce &= ~(1 << macro)
            func.we &= ~(1 << macro)
            func.re &= ~(1 << macro)
        self.driven = set()

    def _set(self, op):
        func = self.func
        macro = op.macro
        entry = self.table[macro]
        two_port = entry.get("ports", 1) == 2
        if op.write_addr is not None:
            func.ce |= 1 << macro
            func.we |= 1 << macro
            func.addr[macro] = op.write_addr
            func.wdata[macro] = op.data
            func.mask[macro] = op.mask
        if op.read_addr is not None:
            if two_port:
                func.re |= 1 << macro
                func.raddr[macro] = op.read_addr
            else:
                if op.write_addr is not None:
                    raise ValueError(f"macro {macro}: a read and a write in one cycle of a single-port macro")
                func.ce |= 1 << macro
                func.we &= ~(1 << macro)
                func.addr[macro] = op.read_addr
        self.driven.add(macro)

    async def issue(self, ops):
        """Drives ops at the next falling edge and returns its cycle. A macro whose stall is
        high at that edge is noted in stalled, and its operation is not performed."""
        await FallingEdge(self.dut.clk)
        return self.drive_now(ops)

    def drive_now(self, ops):
        """Drives ops at this falling edge, replacing the operations of the cycle before."""
        self._clear()
        for op in ops:
            self._set(op)
        self.func._drive()
        cycle = self.bench.cycle()
        stall = self.dut.func_stall.value
        for op in ops:
            if _bit(stall, op.macro) != 0:
                self.stalled.append((cycle, op.macro))
                continue
            if op.read_addr is not None:
                self._pending += 1
                cocotb.start_soon(self._sample(op.macro, op.read_addr, cycle))
        return cycle

    async def release(self):
        await FallingEdge(self.dut.clk)
        self.release_now()

    def release_now(self):
        self._clear()
        self.func._drive()

    async def _sample(self, macro, addr, cycle):
        # the decode register adds a cycle on an ECC entry
        latency = self.table[macro]["read_latency"] + (1 if data_width(self.table, macro) else 0)
        for _ in range(latency):
            await FallingEdge(self.dut.clk)
        dut = self.dut
        # the whole field, so that a bit above D shows as a wrong word
        word = _field(dut.func_rdata.value, macro, DATA_W)
        self.reads.append(ReadSample(
            macro, addr, cycle, word,
            _bit(dut.func_ecc_corrected.value, macro),
            _bit(dut.func_ecc_uncorrectable.value, macro),
        ))
        self._pending -= 1

    async def settle(self):
        """Waits until every read has been sampled."""
        while self._pending:
            await FallingEdge(self.dut.clk)

    def take(self):
        reads, self.reads = self.reads, []
        return reads


class EccRegs:
    """The functional error record through the TAP (reg) or over APB (apb, a SafetyBench)."""

    def __init__(self, bench, apb=False):
        self.bench = bench
        self.apb = apb

    async def _read(self, address, expect=RegStatus.READY):
        if self.apb:
            data, error = await self.bench.apb.read(address)
            return data, error
        status, data = await self.bench.reg.access(address)
        return data, status != RegStatus.READY

    async def _write(self, address, data):
        if self.apb:
            _, error = await self.bench.apb.write(address, data)
            return error
        status, _ = await self.bench.reg.access(address, True, data)
        return status != RegStatus.READY

    async def select(self, ctrl):
        """Returns whether the write failed."""
        return await self._write(ECC_SEL, ctrl)

    async def clear(self, mask):
        return await self._write(ECC_CLEAR, mask)

    async def words(self, ctrl):
        """ECC_COUNT, ECC_EVENT and ECC_ADDR of a controller, or None for a failed access."""
        if await self.select(ctrl):
            self.bench.scoreboard.error(f"ECC_SEL write of controller {ctrl} failed")
        values = []
        for address in ECC_REGS:
            data, error = await self._read(address)
            if error:
                self.bench.scoreboard.error(f"read 0x{address:03x} failed")
                data = None
            values.append(data)
        return tuple(values)

    async def check(self, ctrl, record, what):
        """Compares a controller's registers with a model ErrorRecord."""
        seen = await self.words(ctrl)
        expected = record.words()
        names = ("ECC_COUNT", "ECC_EVENT", "ECC_ADDR")
        for name, s, e in zip(names, seen, expected):
            self.bench.scoreboard.check_equal(f"{what}: {name} of controller {ctrl}", s, e)
        return seen


def model_ecc_macro(bench, macro, faults=(), initial=None):
    """The model's owner view of one ECC entry of the bench's table."""
    from model.ecc_record import EccMacro

    from .predict import model_faults

    return EccMacro(bench.mtable[macro], data_width(bench.table, macro), faults=model_faults(faults), initial=initial)


__all__ = [
    "ADDR_W",
    "ECC_ADDR",
    "ECC_CLEAR",
    "ECC_COUNT",
    "ECC_EVENT",
    "ECC_SEL",
    "EccOwner",
    "EccRegs",
    "FlagMonitor",
    "FlagSample",
    "Op",
    "ReadSample",
    "RUN_CFG_ECC_SHIFT",
    "data_width",
    "ecc_macros",
    "model_ecc_macro",
]
