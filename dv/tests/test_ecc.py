import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.faults import STATIC_KINDS, Fault, FaultKind, random_faults  # noqa: E402
from env.functional import ADDR_W, DATA_W, _bit, _field  # noqa: E402
from env.program import program  # noqa: E402
from env.repair import FUSE_PROGRAM, FUSE_SOFT_REPAIR, RepairBench  # noqa: E402
from model import ECC_INJECT1, ECC_INJECT2, ECC_RAW, ECC_THROUGH, RunSettings, ecc, verdict  # noqa: E402
from model import fuse as fuse_model  # noqa: E402

TABLE = "ecc"
ALGO_MARCH_CM = 0
ALGO_MARCH_X = 1
ALGO_PROG = 2
ALGO_MARCH_CM_2P = 3
BG_SOLID = 0
BG_CHECKER = 1
BG_WALK1 = 4
BG_WALK0 = 5
MODE_NAMES = {ECC_RAW: "raw", ECC_THROUGH: "through", ECC_INJECT1: "single injection", ECC_INJECT2: "double injection"}
# kinds whose two faults on one word make a double error in the reads of that word
CELL_KINDS = (FaultKind.STUCK, FaultKind.TRANS_UP, FaultKind.TRANS_DOWN, FaultKind.READ_DESTRUCTIVE,
              FaultKind.RETENTION)
# pauses far longer than every retention time that random_faults draws (50 to 400)
RETENTION_PROGRAM = "either(w0) pause(2000) up(r0,w1) pause(2000) down(r1,w0) either(r0)"


async def bring_up(dut, watchdog_cycles=4_000_000):
    bench = Bench(dut, TABLE, watchdog_cycles=watchdog_cycles)
    await bench.start()
    repair = RepairBench(bench)
    await repair.restore_blank()
    return bench, repair


def macro_index(bench, name):
    return bench.mtable.by_name(name).index


def stuck(config, row, bit, value, col=0):
    return Fault(FaultKind.STUCK, config.logical(row, col), bit, value=value)


def same_word_pair(rng, config, kind, address):
    """Two faults of one cell kind on two raw bits of one word, with one value."""
    first, second = rng.sample(range(config.width), 2)
    value = rng.randint(0, 1)
    cycles = rng.randint(50, 400)
    return [Fault(kind, address, bit, value=value, cycles=cycles) for bit in (first, second)]


def entries_of(result, macros):
    return [entry for log in result.logs.values() for entry in log if entry.macro in macros]


CLASS_NAMES = {ecc.CLASS_NONE: "none", ecc.CLASS_CORRECTED: "corrected", ecc.CLASS_UNCORRECTABLE: "uncorrectable"}


def describe(result, macros):
    """Entry count by macro and class, for the log."""
    counts = {}
    for entry in entries_of(result, macros):
        key = (entry.macro, "info" if entry.info else CLASS_NAMES.get(entry.ecc_class, str(entry.ecc_class)))
        counts[key] = counts.get(key, 0) + 1
    return counts


def expect(bench, what, condition):
    """A property of the stimulus, taken from the model, that the test relies on."""
    bench.scoreboard.check_equal(f"model: {what}", bool(condition), True)


