import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind, random_faults  # noqa: E402
from env.repair import FUSE_SOFT_REPAIR, RepairBench  # noqa: E402
from model import RunSettings  # noqa: E402
from model.repair import SpareStuck  # noqa: E402

TABLE = "bira"
ROUNDS = 2
R11 = 4
R22 = 8


async def bring_up(dut, watchdog_cycles=3_000_000):
    bench = Bench(dut, TABLE, watchdog_cycles=watchdog_cycles)
    await bench.start()
    repair = RepairBench(bench)
    await repair.restore_blank()
    return bench, repair


def stuck(config, row, bit, value, col=0):
    return Fault(FaultKind.STUCK, config.logical(row, col), bit, value=value)


def random_fault_set(rng, config):
    """Faults whose failing cells fall in few rows and data bits, so that every verdict and
    the must-repair rows and columns occur. The cells of one row share a word and a value,
    so that each read logs them in one entry."""
    shape = rng.choice(("none", "cells", "cells", "row", "column", "mixed"))
    faults = []
    used = set()

    def cell(row=None, bit=None, col=None, value=None):
        row = rng.randrange(config.rows) if row is None else row
        bit = rng.randrange(config.width) if bit is None else bit
        col = rng.randrange(config.col_mux) if col is None else col
        value = rng.randint(0, 1) if value is None else value
        if (row, bit) not in used:
            used.add((row, bit))
            faults.append(stuck(config, row, bit, value, col))

    if shape == "cells":
        for _ in range(rng.randint(1, 3)):
            cell()
    elif shape == "row":
        row, col, value = rng.randrange(config.rows), rng.randrange(config.col_mux), rng.randint(0, 1)
        for bit in rng.sample(range(config.width), config.spare_cols + rng.randint(1, 2)):
            cell(row, bit, col, value)
        if rng.random() < 0.5:
            cell()
    elif shape == "column":
        bit = rng.randrange(config.width)
        for row in rng.sample(range(config.rows), config.spare_rows + rng.randint(1, 2)):
            cell(row, bit)
        if rng.random() < 0.5:
            cell()
    elif shape == "mixed":
        addresses = rng.sample(range(config.depth), 6)
        faults = random_faults(rng, config, 1, addresses)
    return faults


@cocotb.test()
async def random_fault_sets(dut):
    """Random fault sets on every macro: verdict, coverage and number of new spares against
    the model's exhaustive search, the log entry by entry. A soft repair between the rounds
    makes the later runs start with spares in use."""
    bench, repair = await bring_up(dut)
    macros = range(len(bench.mtable))
    for round_index in range(ROUNDS):
        rng = random.Random(bench.seed * 1000 + round_index)
        faults = {m: random_fault_set(rng, bench.mtable[m]) for m in macros}
        settings = RunSettings(
            algo=1, bg=rng.randrange(4), col_fast=rng.random() < 0.3,
            either_down=rng.random() < 0.5, select=frozenset(macros),
        )
        bench.log.info("round %d: %s", round_index, {m: len(f) for m, f in faults.items()})
        result, verdicts, start, _ = await repair.run(settings, faults)
        await repair.check_analyzer(result, verdicts, start)
        if round_index < ROUNDS - 1:
            await repair.fuse_command(FUSE_SOFT_REPAIR)
            repair.expect_soft_repair()
            repair.check_pins(f"round {round_index} after SOFT_REPAIR")
    bench.finish()


