from cocotb.triggers import FallingEdge, First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from .clocks import CLK_PERIOD_PS

DATA_W = 144
ADDR_W = 14
FULL_MASK = (1 << DATA_W) - 1


class FuncDriver:
    """Functional owner of every macro: holds each request while func_stall is high.

    A testbench without func_mask (the layout build) takes whole-word writes only. A read of
    a two-port macro goes to its read port, and port_access drives a write and a read there
    in one cycle."""

    def __init__(self, dut, table):
        self.dut = dut
        self.has_mask = hasattr(dut, "func_mask")
        self.table = table
        self.count = len(table)
        self.ce = 0
        self.we = 0
        self.addr = [0] * self.count
        self.wdata = [0] * self.count
        self.mask = [0] * self.count
        self.re = 0
        self.raddr = [0] * self.count
        self._drive()

    @staticmethod
    def _pack(values, width):
        packed = 0
        for index, value in enumerate(values):
            packed |= (value & ((1 << width) - 1)) << (index * width)
        return packed

    def _drive(self):
        self.dut.func_ce.value = self.ce
        self.dut.func_we.value = self.we
        self.dut.func_addr.value = self._pack(self.addr, ADDR_W)
        self.dut.func_wdata.value = self._pack(self.wdata, DATA_W)
        if self.has_mask:
            self.dut.func_mask.value = self._pack(self.mask, DATA_W)
        self.dut.func_re.value = self.re
        self.dut.func_raddr.value = self._pack(self.raddr, ADDR_W)

    def stall(self, macro):
        return _bit(self.dut.func_stall.value, macro)

    async def access(self, macro, write, address, data=0, mask=FULL_MASK, max_cycles=100000):
        """Returns (accept cycle count, read data or None); the request is held until accepted."""
        if write and not self.has_mask and mask != FULL_MASK:
            raise ValueError(f"macro {macro}: the functional port has no write mask")
        # a two-port macro reads on its read port only
        if not write and self.table[macro].get("ports", 1) == 2:
            return await self.port_access(macro, read_address=address, max_cycles=max_cycles)
        await FallingEdge(self.dut.clk)
        self.ce |= 1 << macro
        self.we = (self.we & ~(1 << macro)) | (int(write) << macro)
        self.addr[macro] = address
        self.wdata[macro] = data
        self.mask[macro] = mask
        self._drive()
        held = await self._held(macro, max_cycles)
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.ce &= ~(1 << macro)
        self.we &= ~(1 << macro)
        self._drive()
        if write:
            return held, None
        latency = self.table[macro]["read_latency"]
        for _ in range(latency - 1):
            await FallingEdge(self.dut.clk)
        value = self.dut.func_rdata.value
        width = self.table[macro]["width"]
        word = _field(value, macro, DATA_W)
        return held, (word & ((1 << width) - 1)) if word is not None else None

    async def port_access(self, macro, write_address=None, data=0, read_address=None, mask=FULL_MASK,
                          max_cycles=100000):
        """One cycle of a two-port macro: a write on the write port, a read on the read port, or
        both. Returns (accept cycle count, read data or None); the request is held until accepted."""
        if self.table[macro].get("ports", 1) != 2:
            raise ValueError(f"macro {macro}: no read port on a single-port macro")
        write = write_address is not None
        read = read_address is not None
        if not write and not read:
            raise ValueError(f"macro {macro}: a cycle with neither a write nor a read")
        if write and not self.has_mask and mask != FULL_MASK:
            raise ValueError(f"macro {macro}: the functional port has no write mask")
        await FallingEdge(self.dut.clk)
        if write:
            self.ce |= 1 << macro
            self.we |= 1 << macro
            self.addr[macro] = write_address
            self.wdata[macro] = data
            self.mask[macro] = mask
        if read:
            self.re |= 1 << macro
            self.raddr[macro] = read_address
        self._drive()
        held = await self._held(macro, max_cycles)
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.ce &= ~(1 << macro)
        self.we &= ~(1 << macro)
        self.re &= ~(1 << macro)
        self._drive()
        if not read:
            return held, None
        latency = self.table[macro]["read_latency"]
        for _ in range(latency - 1):
            await FallingEdge(self.dut.clk)
        word = _field(self.dut.func_rdata.value, macro, DATA_W)
        width = self.table[macro]["width"]
        return held, (word & ((1 << width) - 1)) if word is not None else None

    async def read_port(self, macro, address):
        return await self.port_access(macro, read_address=address)

    async def write_read(self, macro, write_address, data, read_address, mask=FULL_MASK):
        return await self.port_access(macro, write_address, data, read_address, mask)

    async def _held(self, macro, max_cycles):
        """Falling edges of clk, from this one on, that see the stall of the macro high.

        The stall is read at falling edges only, and Python wakes only after a change of
        func_stall or at the cycle limit instead of at every falling edge."""
        begin = int(get_sim_time("ps"))
        while True:
            edges = (int(get_sim_time("ps")) - begin) // CLK_PERIOD_PS
            if _bit(self.dut.func_stall.value, macro) == 0:
                return edges
            if edges + 1 > max_cycles:
                raise TimeoutError(f"macro {macro}: functional request stalled {edges + 1} cycles")
            limit = Timer(begin + max_cycles * CLK_PERIOD_PS - int(get_sim_time("ps")), unit="ps")
            if await First(ValueChange(self.dut.func_stall), limit) is not limit:
                await FallingEdge(self.dut.clk)

    async def write(self, macro, address, data, mask=FULL_MASK):
        held, _ = await self.access(macro, True, address, data, mask)
        return held

    async def read(self, macro, address):
        return await self.access(macro, False, address)


def _bit(value, index):
    text = str(value)
    char = text[len(text) - 1 - index]
    if char not in "01":
        return None
    return int(char)


def _field(value, index, width):
    text = str(value)
    total = len(text)
    chunk = text[total - (index + 1) * width : total - index * width]
    if any(c not in "01" for c in chunk):
        return None
    return int(chunk, 2)
