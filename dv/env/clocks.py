from cocotb.clock import Clock
from cocotb.triggers import Timer

CLK_PERIOD_PS = 2353
TCK_PERIOD_PS = 20000


def start_clk(dut):
    # the period is odd in ps: high for 1176 ps, low for 1177 ps
    Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2, impl="gpi").start(start_high=False)


async def start_clocks(dut, tck_period_ps=TCK_PERIOD_PS, tck_phase_ps=1237):
    # offset tck so that its edges drift against clk instead of lining up
    start_clk(dut)
    await Timer(tck_phase_ps, unit="ps")
    Clock(dut.tck, tck_period_ps, unit="ps", period_high=tck_period_ps // 2, impl="gpi").start(start_high=False)
