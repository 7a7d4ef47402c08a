import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, Timer  # noqa: E402

from env.clocks import restart_clock, stop_clock  # noqa: E402
from env.faults import STATIC_KINDS, FaultKind, random_faults  # noqa: E402
from env.jtag import BYPASS_CODES, BYPASS_SCAN_LEN, IDCODE, TCK_PERIOD_NS, JtagBench  # noqa: E402
from env.regs import Reg, RegError, RegStatus  # noqa: E402
from model import RunSettings  # noqa: E402
from model.log import LogEntry  # noqa: E402
from test_tap_regs import (  # noqa: E402
    REG_ID_VALUE,
    check_empty_run,
    check_error_responses,
    check_program_store_reset_contents,
    check_read_write_registers,
    check_register_reset_values,
)

TABLE = "small"
CTRL0 = frozenset({0, 1})


async def bring_up(dut, watchdog_cycles=2_000_000):
    bench = JtagBench(dut, TABLE, watchdog_cycles=watchdog_cycles)
    await bench.start()
    return bench


@cocotb.test()
async def idcode_bypass_and_resets(dut):
    """IR capture, IDCODE, BYPASS on every code that selects it, and IDCODE selected again by
    Test-Logic-Reset through tms and by trst_n, all through cocotbext-jtag. The driver must
    leave Python's global random generator as it found it."""
    state = random.getstate()
    bench = await bring_up(dut)
    bench.scoreboard.check_equal("global random state after the driver was built", random.getstate() == state, True)
    jtag = bench.jtag

    captured_ir, idcode = await jtag.scan_ir_explicit("IDCODE")
    bench.scoreboard.check_equal("IR capture", captured_ir, 0b0001)
    bench.scoreboard.check_equal("IDCODE", idcode, IDCODE)

    pattern = 0b1011_0010_1110_0101
    for code in BYPASS_CODES:
        out = await jtag.scan(f"BYPASS_{code:X}", pattern)
        bench.scoreboard.check_equal(f"BYPASS (IR {code:#x})", out, (pattern << 1) & ((1 << BYPASS_SCAN_LEN) - 1))

    await jtag.scan("BYPASS_F", 0)
    await jtag.reset_by_tms()
    bench.scoreboard.check_equal("IDCODE after Test-Logic-Reset by tms", await jtag.scan_current(32), IDCODE)

    # tck is stopped between scans, so trst_n is timed on its own; two tck cycles with tms high
    # after it leave a TAP that trst_n did not reset in Select-IR-Scan, not in Test-Logic-Reset
    await jtag.scan("BYPASS_F", 0)
    await Timer(TCK_PERIOD_NS, unit="ns")
    dut.trst_n.value = 0
    await Timer(3 * TCK_PERIOD_NS, unit="ns")
    dut.trst_n.value = 1
    await Timer(TCK_PERIOD_NS, unit="ns")
    await jtag.reset_by_tms(2)
    bench.scoreboard.check_equal("IDCODE after trst_n", await jtag.scan_current(32), IDCODE)
    bench.scoreboard.check_equal("global random state after the scans", random.getstate() == state, True)
    bench.finish()


@cocotb.test()
async def register_reset_values(dut):
    bench = await bring_up(dut)
    await check_register_reset_values(bench)
    bench.finish()


@cocotb.test()
async def program_store_reset_contents(dut):
    """Every store holds March C- after reset and reads back through PROG_SEL and PROG_DATA."""
    bench = await bring_up(dut)
    await check_program_store_reset_contents(bench)
    bench.finish()


@cocotb.test()
async def read_write_registers(dut):
    bench = await bring_up(dut)
    await check_read_write_registers(bench)
    bench.finish()


@cocotb.test()
async def error_responses(dut):
    bench = await bring_up(dut)
    await check_error_responses(bench)
    bench.finish()


@cocotb.test()
async def empty_run(dut):
    """A run that selects no macro: every ctrl_done rises at once and RUN_CYCLES stays 0."""
    bench = await bring_up(dut)
    await check_empty_run(bench)
    bench.finish()


async def polled_access(bench, address, write=False, data=0, limit=8):
    """One register access made as the host does it: a GO scan, then polling scans until the
    capture is not BUSY, with the GO scan repeated while its own capture was BUSY. Returns
    the number of GO scans, the status and the read data."""
    for scans in range(1, limit + 1):
        captured, _ = await bench.reg.scan(address, write, data, go=True)
        status, rdata = await bench.reg.poll()
        if captured != RegStatus.BUSY:
            return scans, status, rdata
    raise RegError(f"GO scan of 0x{address:03x} captured BUSY {limit} times", RegStatus.BUSY)


async def go_pair(bench, first, second, what):
    """Two GO scans with no polling scan between them, each given as (address, write, data).
    The second must capture BUSY, since the first access is then queued or in flight.
    Returns the status and read data of the polling that follows."""
    await bench.reg.poll()
    captured, _ = await bench.reg.scan(*first, go=True)
    if captured == RegStatus.BUSY:
        bench.scoreboard.error(f"{what}: the first GO scan captured BUSY")
    captured, _ = await bench.reg.scan(*second, go=True)
    bench.scoreboard.check_equal(f"{what}: capture of the second GO scan", captured, RegStatus.BUSY)
    return await bench.reg.poll()


