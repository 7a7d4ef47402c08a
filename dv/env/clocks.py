import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, Timer

CLK_PERIOD_PS = 2353
TCK_PERIOD_PS = 20000


def _start(dut, name, period_ps):
    # high for the lower half of an odd period: clk is high for 1176 ps and low for 1177 ps
    high_ps = period_ps // 2
    try:
        epoch = getattr(dut, f"tb_{name}_epoch")
    except AttributeError:
        Clock(getattr(dut, name), period_ps, unit="ps", period_high=high_ps, impl="gpi").start(start_high=False)
        return
    # the testbench toggles the clock itself, which simulates several times faster than
    # toggling it through the simulator interface
    getattr(dut, f"tb_{name}_low_ps").set(Immediate(period_ps - high_ps))
    getattr(dut, f"tb_{name}_high_ps").set(Immediate(high_ps))
    getattr(dut, f"tb_{name}_run").set(Immediate(1))
    epoch.set(Immediate(int(epoch.value) + 1))
    cocotb.start_soon(_stop_at_end(dut, name))


async def _stop_at_end(dut, name):
    # a clock stops with the test that started it, as a clock task of the test would
    try:
        await Event().wait()
    finally:
        epoch = getattr(dut, f"tb_{name}_epoch")
        getattr(dut, f"tb_{name}_run").set(Immediate(0))
        epoch.set(Immediate(int(epoch.value) + 1))


def start_clk(dut):
    _start(dut, "clk", CLK_PERIOD_PS)


async def start_clocks(dut, tck_period_ps=TCK_PERIOD_PS, tck_phase_ps=1237):
    # offset tck so that its edges drift against clk instead of lining up
    start_clk(dut)
    await Timer(tck_phase_ps, unit="ps")
    _start(dut, "tck", tck_period_ps)
