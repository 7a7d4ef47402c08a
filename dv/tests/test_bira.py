import random
import sys
from collections import Counter
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind, random_faults  # noqa: E402
from env.repair import FUSE_SOFT_REPAIR, RepairBench  # noqa: E402
from env.program import program  # noqa: E402
from model import RunSettings, failing_cells, must_repair_steps  # noqa: E402
from model.lane import COMPARE_LATENCY  # noqa: E402
from model.repair import SpareStuck  # noqa: E402

TABLE = "bira"
ROUNDS = 2
# macro indices of the bira table: rNM has N spare rows and M spare columns
R01 = 1
R02 = 2
R10 = 3
R11 = 4
R12 = 5
R20 = 6
R21 = 7
R22 = 8
ALGO_MARCH_CM = 0
ALGO_PROG = 2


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


# Must-repair with no spare of its kind left
# ------------------------------------------
#
# Every case is a set of stuck-at cells given by physical row, column select and data bit.
# March C- reads every cell as 0 and as 1, so each stuck cell fails, and the failing cells
# of the run are exactly the stuck cells. The cells of one word share a stuck value, so
# every failing read of the word logs them in one entry. With BG 0 in row-fast order a
# cell stuck at 1 first fails in the first up element and one stuck at 0 in the second,
# each in up order (column select, then physical row), which sets the order in which the
# analyzer meets them. The model's must_repair_steps follows the specification's rules in
# that order; the tests use it only to check that a stimulus reaches the outcome it is
# meant for, and compare the design with the model's exhaustive search.


@dataclass(frozen=True)
class MustCase:
    """Stuck words of one macro. Each word is (physical row, column select, stuck value,
    data bits). kind is the spare that earlier must-repairs use up and the shape of the
    fault set: 'row' for a row with more failing data bits than spare columns, 'col' for a
    data bit failing in more rows than spare rows. near is the (row, bit) cell that the
    repairable near miss leaves out.

    Once no spare column is free, every failing cell outside the spares is in a row over
    the free spare columns, so a 'col' case ends on a must-repair row and column at once.
    The specification does not say which of the two the analyzer takes first, and the
    verdict does not depend on it; must_repair_steps takes rows first and so records the
    end of a 'col' case as a row."""

    macro: int
    kind: str
    words: tuple
    near: tuple
    what: str

    def faults(self, config, near=False):
        faults = []
        for row, col, value, bits in self.words:
            for bit in bits:
                if near and (row, bit) == self.near:
                    continue
                faults.append(stuck(config, row, bit, value, col))
        cells = sum(len(word[3]) for word in self.words)
        assert len(faults) == cells - int(near), f"{self.what}: near miss cell {self.near} not in the case"
        assert len(faults) <= 16, f"{self.what}: {len(faults)} faults do not fit the fault table"
        return faults


def must_repair_outcome(bench, case, fails, plan, near, shape=True, start=None):
    """Checks that the stimulus of a case does what it is meant for, by the model and the
    specification's must-repair rules over the spares free at START (every spare without
    start): every free spare of the case's kind goes to an earlier must-repair; the full
    case then meets a must-repair with no spare left and is unrepairable by the exhaustive
    search; the near miss meets none and is repairable. With shape, the full case also has
    a row (or data bit) outside the spares taken with more failing cells than the free
    spares of the other kind."""
    config = bench.mtable[case.macro]
    name = f"{case.what} ({'near miss' if near else 'unrepairable'})"
    cells = failing_cells(fails)
    used_rows = set(start.used_rows) if start else set()
    used_cols = set(start.used_cols) if start else set()
    # the rules below count free spares only, so no fail may need a spare in use
    in_use = [(r, b) for r, b in cells if r in used_rows or b in used_cols]
    assert not in_use, f"{name}: fails in spares in use {in_use}"
    free_rows = config.spare_rows - len(used_rows)
    free_cols = config.spare_cols - len(used_cols)
    steps = must_repair_steps(fails, free_rows, free_cols)
    spares = free_rows if case.kind == "row" else free_cols
    taken = [address for _, kind, address in steps if kind == case.kind and address is not None]
    short = [step for step in steps if step[2] is None]
    bench.log.info("%s, macro %d: %d fails, %d/%d spares free, must-repair steps %s, model %s", name, case.macro,
                   len(fails), free_rows, free_cols, steps, plan)
    assert fails, f"{name}: the model logs no fail"
    assert len(taken) == spares, f"{name}: must-repair takes {taken} of {spares} free spares of its kind"
    if case.kind == "row":
        over = [r for r, n in Counter(r for r, _ in cells).items() if n > free_cols and r not in taken]
    else:
        over = [b for b, n in Counter(b for _, b in cells).items() if n > free_rows and b not in taken]
    if near:
        assert plan.repairable, f"{name}: the model finds the near miss unrepairable"
        assert not short, f"{name}: must-repair beyond the spares in the near miss: {steps}"
    else:
        assert not plan.repairable, f"{name}: the model finds a repair {plan}"
        assert short, f"{name}: no must-repair beyond the spares: {steps}"
        assert over or not shape, f"{name}: no {case.kind} over the free spares of the other kind outside those taken"
    return steps


