import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env.ecc_words import EccWords  # noqa: E402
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
from model import ECC_RAW, ECC_THROUGH, RunSettings, ecc  # noqa: E402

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

# width of func_wdata and func_rdata of the layout top
FUNC_DATA_W = 62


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


def expect(bench, what, condition):
    """A property of the stimulus, taken from the model, that the test relies on."""
    bench.scoreboard.check_equal(f"model: {what}", bool(condition), True)


def ecc_faulty_words(rng, config, free):
    """Data for two words of an ECC entry and stuck cells against their code words: one
    cell in the first, which the code corrects, and two in the second, which it cannot."""
    d = config.data_width
    single, double = rng.sample(free, 2)
    words = {single: rng.getrandbits(d), double: rng.getrandbits(d)}
    faults = []
    for address, bits in ((single, rng.sample(range(config.width), 1)), (double, rng.sample(range(config.width), 2))):
        raw = ecc.encode(d, words[address])
        faults += [Fault(FaultKind.STUCK, address, bit, value=1 - ((raw >> bit) & 1)) for bit in bits]
    return words, faults


def ecc_words(bench, rng, macro):
    """The owner of the ECC entry, with ten addresses: eight for clean words and two for the
    faulty words of ecc_faulty_words."""
    config = bench.mtable[macro]
    addresses = rng.sample(range(config.depth), 10)
    faulty, faults = ecc_faulty_words(rng, config, addresses[8:])
    return EccWords(bench, macro, rng, FUNC_DATA_W, faults), addresses[:8], faulty


async def ecc_whole_words(bench, rng, owner, addresses, faulty):
    """The ECC entry takes D-bit words. Bits from D up on func_wdata are ignored, the macro
    stores the code word over all W bits, and a read returns the corrected data one cycle
    after RL with bits from D up at 0. A word with one stuck cell reads corrected with
    func_ecc_corrected, and one with two reads as stored with func_ecc_uncorrectable."""
    macro = owner.macro
    config = owner.config
    d = config.data_width
    await owner.program_faults()
    for pattern in range(2):
        data = {address: rng.getrandbits(d) for address in addresses}
        if pattern:
            data = {address: word ^ config.data_mask for address, word in data.items()}
        await owner.write(data)
        reads = await owner.read(list(data), f"pattern {pattern}")
        expect(bench, "clean words read without a flag", not any(r.corrected or r.uncorrectable for r in reads))
        for address, word in data.items():
            stored = await bench.faults.peek(macro, address)
            if stored is None:
                bench.scoreboard.error(f"macro {macro} word {address}: unknown bits in the macro word")
            else:
                bench.scoreboard.check_equal(f"macro {macro} word {address} stored", stored & config.width_mask,
                                             ecc.encode(d, word))

    await owner.write(faulty)
    reads = await owner.read(list(faulty), "stuck cells")
    expect(bench, "one stuck cell corrected, two uncorrectable",
           [(r.corrected, r.uncorrectable) for r in reads] == [(1, 0), (0, 1)])


@cocotb.test()
async def functional_whole_words(dut):
    """The functional port of the layout build has no write mask. Whole words written through
    it to every macro are read back through it, and the backdoor shows every bit of the
    macro word known, spare columns included. A write with a partial mask is refused by the
    driver, because the testbench has no mask port to carry it. The ECC entry takes words
    through the code (ecc_whole_words). The flags rise only for its reads of faulty words,
    whose events reach the error record and, for the uncorrectable one, the fault report."""
    bench, _ = await bring_up(dut)
    rng = random.Random(bench.seed + 3)
    ecc_rng = random.Random(bench.seed + 6)
    (ecc_macro,) = [config.index for config in bench.mtable if config.ecc]
    owner, ecc_addresses, faulty = ecc_words(bench, ecc_rng, ecc_macro)
    bench.scoreboard.check_equal("func_mask port on the testbench", hasattr(dut, "func_mask"), False)
    try:
        await bench.func.write(PLAIN, 0, 0, mask=1)
        bench.scoreboard.error("write with a partial mask was driven")
    except ValueError:
        pass

    for macro, config in enumerate(bench.mtable):
        if config.ecc:
            await ecc_whole_words(bench, ecc_rng, owner, ecc_addresses, faulty)
            continue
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

    owner.check_flags("functional reads of every macro")
    await owner.check_record("after the functional reads", safety=True)
    bench.finish()


