import random

from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Lock, RisingEdge

IR_LEN = 4


class TapError(Exception):
    pass


class Tap:
    """IEEE 1149.1 master that drives tms and tdi after the falling edge of a free-running
    tck and samples tdo at the rising edge.

    Python wakes once per tck cycle, at the falling edge. The testbench keeps tdo and tdo_en
    of each rising edge in tb_tdo_sample, which is read at the next falling edge, and every
    operation still ends at the rising edge after its last bit."""

    def __init__(self, dut, rng=None, pause_rate=0.0):
        self.dut = dut
        self.lock = Lock()
        self.rng = rng or random.Random(0)
        self.pause_rate = pause_rate
        self.ir = None
        self.in_reset = False
        self.dut.tms.value = 1
        self.dut.tdi.value = 0
        self._tms = 1
        self._tdi = 0
        self._steps = 0

    # pins
    async def _fall(self):
        await FallingEdge(self.dut.tck)
        self._steps += 1
        return str(self.dut.tb_tdo_sample.value)

    def _drive(self, tms, tdi=0):
        # tms and tdi are read at the rising edge only, so they are written at once, and only
        # when they change, to spare the simulator a write phase per tck cycle
        if tms != self._tms:
            self.dut.tms.set(Immediate(tms))
            self._tms = tms
        if tdi != self._tdi:
            self.dut.tdi.set(Immediate(tdi))
            self._tdi = tdi

    async def _step(self, tms, tdi=0):
        await self._fall()
        self._drive(tms, tdi)

    async def _end(self, steps):
        if self._steps != steps:
            await RisingEdge(self.dut.tck)

    @staticmethod
    def _take(sample, index, length):
        tdo_en, tdo = sample[0], sample[1]
        if tdo_en != "1":
            raise TapError(f"tdo_en is {tdo_en} in a shift state")
        if tdo not in "01":
            raise TapError(f"tdo is {tdo} at bit {index} of {length}")
        return int(tdo) << index

    # state sequences
    async def reset(self):
        async with self.lock:
            steps = self._steps
            for _ in range(6):
                await self._step(1)
            await self._step(0)
            await self._end(steps)
            self.ir = 0x1

    async def _leave_reset(self):
        # trst_n is released through a synchronizer, so hold tms high over its delay
        for _ in range(5):
            await self._step(1)
        await self._step(0)
        self.in_reset = False

    def forget_ir(self):
        """After trst_n: the TAP is in Test-Logic-Reset with IDCODE selected."""
        self.ir = 0x1
        self.in_reset = True

    async def idle(self, cycles):
        async with self.lock:
            steps = self._steps
            if self.in_reset:
                await self._leave_reset()
            for _ in range(cycles):
                await self._step(0)
            await self._end(steps)

    async def _shift(self, length, data, hook):
        """Shift-DR or Shift-IR to Update; each bit's tdo comes with the next falling edge."""
        captured = 0
        waiting = None
        for index in range(length):
            sample = await self._fall()
            if waiting is not None:
                captured |= self._take(sample, waiting, length)
            bit = (data >> index) & 1
            if hook is not None:
                override = hook(index, captured)
                if override is not None:
                    bit = override & 1
            last = index == length - 1
            pause = not last and self.pause_rate and self.rng.random() < self.pause_rate
            self._drive(1 if last or pause else 0, bit)
            waiting = index
            if pause:
                sample = await self._fall()
                captured |= self._take(sample, index, length)
                waiting = None
                await self._pause()
        sample = await self._fall()
        if waiting is not None:
            captured |= self._take(sample, waiting, length)
        self._drive(1)
        return captured

    async def _pause(self):
        # from Exit1 through Pause and Exit2 back to Shift; the first falling edge is behind us
        count = self.rng.randint(1, 3)
        self._drive(0)
        for _ in range(count - 1):
            await self._step(0)
        await self._step(1)
        await self._step(0)

    async def _scan(self, ir_scan, length, data, hook):
        if self.in_reset:
            await self._leave_reset()
        await self._step(1)
        if ir_scan:
            await self._step(1)
        await self._step(0)
        await self._step(0)
        captured = await self._shift(length, data, hook)
        await self._step(0)
        return captured

    async def shift_ir(self, value):
        async with self.lock:
            steps = self._steps
            captured = await self._scan(True, IR_LEN, value, None)
            await self._end(steps)
            self.ir = value
            return captured

    async def shift_dr(self, length, data=0, hook=None, ir=None):
        async with self.lock:
            steps = self._steps
            if ir is not None and self.ir != ir:
                await self._scan(True, IR_LEN, ir, None)
                self.ir = ir
            captured = await self._scan(False, length, data, hook)
            await self._end(steps)
            return captured
