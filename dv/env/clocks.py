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
        generator = getattr(dut, f"u_{name}_gen")
    except AttributeError:
        Clock(getattr(dut, name), period_ps, unit="ps", period_high=high_ps, impl="gpi").start(start_high=False)
        return
    # the testbench toggles the clock itself, which simulates several times faster than
    # toggling it through the simulator interface
    generator.low_ps.set(Immediate(period_ps - high_ps))
    generator.high_ps.set(Immediate(high_ps))
    generator.run.set(Immediate(1))
    generator.epoch.set(Immediate(int(generator.epoch.value) + 1))
    cocotb.start_soon(_stop_at_end(generator))


async def _stop_at_end(generator):
    # a clock stops with the test that started it, as a clock task of the test would
    try:
        await Event().wait()
    finally:
        generator.run.set(Immediate(0))
        generator.epoch.set(Immediate(int(generator.epoch.value) + 1))


def start_clk(dut):
    _start(dut, "clk", CLK_PERIOD_PS)


async def start_clocks(dut, tck_period_ps=TCK_PERIOD_PS, tck_phase_ps=1237):
    # offset tck so that its edges drift against clk instead of lining up
    start_clk(dut)
    await Timer(tck_phase_ps, unit="ps")
    _start(dut, "tck", tck_period_ps)


def stop_clock(dut, name):
    """Stops clk or tck of the testbench at its present level."""
    generator = getattr(dut, f"u_{name}_gen")
    generator.run.set(Immediate(0))
    generator.epoch.set(Immediate(int(generator.epoch.value) + 1))


def restart_clock(dut, name):
    """Restarts a stopped clock low, with the times it ran at before."""
    generator = getattr(dut, f"u_{name}_gen")
    generator.run.set(Immediate(1))
    generator.epoch.set(Immediate(int(generator.epoch.value) + 1))


def set_clock_period(dut, name, period_ps):
    """Restarts a running clock low with a new period."""
    generator = getattr(dut, f"u_{name}_gen")
    generator.low_ps.set(Immediate(period_ps - period_ps // 2))
    generator.high_ps.set(Immediate(period_ps // 2))
    generator.epoch.set(Immediate(int(generator.epoch.value) + 1))