class WriteMonitor:
    """Every test write of a few macros as (address, word, mask) on the write pins, taken at
    the falling edge of clk while the macro's func_stall is high."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = sorted(macros)
        self.writes = {m: [] for m in self.macros}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            ce = str(dut.mem_ce.value)
            we = stall = addr = wdata = mask = None
            for macro in self.macros:
                if _bit(ce, macro) != 1:
                    continue
                we = str(dut.mem_we.value) if we is None else we
                stall = str(dut.func_stall.value) if stall is None else stall
                if _bit(we, macro) != 1 or _bit(stall, macro) != 1:
                    continue
                addr = str(dut.mem_addr.value) if addr is None else addr
                wdata = str(dut.mem_wdata.value) if wdata is None else wdata
                mask = str(dut.mem_mask.value) if mask is None else mask
                self.writes[macro].append((_field(addr, macro, ADDR_W), _field(wdata, macro, DATA_W),
                                           _field(mask, macro, DATA_W)))

    def stop(self):
        self.task.cancel()


def check_writes(bench, result, monitor, what):
    """The words on the write pins against the model's: the encoded D-bit background with
    the injected bits inverted on an ECC entry in modes 1 to 3, every mask bit below W set."""
    for macro in monitor.macros:
        config = bench.mtable[macro]
        expected = [(a.addr, a.data) for a in result.plans[macro].accesses(result.lanes[macro].start) if a.write]
        seen = monitor.writes[macro]
        words = [(addr, None if word is None else word & config.width_mask) for addr, word, _ in seen]
        name = f"{what}, macro {macro}"
        bench.scoreboard.check_equal(f"{name}: test writes", len(seen), len(expected))
        first = next((k for k, (a, b) in enumerate(zip(words, expected)) if a != b), None)
        if first is not None:
            bench.scoreboard.error(f"{name}: write {first} is (addr, word) {words[first]}, the model's "
                                   f"{expected[first]}")
        full = config.width_mask
        partial = [k for k, (_, _, mask) in enumerate(seen) if mask is None or mask & full != full]
        bench.scoreboard.check_equal(f"{name}: writes without every mask bit below W", partial[:4], [])


async def run_checked(bench, repair, settings, faults, what, pins=False):
    """One run against the model, the log entry by entry, and the analyzer of every selected
    macro, which is not analysed on an ECC entry in modes 1 to 3. With pins, the test writes
    of every selected macro are checked on the macro pins too."""
    monitor = WriteMonitor(bench, settings.select) if pins else None
    result, verdicts, start, stopped = await repair.run(settings, faults)
    if monitor is not None:
        monitor.stop()
        check_writes(bench, result, monitor, what)
    await repair.check_analyzer(result, verdicts, start)
    bench.log.info("%s (%s): %s", what, MODE_NAMES[settings.ecc], describe(result, settings.select))
    return result, verdicts


@cocotb.test()
async def run_cfg_ecc_field(dut):
    """RUN_CFG.ECC reads back as written beside the other fields, and every value of it is
    accepted."""
    bench = Bench(dut, TABLE)
    await bench.start()
    for mode in (ECC_THROUGH, ECC_INJECT2, ECC_INJECT1, ECC_RAW):
        settings = RunSettings(algo=ALGO_MARCH_X, bg=BG_WALK0, walk_passes=9, col_fast=True, either_down=True,
                               ecc=mode)
        await bench.reg.write(Reg.RUN_CFG, settings.run_cfg())
        bench.scoreboard.check_equal(f"RUN_CFG with ECC {mode}", await bench.reg.read(Reg.RUN_CFG), settings.run_cfg())
    bench.finish()


@cocotb.test()
async def raw_mode_repair(dut):
    """Raw mode on ECC entries: stuck cells on check bits and data bits are logged over all
    raw bits, the verdicts match the model's exhaustive search, soft repair takes them, and
    a retest fails only on the unrepairable entry. A through-mode run after it with new
    cells is not analysed, and a soft repair after it leaves the repair outputs as they
    are."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    e8, e128, t32, e64, c64 = (macro_index(bench, n) for n in ("e8", "e128", "t32", "e64", "c64"))
    faults = {
        # a check bit and a data bit in two rows: a row and a column
        e8: [stuck(table[e8], 3, 11, 1), stuck(table[e8], 40, 2, 0)],
        # check bit 133 and data bit 70 fail in three rows each, and one more cell
        e128: [stuck(table[e128], r, 133, 1, r % 8) for r in (1, 5, 9)]
        + [stuck(table[e128], r, 70, 0, (r + 3) % 8) for r in (2, 6, 20)]
        + [stuck(table[e128], 30, 5, 1, 4)],
        # a check bit and a data bit of the two-port entry
        t32: [stuck(table[t32], 10, 35, 0, 1), stuck(table[t32], 20, 0, 1, 0)],
        # three rows for two spare rows and no spare column
        e64: [stuck(table[e64], r, 64 + r, r & 1, r) for r in (1, 2, 3)],
        # a data bit and a check bit of one word
        c64: [stuck(table[c64], 7, 31, 1), stuck(table[c64], 7, 38, 0)],
    }
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_CHECKER, select=frozenset(faults), ecc=ECC_RAW)
    result, verdicts = await run_checked(bench, repair, settings, faults, "first test")
    for macro in faults:
        expect(bench, f"macro {macro} fails in raw mode", result.fails[macro])
        expect(bench, f"macro {macro} raw entries carry no syndrome",
               all(not (e.syndrome or e.ecc_class or e.info) for e in entries_of(result, {macro})))
        expect(bench, f"macro {macro} analysed in raw mode", verdicts[macro].analysed)
    expect(bench, "e64 unrepairable", not verdicts[e64].repairable)
    expect(bench, "e128 needs both spare columns", len(verdicts[e128].cols) == 2)
    expect(bench, "check bits among the failing cells",
           any(e.fail_bits >> table[e.macro].data_width for e in result.entries()))

    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after SOFT_REPAIR of the raw-mode test")

    result, verdicts = await run_checked(bench, repair, settings, faults, "retest")
    bench.scoreboard.check_equal("failing macros of the retest (model)", sorted(result.macro_fail), [e64])

    # new single cells in words that no spare covers, tested through the code
    repaired = dict(repair.outputs)
    extra = {
        e8: faults[e8] + [stuck(table[e8], 50, 6, 1)],
        e128: faults[e128] + [stuck(table[e128], 40, 100, 0, 2)],
        t32: faults[t32] + [stuck(table[t32], 33, 37, 1, 1)],
        e64: faults[e64],
        c64: faults[c64] + [stuck(table[c64], 12, 3, 0)],
    }
    through = RunSettings(algo=ALGO_MARCH_CM, bg=BG_CHECKER, select=frozenset(extra), ecc=ECC_THROUGH)
    result, verdicts = await run_checked(bench, repair, through, extra, "through mode after repair")
    for macro in extra:
        expect(bench, f"macro {macro} not analysed in through mode", not verdicts[macro].analysed)
    expect(bench, "through-mode entries after repair", result.entries())
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    bench.scoreboard.check_equal("model: SOFT_REPAIR after a through-mode run keeps the outputs",
                                 repair.outputs == repaired, True)
    repair.check_pins("after SOFT_REPAIR of the through-mode run")
    bench.finish()


