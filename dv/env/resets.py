import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotb.utils import get_sim_time

CTRL_MAX = 8
ALL_CTRL = (1 << CTRL_MAX) - 1


def present_ctrls(dut):
    """Mask of the controllers the table builds, one bit per func_rst_n bit."""
    return (1 << len(dut.func_rst_n)) - 1


def set_func_rst(dut, value):
    """Drives func_rst_n with the bits of the controllers the table builds."""
    dut.func_rst_n.value = value & present_ctrls(dut)


class Resets:
    def __init__(self, dut):
        self.dut = dut

    def hold_all(self):
        level = 0
        if get_sim_time("ps") == 0:
            # a two-state simulator has no X to 0 edge at time 0, and the asynchronous flops
            # would keep their start values, so the resets rise at time 0 and fall 1 ps in
            level = 1
            cocotb.start_soon(self._fall())
        self.dut.rst_n.value = level
        set_func_rst(self.dut, ALL_CTRL * level)
        self.dut.trst_n.value = level

    async def _fall(self):
        await Timer(1, unit="ps")
        self.hold_all()

    async def release_all(self, cycles=8):
        await ClockCycles(self.dut.clk, cycles)
        await Timer(400, unit="ps")
        self.dut.rst_n.value = 1
        set_func_rst(self.dut, ALL_CTRL)
        self.dut.trst_n.value = 1

    async def pulse_rst(self, cycles=4, offset_ps=700):
        # assert between edges: the reset is asynchronous
        await FallingEdge(self.dut.clk)
        await Timer(offset_ps, unit="ps")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await Timer(offset_ps, unit="ps")
        self.dut.rst_n.value = 1

    async def pulse_func(self, ctrl_mask, cycles=4, offset_ps=700):
        # controllers outside the mask keep their level, released or held
        await FallingEdge(self.dut.clk)
        await Timer(offset_ps, unit="ps")
        before = int(self.dut.func_rst_n.value)
        set_func_rst(self.dut, before & ~ctrl_mask)
        await ClockCycles(self.dut.clk, cycles)
        await Timer(offset_ps, unit="ps")
        set_func_rst(self.dut, before | ctrl_mask)

    async def pulse_trst(self, tck_cycles=2, offset_ps=3100):
        await FallingEdge(self.dut.tck)
        await Timer(offset_ps, unit="ps")
        self.dut.trst_n.value = 0
        await ClockCycles(self.dut.tck, tck_cycles)
        await Timer(offset_ps, unit="ps")
        self.dut.trst_n.value = 1
