import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, Timer  # noqa: E402

from env import Bench, Reg, RegStatus  # noqa: E402
from env.clocks import CLK_PERIOD_PS, TCK_PERIOD_PS, restart_clock, set_clock_period, stop_clock  # noqa: E402
from env.regs import IR_BYPASS, IR_IDCODE  # noqa: E402

TABLE = "small"
IDCODE = 0x1B150001
REG_ID_VALUE = 0x474D4231
# VERSION at its address in the specification, so that a map that moves it is caught
REG_VERSION = 0x008
VERSION_VALUE = 0x0001_0001

ERR_UNMAPPED = 1 << 0
ERR_READ_ONLY = 1 << 1
ERR_PROG_LOCKED = 1 << 2
ERR_RUN_ACTIVE = 1 << 3
ERR_LOG_EMPTY = 1 << 4
ERR_BAD_VALUE = 1 << 5

MARCH_CM = [0x00000222, 0x00000C40, 0x00000940, 0x00000C41, 0x00000941, 0x00000022]


async def bring_up(dut, **kwargs):
    bench = Bench(dut, TABLE, watchdog_cycles=kwargs.pop("watchdog_cycles", 2_000_000), **kwargs)
    await bench.start()
    return bench


async def expect_error(bench, bit, address, write=False, data=0):
    status, _ = await bench.reg.access(address, write, data)
    bench.scoreboard.check_equal(f"status of {'write' if write else 'read'} 0x{address:03x}", status, RegStatus.ERROR)
    err = await bench.reg.read(Reg.ERR)
    bench.scoreboard.check_equal(f"ERR after access to 0x{address:03x}", err, bit)
    await bench.reg.write(Reg.ERR, err)
    bench.scoreboard.check_equal("ERR after clear", await bench.reg.read(Reg.ERR), 0)


@cocotb.test()
async def idcode_and_ir_capture(dut):
    bench = await bring_up(dut)
    captured = await bench.tap.shift_ir(IR_IDCODE)
    bench.scoreboard.check_equal("IR capture", captured, 0b0001)
    idcode = await bench.tap.shift_dr(32, 0)
    bench.scoreboard.check_equal("IDCODE", idcode, IDCODE)

    # Test-Logic-Reset through tms selects IDCODE again
    await bench.tap.shift_ir(IR_BYPASS)
    await bench.tap.reset()
    bench.scoreboard.check_equal("IDCODE after tms reset", await bench.tap.shift_dr(32, 0), IDCODE)

    # and so does trst_n
    await bench.tap.shift_ir(IR_BYPASS)
    await bench.resets.pulse_trst()
    await bench.tap.idle(2)
    bench.tap.forget_ir()
    bench.scoreboard.check_equal("IDCODE after trst_n", await bench.tap.shift_dr(32, 0), IDCODE)
    bench.finish()


@cocotb.test()
async def bypass(dut):
    bench = await bring_up(dut, tap_pause_rate=0.2, tck_period_ps=100000)
    pattern = 0b1011_0010_1110_0101
    for code in (0xF, 0x0, 0x5, 0x7, 0x9, 0xE):
        await bench.tap.shift_ir(code)
        # 16 bits through the one-bit register come out one place later, behind the captured 0
        out = await bench.tap.shift_dr(17, pattern)
        bench.scoreboard.check_equal(f"BYPASS (IR {code:#x})", out, (pattern << 1) & 0x1FFFF)
    bench.finish()


@cocotb.test()
async def register_reset_values(dut):
    bench = await bring_up(dut)
    await check_register_reset_values(bench)
    bench.finish()