@cocotb.test()
async def ecc_entry_raw_and_through(dut):
    """The ECC entry in raw mode with a stuck data bit and a stuck check bit in two rows: the
    log over all raw bits against the model entry by entry, both spare rows allocated, soft
    repair and a raw retest that passes. Then one stuck cell in another row in through mode:
    only info entries of class corrected with the cell's syndrome, the pass kept, the entry
    not analysed with the repaired rows kept, and a soft repair that changes nothing."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed + 5)
    config = bench.mtable[ROWS_RL2]
    d = config.data_width
    data_row, check_row, cell_row = rng.sample(range(config.rows), 3)
    data_bit = rng.randrange(d)
    check_bit = d + rng.randrange(config.width - d)
    faults = {ROWS_RL2: [
        stuck(config, data_row, data_bit, rng.randint(0, 1), rng.randrange(config.col_mux)),
        stuck(config, check_row, check_bit, rng.randint(0, 1), rng.randrange(config.col_mux)),
    ]}

    raw = RunSettings(algo=ALGO_MARCH_CM, bg=1, either_down=True, select=frozenset(faults), ecc=ECC_RAW)
    result, verdicts, start, _ = await repair.run(raw, faults)
    fails = result.fails[ROWS_RL2]
    expect(bench, "raw mode fails on the data bit", any((f.fail_bits >> data_bit) & 1 for f in fails))
    expect(bench, "raw mode fails on the check bit", any((f.fail_bits >> check_bit) & 1 for f in fails))
    expect(bench, "raw entries carry no syndrome, class or info",
           all(not (f.syndrome or f.ecc_class or f.info) for f in fails))
    expect(bench, "analysed in raw mode and repairable with both spare rows",
           verdicts[ROWS_RL2].analysed and verdicts[ROWS_RL2].repairable and len(verdicts[ROWS_RL2].rows) == 2)
    await repair.check_analyzer(result, verdicts, start)

    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    result, verdicts, start, _ = await repair.run(raw, faults)
    bench.scoreboard.check_equal("model: fails of the raw retest after the soft repair", result.fails[ROWS_RL2], [])
    await repair.check_analyzer(result, verdicts, start)
    repaired = dict(repair.outputs)

    cell_bit = rng.randrange(d)
    faults[ROWS_RL2].append(stuck(config, cell_row, cell_bit, rng.randint(0, 1), rng.randrange(config.col_mux)))
    through = RunSettings(algo=ALGO_MARCH_CM, bg=0, select=frozenset(faults), ecc=ECC_THROUGH)
    result, verdicts, start, _ = await repair.run(through, faults)
    fails = result.fails[ROWS_RL2]
    expect(bench, "through mode logs the cell", fails)
    expect(bench, "every entry is info of class corrected with the cell's column and no failing bit",
           all(f.info and f.ecc_class == ecc.CLASS_CORRECTED and f.fail_bits == 0
               and f.syndrome == ecc.columns(d)[cell_bit] for f in fails))
    expect(bench, "controller 0 passes and MACRO_FAIL stays clear",
           result.ctrl_pass[config.ctrl] and ROWS_RL2 not in result.macro_fail)
    expect(bench, "not analysed in through mode", not verdicts[ROWS_RL2].analysed)
    await repair.check_analyzer(result, verdicts, start)
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    bench.scoreboard.check_equal("model: SOFT_REPAIR after a through-mode run keeps the repair",
                                 repair.outputs == repaired, True)
    bench.log.info("ECC entry: data bit %d in row %d, check bit %d in row %d, through-mode cell bit %d in row %d, "
                   "%d info entries", data_bit, data_row, check_bit, check_row, cell_bit, cell_row, len(fails))
    bench.finish()