async def check_single_access(bench, what, address, write=False, data=0):
    """A host access whose first GO scan must not capture BUSY; returns its read data."""
    scans, status, rdata = await polled_access(bench, address, write, data)
    bench.scoreboard.check_equal(f"{what}: GO scans", scans, 1)
    bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.READY)
    return rdata


@cocotb.test()
async def go_scan_capturing_busy_back_to_back(dut):
    """A REG_ACCESS GO scan shifted right behind another captures BUSY and is dropped, even
    though the first access completes during its shift. The polling scans then show the
    first access, BUDGET holds the first value, and the second access repeated as Polling
    gives takes effect once. A read shifted behind a write is dropped the same way."""
    bench = await bring_up(dut)
    await bench.reg.write(Reg.BUDGET, 0x0F0F)

    for first, second in ((0x1111, 0x2222), (0xA5C3, 0x5A3C), (0x0000, 0xFFFF), (0x8001, 0x0001)):
        what = f"BUDGET {second:#06x} shifted right behind {first:#06x}"
        status, rdata = await go_pair(bench, (Reg.BUDGET, True, first), (Reg.BUDGET, True, second), what)
        bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.READY)
        bench.scoreboard.check_equal(f"{what}: read data", rdata, 0)
        bench.scoreboard.check_equal(f"{what}: BUDGET", await check_single_access(bench, what, Reg.BUDGET), first)
        await check_single_access(bench, f"{what}, repeated", Reg.BUDGET, True, second)
        bench.scoreboard.check_equal(f"{what}: BUDGET after the repeat",
                                     await check_single_access(bench, what, Reg.BUDGET), second)

    # the read data of a performed read would replace the write's 0
    what = "ID read shifted right behind a BUDGET write"
    status, rdata = await go_pair(bench, (Reg.BUDGET, True, 0x3C3C), (Reg.ID, False, 0), what)
    bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.READY)
    bench.scoreboard.check_equal(f"{what}: read data", rdata, 0)
    bench.scoreboard.check_equal(f"{what}: repeated", await check_single_access(bench, what, Reg.ID), REG_ID_VALUE)
    bench.scoreboard.check_equal(f"{what}: BUDGET", await check_single_access(bench, what, Reg.BUDGET), 0x3C3C)
    bench.finish()


@cocotb.test()
async def log_pop_shifted_in_flight(dut):
    """After March C- with static faults on controller 0, a LOG_POP write shifted while
    another is in flight pops nothing, so the two scans remove one entry. The dropped pop
    repeated as Polling gives removes exactly one more, and the rest of the log drains
    through the LOG TDR as the model's log without its first two entries."""
    bench = await bring_up(dut)
    settings = RunSettings(algo=0, bg=1, select=CTRL0)
    faults, prediction = faults_for(bench, 6, 24, settings, 3)
    expected = [LogEntry.coerce(entry) for entry in prediction.logs[0]]
    bench.log.info("%d log entries predicted", len(expected))
    await bench.prepare(settings, faults)
    await bench.start_run()
    await bench.wait_done(max_cycles=200_000)

    await bench.reg.write(Reg.LOG_SEL, 0)
    level = (await bench.reg.read(Reg.LOG_STATUS)) & 0xFF
    bench.scoreboard.check_equal("log level after the run", level, len(expected))

    what = "LOG_POP shifted while another is in flight"
    status, _ = await go_pair(bench, (Reg.LOG_POP, True, 0), (Reg.LOG_POP, True, 0), what)
    bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.READY)
    level = (await bench.reg.read(Reg.LOG_STATUS)) & 0xFF
    bench.scoreboard.check_equal(f"{what}: log level", level, len(expected) - 1)
    head = LogEntry.from_head_words(await bench.drain.head_regs(0))
    for difference in head.diff(expected[1]):
        bench.scoreboard.error(f"{what}: head {difference}")

    await check_single_access(bench, f"{what}, repeated", Reg.LOG_POP, True, 0)
    level = (await bench.reg.read(Reg.LOG_STATUS)) & 0xFF
    bench.scoreboard.check_equal(f"{what}: log level after the repeat", level, len(expected) - 2)
    bench.scoreboard.check_equal(f"{what}: ERR", await bench.reg.read(Reg.ERR), 0)
    bench.scoreboard.compare_log(0, await bench.drain.drain_tdr(0), expected[2:])
    bench.finish()


