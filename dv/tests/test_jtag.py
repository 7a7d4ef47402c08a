import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import Timer  # noqa: E402

from env.faults import STATIC_KINDS, FaultKind, random_faults  # noqa: E402
from env.jtag import BYPASS_CODES, BYPASS_SCAN_LEN, IDCODE, TCK_PERIOD_NS, JtagBench  # noqa: E402
from model import RunSettings  # noqa: E402
from test_tap_regs import (  # noqa: E402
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