async def check_register_reset_values(bench):
    dut = bench.dut
    expected = {
        Reg.ID: REG_ID_VALUE,
        Reg.CONFIG: len(bench.table) | (bench.num_ctrls << 8) | (bench.log_depth << 16) | (bench.link_stages << 24),
        Reg.RUN_CTRL: 0,
        Reg.RUN_CFG: 0,
        Reg.RUN_RANGE: 0x3FFF0000,
        Reg.BUDGET: 0xFFFF,
        Reg.RUN_STATUS: 0,
        Reg.RUN_CYCLES: 0,
        Reg.ERR: 0,
        Reg.PROG_SEL: 0,
        Reg.LOG_SEL: 0,
        Reg.LOG_STATUS: 0,
        Reg.LOG_POP: 0,
    }
    for index in range(4):
        expected[Reg.RUN_SEL0 + 4 * index] = 0
        expected[Reg.MACRO_DONE0 + 4 * index] = 0
        expected[Reg.MACRO_FAIL0 + 4 * index] = 0
    for index in range(8):
        expected[Reg.LOG_HEAD0 + 4 * index] = 0
    for index in range(bench.num_ctrls):
        expected[Reg.CTRL_STATUS0 + 4 * index] = 0
    for address, value in sorted(expected.items()):
        bench.scoreboard.check_equal(f"reset value of 0x{address:03x}", await bench.reg.read(address), value)

    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal("STATUS TDR after reset", snapshot.word, 1 << 31)
    bench.scoreboard.check_equal("ctrl_done after reset", int(dut.ctrl_done.value), 0)
    bench.scoreboard.check_equal("ctrl_pass after reset", int(dut.ctrl_pass.value), 0)


@cocotb.test()
async def program_store_reset_contents(dut):
    """Every store holds March C- after reset and reads back through PROG_SEL and PROG_DATA."""
    bench = await bring_up(dut)
    await check_program_store_reset_contents(bench)
    bench.finish()


async def check_program_store_reset_contents(bench):
    for ctrl in range(bench.num_ctrls):
        for index in range(9):
            await bench.reg.write(Reg.PROG_SEL, index | (ctrl << 4))
            word = await bench.reg.read(Reg.PROG_DATA)
            if index == 8:
                bench.scoreboard.check_equal(f"store {ctrl} element count", word & 0xF, len(MARCH_CM))
            elif index < len(MARCH_CM):
                bench.scoreboard.check_equal(f"store {ctrl} element {index}", word, MARCH_CM[index])


@cocotb.test()
async def read_write_registers(dut):
    bench = await bring_up(dut)
    await check_read_write_registers(bench)
    bench.finish()


async def check_read_write_registers(bench):
    values = {
        Reg.RUN_RANGE: 0x12340567 & 0x3FFF3FFF,
        Reg.BUDGET: 0xA5C3,
        Reg.RUN_SEL0: 0xFFFFFFFF,
        Reg.RUN_SEL0 + 4: 0xFFFFFFFF,
        Reg.RUN_SEL0 + 8: 0xFFFFFFFF,
        Reg.RUN_SEL0 + 12: 0xFFFFFFFF,
        Reg.LOG_SEL: bench.num_ctrls - 1,
    }
    values[Reg.RUN_CFG] = 2 | (3 << 2) | (0x5A << 5) | (1 << 13) | (1 << 14)
    present = (1 << len(bench.table)) - 1
    for index in range(4):
        address = Reg.RUN_SEL0 + 4 * index
        values[address] &= (present >> (32 * index)) & 0xFFFFFFFF
    for address, value in values.items():
        await bench.reg.write(address, 0xFFFFFFFF if address in range(Reg.RUN_SEL0, Reg.RUN_SEL0 + 16) else value)
        bench.scoreboard.check_equal(f"read back 0x{address:03x}", await bench.reg.read(address), value)

    # reserved bits read 0
    await bench.reg.write(Reg.RUN_RANGE, 0xFFFFFFFF)
    bench.scoreboard.check_equal("RUN_RANGE reserved bits", await bench.reg.read(Reg.RUN_RANGE), 0x3FFF3FFF)
    await bench.reg.write(Reg.BUDGET, 0xFFFFFFFF)
    bench.scoreboard.check_equal("BUDGET reserved bits", await bench.reg.read(Reg.BUDGET), 0xFFFF)
    last = bench.num_ctrls - 1
    await bench.reg.write(Reg.LOG_SEL, 0xFFFFFFF8 | last)
    bench.scoreboard.check_equal("LOG_SEL reserved bits", await bench.reg.read(Reg.LOG_SEL), last)
    await bench.reg.write(Reg.PROG_SEL, 0xFFFFFF8F | (last << 4))
    bench.scoreboard.check_equal("PROG_SEL", await bench.reg.read(Reg.PROG_SEL), 0x0F | (last << 4))


@cocotb.test()
async def error_responses(dut):
    bench = await bring_up(dut)
    await check_error_responses(bench)
    bench.finish()