@cocotb.test()
async def must_repair_rows_and_columns(dut):
    """More failing data bits in one row than there are spare columns, and one data bit
    failing in more rows than there are spare rows, alone and together, with the
    unrepairable variants."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    repairable = {
        # r22: a row with three failing bits and a bit failing in three rows
        R22: [stuck(table[R22], 7, b, 1, 1) for b in (3, 90, 143)]
        + [stuck(table[R22], r, 60, 0, 2) for r in (1, 30, 63)],
        # r12: a row needs the spare row, two single cells take both spare columns
        5: [stuck(table[5], 40, b, 0) for b in (0, 1, 2)] + [stuck(table[5], 3, 9, 1), stuck(table[5], 50, 70, 1)],
        # r21: a bit in three rows with two spare rows, and a row with two bits and one spare column
        7: [stuck(table[7], r, 12, 1, 3) for r in (0, 33, 63)] + [stuck(table[7], 20, b, 0, 5) for b in (1, 2)],
        # r01: a bit failing in three rows and no spare row at all
        1: [stuck(table[1], r, 15, 1) for r in (0, 10, 63)],
        # r10: a row with many failing bits and no spare column
        3: [stuck(table[3], 17, b, 0, 6) for b in range(0, 40, 3)],
    }
    unrepairable = {
        # r00: one fail and no spares
        0: [stuck(table[0], 30, 2, 1)],
        # r11: two rows with two failing bits each
        R11: [stuck(table[R11], r, b, 1) for r, b in ((4, 5), (4, 6), (9, 7), (9, 8))],
        # r02: three failing data bits with two spare columns
        2: [stuck(table[2], 9, b, 1) for b in (4, 5, 6)],
        # r20: a data bit failing in three rows with two spare rows and no spare column
        6: [stuck(table[6], r, 23, 0) for r in (0, 1, 2)],
    }
    faults = {**repairable, **unrepairable}
    settings = RunSettings(algo=1, bg=1, select=frozenset(faults))
    result, verdicts, start, _ = await repair.run(settings, faults)
    for macro in faults:
        bench.scoreboard.check_equal(f"model verdict of macro {macro}", verdicts[macro].repairable,
                                     macro in repairable)
    await repair.check_analyzer(result, verdicts, start)
    bench.finish()


def spare_cell_faults(repair, macro, count, rng):
    """count stuck cells inside the spare that the last soft repair put in use: cells of one
    spare row at different data bits, or cells of one spare column in different rows."""
    config = repair.mtable[macro]
    state = repair.outputs[macro]
    rows = [k for k, (enable, _) in enumerate(state.rows) if enable]
    if rows:
        slot = rows[0]
        row = state.rows[slot][1]
        bits = rng.sample(range(config.width), count)
        return [SpareStuck(False, slot, config.logical(row, rng.randrange(config.col_mux)), bit, rng.randint(0, 1))
                for bit in bits]
    cols = [k for k, (enable, _) in enumerate(state.cols) if enable]
    slot = cols[0]
    bit = state.cols[slot][1]
    return [SpareStuck(True, slot, config.logical(row, rng.randrange(config.col_mux)), bit, rng.randint(0, 1))
            for row in rng.sample(range(config.rows), count)]


@cocotb.test()
async def fail_in_a_spare_in_use(dut):
    """After a soft repair, a fail inside a spare in use is covered by a free spare of the
    other kind; with more such fails than free spares of that kind the macro is
    unrepairable, gets no new spare and keeps its repair. A retest after the second soft
    repair fails only on the unrepairable macros."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    rng = random.Random(bench.seed + 77)
    r12, r21 = 5, 7
    # each first fault set leaves one choice: a spare row on r22 and r21, a spare column on
    # r12 and r11
    faults = {
        R22: [stuck(table[R22], 45, b, 1, 3) for b in (7, 77, 140)],
        r21: [stuck(table[r21], 30, b, 0, 6) for b in (2, 50)],
        r12: [stuck(table[r12], r, 33, 1, 1) for r in (8, 50)],
        R11: [stuck(table[R11], r, 140, 0) for r in (12, 40)],
    }
    settings = RunSettings(algo=1, bg=0, select=frozenset(faults))

    result, verdicts, start, _ = await repair.run(settings, faults)
    await repair.check_analyzer(result, verdicts, start)
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after the first SOFT_REPAIR")
    for macro, kind in ((R22, "row"), (r21, "row"), (r12, "col"), (R11, "col")):
        state = repair.outputs[macro]
        bench.scoreboard.check_equal(f"macro {macro} spare in use after the first repair",
                                     (len(state.used_rows), len(state.used_cols)), (1, 0) if kind == "row" else (0, 1))


    # one fail in the spare in use of r22 and r12, which a spare of the other kind covers;
    # two in r21 and r11, which have one spare of the other kind, so they are unrepairable
    counts = {R22: 1, r12: 1, r21: 2, R11: 2}
    for macro, count in counts.items():
        await repair.set_spare_stuck(macro, spare_cell_faults(repair, macro, count, rng))
    result, verdicts, start, _ = await repair.run(settings, faults)
    for macro, count in counts.items():
        bench.scoreboard.check_equal(f"macro {macro} fails in its spare", bool(result.fails[macro]), True)
        bench.scoreboard.check_equal(f"macro {macro} model verdict", verdicts[macro].repairable, count == 1)
    await repair.check_analyzer(result, verdicts, start)
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after the second SOFT_REPAIR")

    result, verdicts, start, _ = await repair.run(settings, faults)
    bench.scoreboard.check_equal("retest after the second repair, failing macros", sorted(result.macro_fail),
                                 sorted((r21, R11)))
    await repair.check_analyzer(result, verdicts, start)
    await repair.clear_spare_stuck()
    bench.finish()


@cocotb.test()
async def every_read_fails_with_a_small_log(dut):
    """Every read of the run fails on a 2/2 macro, so the small log stops and resumes the
    run many times; log, verdict and allocation are those of the unbroken run."""
    bench, repair = await bring_up(dut)
    config = bench.mtable[R22]
    # every word of row 0: bit 0 stuck at 0 fails the reads of 1, bit 1 stuck at 1 the reads of 0
    faults = []
    for col in range(config.col_mux):
        faults += [stuck(config, 0, 0, 0, col), stuck(config, 0, 1, 1, col)]
    settings = RunSettings(algo=0, bg=0, row_first=0, row_last=0, select=frozenset({R22}))
    result, verdicts, start, stopped = await repair.run(settings, {R22: faults})
    reads = sum(1 for access in result.plans[R22].accesses() if not access.write)
    bench.scoreboard.check_equal("every read fails", len(result.fails[R22]), reads)
    bench.scoreboard.check_equal("model verdict", verdicts[R22].repairable, True)
    bench.scoreboard.check_equal("run stopped on the full log", stopped > 0 or bench.log_depth >= reads, True)
    await repair.check_analyzer(result, verdicts, start)
    bench.finish()