async def must_repair_rounds(bench, repair, rounds, kept=None):
    """Each round runs March C- with the full cases on their macros, every one unrepairable,
    then with the near misses, every one repairable, from the repair outputs that the
    bench expects. kept holds further faults of a macro that stay in every run. Each run
    compares the whole log with the model entry by entry, and the verdict, the coverage and
    the number of new spares of every macro with the model's exhaustive search."""
    kept = kept or {}
    for cases in rounds:
        macros = [case.macro for case in cases]
        assert len(set(macros)) == len(macros), "one case per macro in a run"
        for near in (False, True):
            faults = {case.macro: kept.get(case.macro, []) + case.faults(bench.mtable[case.macro], near)
                      for case in cases}
            settings = RunSettings(algo=ALGO_MARCH_CM, bg=0, select=frozenset(faults))
            result, verdicts, start = repair.predict(settings, faults)
            for case in cases:
                must_repair_outcome(bench, case, result.fails[case.macro], verdicts[case.macro], near,
                                    start=start[case.macro])
            result, verdicts, start, _ = await repair.run(settings, faults)
            for case in cases:
                bench.scoreboard.check_equal(f"{case.what}: model verdict ({'near miss' if near else 'full'})",
                                             verdicts[case.macro].repairable, near)
            await repair.check_analyzer(result, verdicts, start)


@cocotb.test()
async def must_repair_row_with_no_spare_row(dut):
    """A macro with no spare row and a row with more failing data bits than its spare
    columns is unrepairable, and repairable with one failing bit fewer in that row. In the
    first round the row's bits fail in one word, in the second in two words, so that the
    first word's bits take spare columns before the row is over them."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    assert table[R01].spare_rows == 0 and table[R02].spare_rows == 0
    rounds = [
        [
            MustCase(R01, "row", ((20, 1, 1, (3, 11)),), (20, 11),
                     "r01: two bits of a row in one word, one spare column"),
            MustCase(R02, "row", ((9, 2, 1, (0, 17, 35)),), (9, 17),
                     "r02: three bits of a row in one word, two spare columns"),
        ],
        [
            MustCase(R01, "row", ((20, 0, 1, (3,)), (20, 1, 0, (11,))), (20, 11),
                     "r01: a row's bits in two words, the first takes the spare column"),
            MustCase(R02, "row", ((40, 0, 1, (4,)), (40, 3, 0, (5, 6))), (40, 6),
                     "r02: a row's bits in two words, the first takes a spare column"),
        ],
    ]
    await must_repair_rounds(bench, repair, rounds)
    bench.finish()


@cocotb.test()
async def must_repair_row_after_the_last_spare_row(dut):
    """Earlier must-repair rows take every spare row, then another row has more failing data
    bits than the spare columns: unrepairable. The near miss has one failing bit fewer in
    that row, which the spare columns cover. Rows of the earlier must-repairs fail in one
    word or gather their bits over several words in the analyzer's table."""
    bench, repair = await bring_up(dut)
    cases = [
        MustCase(R10, "row", ((5, 2, 1, (3,)), (40, 6, 0, (9,))), (40, 9),
                 "r10: one failing bit takes the spare row, then a second row"),
        MustCase(R11, "row", ((4, 0, 1, (5, 6)), (9, 0, 0, (7, 140))), (9, 140),
                 "r11: a row of two bits takes the spare row, then a second one"),
        MustCase(R12, "row", ((12, 1, 1, (0, 30, 71)), (50, 0, 0, (1, 2, 3))), (50, 2),
                 "r12: a row of three bits takes the spare row, then a second one"),
        MustCase(R20, "row", ((1, 3, 1, (4,)), (2, 0, 1, (9,)), (3, 2, 0, (17,))), (3, 17),
                 "r20: two rows take both spare rows, then a third"),
        MustCase(R21, "row", ((3, 0, 1, (1,)), (3, 5, 1, (2,)), (45, 1, 1, (20,)), (45, 4, 1, (21,)),
                              (30, 2, 0, (10, 60))), (30, 60),
                 "r21: two rows gathered over two words take both spare rows, then a third"),
        MustCase(R22, "row", ((7, 1, 1, (3, 90, 143)), (8, 2, 1, (10,)), (8, 0, 1, (11,)), (8, 3, 1, (100,)),
                              (60, 0, 0, (50, 51, 52))), (60, 51),
                 "r22: two rows of three bits take both spare rows, then a third"),
    ]
    for case in cases:
        assert bench.mtable[case.macro].spare_rows > 0
    await must_repair_rounds(bench, repair, [cases])
    bench.finish()