async def program_fuses(bench, repair, what):
    """PROGRAM against the model of the wanted image: the count, the conflict flag and the
    words of the eFuse afterwards."""
    words = len(fuse_model.chain(repair.mtable)) + 1
    before = dict(enumerate(await bench.fuse.read_image(words)))
    expected = fuse_model.program(repair.mtable, before, repair.wanted())
    await repair.fuse_command(FUSE_PROGRAM)
    seen = await repair.fuse_status()
    bench.scoreboard.check_equal(f"{what}: FUSE_COUNT.PROGRAMMED", seen.programmed, expected.programmed)
    bench.scoreboard.check_equal(f"{what}: FUSE_STATUS.CONFLICT", seen.conflict, int(expected.conflict))
    bench.scoreboard.check_equal(f"{what}: eFuse image", dict(enumerate(await bench.fuse.read_image(words))),
                                 expected.stored)
    return expected


@cocotb.test()
async def fuse_program_after_through_mode(dut):
    """PROGRAM after a through-mode run whose ECC entries would need spares burns no record
    for them; after a raw-mode run of the same cells it burns their repairs, and after a
    second through-mode run nothing more."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    e8, e128, c64 = (macro_index(bench, n) for n in ("e8", "e128", "c64"))
    faults = {
        e8: [stuck(table[e8], 12, 0, 1), stuck(table[e8], 12, 9, 1)],
        e128: [stuck(table[e128], 3, 40, 0, 6), stuck(table[e128], 3, 41, 0, 6), stuck(table[e128], 9, 136, 1, 2)],
        c64: [stuck(table[c64], r, 17, 1) for r in (4, 20, 33)],
    }
    through = RunSettings(algo=ALGO_MARCH_CM, bg=BG_CHECKER, select=frozenset(faults), ecc=ECC_THROUGH)
    raw = RunSettings(algo=ALGO_MARCH_CM, bg=BG_CHECKER, select=frozenset(faults), ecc=ECC_RAW)

    result, verdicts = await run_checked(bench, repair, through, faults, "through mode on a blank eFuse")
    expect(bench, "fails in through mode", all(result.fails[m] for m in faults))
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after SOFT_REPAIR of the through-mode run")
    expected = await program_fuses(bench, repair, "PROGRAM after the through-mode run")
    bench.scoreboard.check_equal("model: records programmed after the through-mode run", expected.programmed, 0)

    result, verdicts = await run_checked(bench, repair, raw, faults, "raw mode")
    expect(bench, "every macro repairable in raw mode", all(verdicts[m].repairable for m in faults))
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after SOFT_REPAIR of the raw-mode run")
    expected = await program_fuses(bench, repair, "PROGRAM after the raw-mode run")
    expect(bench, "records programmed after the raw-mode run", expected.programmed > 0)

    await run_checked(bench, repair, through, faults, "through mode after the repair")
    expected = await program_fuses(bench, repair, "PROGRAM after the second through-mode run")
    bench.scoreboard.check_equal("model: records programmed after the second through-mode run",
                                 expected.programmed, 0)
    bench.finish()


@cocotb.test()
async def through_mode_every_fault_kind(dut):
    """Through mode with each static fault kind of the SRAM models on every single-port ECC
    entry and the plain entry, and retention faults under a program with pauses: entries,
    syndromes and classes compared entry by entry. Cell kinds also put two faults on one
    word of e64."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed * 31 + 7)
    names = ("e8", "e128", "plain", "e135", "e64")
    macros = [macro_index(bench, n) for n in names]
    e64 = macro_index(bench, "e64")
    classes = set()
    for kind in STATIC_KINDS + (FaultKind.RETENTION,):
        faults = {}
        for macro in macros:
            config = bench.mtable[macro]
            # wide entries run over a few rows to keep the run short
            addresses = bench.addresses(macro, 0, 3)
            faults[macro] = random_faults(rng, config, rng.randint(1, 2), addresses, kinds=(kind,))
            if macro == e64 and kind in CELL_KINDS:
                faults[macro] = same_word_pair(rng, config, kind, rng.choice(addresses))
        if kind == FaultKind.RETENTION:
            words = program(RETENTION_PROGRAM)
            for ctrl in (0, 1):
                await bench.load_program(ctrl, words)
            settings = RunSettings(algo=ALGO_PROG, bg=rng.randrange(4), row_first=0, row_last=3,
                                   select=frozenset(macros), programs=words, ecc=ECC_THROUGH)
        else:
            settings = RunSettings(algo=ALGO_MARCH_CM, bg=rng.randrange(4), row_first=0, row_last=3,
                                   either_down=rng.random() < 0.5, select=frozenset(macros), ecc=ECC_THROUGH)
        result, _ = await run_checked(bench, repair, settings, faults, f"fault kind {kind.name}")
        classes |= {(e.ecc_class, e.info) for e in entries_of(result, set(macros)) if bench.mtable[e.macro].ecc}
    bench.log.info("classes and info seen over the fault kinds: %s", sorted(classes))
    expect(bench, "info entries among the fault kinds", (ecc.CLASS_CORRECTED, 1) in classes)
    expect(bench, "uncorrectable entries among the fault kinds", (ecc.CLASS_UNCORRECTABLE, 0) in classes)
    expect(bench, "fails of class none (decoder faults) among the fault kinds", (ecc.CLASS_NONE, 0) in classes)
    bench.finish()