async def check_error_responses(bench):
    dut = bench.dut

    # unmapped addresses, read and write
    for address in (0x00C, 0x03C, 0x068, 0x06C, 0x07C, 0x0EC, 0x0F0, 0x100, 0x14C, 0x800, 0xFFC):
        await expect_error(bench, ERR_UNMAPPED, address)
        await expect_error(bench, ERR_UNMAPPED, address, write=True, data=0xFFFFFFFF)

    # writes to read-only registers leave them unchanged
    for address in (Reg.ID, Reg.CONFIG, Reg.RUN_STATUS, Reg.RUN_CYCLES, Reg.MACRO_DONE0, Reg.MACRO_FAIL0 + 12,
                    Reg.LOG_STATUS, Reg.LOG_HEAD0, Reg.LOG_HEAD0 + 28, Reg.CTRL_STATUS0 + 4):
        before = await bench.reg.read(address)
        await expect_error(bench, ERR_READ_ONLY, address, write=True, data=0x5A5A5A5A)
        bench.scoreboard.check_equal(f"0x{address:03x} after refused write", await bench.reg.read(address), before)

    # bad RUN_CFG values leave RUN_CFG unchanged
    await bench.reg.write(Reg.RUN_CFG, 1 | (2 << 2))
    for value in (6 << 2, 7 << 2, 3 | (7 << 2)):
        await expect_error(bench, ERR_BAD_VALUE, Reg.RUN_CFG, write=True, data=value)
        bench.scoreboard.check_equal("RUN_CFG after BAD_VALUE", await bench.reg.read(Reg.RUN_CFG), 1 | (2 << 2))
    # ALGO 3, the two-port March C-, is a valid setting
    await bench.reg.write(Reg.RUN_CFG, 3)
    bench.scoreboard.check_equal("RUN_CFG with ALGO 3", await bench.reg.read(Reg.RUN_CFG), 3)
    await bench.reg.write(Reg.RUN_CFG, 1 | (2 << 2))

    # bad program words leave the store unchanged
    spare = bench.num_ctrls - 1
    await bench.reg.write(Reg.PROG_SEL, 2 | (spare << 4))
    for word in (0x00000000, 0x0000000D | 0, 0x000000E0, 0x00000C01 & ~0xE0 | 0xE0):
        await expect_error(bench, ERR_BAD_VALUE, Reg.PROG_DATA, write=True, data=word)
    bench.scoreboard.check_equal(f"store {spare} element 2", await bench.reg.read(Reg.PROG_DATA), MARCH_CM[2])
    # a pause element ignores op_count
    await bench.reg.write(Reg.PROG_DATA, 0x00010003)
    bench.scoreboard.check_equal("pause element", await bench.reg.read(Reg.PROG_DATA), 0x00010003)
    await bench.reg.write(Reg.PROG_DATA, MARCH_CM[2])

    await bench.reg.write(Reg.PROG_SEL, 8 | (spare << 4))
    for count in (0, 9, 15):
        await expect_error(bench, ERR_BAD_VALUE, Reg.PROG_DATA, write=True, data=count)
    bench.scoreboard.check_equal(f"store {spare} count", (await bench.reg.read(Reg.PROG_DATA)) & 0xF, 6)

    # START with ROW_FIRST above ROW_LAST
    await bench.reg.write(Reg.RUN_SEL0, 1)
    await bench.reg.write(Reg.RUN_RANGE, 5 | (4 << 16))
    await expect_error(bench, ERR_BAD_VALUE, Reg.RUN_CTRL, write=True, data=1)
    bench.scoreboard.check_equal("RUN_STATUS after refused START", await bench.reg.read(Reg.RUN_STATUS), 0)
    bench.scoreboard.check_equal("func_stall after refused START", int(dut.func_stall.value), 0)

    # pop of an empty log
    for ctrl in range(bench.num_ctrls):
        await bench.reg.write(Reg.LOG_SEL, ctrl)
        await expect_error(bench, ERR_LOG_EMPTY, Reg.LOG_POP, write=True, data=0)

    # ABORT without a run is no error
    await bench.reg.write(Reg.RUN_CTRL, 2)
    bench.scoreboard.check_equal("ERR after idle ABORT", await bench.reg.read(Reg.ERR), 0)
    bench.scoreboard.check_equal("RUN_STATUS after idle ABORT", await bench.reg.read(Reg.RUN_STATUS), 0)

    # ERR bits gather and clear one by one
    await bench.reg.access(0x00C)
    await bench.reg.access(Reg.ID, True, 0)
    bench.scoreboard.check_equal("ERR gathered", await bench.reg.read(Reg.ERR), ERR_UNMAPPED | ERR_READ_ONLY)
    await bench.reg.write(Reg.ERR, ERR_READ_ONLY)
    bench.scoreboard.check_equal("ERR after one clear", await bench.reg.read(Reg.ERR), ERR_UNMAPPED)
    await bench.reg.write(Reg.ERR, 0xFFFFFFFF)
    bench.scoreboard.check_equal("ERR cleared", await bench.reg.read(Reg.ERR), 0)