@cocotb.test()
async def must_repair_column_with_no_spare_column(dut):
    """A macro with no spare column and a data bit failing in more rows than its spare rows
    is unrepairable, and repairable with one failing row fewer."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    assert table[R10].spare_cols == 0 and table[R20].spare_cols == 0
    rounds = [
        [
            MustCase(R10, "col", ((5, 0, 1, (7,)), (40, 3, 0, (7,))), (40, 7),
                     "r10: a data bit failing in two rows, one spare row"),
            MustCase(R20, "col", ((3, 1, 1, (23,)), (30, 2, 1, (23,)), (60, 3, 0, (23,))), (30, 23),
                     "r20: a data bit failing in three rows, two spare rows"),
        ],
        [
            MustCase(R10, "col", ((0, 7, 0, (39,)), (63, 7, 0, (39,))), (0, 39),
                     "r10: the top data bit failing in the first and the last row"),
            MustCase(R20, "col", ((0, 0, 1, (0,)), (1, 0, 1, (0,)), (2, 0, 1, (0,))), (2, 0),
                     "r20: data bit 0 failing in three adjacent rows"),
        ],
    ]
    await must_repair_rounds(bench, repair, rounds)
    bench.finish()


@cocotb.test()
async def must_repair_column_after_the_last_spare_column(dut):
    """Earlier must-repair columns take every spare column, then another data bit fails in
    more rows than the spare rows: unrepairable. The near miss has one failing row fewer
    for that bit, which the spare rows cover. On r22 that bit's first two rows wait in the
    analyzer's table while the other two bits take both spare columns."""
    bench, repair = await bring_up(dut)
    cases = [
        MustCase(R01, "col", ((5, 0, 1, (3,)), (7, 1, 0, (9,))), (7, 9),
                 "r01: a failing bit takes the spare column, then a second bit"),
        MustCase(R02, "col", ((1, 0, 1, (4,)), (2, 1, 1, (4,)), (10, 2, 1, (5,)), (11, 3, 1, (5,)), (20, 0, 0, (6,))),
                 (20, 6), "r02: two bits take both spare columns, then a third"),
        MustCase(R11, "col", ((2, 0, 1, (140,)), (3, 0, 1, (140,)), (10, 0, 0, (0,)), (11, 0, 0, (0,))), (11, 0),
                 "r11: a bit in two rows takes the spare column, then a second one"),
        MustCase(R12, "col", ((8, 0, 1, (5,)), (9, 1, 1, (5,)), (20, 0, 1, (6,)), (21, 1, 1, (6,)), (30, 0, 0, (70,)),
                              (31, 1, 0, (70,))), (31, 70),
                 "r12: two bits in two rows each take both spare columns, then a third"),
        MustCase(R21, "col", ((0, 0, 1, (12,)), (33, 3, 1, (12,)), (63, 7, 1, (12,)), (5, 1, 0, (40,)),
                              (20, 2, 0, (40,)), (50, 6, 0, (40,))), (50, 40),
                 "r21: a bit in three rows takes the spare column, then a second one"),
        MustCase(R22, "col", ((1, 0, 1, (100,)), (2, 0, 1, (100,)), (3, 0, 1, (0,)), (4, 0, 1, (0,)), (5, 0, 1, (0,)),
                              (6, 0, 1, (143,)), (7, 0, 1, (143,)), (8, 0, 1, (143,)), (9, 0, 1, (100,))), (9, 100),
                 "r22: two bits in three rows each take both spare columns, then a third"),
    ]
    for case in cases:
        assert bench.mtable[case.macro].spare_cols > 0
    await must_repair_rounds(bench, repair, [cases])
    bench.finish()