@cocotb.test()
async def through_mode_single_cells_pass(dut):
    """One stuck cell per word, on data and check bits of every ECC entry, in through mode:
    only info entries with the corrected class and the cell's syndrome, every controller
    passes, MACRO_FAIL stays clear, nothing is analysed, UNREPAIRABLE stays 0, and a soft
    repair after the run changes no repair output."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    names = ("e8", "e128", "e135", "t32", "e64", "c64", "c1024")
    macros = [macro_index(bench, n) for n in names]
    rng = random.Random(bench.seed * 17 + 3)
    faults = {}
    for macro in macros:
        config = table[macro]
        rows = rng.sample(range(min(config.rows, 16)), 4)
        bits = [rng.randrange(config.data_width), config.data_width + rng.randrange(config.width - config.data_width),
                rng.randrange(config.width), config.width - 1]
        faults[macro] = [stuck(config, row, bit, rng.randint(0, 1), rng.randrange(config.col_mux))
                         for row, bit in zip(rows, bits)]
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_CHECKER, row_first=0, row_last=15, select=frozenset(macros),
                           ecc=ECC_THROUGH)
    before = dict(repair.outputs)
    result, verdicts = await run_checked(bench, repair, settings, faults, "single cells", pins=True)
    entries = entries_of(result, set(macros))
    expect(bench, "entries logged", entries)
    expect(bench, "every entry is info with class corrected and no failing bit",
           all(e.info and e.ecc_class == ecc.CLASS_CORRECTED and e.fail_bits == 0 for e in entries))
    expect(bench, "every entry carries the column of a stuck cell",
           all(e.syndrome in ecc.columns(table[e.macro].data_width) for e in entries))
    expect(bench, "every controller passes", all(result.ctrl_pass))
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    bench.scoreboard.check_equal("model: SOFT_REPAIR after info entries keeps the outputs",
                                 repair.outputs == before, True)
    repair.check_pins("after SOFT_REPAIR of the single-cell run")
    bench.finish()


@cocotb.test()
async def through_mode_double_cells_fail(dut):
    """Two faulty cells in one word give uncorrectable entries and a fail beside the info
    entries of single cells, drained through the LOG_HEAD registers."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    e8, e135, e64, plain = (macro_index(bench, n) for n in ("e8", "e135", "e64", "plain"))
    faults = {
        e8: [stuck(table[e8], 9, 1, 1), stuck(table[e8], 9, 12, 1), stuck(table[e8], 20, 4, 0)],
        e135: [stuck(table[e135], 2, 134, 0, 3), stuck(table[e135], 2, 140, 1, 3), stuck(table[e135], 5, 60, 1, 1)],
        e64: [stuck(table[e64], 0, 10, 1, 5), stuck(table[e64], 6, 70, 0, 2)],
        plain: [stuck(table[plain], 3, 9, 1, 1)],
    }
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_SOLID, row_first=0, row_last=9, select=frozenset(faults),
                           ecc=ECC_THROUGH)
    result, seen = await bench.run_and_check(settings, faults, method="regs")
    classes = {(e.macro, e.ecc_class, e.info) for e in result.entries()}
    bench.log.info("double cells: %s", describe(result, set(faults)))
    expect(bench, "e8 logs uncorrectable entries", (e8, ecc.CLASS_UNCORRECTABLE, 0) in classes)
    expect(bench, "e135 logs uncorrectable entries", (e135, ecc.CLASS_UNCORRECTABLE, 0) in classes)
    expect(bench, "e64 logs only info entries", result.fails[e64] and e64 not in result.macro_fail)
    expect(bench, "controller 0 and 1 fail", not result.ctrl_pass[0] and not result.ctrl_pass[1])
    start = {m: s for m, s in repair.outputs.items() if m in faults}
    verdicts = {m: verdict(table[m], result.fails[m], start.get(m), settings.ecc) for m in faults}
    await repair.check_analyzer(result, verdicts, start)
    bench.finish()


