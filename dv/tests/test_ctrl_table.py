import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench, LogEntry, Reg, RegStatus  # noqa: E402
from env.faults import random_faults  # noqa: E402
from model import RunSettings  # noqa: E402
from model.program import MARCH_CM_WORDS  # noqa: E402

# tables with fewer controllers than eight
TABLES = ("ctrl1", "ctrl3")
CTRL_MAX = 8
ELEM_COUNT_INDEX = 8

ERR_UNMAPPED = 1 << 0
ERR_LOG_EMPTY = 1 << 4
ERR_BAD_VALUE = 1 << 5

# a pause of 3 run cycles, a valid element word that differs from every March C- word
PAUSE_WORD = 3 | (3 << 8)


class TapPort:
    """Register accesses through REG_ACCESS; ok is a READY status."""

    name = "TAP"

    def __init__(self, bench):
        self.bench = bench

    async def access(self, address, write=False, data=0):
        status, rdata = await self.bench.reg.access(address, write, data)
        if status not in (RegStatus.READY, RegStatus.ERROR):
            raise RuntimeError(f"TAP access 0x{address:03x}: {status.name}")
        return status == RegStatus.READY, rdata


class ApbPort:
    """Register accesses over APB; ok is PSLVERR low."""

    name = "APB"

    def __init__(self, bench):
        self.bench = bench

    async def access(self, address, write=False, data=0):
        rdata, error = await self.bench.apb.access(address, write, data)
        return not error, rdata


async def read(bench, port, address):
    ok, data = await port.access(address)
    bench.scoreboard.check_equal(f"{port.name} read 0x{address:03x} accepted", ok, True)
    return data


async def write(bench, port, address, data):
    ok, _ = await port.access(address, True, data)
    bench.scoreboard.check_equal(f"{port.name} write 0x{address:03x} = {data:#x} accepted", ok, True)


async def refused(bench, port, bit, address, is_write=False, data=0, what=None):
    """One access that must fail, set exactly bit in ERR and, for a read, return 0."""
    what = what or f"{port.name} {'write' if is_write else 'read'} 0x{address:03x}"
    ok, rdata = await port.access(address, is_write, data)
    bench.scoreboard.check_equal(f"{what}: refused", ok, False)
    if not is_write:
        bench.scoreboard.check_equal(f"{what}: read data", rdata, 0)
    bench.scoreboard.check_equal(f"{what}: ERR", await read(bench, port, Reg.ERR), bit)
    await write(bench, port, Reg.ERR, 0xFFFF_FFFF)


def ctrl_bits(bench):
    return (1 << bench.num_ctrls) - 1


def absent_ctrls(bench):
    return range(bench.num_ctrls, CTRL_MAX)


def random_fault_set(bench, select, row_first, row_last, count=(1, 3)):
    rng = bench.rng
    faults = {}
    for macro in sorted(select):
        addresses = bench.addresses(macro, row_first, row_last)
        if addresses and rng.random() < 0.7:
            faults[macro] = random_faults(rng, bench.mtable[macro], rng.randint(*count), addresses)
    return faults


def run_rows(bench):
    """The last row of a range that keeps the largest macro of the table short."""
    return 7 if max(m["depth"] for m in bench.table.macros) > 2048 else 0x3FFF


async def check_prog_sel(bench, port):
    """A PROG_SEL write that names an absent controller is refused with BAD_VALUE, keeps the
    selection, and PROG_DATA still reads and writes the selected store."""
    ctrl = bench.num_ctrls - 1
    index = 3
    selection = index | (ctrl << 4)
    await write(bench, port, Reg.PROG_SEL, selection)
    for absent in absent_ctrls(bench):
        await refused(bench, port, ERR_BAD_VALUE, Reg.PROG_SEL, True, 5 | (absent << 4),
                      f"{port.name} PROG_SEL naming controller {absent}")
        bench.scoreboard.check_equal(f"{port.name} PROG_SEL after naming controller {absent}",
                                     await read(bench, port, Reg.PROG_SEL), selection)
        bench.scoreboard.check_equal(f"{port.name} PROG_DATA after naming controller {absent}",
                                     await read(bench, port, Reg.PROG_DATA), MARCH_CM_WORDS[index])
    await write(bench, port, Reg.PROG_DATA, PAUSE_WORD)
    await write(bench, port, Reg.PROG_SEL, selection)
    bench.scoreboard.check_equal(f"{port.name} store {ctrl} element {index} written through the kept selection",
                                 await read(bench, port, Reg.PROG_DATA), PAUSE_WORD)
    await write(bench, port, Reg.PROG_DATA, MARCH_CM_WORDS[index])
    await write(bench, port, Reg.PROG_SEL, ELEM_COUNT_INDEX | (ctrl << 4))
    bench.scoreboard.check_equal(f"{port.name} element count of store {ctrl}",
                                 await read(bench, port, Reg.PROG_DATA) & 0xF, len(MARCH_CM_WORDS))


