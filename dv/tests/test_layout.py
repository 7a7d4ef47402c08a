import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env.faults import Fault, FaultKind, random_faults  # noqa: E402
from env.repair import FUSE_SOFT_REPAIR, RepairBench  # noqa: E402
from env.safety import SafetyBench  # noqa: E402
from env.two_port import (  # noqa: E402
    PORT_READ_DISTURB,
    PORT_WRITE_DISTURB,
    inside_indices,
    pair_fault,
    spread_indices,
    up_order,
)
from model import RunSettings  # noqa: E402

TABLE = "layout"
ALGO_MARCH_CM = 0
ALGO_TWO_PORT = 3

# macros of the layout table
PLAIN = 0
COLUMNS = 1
ROWS_RL2 = 2
BOTH = 3
TWO_PORT = 4
SPARED = (COLUMNS, ROWS_RL2, BOTH, TWO_PORT)


class LayoutRepair(RepairBench):
    """The spare pins lie inside the layout top, between the collars and the repair shells,
    and this testbench reads no signal of the design below its ports. The analyzer's
    results and the repair outputs are read through the registers instead."""

    def check_pins(self, what, expected=None):
        pass


async def bring_up(dut):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    return bench, LayoutRepair(bench)


def stuck(config, row, bit, value, col=0):
    return Fault(FaultKind.STUCK, config.logical(row, col), bit, value=value)


def fault_sets(rng, table):
    """Stuck cells laid out so that each spared macro needs its spares, a must-repair row or
    column included, and random faults of every static kind on the macro without spares."""
    plain, columns, rows, both, two_port = (table[m] for m in (PLAIN, COLUMNS, ROWS_RL2, BOTH, TWO_PORT))
    bits = rng.sample(range(columns.width), 2)
    column_rows = rng.sample(range(columns.rows), 5)
    row_pair = rng.sample(range(rows.rows), 2)
    both_row = rng.randrange(both.rows)
    both_bits = rng.sample(range(both.width), 4)
    two_port_row, two_port_cell_row = rng.sample(range(two_port.rows), 2)
    two_port_bits = rng.sample(range(two_port.width), 4)
    return {
        PLAIN: random_faults(rng, plain, 4, rng.sample(range(plain.depth), 16)),
        # two data bits failing in several rows: a must-repair spare column each
        COLUMNS: [stuck(columns, r, bits[i % 2], rng.randint(0, 1), rng.randrange(columns.col_mux))
                  for i, r in enumerate(column_rows)],
        # many bits of two rows at the last address of the macro's down elements
        ROWS_RL2: [stuck(rows, row_pair[0], b, 1, rows.col_mux - 1) for b in rng.sample(range(rows.width), 3)]
        + [stuck(rows, row_pair[1], b, 0, 0) for b in rng.sample(range(rows.width), 2)],
        # three bits of one row with two spare columns takes the spare row, and one more cell
        # elsewhere takes a spare column
        BOTH: [stuck(both, both_row, b, rng.randint(0, 1), 1) for b in both_bits[:3]]
        + [stuck(both, (both_row + 7) % both.rows, both_bits[3], 1, 2)],
        # the same on the two-port entry, whose rows are single words
        TWO_PORT: [stuck(two_port, two_port_row, b, rng.randint(0, 1)) for b in two_port_bits[:3]]
        + [stuck(two_port, two_port_cell_row, two_port_bits[3], 1)],
    }


@cocotb.test()
async def march_cm_with_faults(dut):
    """March C- through the TAP on the five macros of the layout build, with faults in the
    macro models: the log drained and compared with the model entry by entry, then the
    analyzer's verdict, coverage and new spares of every macro against the model's
    exhaustive search."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed)
    faults = fault_sets(rng, bench.mtable)
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=1, either_down=True, select=frozenset(faults))
    result, verdicts, start, _ = await repair.run(settings, faults)
    for macro in SPARED:
        bench.scoreboard.check_equal(f"model verdict of macro {macro}", verdicts[macro].repairable, True)
    bench.scoreboard.check_equal("macro 0 fails", bool(result.fails[PLAIN]), True)
    await repair.check_analyzer(result, verdicts, start)
    bench.finish()


def short_fault_sets(rng, table, last_row):
    """Stuck-at-0 cells in few words inside physical rows 0 to last_row, so that each fails
    only the two r1 reads of its word on a solid background, and every spared macro needs
    each of its spares."""
    plain, columns, rows, both, two_port = (table[m] for m in (PLAIN, COLUMNS, ROWS_RL2, BOTH, TWO_PORT))
    column_rows = rng.sample(range(last_row + 1), 2)
    column_bits = rng.sample(range(columns.width), 2)
    row_pair = rng.sample(range(last_row + 1), 2)
    both_row, cell_row = rng.sample(range(last_row + 1), 2)
    both_bits = rng.sample(range(both.width), 4)
    two_port_row, two_port_cell_row = rng.sample(range(last_row + 1), 2)
    two_port_bits = rng.sample(range(two_port.width), 4)
    return {
        PLAIN: [stuck(plain, rng.randrange(last_row + 1), rng.randrange(plain.width), 0)],
        COLUMNS: [stuck(columns, r, b, 0, rng.randrange(columns.col_mux)) for r, b in zip(column_rows, column_bits)],
        ROWS_RL2: [stuck(rows, r, b, 0, rows.col_mux - 1) for r in row_pair for b in rng.sample(range(rows.width), 2)],
        BOTH: [stuck(both, both_row, b, 0, 1) for b in both_bits[:3]] + [stuck(both, cell_row, both_bits[3], 0, 2)],
        TWO_PORT: [stuck(two_port, two_port_row, b, 0) for b in two_port_bits[:3]]
        + [stuck(two_port, two_port_cell_row, two_port_bits[3], 0)],
    }


@cocotb.test()
async def march_cm_sub_range(dut):
    """March C- through the TAP over physical rows 0 to 15 of the five macros, with stuck
    cells in the macro models inside those rows: the log against the model entry by entry,
    then the analyzer's verdict of every macro. The run and its log are short enough for a
    gate-level simulation."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed + 2)
    last_row = 15
    faults = short_fault_sets(rng, bench.mtable, last_row)
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=0, row_first=0, row_last=last_row, select=frozenset(faults))
    result, verdicts, start, _ = await repair.run(settings, faults)
    for macro in SPARED:
        bench.scoreboard.check_equal(f"model verdict of macro {macro}", verdicts[macro].repairable, True)
    bench.scoreboard.check_equal("macro 0 fails", bool(result.fails[PLAIN]), True)
    await repair.check_analyzer(result, verdicts, start)
    bench.finish()