@cocotb.test()
async def injection_on_good_macros(dut):
    """Single and double injection with a walking background over W passes, and with a
    solid background, on good macros: nothing is logged and every controller passes."""
    bench, repair = await bring_up(dut)
    names = ("e8", "e128", "plain", "e135", "t32")
    macros = frozenset(macro_index(bench, n) for n in names)
    for mode in (ECC_INJECT1, ECC_INJECT2):
        for bg in (BG_WALK1, BG_WALK0, BG_SOLID):
            settings = RunSettings(algo=ALGO_MARCH_X, bg=bg, walk_passes=0, row_first=0, row_last=1,
                                   select=macros, ecc=mode)
            result, _ = await run_checked(bench, repair, settings, {}, f"good macros, BG {bg}", pins=True)
            if bg != BG_SOLID:
                for macro in macros:
                    expect(bench, f"macro {macro} runs W passes", result.plans[macro].passes == bench.mtable[macro].width)
            expect(bench, "nothing logged", not result.entries())
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_WALK1, walk_passes=0, select=frozenset({macro_index(bench, "e8")}),
                           ecc=ECC_INJECT2)
    result, _ = await run_checked(bench, repair, settings, {}, "e8 whole, March C-")
    expect(bench, "nothing logged", not result.entries())
    bench.finish()