async def failing_run(bench, ctrl):
    """A March C- run over the first row of controller ctrl's macros with faults, left in the
    log; returns the model's entries of that controller."""
    select = frozenset(bench.table.ctrl_macros(ctrl))
    settings = RunSettings(algo=0, bg=1, row_last=0, select=select)
    for _ in range(50):
        faults = random_fault_set(bench, select, 0, 0)
        result = bench.predict(settings, faults)
        if 3 <= len(result.logs[ctrl]) <= bench.log_depth:
            break
    else:
        raise AssertionError(f"no fault set found that logs 3 to {bench.log_depth} entries on controller {ctrl}")
    await bench.prepare(settings, faults)
    await bench.start_run()
    await bench.wait_done(ctrl_bits(bench), max_cycles=200_000)
    return result


async def check_log_sel(bench, port, result, ctrl):
    """A LOG_SEL write that names an absent controller is refused with BAD_VALUE and keeps the
    selection: LOG_STATUS, LOG_HEAD and LOG_POP still act on controller ctrl's log, which is
    read out in full and compared with the model, and a pop of the emptied log fails with
    LOG_EMPTY."""
    expected = result.logs[ctrl]
    await write(bench, port, Reg.LOG_SEL, ctrl)
    entries = []
    absent = list(absent_ctrls(bench))
    step = 0
    while True:
        if step < len(absent):
            await refused(bench, port, ERR_BAD_VALUE, Reg.LOG_SEL, True, absent[step],
                          f"{port.name} LOG_SEL naming controller {absent[step]}")
            bench.scoreboard.check_equal(f"{port.name} LOG_SEL after naming controller {absent[step]}",
                                         await read(bench, port, Reg.LOG_SEL), ctrl)
            step += 1
        status = await read(bench, port, Reg.LOG_STATUS)
        bench.scoreboard.check_equal(f"{port.name} LOG_STATUS of controller {ctrl} with {len(entries)} popped",
                                     status & 0xFF, len(expected) - len(entries))
        words = [await read(bench, port, Reg.LOG_HEAD0 + 4 * i) for i in range(8)]
        if not words[0] & 1:
            bench.scoreboard.check_equal(f"{port.name} empty LOG_HEAD", words, [0] * 8)
            break
        entries.append(LogEntry.from_head_words(words))
        await write(bench, port, Reg.LOG_POP, 0)
        if len(entries) > len(expected):
            break
    bench.scoreboard.compare_log(ctrl, entries, expected)
    await refused(bench, port, ERR_LOG_EMPTY, Reg.LOG_POP, True, 0, f"{port.name} LOG_POP of the emptied log")


async def check_log_tdr(bench, result, ctrl, busy_limit=64):
    """The LOG TDR takes an absent controller, whose log reads as empty: VALID is 0, no scan
    pops, no error is set, and controller ctrl's log keeps its entries."""
    for absent in absent_ctrls(bench):
        await bench.drain.tdr_scan(absent, pop=False)
        for _ in range(busy_limit):
            status, valid, entry = await bench.drain.tdr_scan(absent, pop=True)
            if status != RegStatus.BUSY:
                break
        bench.scoreboard.check_equal(f"LOG TDR status of controller {absent}", status, RegStatus.READY)
        bench.scoreboard.check_equal(f"LOG TDR VALID of controller {absent}", valid, 0)
    bench.scoreboard.check_equal("ERR after LOG scans of absent controllers", await bench.reg.read(Reg.ERR), 0)
    await bench.reg.write(Reg.LOG_SEL, ctrl)
    bench.scoreboard.check_equal(f"LOG_STATUS of controller {ctrl} after LOG scans of absent controllers",
                                 await bench.reg.read(Reg.LOG_STATUS) & 0xFF, len(result.logs[ctrl]))