@cocotb.test()
async def must_repair_with_the_spares_of_its_kind_in_use(dut):
    """The spares in use at START are not free. A first run's must-repairs take every spare
    row of r11 and r22 and every spare column of r12 and r21, and a soft repair puts them in
    use, with their faults kept. In the next run a row over the free spare columns (or a
    data bit failing in more rows than the free spare rows) finds no free spare of its
    kind: unrepairable, and repairable with one fail fewer."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    first = {
        R11: [stuck(table[R11], 4, b, 1) for b in (5, 6)],
        R22: [stuck(table[R22], 7, b, 1, 1) for b in (3, 90, 143)]
        + [stuck(table[R22], 8, b, 0, 2) for b in (10, 11, 100)],
        R12: [stuck(table[R12], r, 5, 1, r % 2) for r in (8, 9)] + [stuck(table[R12], r, 6, 0, 1) for r in (20, 21)],
        R21: [stuck(table[R21], r, 12, 1, c) for r, c in ((0, 0), (33, 3), (63, 7))],
    }
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=0, select=frozenset(first))
    result, verdicts, start, _ = await repair.run(settings, first)
    await repair.check_analyzer(result, verdicts, start)
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after SOFT_REPAIR")
    for macro in (R11, R22):
        assert len(repair.outputs[macro].used_rows) == table[macro].spare_rows, repair.outputs[macro]
    for macro in (R12, R21):
        assert len(repair.outputs[macro].used_cols) == table[macro].spare_cols, repair.outputs[macro]

    cases = [
        MustCase(R11, "row", ((9, 0, 0, (7, 140)),), (9, 140),
                 "r11: its spare row in use, a row of two bits over the spare column"),
        MustCase(R22, "row", ((60, 0, 0, (50, 51, 52)),), (60, 51),
                 "r22: both spare rows in use, a row of three bits over the spare columns"),
        MustCase(R12, "col", ((30, 0, 0, (70,)), (31, 1, 0, (70,))), (31, 70),
                 "r12: both spare columns in use, a bit failing in two rows with one spare row"),
        MustCase(R21, "col", ((5, 1, 0, (40,)), (20, 2, 0, (40,)), (50, 6, 0, (40,))), (50, 40),
                 "r21: its spare column in use, a bit failing in three rows with two spare rows"),
    ]
    await must_repair_rounds(bench, repair, [cases], kept=first)
    bench.finish()


def _bit(value, index):
    text = str(value)
    char = text[len(text) - 1 - index]
    return int(char) if char in "01" else None


class ReadMonitor:
    """clk cycle of every read on the pins of the watched macros, sampled on the falling
    edge of clk, where the macro takes its pins on the next rising edge."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = tuple(macros)
        self.reads = {macro: [] for macro in self.macros}
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while self.running:
            await FallingEdge(dut.clk)
            ce = dut.mem_ce.value
            we = dut.mem_we.value
            for macro in self.macros:
                if _bit(ce, macro) == 1 and _bit(we, macro) == 0:
                    self.reads[macro].append(self.bench.cycle())

    def stop(self):
        self.running = False


def words(row, bits, value=1, col=0):
    return ((row, col, value, tuple(bits)),)


