import random

from cocotb.triggers import FallingEdge, Lock, RisingEdge

IR_LEN = 4


class TapError(Exception):
    pass


class Tap:
    """IEEE 1149.1 master that drives tms and tdi after the falling edge of a free-running
    tck and samples tdo at the rising edge."""

    def __init__(self, dut, rng=None, pause_rate=0.0):
        self.dut = dut
        self.lock = Lock()
        self.rng = rng or random.Random(0)
        self.pause_rate = pause_rate
        self.ir = None
        self.in_reset = False
        self.dut.tms.value = 1
        self.dut.tdi.value = 0

    async def _clock(self, tms, tdi=0):
        await FallingEdge(self.dut.tck)
        self.dut.tms.value = tms
        self.dut.tdi.value = tdi
        await RisingEdge(self.dut.tck)
        return self.dut.tdo.value, self.dut.tdo_en.value

    async def reset(self):
        async with self.lock:
            for _ in range(6):
                await self._clock(1)
            await self._clock(0)
            self.ir = 0x1

    async def _leave_reset(self):
        # trst_n is released through a synchronizer, so hold tms high over its delay
        for _ in range(5):
            await self._clock(1)
        await self._clock(0)
        self.in_reset = False

    def forget_ir(self):
        """After trst_n: the TAP is in Test-Logic-Reset with IDCODE selected."""
        self.ir = 0x1
        self.in_reset = True

    async def idle(self, cycles):
        async with self.lock:
            if self.in_reset:
                await self._leave_reset()
            for _ in range(cycles):
                await self._clock(0)

    async def _shift(self, length, data, hook):
        captured = 0
        for index in range(length):
            bit = (data >> index) & 1
            if hook is not None:
                override = hook(index, captured)
                if override is not None:
                    bit = override & 1
            last = index == length - 1
            pause = not last and self.pause_rate and self.rng.random() < self.pause_rate
            tdo, tdo_en = await self._clock(1 if last or pause else 0, bit)
            if not tdo_en.is_resolvable or int(tdo_en) != 1:
                raise TapError(f"tdo_en is {tdo_en} in a shift state")
            if not tdo.is_resolvable:
                raise TapError(f"tdo is {tdo} at bit {index} of {length}")
            captured |= int(tdo) << index
            if pause:
                await self._pause()
        return captured

    async def _pause(self):
        # from Exit1 through Pause and Exit2 back to Shift
        for _ in range(self.rng.randint(1, 3)):
            await self._clock(0)
        await self._clock(1)
        await self._clock(0)

    async def _scan(self, ir_scan, length, data, hook):
        if self.in_reset:
            await self._leave_reset()
        await self._clock(1)
        if ir_scan:
            await self._clock(1)
        await self._clock(0)
        await self._clock(0)
        captured = await self._shift(length, data, hook)
        await self._clock(1)
        await self._clock(0)
        return captured

    async def shift_ir(self, value):
        async with self.lock:
            captured = await self._scan(True, IR_LEN, value, None)
            self.ir = value
            return captured

    async def shift_dr(self, length, data=0, hook=None, ir=None):
        async with self.lock:
            if ir is not None and self.ir != ir:
                await self._scan(True, IR_LEN, ir, None)
                self.ir = ir
            return await self._scan(False, length, data, hook)