async def check_status_bits(bench, port, result):
    """CTRL_DONE, CTRL_PASS and CTRL_BUSY of RUN_STATUS and the STATUS TDR have no bit of an
    absent controller, and the ports are as wide as the table's controllers."""
    status = await read(bench, port, Reg.RUN_STATUS)
    bench.scoreboard.check_equal(f"{port.name} RUN_STATUS.CTRL_DONE", (status >> 8) & 0xFF, result.ctrl_done_bits())
    bench.scoreboard.check_equal(f"{port.name} RUN_STATUS.CTRL_PASS", (status >> 16) & 0xFF, result.ctrl_pass_bits())
    bench.scoreboard.check_equal(f"{port.name} RUN_STATUS.CTRL_BUSY", (status >> 24) & 0xFF, 0)
    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal("STATUS TDR CTRL_DONE", snapshot.ctrl_done, result.ctrl_done_bits())
    bench.scoreboard.check_equal("STATUS TDR CTRL_PASS", snapshot.ctrl_pass, result.ctrl_pass_bits())
    bench.scoreboard.check_equal("STATUS TDR CTRL_BUSY", snapshot.ctrl_busy, 0)
    bench.scoreboard.check_equal("ctrl_done", int(bench.dut.ctrl_done.value), result.ctrl_done_bits())
    bench.scoreboard.check_equal("ctrl_pass", int(bench.dut.ctrl_pass.value), result.ctrl_pass_bits())


async def check_busy_bits(bench, port):
    """RUN_STATUS.CTRL_BUSY during a run over every macro shows the table's controllers only.
    The run is long enough to outlast the first register read through the TAP."""
    settings = RunSettings(algo=0, bg=0, row_last=127, select=frozenset(range(len(bench.table))))
    await bench.prepare(settings)
    await bench.start_run()
    status = await read(bench, port, Reg.RUN_STATUS)
    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal(f"{port.name} RUN_STATUS.CTRL_BUSY during the run", (status >> 24) & 0xFF,
                                 ctrl_bits(bench))
    bench.scoreboard.check_equal(f"{port.name} RUN_STATUS.CTRL_DONE during the run", (status >> 8) & 0xFF, 0)
    bench.scoreboard.check_equal("STATUS TDR CTRL_BUSY during the run", snapshot.ctrl_busy & ~ctrl_bits(bench), 0)
    await bench.wait_done(ctrl_bits(bench), max_cycles=400_000)


async def check_absent_ctrl_registers(bench, port):
    """CONFIG gives the table's controllers, and the CTRL_STATUS registers of absent
    controllers behave as unmapped registers."""
    config = await read(bench, port, Reg.CONFIG)
    bench.scoreboard.check_equal(f"{port.name} CONFIG controllers", (config >> 8) & 0xF, bench.num_ctrls)
    for absent in absent_ctrls(bench):
        address = Reg.CTRL_STATUS0 + 4 * absent
        await refused(bench, port, ERR_UNMAPPED, address, what=f"{port.name} read of CTRL_STATUS{absent}")
        await refused(bench, port, ERR_UNMAPPED, address, True, 0, f"{port.name} write of CTRL_STATUS{absent}")


async def select_registers(bench, port):
    """Every controller select through one port, on a table with fewer controllers than
    eight."""
    assert bench.num_ctrls < CTRL_MAX, f"table {bench.table.name} has {bench.num_ctrls} controllers"
    # every absent controller repeats a failure, so the whole list is kept in the log
    bench.scoreboard.max_report = 400
    await check_absent_ctrl_registers(bench, port)
    await check_prog_sel(bench, port)
    await check_busy_bits(bench, port)
    ctrl = bench.num_ctrls - 1
    result = await failing_run(bench, ctrl)
    await check_status_bits(bench, port, result)
    await check_log_tdr(bench, result, ctrl)
    await check_log_sel(bench, port, result, ctrl)


async def march_with_faults(bench, method):
    """March C- over every macro with random faults, the logs compared entry by entry."""
    rows = run_rows(bench)
    select = frozenset(range(len(bench.table)))
    for bg, row_last in ((1, 3), (0, rows)):
        settings = RunSettings(algo=0, bg=bg, row_last=row_last, select=select)
        for _ in range(50):
            faults = random_fault_set(bench, select, 0, row_last)
            result = bench.predict(settings, faults)
            if all(len(entries) <= bench.log_depth for entries in result.logs.values()):
                break
        bench.log.info("March C- BG %d rows 0 to %d: %d entries predicted", bg, row_last,
                       sum(len(entries) for entries in result.logs.values()))
        await bench.run_and_check(settings, faults, method=method, max_cycles=400_000)


@cocotb.test()
async def march_cm_with_faults(dut):
    bench = Bench(dut, TABLES, watchdog_cycles=1_000_000)
    await bench.start()
    await march_with_faults(bench, "tdr")
    bench.finish()


@cocotb.test()
async def absent_controllers_tap(dut):
    """Select registers naming an absent controller, through the TAP."""
    bench = Bench(dut, TABLES, watchdog_cycles=1_000_000)
    await bench.start()
    await select_registers(bench, TapPort(bench))
    bench.finish()