def port_faults(rng, config, settings):
    """Read and write disturbs between neighbours of the two-port entry's order, each
    sensitized by a concurrent read, and a stuck cell elsewhere."""
    positions = up_order(config, settings)
    pairs = spread_indices(rng, inside_indices(positions, settings.col_fast), 4)
    kinds = (PORT_READ_DISTURB, PORT_WRITE_DISTURB, PORT_READ_DISTURB, PORT_WRITE_DISTURB)
    faults = [pair_fault(rng, kind, config, positions, index) for kind, index in zip(kinds, pairs)]
    used = {position[2] for index in pairs for position in positions[index:index + 2]}
    free = [address for address in range(config.depth) if address not in used]
    faults.append(Fault(FaultKind.STUCK, rng.choice(free), rng.randrange(config.width), value=rng.randint(0, 1)))
    return faults


@cocotb.test()
async def two_port_march_with_faults(dut):
    """The built-in two-port March C- through the TAP on the five macros, with port disturbs
    on the two-port entry and stuck cells on the others: the log, concurrent reads
    included, against the model entry by entry, then the analyzer's verdict, coverage and
    new spares of every macro against the model's exhaustive search."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed + 4)
    # one column select, so a column-fast order visits the words as a row-fast one does
    for bg, either_down in ((1, False), (2, True)):
        settings = RunSettings(algo=ALGO_TWO_PORT, bg=bg, either_down=either_down,
                               select=frozenset(range(len(bench.mtable))))
        faults = fault_sets(rng, bench.mtable)
        faults[TWO_PORT] = port_faults(rng, bench.mtable[TWO_PORT], settings)
        result, verdicts, start, _ = await repair.run(settings, faults)
        concurrent = [entry for entry in result.entries() if entry.concurrent and entry.macro == TWO_PORT]
        bench.scoreboard.check_equal(f"concurrent fails of macro {TWO_PORT} (background {bg})",
                                     bool(concurrent), True)
        await repair.check_analyzer(result, verdicts, start)
    bench.finish()


@cocotb.test()
async def soft_repair_through_the_shells(dut):
    """Stuck cells that need every spare row and column, soft repair from the analyzer's
    allocation, then a retest through the repair shells: the spared macros pass and the
    macro without spares still fails."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed + 1)
    faults = fault_sets(rng, bench.mtable)
    faults[PLAIN] = [stuck(bench.mtable[PLAIN], rng.randrange(bench.mtable[PLAIN].rows), 5, 1)]
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=2, select=frozenset(faults))
    result, verdicts, start, _ = await repair.run(settings, faults)
    await repair.check_analyzer(result, verdicts, start)

    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=0, either_down=True, select=frozenset(faults))
    result, verdicts, start, _ = await repair.run(settings, faults)
    bench.scoreboard.check_equal("failing macros after the soft repair", sorted(result.macro_fail), [PLAIN])
    await repair.check_analyzer(result, verdicts, start)
    bench.finish()


@cocotb.test()
async def functional_whole_words(dut):
    """The functional port of the layout build has no write mask. Whole words written through
    it to every macro are read back through it, and the backdoor shows every bit of the
    macro word known, spare columns included. A write with a partial mask is refused by the
    driver, because the testbench has no mask port to carry it."""
    bench, _ = await bring_up(dut)
    rng = random.Random(bench.seed + 3)
    bench.scoreboard.check_equal("func_mask port on the testbench", hasattr(dut, "func_mask"), False)
    try:
        await bench.func.write(PLAIN, 0, 0, mask=1)
        bench.scoreboard.error("write with a partial mask was driven")
    except ValueError:
        pass

    for macro, config in enumerate(bench.mtable):
        width_mask = (1 << config.width) - 1
        addresses = rng.sample(range(config.depth), 8)
        for pattern in range(2):
            words = {address: rng.getrandbits(config.width) for address in addresses}
            if pattern:
                words = {address: word ^ width_mask for address, word in words.items()}
            for address, word in words.items():
                await bench.func.write(macro, address, word)
            for address, word in words.items():
                _, read = await bench.func.read(macro, address)
                bench.scoreboard.check_equal(f"macro {macro} word {address} read", read, word)
                stored = await bench.faults.peek(macro, address)
                if stored is None:
                    bench.scoreboard.error(f"macro {macro} word {address}: unknown bits in the macro word")
                else:
                    bench.scoreboard.check_equal(f"macro {macro} word {address} stored", stored & width_mask, word)
    bench.finish()
