import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotb.utils import get_sim_time

CTRL_NUM = 8
ALL_CTRL = (1 << CTRL_NUM) - 1


class Resets:
    def __init__(self, dut):
        self.dut = dut
        # func_rst_n is as wide as the table's controllers
        self.all_ctrl = (1 << len(dut.func_rst_n)) - 1

    def hold_all(self):
        level = 0
        if get_sim_time("ps") == 0:
            # a two-state simulator has no X to 0 edge at time 0, and the asynchronous flops
            # would keep their start values, so the resets rise at time 0 and fall 1 ps in
            level = 1
            cocotb.start_soon(self._fall())
        self.dut.rst_n.value = level
        self.dut.func_rst_n.value = self.all_ctrl * level
        self.dut.trst_n.value = level

    async def _fall(self):
        await Timer(1, unit="ps")
        self.hold_all()

    async def release_all(self, cycles=8):
        await ClockCycles(self.dut.clk, cycles)
        await Timer(400, unit="ps")
        self.dut.rst_n.value = 1
        self.dut.func_rst_n.value = self.all_ctrl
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
        self.dut.func_rst_n.value = before & ~ctrl_mask & self.all_ctrl
        await ClockCycles(self.dut.clk, cycles)
        await Timer(offset_ps, unit="ps")
        self.dut.func_rst_n.value = (before | ctrl_mask) & self.all_ctrl

    async def pulse_trst(self, tck_cycles=2, offset_ps=3100):
        await FallingEdge(self.dut.tck)
        await Timer(offset_ps, unit="ps")
        self.dut.trst_n.value = 0
        await ClockCycles(self.dut.tck, tck_cycles)
        await Timer(offset_ps, unit="ps")
        self.dut.trst_n.value = 1