@cocotb.test()
async def go_scan_capturing_busy_after_resets(dut):
    """The first GO scan after rst_n alone, and after trst_n alone, captures BUSY and is
    dropped although the bridge completes its first transfer during the shift: the status
    is as before the scan and BUDGET is unchanged. The next GO scan captures a status other
    than BUSY and its access completes normally. tck runs only during scans, so after rst_n
    the first scan captures BUSY by itself. After trst_n the IR scan gives the bridge time to
    complete its empty transfer, so clk is stopped over trst_n and restarted once the GO
    scan has passed Capture-DR."""
    bench = await bring_up(dut)

    # rst_n alone, after a read
    await bench.reg.write(Reg.BUDGET, 0x1234)
    bench.scoreboard.check_equal("ID before rst_n", await check_single_access(bench, "ID", Reg.ID), REG_ID_VALUE)
    await bench.resets.pulse_rst()
    bench.forget_settings()
    await bench.clk_cycles(20)
    what = "first GO scan after rst_n"
    captured, _ = await bench.reg.scan(Reg.BUDGET, True, 0x0BAD, go=True)
    bench.scoreboard.check_equal(f"{what}: capture", captured, RegStatus.BUSY)
    status, rdata = await bench.reg.poll()
    bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.READY)
    bench.scoreboard.check_equal(f"{what}: read data", rdata, REG_ID_VALUE)
    bench.scoreboard.check_equal(f"{what}: BUDGET", await check_single_access(bench, what, Reg.BUDGET), 0xFFFF)
    await check_single_access(bench, f"{what}: next write", Reg.BUDGET, True, 0x4321)
    bench.scoreboard.check_equal(f"{what}: BUDGET after the next write",
                                 await check_single_access(bench, what, Reg.BUDGET), 0x4321)

    # trst_n alone, with clk stopped
    await check_single_access(bench, "BUDGET before trst_n", Reg.BUDGET, True, 0x2468)
    await FallingEdge(dut.clk)
    stop_clock(dut, "clk")
    dut.trst_n.value = 0
    await Timer(3 * TCK_PERIOD_NS, unit="ns")
    dut.trst_n.value = 1
    await Timer(TCK_PERIOD_NS, unit="ns")
    await bench.jtag.reset_by_tms()
    what = "first GO scan after trst_n"
    captured, _ = await bench.reg.scan()
    bench.scoreboard.check_equal("polling scan after trst_n with clk stopped", captured, RegStatus.BUSY)
    scan = cocotb.start_soon(bench.reg.scan(Reg.BUDGET, True, 0x0BAD, go=True))
    await ClockCycles(dut.jtag_tck, 10)
    restart_clock(dut, "clk")
    captured, _ = await scan
    bench.scoreboard.check_equal(f"{what}: capture", captured, RegStatus.BUSY)
    status, rdata = await bench.reg.poll()
    bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.READY)
    bench.scoreboard.check_equal(f"{what}: read data", rdata, 0)
    bench.scoreboard.check_equal(f"{what}: BUDGET", await check_single_access(bench, what, Reg.BUDGET), 0x2468)
    await check_single_access(bench, f"{what}: next write", Reg.BUDGET, True, 0x8642)
    bench.scoreboard.check_equal(f"{what}: BUDGET after the next write",
                                 await check_single_access(bench, what, Reg.BUDGET), 0x8642)
    bench.finish()


# faults that fail many reads each, to overflow the log
HEAVY_KINDS = (FaultKind.STUCK, FaultKind.AD_ALIAS, FaultKind.AD_MULTI, FaultKind.READ_DESTRUCTIVE)


def faults_for(bench, entries_min, entries_max, settings, count, kinds=STATIC_KINDS):
    """Random faults on controller 0's macros whose predicted log holds between the given
    numbers of entries."""
    for _ in range(200):
        faults = {}
        for macro in sorted(CTRL0):
            faults[macro] = random_faults(bench.rng, bench.mtable[macro], count, bench.addresses(macro), kinds)
        prediction = bench.predict(settings, faults)
        if entries_min <= len(prediction.logs[0]) <= entries_max:
            return faults, prediction
    raise AssertionError(f"no fault set with {entries_min} to {entries_max} log entries")


@cocotb.test()
async def march_cm_with_log_drain(dut):
    """March C- with static faults on both macros of controller 0, the log drained through
    the LOG TDR after the run and compared entry by entry with the model, then a run whose
    fails overflow the log, drained through the LOG TDR and the LOG_HEAD registers while it
    stops and resumes."""
    bench = await bring_up(dut, watchdog_cycles=3_000_000)

    settings = RunSettings(algo=0, bg=1, select=CTRL0)
    faults, prediction = faults_for(bench, 16, bench.log_depth - 8, settings, 4)
    bench.log.info("%d log entries predicted", len(prediction.logs[0]))
    result, seen = await bench.run_and_check(settings, faults, method="tdr")
    bench.scoreboard.check_equal("entries drained through the LOG TDR", len(seen["logs"][0]), len(result.logs[0]))

    settings = RunSettings(algo=0, bg=0, select=CTRL0)
    faults, prediction = faults_for(bench, bench.log_depth + 16, 4 * bench.log_depth, settings, 16,
                                    HEAVY_KINDS)
    bench.log.info("%d log entries predicted against a log of %d", len(prediction.logs[0]), bench.log_depth)
    result, seen, stopped = await bench.run_with_drain(settings, faults, gap_cycles=(500, 3000), burst=(4, 12))
    bench.log.info("RUN_STATUS.STOPPED seen in %d snapshots", stopped)
    bench.scoreboard.check_equal("STOPPED seen during the run", stopped > 0, True)
    bench.finish()