@cocotb.test()
async def injection_with_faulty_cell(dut):
    """Single and double injection with one faulty cell per macro, solid and walking, the
    entries against the model's."""
    bench, repair = await bring_up(dut)
    table = bench.mtable
    e8, e135, t32, e128 = (macro_index(bench, n) for n in ("e8", "e135", "t32", "e128"))
    faults = {
        e8: [stuck(table[e8], 1, 3, 0)],
        e135: [stuck(table[e135], 1, 138, 1, 2)],
        t32: [stuck(table[t32], 1, 20, 1, 1)],
        e128: [Fault(FaultKind.TRANS_UP, table[e128].logical(0, 5), 129)],
    }
    for mode in (ECC_INJECT1, ECC_INJECT2):
        for bg in (BG_SOLID, BG_WALK1):
            settings = RunSettings(algo=ALGO_MARCH_X, bg=bg, walk_passes=0, row_first=0, row_last=1,
                                   select=frozenset(faults), ecc=mode)
            result, _ = await run_checked(bench, repair, settings, faults, f"faulty cells, BG {bg}", pins=True)
            expect(bench, "entries logged", result.entries())
            expect(bench, "every entry is a fail", all(not e.info for e in result.entries()))
    bench.finish()


@cocotb.test()
async def two_port_ecc_entry(dut):
    """The two-port ECC entry under the two-port March C- in through mode with port read and
    port write disturbs and a stuck cell, then in raw mode and with single and double
    injection, the test writes checked on the write port."""
    bench, repair = await bring_up(dut)
    t32 = macro_index(bench, "t32")
    config = bench.mtable[t32]
    order = [address for _, _, address in config.order(0, 0x3FFF, False)]
    faults = {t32: [
        Fault(FaultKind.PORT_READ_DISTURB, order[10], 3, order[11], 36),
        Fault(FaultKind.PORT_WRITE_DISTURB, order[40], 7, order[41], 5),
        Fault(FaultKind.PORT_READ_DISTURB, order[70], 0, order[71], 12),
        Fault(FaultKind.PORT_READ_DISTURB, order[70], 1, order[71], 13),
        stuck(config, 30, 33, 1, 1),
    ]}
    for mode in (ECC_THROUGH, ECC_RAW, ECC_INJECT1, ECC_INJECT2):
        settings = RunSettings(algo=ALGO_MARCH_CM_2P, bg=BG_CHECKER, select=frozenset({t32}), ecc=mode)
        result, _ = await run_checked(bench, repair, settings, faults, "two-port March C-", pins=True)
        expect(bench, "concurrent entries logged", any(e.concurrent for e in result.entries()))
        if mode == ECC_THROUGH:
            kinds = {(e.concurrent, e.ecc_class, e.info) for e in result.entries()}
            bench.log.info("two-port through-mode entries: %s", sorted(kinds))
            expect(bench, "a concurrent info entry", (1, ecc.CLASS_CORRECTED, 1) in kinds)
            expect(bench, "a concurrent uncorrectable entry", (1, ecc.CLASS_UNCORRECTABLE, 0) in kinds)
    bench.finish()


