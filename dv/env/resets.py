import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotb.utils import get_sim_time

from .clocks import restart_clock, stop_clock
from .regs import RegStatus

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


async def cut_register_write(bench, address, value, offset, park_tck=False, hold=4, limit=2000, before_reset=None):
    """A register write through the TAP whose own request is high when rst_n is asserted,
    offset clk cycles after the tck side raised it (not queued behind a refresh). With
    park_tck, tck stops before the assertion and restarts 40 clk cycles after the release.
    before_reset is called one clk cycle before the assertion. Returns whether the request
    was still in flight at the assertion and the status of the first polling scan that does
    not capture BUSY."""
    dut = bench.dut
    await bench.reg.poll()
    status, _ = await bench.reg.scan(address, True, value, go=True)
    if status == RegStatus.BUSY:
        raise RuntimeError("GO scan captured BUSY, the write was dropped")
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if int(dut.tb_reg_in_flight.value):
            break
    else:
        raise RuntimeError(f"register request not raised within {limit} clk cycles")
    if offset:
        await ClockCycles(dut.clk, offset, rising=False)
    if park_tck:
        await FallingEdge(dut.tck)
        stop_clock(dut, "tck")
        await FallingEdge(dut.clk)
    if before_reset is not None:
        before_reset()
        await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    in_flight = bool(int(dut.tb_reg_in_flight.value))
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, hold)
    await Timer(700, unit="ps")
    dut.rst_n.value = 1
    if park_tck:
        await ClockCycles(dut.clk, 40)
        restart_clock(dut, "tck")
    status, _ = await bench.reg.poll()
    return in_flight, status


async def check_cut_register_write(bench, what, in_flight, status, address, reset_value):
    """Checks a register write cut by rst_n: ABORTED if its request was high at the reset and
    READY if it had completed, the register back at its reset value either way, and the next
    access READY. Returns 1 for a cut write."""
    bench.log.info("%s: %s, %s", what, "in flight" if in_flight else "completed", status.name)
    expected = RegStatus.ABORTED if in_flight else RegStatus.READY
    bench.scoreboard.check_equal(f"{what}: status", status, expected)
    bench.scoreboard.check_equal(f"{what}: register", await bench.reg.read(address), reset_value)
    bench.scoreboard.check_equal(f"{what}: next access", bench.reg.last_status, RegStatus.READY)
    return int(in_flight)
