import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind, random_faults  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "geom"
ALL = frozenset(range(7))
SMALL = frozenset({0, 2, 5, 6})


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=1_500_000)
    await bench.start()
    return bench


def one_stuck_fault_each(bench, macros, row_first=0, row_last=0x3FFF):
    faults = {}
    for macro in macros:
        addresses = bench.addresses(macro, row_first, row_last)
        if addresses:
            address = bench.rng.choice(addresses)
            bit = bench.rng.randrange(bench.table[macro]["width"])
            faults[macro] = [Fault(FaultKind.STUCK, address, bit, value=bench.rng.randint(0, 1))]
    return faults


@cocotb.test()
async def march_cm_every_geometry(dut):
    """March C-, solid background, row-fast, every macro of the table in one run, fault-free."""
    bench = await bring_up(dut)
    await bench.run_and_check(RunSettings(algo=0, bg=0, select=ALL))
    bench.finish()


@cocotb.test()
async def march_x_every_geometry(dut):
    """March X, checkerboard, column-fast, one stuck-at cell per macro."""
    bench = await bring_up(dut)
    settings = RunSettings(algo=1, bg=1, col_fast=True, select=ALL)
    await bench.run_and_check(settings, faults=one_stuck_fault_each(bench, ALL))
    bench.finish()


@cocotb.test()
async def march_cm_faulty_either_down(dut):
    """March C- with either elements run down, row stripes, a stuck-at cell per macro."""
    bench = await bring_up(dut)
    settings = RunSettings(algo=0, bg=2, either_down=True, select=ALL)
    await bench.run_and_check(settings, faults=one_stuck_fault_each(bench, ALL))
    bench.finish()


@cocotb.test()
async def every_background(dut):
    """Each background once on the small macros, with a stuck-at cell so that every log
    entry carries its background, walking position and fail bits."""
    bench = await bring_up(dut)
    for bg in range(6):
        settings = RunSettings(
            algo=bench.rng.choice((0, 1)), bg=bg, walk_passes=2, col_fast=bool(bg & 1),
            either_down=bool(bg & 2), select=SMALL,
        )
        bench.log.info("background %d: %s", bg, settings)
        await bench.run_and_check(settings, faults=one_stuck_fault_each(bench, SMALL))
    bench.finish()


@cocotb.test()
async def sub_ranges(dut):
    """Row sub-ranges: inside every macro, a single row, and one that starts past the end of the
    smaller macros, so that their lanes have nothing to issue."""
    bench = await bring_up(dut)
    for row_first, row_last in ((3, 17), (0, 0), (100, 0x3FFF)):
        settings = RunSettings(algo=0, bg=3, row_first=row_first, row_last=row_last,
                               col_fast=bool(row_first & 1), select=ALL)
        faults = one_stuck_fault_each(bench, ALL, row_first, row_last)
        await bench.run_and_check(settings, faults=faults)
    bench.finish()


@cocotb.test()
async def random_runs(dut):
    """Random settings and random static faults on random macro subsets, on a fixed seed."""
    bench = await bring_up(dut)
    rng = bench.rng
    for _ in range(3):
        select = frozenset(rng.sample(sorted(ALL), rng.randint(1, 4)))
        rows = max(bench.mtable[m].rows for m in select)
        row_first = rng.randrange(0, rows)
        row_last = rng.randrange(row_first, min(rows, row_first + 40))
        settings = RunSettings(
            algo=rng.choice((0, 1)), bg=rng.randrange(6), walk_passes=rng.randint(1, 3),
            col_fast=rng.random() < 0.5, either_down=rng.random() < 0.5,
            row_first=row_first, row_last=row_last, select=select,
        )
        faults = {}
        for macro in select:
            addresses = bench.addresses(macro, row_first, row_last)
            if addresses and rng.random() < 0.8:
                faults[macro] = random_faults(rng, bench.mtable[macro], rng.randint(1, 4), addresses)
        bench.log.info("random run: %s, faults %s", settings, faults)
        await bench.run_and_check(settings, faults=faults)
    bench.finish()