@cocotb.test()
async def version_register(dut):
    """VERSION reads release 1.1, a write fails with READ_ONLY and changes nothing, and the
    first read after rst_n, trst_n and Test-Logic-Reset returns it."""
    bench = await bring_up(dut)
    bench.scoreboard.check_equal("VERSION", await bench.reg.read(REG_VERSION), VERSION_VALUE)

    await bench.reg.write(Reg.BUDGET, 0x1234)
    others = (Reg.ID, Reg.CONFIG, Reg.BUDGET, Reg.RUN_STATUS)
    before = {address: await bench.reg.read(address) for address in others}
    for value in (0xFFFF_FFFF, 0, 0x0002_0001):
        await expect_error(bench, ERR_READ_ONLY, REG_VERSION, write=True, data=value)
        bench.scoreboard.check_equal(f"VERSION after a write of {value:#010x}", await bench.reg.read(REG_VERSION),
                                     VERSION_VALUE)
    for address, value in before.items():
        bench.scoreboard.check_equal(f"0x{address:03x} after the VERSION writes", await bench.reg.read(address), value)

    # the read is queued while rst_n is asserted: GO scans capture BUSY until the bridge has
    # completed a transfer after the reset, so the first one taken is the earliest allowed
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    read = cocotb.start_soon(bench.reg.read(REG_VERSION))
    await bench.clk_cycles(4)
    dut.rst_n.value = 1
    bench.scoreboard.check_equal("first VERSION read after rst_n", await read, VERSION_VALUE)
    bench.forget_settings()
    bench.scoreboard.check_equal("BUDGET after rst_n", await bench.reg.read(Reg.BUDGET), 0xFFFF)

    await bench.resets.pulse_trst()
    bench.tap.forget_ir()
    bench.scoreboard.check_equal("first VERSION read after trst_n", await bench.reg.read(REG_VERSION), VERSION_VALUE)
    await bench.tap.reset()
    bench.scoreboard.check_equal("first VERSION read after Test-Logic-Reset", await bench.reg.read(REG_VERSION),
                                 VERSION_VALUE)
    bench.finish()


@cocotb.test()
async def empty_run(dut):
    """A run that selects no macro: every ctrl_done rises at once and RUN_CYCLES stays 0."""
    bench = await bring_up(dut)
    await check_empty_run(bench)
    bench.finish()


async def check_empty_run(bench):
    from model import RunSettings

    settings = RunSettings()
    result = bench.predict(settings)
    await bench.configure(settings)
    start = await bench.start_run()
    done = await bench.wait_done(max_cycles=2000)
    seen = await bench.read_results()
    seen["logs"] = {}
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.log.info("empty run: ctrl_done seen %d clk after the START write returned", done - start)


