import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge, Timer  # noqa: E402

from env import Bench, Reg, RegStatus  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.regs import IR_IDCODE, IR_REG_ACCESS, REG_ACCESS_LEN  # noqa: E402
from env.resets import check_cut_register_write, cut_register_write, set_func_rst  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "small"
ALL = frozenset({0, 1, 2})
IDCODE = 0x1B150001
REG_ID_VALUE = 0x474D4231


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=1_500_000)
    await bench.start()
    return bench


def some_faults(bench):
    return {m: [Fault(FaultKind.STUCK, bench.addresses(m)[5], 1, value=1)] for m in ALL}


async def start_long_run(bench):
    settings = RunSettings(algo=0, bg=1, select=ALL)
    await bench.prepare(settings, some_faults(bench))
    await bench.start_run()
    return settings


@cocotb.test()
async def rst_n_in_a_run(dut):
    """rst_n in the middle of a run aborts it and clears logs, results and registers; a
    functional access in the first cycle after the reset ends is performed, and the next run
    matches the model."""
    bench = await bring_up(dut)
    await start_long_run(bench)
    await bench.clk_cycles(3000)
    await bench.reg.write(Reg.BUDGET, 0x1234)

    await FallingEdge(dut.clk)
    await Timer(500, unit="ps")
    dut.rst_n.value = 0
    await bench.clk_cycles(5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.forget_settings()
    # first cycle after the reset: a functional write to a macro that was under test
    held = await bench.func.write(1, 17, 0xA5)
    bench.log.info("functional write after rst_n held %d cycles", held)
    await FallingEdge(dut.clk)
    bench.scoreboard.check_equal("word written after rst_n", await bench.faults.peek(1, 17), 0xA5)
    bench.scoreboard.check_equal("ctrl_done after rst_n", int(dut.ctrl_done.value), 0)
    bench.scoreboard.check_equal("func_stall after rst_n", int(dut.func_stall.value), 0)

    for address, value in ((Reg.RUN_STATUS, 0), (Reg.RUN_CYCLES, 0), (Reg.BUDGET, 0xFFFF), (Reg.ERR, 0),
                           (Reg.MACRO_DONE0, 0), (Reg.MACRO_FAIL0, 0), (Reg.LOG_STATUS, 0), (Reg.LOG_HEAD0, 0)):
        bench.scoreboard.check_equal(f"0x{address:03x} after rst_n", await bench.reg.read(address), value)
    for ctrl in (0, 1):
        await bench.reg.write(Reg.LOG_SEL, ctrl)
        bench.scoreboard.check_equal(f"log {ctrl} after rst_n", await bench.reg.read(Reg.LOG_STATUS), 0)

    await bench.run_and_check(RunSettings(algo=1, bg=2, select=ALL), faults=some_faults(bench))
    bench.finish()


@cocotb.test()
async def rst_n_in_a_transfer(dut):
    """rst_n while a register write is queued or in flight ends it ABORTED; it never hangs
    and the register holds its reset value afterwards. A GO scan while the system side is in
    reset is not performed."""
    bench = await bring_up(dut)
    for delay_ps in (0, 2353, 9000, 30000):
        await bench.reg.poll()
        await bench.reg.scan(Reg.BUDGET, True, 0x0BAD, go=True)
        await Timer(delay_ps + 1, unit="ps")
        dut.rst_n.value = 0
        await bench.clk_cycles(4)
        dut.rst_n.value = 1
        status, _ = await bench.reg.poll()
        bench.log.info("rst_n %d ps after Update-DR: %s", delay_ps, status.name)
        bench.scoreboard.check_equal(f"status after rst_n {delay_ps} ps after Update-DR", status, RegStatus.ABORTED)
        bench.scoreboard.check_equal("BUDGET after rst_n", await bench.reg.read(Reg.BUDGET), 0xFFFF)

    # system side held in reset over a whole scan with GO
    dut.rst_n.value = 0
    await bench.clk_cycles(10)
    status, _ = await bench.reg.scan()
    bench.scoreboard.check_equal("bridge status while rst_n is low", status, RegStatus.BUSY)
    await bench.reg.scan(Reg.BUDGET, True, 0x0BAD, go=True)
    await bench.clk_cycles(20)
    dut.rst_n.value = 1
    await bench.reg.poll()
    bench.scoreboard.check_equal("BUDGET after a GO during rst_n", await bench.reg.read(Reg.BUDGET), 0xFFFF)
    bench.finish()


@cocotb.test()
async def rst_n_across_a_register_request(dut):
    """rst_n asserted 0 to 40 clk cycles after the tck side raised the request of a register
    write, with tck running and with tck parked over the reset: every write whose request was
    still high at the assertion ends ABORTED at the REG_ACCESS capture and is not performed
    after the reset, and the next access completes."""
    bench = await bring_up(dut)
    cut = 0
    points = [(offset, False) for offset in range(0, 41, 2)] + [(offset, True) for offset in (0, 3, 6, 9)]
    for offset, park in points:
        value = 0x4000 + (offset << 1) + int(park)
        in_flight, status = await cut_register_write(bench, Reg.BUDGET, value, offset, park_tck=park)
        bench.forget_settings()
        parked = " with tck parked" if park else ""
        what = f"write of {value:#x}, rst_n {offset} clk cycles after its request{parked}"
        cut += await check_cut_register_write(bench, what, in_flight, status, Reg.BUDGET, 0xFFFF)
    if cut < 8:
        bench.scoreboard.error(f"only {cut} requests were high at rst_n")
    bench.finish()


@cocotb.test()
async def func_rst_n_in_a_run(dut):
    """func_rst_n of one controller during a run: the run goes on as predicted, the stalls of
    that controller's macros rise until the repair is loaded again, and a functional request
    made in the first cycle after the reset is held and then performed."""
    bench = await bring_up(dut)
    settings = RunSettings(algo=0, bg=1, select=frozenset({2}))
    result = bench.predict(settings, some_faults(bench))
    await bench.prepare(settings, some_faults(bench))
    await bench.start_run()
    await bench.clk_cycles(2000)

    await FallingEdge(dut.clk)
    set_func_rst(dut, 0xFE)
    await bench.clk_cycles(4)
    await FallingEdge(dut.clk)
    set_func_rst(dut, 0xFF)
    await RisingEdge(dut.clk)
    held = await bench.func.write(0, 3, 0x5A5A5A5A)
    bench.log.info("functional write after func_rst_n[0] held %d cycles", held)
    await FallingEdge(dut.clk)
    bench.scoreboard.check_equal("word written after func_rst_n", await bench.faults.peek(0, 3), 0x5A5A5A5A)
    held, data = await bench.func.read(0, 3)
    bench.scoreboard.check_equal("word read after func_rst_n", data, 0x5A5A5A5A)

    await bench.wait_done()
    seen = await bench.read_results([1])
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.finish()


@cocotb.test()
async def func_rst_n_in_a_transfer(dut):
    """func_rst_n of every controller while a register write is in flight leaves the write
    alone: it completes READY and the register holds the value."""
    bench = await bring_up(dut)
    for delay_ps in (0, 7000):
        value = 0x0100 + delay_ps // 1000
        await bench.reg.poll()
        await bench.reg.scan(Reg.BUDGET, True, value, go=True)
        await Timer(delay_ps + 1, unit="ps")
        set_func_rst(dut, 0)
        await bench.clk_cycles(4)
        set_func_rst(dut, 0xFF)
        status, _ = await bench.reg.poll()
        bench.scoreboard.check_equal("status of a write cut by func_rst_n", status, RegStatus.READY)
        bench.scoreboard.check_equal("BUDGET after func_rst_n", await bench.reg.read(Reg.BUDGET), value)
    bench.finish()


@cocotb.test()
async def trst_n_in_a_run(dut):
    """trst_n during a run resets only the TAP: the run, its log and its results are as predicted,
    and IDCODE reads in the first scan after the reset."""
    bench = await bring_up(dut)
    settings = await start_long_run(bench)
    result = bench.predict(settings, some_faults(bench))
    await bench.clk_cycles(2500)
    await bench.resets.pulse_trst()
    bench.tap.forget_ir()
    bench.scoreboard.check_equal("IDCODE right after trst_n", await bench.tap.shift_dr(32, 0), IDCODE)
    await bench.wait_done()
    seen = await bench.read_results([0, 1])
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.finish()


@cocotb.test()
async def trst_n_in_a_transfer(dut):
    """trst_n right after Update-DR of a register write: the write is performed whole or not at
    all, and the next access works."""
    bench = await bring_up(dut)
    for delay_ps in (0, 5000, 20000):
        before = await bench.reg.read(Reg.BUDGET)
        value = (before + 0x111) & 0xFFFF
        await bench.reg.poll()
        await bench.reg.scan(Reg.BUDGET, True, value, go=True)
        await Timer(delay_ps + 1, unit="ps")
        await bench.resets.pulse_trst(offset_ps=1000)
        bench.tap.forget_ir()
        bench.scoreboard.check_equal("IDCODE after trst_n", await bench.tap.shift_dr(32, 0, ir=IR_IDCODE), IDCODE)
        after = await bench.reg.read(Reg.BUDGET)
        bench.log.info("trst_n %d ps after Update-DR: BUDGET %#x -> %#x (written %#x)", delay_ps, before, after, value)
        if after not in (before, value):
            bench.scoreboard.error(f"BUDGET {after:#x} after a cut write of {value:#x} over {before:#x}")
    bench.finish()


@cocotb.test()
async def rst_n_during_a_go_scan(dut):
    """rst_n asserted during the shift of a REG_ACCESS GO scan whose capture was not BUSY: the
    host takes that GO as queued, so the access must end ABORTED with zero data once the
    status leaves BUSY, and it is not performed. A GO scan whose capture was BUSY, shifted
    while the system side is still in reset, is dropped and leaves that status as it is."""
    bench = await bring_up(dut)
    for index in (4, 20, 44):
        bench.scoreboard.check_equal("ID before the cut scan", await bench.reg.read(Reg.ID), REG_ID_VALUE)
        await bench.reg.poll()
        what = f"GO scan with rst_n from shift bit {index}"

        def hook(bit, captured, index=index):
            if bit == index:
                dut.rst_n.value = 0
            return None

        captured = await bench.tap.shift_dr(
            REG_ACCESS_LEN, bench.reg.word(Reg.BUDGET, True, 0x0BAD, True), hook=hook, ir=IR_REG_ACCESS
        )
        bench.scoreboard.check_equal(f"{what}: capture", RegStatus((captured >> 32) & 3), RegStatus.READY)
        await bench.clk_cycles(6)
        status, _ = await bench.reg.scan()
        bench.scoreboard.check_equal(f"{what}: status while rst_n is low", status, RegStatus.BUSY)
        dropped, _ = await bench.reg.scan(Reg.BUDGET, True, 0x0BAD, go=True)
        bench.scoreboard.check_equal(f"{what}: capture of a GO scan in the reset", dropped, RegStatus.BUSY)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.forget_settings()
        status, rdata = await bench.reg.poll()
        bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.ABORTED)
        bench.scoreboard.check_equal(f"{what}: read data", rdata, 0)
        bench.scoreboard.check_equal(f"{what}: BUDGET", await bench.reg.read(Reg.BUDGET), 0xFFFF)
    bench.finish()