async def measure(bench, repair, macro, mode, faults=None, what="fault-free"):
    """clk cycles from START (ctrl_done falling) to ctrl_done rising for one March C- run on
    one RL 2 ECC entry, against the 10N + 32 target."""
    config = bench.mtable[macro]
    ctrl = config.ctrl
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_SOLID, select=frozenset({macro}), ecc=mode)
    await bench.configure(RunSettings())
    await bench.start_run()
    await bench.wait_done(max_cycles=2000)

    marker = len(bench.done_events)
    result, verdicts, start, _ = await repair.run(settings, faults or {})
    events = bench.done_events[marker:]
    fall = next((c for c, v in events if v is not None and not (v >> ctrl) & 1), None)
    rise = next((c for c, v in events if fall is not None and c > fall and v is not None and (v >> ctrl) & 1), None)
    assert fall is not None and rise is not None, f"ctrl_done[{ctrl}] events: {events}"
    measured = rise - fall
    limit = 10 * config.depth + 32
    message = (f"March C- N={config.depth} D={config.data_width} RL 2, {MODE_NAMES[mode]} mode, {what}: "
               f"START to ctrl_done {measured} clk cycles, target {limit}")
    bench.log.info(message)
    print(message)
    bench.scoreboard.check_equal(f"N={config.depth} {MODE_NAMES[mode]} {what} within 10N + 32", measured <= limit, True)
    await repair.check_analyzer(result, verdicts, start)
    return measured, result


@cocotb.test()
async def cycle_target(dut):
    """March C- on ECC entries of 64, 1,024 and 16,384 words at RL 2 in raw and through
    mode within 10N + 32 clk cycles."""
    bench, repair = await bring_up(dut)
    for name in ("c64", "c1024", "c16384"):
        for mode in (ECC_RAW, ECC_THROUGH):
            await measure(bench, repair, macro_index(bench, name), mode)
    bench.finish()


@cocotb.test()
async def cycle_target_worst_end(dut):
    """The cycle target when the last read fails: in raw mode on the entries with two spare
    rows and columns, so that the analyzer's verdict comes last, in through mode with two
    faulty cells in the last word read (uncorrectable), and in through mode with one (an
    info entry on the last read, pass kept)."""
    bench, repair = await bring_up(dut)
    for name in ("c64", "c1024", "c16384"):
        macro = macro_index(bench, name)
        config = bench.mtable[macro]
        last = config.order(0, 0x3FFF, False)[-1][2]
        cases = [
            (ECC_THROUGH, [Fault(FaultKind.STUCK, last, 1, value=1), Fault(FaultKind.STUCK, last, 2, value=1)],
             "two cells in the last word"),
            (ECC_THROUGH, [Fault(FaultKind.STUCK, last, config.width - 1, value=1)], "one cell in the last word"),
        ]
        if config.spare_rows:
            cases.insert(0, (ECC_RAW, [Fault(FaultKind.STUCK, last, config.width - 1, value=1)], "fail on the last read"))
        for mode, cells, what in cases:
            measured, result = await measure(bench, repair, macro, mode, {macro: cells}, what)
            plan = result.plans[macro]
            reads = [a.cycle for a in plan.accesses(result.lanes[macro].start) if not a.write]
            expect(bench, f"{name} {what}: the last read logs",
                   result.fails[macro] and result.fails[macro][-1].stamp == reads[-1] + config.read_latency + 6)
            if what == "one cell in the last word":
                expect(bench, f"{name}: only info entries", all(f.info for f in result.fails[macro]))
                bench.scoreboard.check_equal(f"{name}: ctrl_pass after only info entries (model)",
                                             result.ctrl_pass[config.ctrl], True)
    bench.finish()