# Failing words for one read element over rows 0, 1, 2, ... at column select 0, which the
# lane reads in back-to-back cycles. In each, a few fails lead to must-repair allocations
# of every spare, several from one fail; the fail after them (the fatal row) is a row over
# the spare columns with no spare row left, and arrives while the analyzer still places the
# fails before it. The rows after it fail only in data bits that the new spare columns
# cover. The near miss leaves out the fatal row.
QUEUE_CASES = (
    # two rows in bits 2 and 6, then row 3 over the spare columns: it takes a spare row, so
    # bits 2 and 6 fail in two rows for the one spare row left and take both spare columns,
    # and row 2's single bit then takes the last spare row: four allocations from one fail
    MustCase(R22, "row", words(0, (2, 6)) + words(1, (2, 6)) + words(2, (12,)) + words(3, (2, 5, 14))
             + words(4, (24,)) + sum((words(r, ((2,), (6,))[r % 2]) for r in range(5, 12)), ()), (4, 24),
             "r22: a cascade of four allocations, then a row with no spare left"),
    # row 2 over the spare column takes a spare row, so bit 3 in rows 0 and 1 takes the spare
    # column, and row 3 takes the last spare row
    MustCase(R21, "row", words(0, (3,)) + words(1, (3,)) + words(2, (7, 9)) + words(3, (11,)) + words(4, (12,))
             + sum((words(r, (3,)) for r in range(5, 12)), ()), (4, 12),
             "r21: three allocations in two fails, then a row with no spare left"),
    # row 1 with three bits takes the spare row, so bits 5 and 6 of row 0 take both spare
    # columns: three allocations from one fail
    MustCase(R12, "row", words(0, (5, 6)) + words(1, (5, 6, 7)) + words(2, (8,))
             + sum((words(r, ((5,), (6,))[r % 2]) for r in range(3, 12)), ()), (2, 8),
             "r12: three allocations from one fail, then a row with no spare left"),
)
# one read element that fails back to back, then two reads of every address in down order,
# so that every failing word fails twice in a row after the verdict is settled
QUEUE_PROGRAM = "up(w0) up(r0) down(r0,r0)"


@cocotb.test()
async def must_repair_beyond_the_spares_with_fails_waiting(dut):
    """Fails arrive in back-to-back clk cycles while the analyzer allocates must-repair
    spares, several from one fail, and the next fail is a must-repair row with no spare
    left: unrepairable, with more fails waiting behind it and following it. The near miss
    without that fail is repairable, and the fails behind it fall in the new spares.

    Each case runs alone, so its lane is the only busy lane of its controller and holds the
    credit pool from its start, and no other lane fails: by Stop and resume the run clock
    then does not stop before the controller's log is full, which its first twelve fails
    do not reach (four log entries, R credits and the fail FIFO). The clk cycles of the
    reads on the macro pins show that the failing reads from the first allocation to three
    fails past the fatal one are as far apart as in the model, back to back in the full
    case."""
    bench, repair = await bring_up(dut)
    prog_words = program(QUEUE_PROGRAM)
    for case in QUEUE_CASES:
        macro = case.macro
        config = bench.mtable[macro]
        await bench.load_program(config.ctrl, prog_words)
        settings = RunSettings(algo=ALGO_PROG, bg=0, select=frozenset({macro}),
                               programs={config.ctrl: list(prog_words)})
        for near in (False, True):
            name = f"{case.what} ({'near miss' if near else 'full'})"
            faults = {macro: case.faults(config, near)}
            result, verdicts, _ = repair.predict(settings, faults)
            fails = result.fails[macro]
            steps = must_repair_outcome(bench, case, fails, verdicts[macro], near, shape=False)
            # from the fail of the first allocation to three fails past the last step (the
            # fatal one in the full case)
            first = min(index for index, _, _ in steps)
            last = min(max(index for index, _, _ in steps) + 3, len(fails) - 1)
            stamps = [f.stamp for f in fails[first:last + 1]]
            assert near or stamps == list(range(stamps[0], stamps[0] + len(stamps))), (
                f"{name}: fails {first} to {last} not in back-to-back run cycles: {stamps}")

            monitor = ReadMonitor(bench, (macro,))
            result, verdicts, start, stopped = await repair.run(settings, faults)
            monitor.stop()
            bench.scoreboard.check_equal(f"{name}: model verdict", verdicts[macro].repairable, near)
            # the k-th read on the pins is the k-th read of the model's plan
            reads = [a.cycle for a in result.plans[macro].accesses(result.lanes[macro].start) if not a.write]
            seen = monitor.reads[macro]
            bench.scoreboard.check_equal(f"{name}: reads on the macro pins", len(seen), len(reads))
            if len(seen) == len(reads):
                clk_of_read = dict(zip(reads, seen))
                clk = [clk_of_read[f.stamp - config.read_latency - COMPARE_LATENCY] for f in fails[first:last + 1]]
                bench.log.info("%s: failing reads %d to %d in clk cycles %s, the run stopped %d times",
                               name, first, last, clk, stopped)
                # no stop of the run clock between them: the clk cycles are as far apart as
                # the run cycles of the model
                bench.scoreboard.check_equal(f"{name}: clk cycles between the failing reads {first} to {last}",
                                             [b - a for a, b in zip(clk, clk[1:])],
                                             [b - a for a, b in zip(stamps, stamps[1:])])
            await repair.check_analyzer(result, verdicts, start)
    bench.finish()