async def parked_write(bench, value):
    """A BUDGET write whose request the tck side raises while clk is stopped, with tck then
    parked low, so that the request stays high whatever the system side does."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    stop_clock(dut, "clk")
    status, _ = await bench.reg.scan(Reg.BUDGET, True, value, go=True)
    bench.scoreboard.check_equal(f"capture of the GO scan of {value:#x}", status, RegStatus.READY)
    await bench.tap.idle(3)
    await FallingEdge(dut.tck)
    stop_clock(dut, "tck")


async def after_parked_write(bench, what):
    """Restarts tck and polls: the cut write ends ABORTED, is not performed after the reset,
    and the next access completes."""
    await bench.clk_cycles(40)
    restart_clock(bench.dut, "tck")
    status, _ = await bench.reg.poll()
    bench.log.info("%s: %s", what, status.name)
    bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.ABORTED)
    bench.forget_settings()
    bench.scoreboard.check_equal(f"{what}: BUDGET", await bench.reg.read(Reg.BUDGET), 0xFFFF)
    bench.scoreboard.check_equal(f"{what}: status of the next access", bench.reg.last_status, RegStatus.READY)
    return status


# tck rising edges from the start of a REG_ACCESS scan in Run-Test/Idle to the one that leaves
# Update-DR
GO_SCAN_UPDATE_EDGE = 51
SLOW_CLK_RATIOS = (4, 8, 16)


@cocotb.test()
async def aborted_after_rst_n(dut):
    """rst_n released at every tck edge over the end of a GO scan of a BUDGET write, with clk
    4, 8 and 16 times slower than tck so that the tck side can see the reset end before the system
    side has left it. rst_n is asserted before the scan, so the scan captures BUSY and the
    write is dropped wherever the reset ends: BUDGET keeps its reset value and the status
    reads READY once the bridge has completed a transfer. A write whose request a parked tck leaves high
    across a whole rst_n pulse, taken by the system side before the pulse or not, ends ABORTED
    at the REG_ACCESS capture and is not performed after the reset; the ABORTED answer must be
    seen at least once. The next access completes every time."""
    bench = await bring_up(dut)
    outcomes = {}

    for ratio in SLOW_CLK_RATIOS:
        set_clock_period(dut, "clk", ratio * TCK_PERIOD_PS)
        for before in range(0, min(3 * ratio + 8, GO_SCAN_UPDATE_EDGE)):
            value = (ratio << 8) + before
            await bench.reg.poll()
            await FallingEdge(dut.clk)
            await Timer(700, unit="ps")
            dut.rst_n.value = 0
            await ClockCycles(dut.tck, 2)
            scan = cocotb.start_soon(bench.reg.scan(Reg.BUDGET, True, value, go=True))
            await ClockCycles(dut.tck, GO_SCAN_UPDATE_EDGE - before)
            await Timer(3000, unit="ps")
            dut.rst_n.value = 1
            captured, _ = await scan
            status, _ = await bench.reg.poll()
            budget = await bench.reg.read(Reg.BUDGET)
            outcomes[(ratio, before)] = (status.name, budget)
            what = f"clk {ratio} times slower than tck, rst_n released {before} tck edges before Update-DR"
            bench.scoreboard.check_equal(f"{what}: capture of the GO scan", captured, RegStatus.BUSY)
            if status != RegStatus.READY or budget != 0xFFFF:
                bench.scoreboard.error(f"{what}: {status.name}, BUDGET {budget:#x} (written {value:#x})")
            bench.scoreboard.check_equal(f"{what}: next access", bench.reg.last_status, RegStatus.READY)
        kinds = [("performed" if budget != 0xFFFF else "dropped") if status == "READY" else status
                 for (r, _), (status, budget) in sorted(outcomes.items()) if r == ratio]
        bench.log.info("clk %d times slower than tck, rst_n released 0 to %d tck edges before Update-DR: %s",
                       ratio, len(kinds) - 1, kinds)
    set_clock_period(dut, "clk", CLK_PERIOD_PS)
    bench.forget_settings()
    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal("STATUS snapshot valid after the sweep", snapshot.valid, 1)

    # taken and acknowledged by the system side, then rst_n while tck is parked
    await parked_write(bench, 0x2222)
    restart_clock(dut, "clk")
    await bench.clk_cycles(40)
    await bench.resets.pulse_rst(cycles=6)
    parked = [await after_parked_write(bench, "write acknowledged before rst_n, tck parked")]

    # still waiting for the system side when rst_n comes
    await parked_write(bench, 0x3333)
    dut.rst_n.value = 0
    restart_clock(dut, "clk")
    await bench.clk_cycles(6)
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    dut.rst_n.value = 1
    parked.append(await after_parked_write(bench, "write not yet taken at rst_n, tck parked"))
    if RegStatus.ABORTED not in parked:
        bench.scoreboard.error("no request was answered ABORTED")
    bench.finish()
