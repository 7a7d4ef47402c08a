import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, Timer  # noqa: E402

from env.functional import _bit  # noqa: E402
from env.online import EdgeLog  # noqa: E402
from env.repair import RepairBench, RepairStatus  # noqa: E402
from env.resets import ALL_CTRL, set_func_rst  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import RunSettings, SpareState  # noqa: E402
from model import fuse as fuse_model  # noqa: E402
from model.online import offline_cycles, offline_limit, window_addresses  # noqa: E402

TABLE = "layout"
CTRL = 0
POWERUP_MACRO = 0
ALGO_MARCH_CM = 0
INTERVAL = 10
CUTS = 16
TIMING_CUTS = 8
HOLD_CYCLES = (2, 21)
STALL_LIMIT = 20_000

# (macro, spare kind, window words): the window covers physical row 0 and, on the macros
# with column mux 1 and 2, row 1 as well
ROW_CASES = ((4, "row", 2), (3, "row", 4))
COLUMN_CASES = ((1, "col", 4), (3, "col", 4))


@dataclass
class Cut:
    macro: int
    kind: str
    reset: str
    offset: int
    hold: int
    stall_rise: int = None
    asserted: int = None
    released: int = None
    req_fall: int = None
    stall_fall: int = None
    statuses: list = field(default_factory=list)

    def __str__(self):
        return (f"macro {self.macro} spare {self.kind}, {self.reset} in window cycle {self.offset} "
                f"held {self.hold} clk")


async def bring_up(dut):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=4_000_000)
    await bench.start()
    return bench, RepairBench(bench)


def element_cycles(bench, macro, words):
    """Window cycles, counted from the rise of func_stall, in which the engine issues the
    operations of elements 0 to 3."""
    turn = 2 * bench.link_stages + bench.table[macro]["read_latency"]
    first = max(words + 1, turn + 5)
    return range(first, first + 8 * words)


def spare_state(bench, macro, kind, bit):
    config = bench.mtable[macro]
    state = SpareState.blank(config.spare_rows, config.spare_cols)
    if kind == "row":
        return SpareState(((True, 0),) + state.rows[1:], state.cols)
    return SpareState(state.rows, ((True, bit),) + state.cols[1:])


async def fuse_repair(bench, macro, kind, bit):
    """An eFuse image with the marker and one enabled record, for spare 0 of the kind."""
    image = fuse_model.image_words(bench.mtable, {macro: spare_state(bench, macro, kind, bit)})
    await bench.fuse.clear()
    await bench.fuse.write_image(dict(enumerate(image)))


async def power_on(bench, repair, macro):
    """rst_n and func_rst_n together, which also returns the engine to position 0 of every
    macro, then the load and the power-up run."""
    await repair.power_on()
    await repair.wait_loaded([macro], STALL_LIMIT)
    await bench.wait_powerup([CTRL])


async def owner_words(bench, rng, macro, addresses, what):
    config = bench.mtable[macro]
    words = dict(zip(addresses, rng.sample(range(1 << config.width), len(addresses))))
    for address, word in words.items():
        await bench.func.write(macro, address, word)
    for address, word in words.items():
        _, seen = await bench.func.read(macro, address)
        bench.scoreboard.check_equal(f"{what}: word {address:#x} read before the window", seen, word)
    return words


async def strike(bench, cut):
    """Asserts the reset cut.offset falling edges of clk after the one that first sees the
    window's func_stall high, 700 ps into the cycle, and releases it after cut.hold rising
    edges."""
    dut = bench.dut
    while _bit(dut.func_stall.value, cut.macro) != 1:
        await FallingEdge(dut.clk)
    cut.stall_rise = bench.cycle()
    for _ in range(cut.offset):
        await FallingEdge(dut.clk)

    # between edges, because both resets are asynchronous
    await Timer(700, unit="ps")
    cut.asserted = bench.cycle()
    if cut.reset == "rst_n":
        dut.rst_n.value = 0
    else:
        set_func_rst(dut, ALL_CTRL & ~(1 << CTRL))
    await ClockCycles(dut.clk, cut.hold)
    await Timer(700, unit="ps")
    dut.rst_n.value = 1
    set_func_rst(dut, ALL_CTRL)
    cut.released = bench.cycle()


async def cut_window(bench, macro, words, cut, poll_status=False):
    """Enables the engine on the macro with win_gnt held high, cuts its first window and
    waits for the release. With poll_status ONLINE_STATUS is read over APB from the
    enable until the reset has ended and the window is released, each read kept with the
    cycles in which it began and ended."""
    dut = bench.dut
    edges = EdgeLog(bench, macro)
    task = cocotb.start_soon(strike(bench, cut))
    await bench.online_setup(enable=1 << CTRL, words=words, interval=INTERVAL, timeout=0, macros=(macro,))

    for _ in range(STALL_LIMIT):
        if task.done():
            falls = edges.falls("win_req", after=cut.stall_rise)
            if falls:
                cut.req_fall = falls[0]
                break
        if poll_status:
            begin = bench.cycle()
            word = await bench.read(REG["ONLINE_STATUS"])
            cut.statuses.append((begin, bench.cycle(), word))
        else:
            await FallingEdge(dut.clk)
    await bench.write(REG["ONLINE_CTRL"], 0)
    if cut.req_fall is None:
        task.cancel()
        edges.stop()
        bench.scoreboard.error(f"{cut}: the window was not released")
        return edges

    if poll_status:
        for _ in range(4):
            begin = bench.cycle()
            word = await bench.read(REG["ONLINE_STATUS"])
            cut.statuses.append((begin, bench.cycle(), word))
    return edges


async def wait_reload(bench, repair, cut, edges):
    """The fall of func_stall after the window, then the end of the power-up run that
    func_rst_n starts."""
    await repair.wait_loaded([cut.macro], STALL_LIMIT)
    await FallingEdge(bench.dut.clk)
    edges.stop()
    falls = edges.falls("func_stall", after=cut.stall_rise)
    cut.stall_fall = falls[0] if falls else None
    if cut.reset == "func_rst_n":
        await bench.wait_powerup([CTRL], restart=True)
    else:
        status = await bench.safety_status()
        bench.scoreboard.check_equal(f"{cut}: POWERUP_ACTIVE after rst_n", status.powerup_active, 0)


async def repair_status(bench, macro):
    await bench.write(REG["REPAIR_SEL"], macro)
    status = await bench.read(REG["REPAIR_STATUS"])
    rows = await bench.read(REG["REPAIR_ROWS"])
    cols = await bench.read(REG["REPAIR_COLS"])
    return RepairStatus(status, rows, cols)


async def check_repair_in_use(bench, macro, kind, bit, what):
    """LOADED, then a March C- over physical row 0, after which the analyzer's result
    shows the spares in use at START: the fused one alone."""
    status = await repair_status(bench, macro)
    bench.scoreboard.check_equal(f"{what}: REPAIR_STATUS.LOADED", status.loaded, 1)

    settings = RunSettings(algo=ALGO_MARCH_CM, bg=0, row_first=0, row_last=0, select=frozenset({macro}))
    await bench.configure_apb(settings)
    await bench.write(REG["RUN_CTRL"], 1)
    for _ in range(2000):
        run = await bench.read(REG["RUN_STATUS"])
        if not run & 1 and run >> 8 & 1:
            break
    else:
        bench.scoreboard.error(f"{what}: March C- over row 0 not done, RUN_STATUS {run:#x}")
        return
    bench.scoreboard.check_equal(f"{what}: CTRL_PASS of the March C- over row 0", run >> 16 & 1, 1)

    status = await repair_status(bench, macro)
    row_en, col_en = (1, 0) if kind == "row" else (0, 1)
    bench.scoreboard.check_equal(
        f"{what}: REPAIR_STATUS (DONE, REPAIRABLE, ROW_NEW, COL_NEW, ROW_EN, COL_EN, LOADED)",
        (status.done, status.repairable, status.row_new, status.col_new, status.row_en, status.col_en,
         status.loaded),
        (1, 1, 0, 0, row_en, col_en, 1))
    if kind == "row":
        bench.scoreboard.check_equal(f"{what}: REPAIR_ROWS spare row 0", status.row_addr[0], 0)
    else:
        bench.scoreboard.check_equal(f"{what}: REPAIR_COLS spare column 0", status.col_addr[0], bit)


def draw_cuts(bench, rng, macro, kind, words, reset, count):
    cycles = element_cycles(bench, macro, words)
    return [Cut(macro, kind, reset, rng.choice(cycles), rng.randint(*HOLD_CYCLES)) for _ in range(count)]


async def data_after_cuts(bench, repair, rng, case, reset, count=CUTS):
    """Cuts the first window of the macro, over the fused spare, count times. After each
    cut the owner reads every window word once the repair is loaded again, and the repair
    must be in use as fused. Returns the cuts whose words came back wrong."""
    macro, kind, words = case
    config = bench.mtable[macro]
    bit = rng.randrange(config.width) if kind == "col" else 0
    addresses = window_addresses(config, 0, words)
    await fuse_repair(bench, macro, kind, bit)
    bench.granter.set_delay(macro, None)
    bench.dut.win_gnt.value = 1 << macro

    wrong_cuts = []
    for cut in draw_cuts(bench, rng, macro, kind, words, reset, count):
        await power_on(bench, repair, macro)
        what = str(cut)
        written = await owner_words(bench, rng, macro, addresses, what)
        edges = await cut_window(bench, macro, words, cut)
        if cut.req_fall is None:
            continue
        await wait_reload(bench, repair, cut, edges)

        wrong = []
        for address, word in written.items():
            _, seen = await bench.func.read(macro, address)
            if seen != word:
                wrong.append((address, word, seen))
        for address, word, seen in wrong:
            shown = "unknown" if seen is None else f"{seen:#x}, difference {seen ^ word:#x}"
            bench.scoreboard.error(f"{what}: word {address:#x} wrote {word:#x}, read {shown}")
        if wrong:
            wrong_cuts.append(cut)
        await check_repair_in_use(bench, macro, kind, bit, what)
        bench.log.info("%s: stall rose %d, reset %d to %d, request fell %s, stall fell %s, %d words wrong", what,
                       cut.stall_rise, cut.asserted, cut.released, cut.req_fall, cut.stall_fall, len(wrong))

    bench.dut.win_gnt.value = 0
    spare = f"spare column on data bit {bit}" if kind == "col" else "spare row on physical row 0"
    bench.log.info("macro %d, %s, %s: %d of %d cuts left wrong words", macro, spare, reset, len(wrong_cuts), count)
    return wrong_cuts


@cocotb.test()
async def func_rst_n_spare_row_two_port(dut):
    """func_rst_n alone while elements 0 to 3 of the first window of the two-port entry run,
    with physical row 0 replaced by its fused spare row. The owner reads both window words
    as written once the repair is loaded again."""
    bench, repair = await bring_up(dut)
    await data_after_cuts(bench, repair, random.Random(bench.seed), ROW_CASES[0], "func_rst_n")
    bench.finish()


@cocotb.test()
async def func_rst_n_spare_row_one_port(dut):
    """The same on macro 3, whose window of four words is physical row 0."""
    bench, repair = await bring_up(dut)
    await data_after_cuts(bench, repair, random.Random(bench.seed + 1), ROW_CASES[1], "func_rst_n")
    bench.finish()


@cocotb.test()
async def func_rst_n_spare_column_macro_1(dut):
    """func_rst_n alone while elements 0 to 3 of the first window of macro 1 run, with one
    data bit replaced by its fused spare column. The owner reads the four window words as
    written once the repair is loaded again."""
    bench, repair = await bring_up(dut)
    await data_after_cuts(bench, repair, random.Random(bench.seed + 2), COLUMN_CASES[0], "func_rst_n")
    bench.finish()


@cocotb.test()
async def func_rst_n_spare_column_macro_3(dut):
    """The same on macro 3, with a fused spare column."""
    bench, repair = await bring_up(dut)
    await data_after_cuts(bench, repair, random.Random(bench.seed + 3), COLUMN_CASES[1], "func_rst_n")
    bench.finish()


@cocotb.test()
async def rst_n_spare_rows_and_columns(dut):
    """rst_n alone in the same windows over each fused spare. rst_n keeps the repair, so
    the write-back and the owner's reads go through the same spare."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed + 4)
    for case in ROW_CASES + COLUMN_CASES:
        await data_after_cuts(bench, repair, rng, case, "rst_n")
    bench.finish()


def check_timing(bench, cut, words, edges):
    """The release against the bounds of a window, func_stall held from the window into
    the reload, and ONLINE_STATUS after the release."""
    score = bench.scoreboard
    what = str(cut)
    latency = bench.table[cut.macro]["read_latency"]
    completed = offline_cycles(words, latency, bench.link_stages)
    write_back = completed + words + bench.link_stages + 2
    window = cut.req_fall - cut.stall_rise
    if window > write_back:
        score.error(f"{what}: window released {window} clk after the rise of func_stall, write-back bound "
                    f"{completed} + {words} + L + 2 = {write_back}")
    if window > offline_limit(words):
        score.error(f"{what}: window released {window} clk after the rise of func_stall, limit 16W + 32 = "
                    f"{offline_limit(words)}")

    stall_changes = [(c, v) for c, n, v in edges.events if n == "func_stall" and c > cut.stall_rise]
    if cut.stall_fall is None or stall_changes[:1] != [(cut.stall_fall, 0)]:
        score.error(f"{what}: func_stall changes after its rise {stall_changes[:4]}")
    elif cut.stall_fall <= cut.req_fall or cut.stall_fall <= cut.released:
        score.error(f"{what}: func_stall fell in cycle {cut.stall_fall}, window released in {cut.req_fall}, "
                    f"func_rst_n released in {cut.released}")

    late = [(begin, end, word) for begin, end, word in cut.statuses if begin > cut.req_fall]
    if not late:
        score.error(f"{what}: ONLINE_STATUS not read after the release")
    score.check_equal(f"{what}: ONLINE_STATUS (OPEN, RESTORE) read after the release",
                      sorted({(word >> 1 & 1, word >> 2 & 1) for _, _, word in late}), [(0, 0)])
    restore = [begin for begin, _, word in cut.statuses if word >> 2 & 1]
    bench.log.info("%s: released %d clk after the stall rose (write-back bound %d, 16W + 32 = %d), stall fell "
                   "%d clk after the release, RESTORE read in %d reads", what, window, write_back,
                   offline_limit(words), cut.stall_fall - cut.req_fall, len(restore))


@cocotb.test()
async def func_rst_n_release_timing(dut):
    """func_rst_n alone in the first window over a fused spare row and a fused spare
    column, with ONLINE_STATUS read throughout. The window is released within the
    write-back bound and within 16W + 32 cycles of the rise of func_stall, func_stall stays
    high from the release until the repair is loaded again, and OPEN and RESTORE read 0
    after the release."""
    bench, repair = await bring_up(dut)
    rng = random.Random(bench.seed + 5)
    for case in (ROW_CASES[0], COLUMN_CASES[0]):
        macro, kind, words = case
        bit = rng.randrange(bench.mtable[macro].width) if kind == "col" else 0
        await fuse_repair(bench, macro, kind, bit)
        bench.granter.set_delay(macro, None)
        bench.dut.win_gnt.value = 1 << macro
        for cut in draw_cuts(bench, rng, macro, kind, words, "func_rst_n", TIMING_CUTS):
            await power_on(bench, repair, macro)
            edges = await cut_window(bench, macro, words, cut, poll_status=True)
            if cut.req_fall is None:
                continue
            status = await repair_status(bench, macro)
            bench.scoreboard.check_equal(f"{cut}: REPAIR_STATUS.LOADED after the release", status.loaded, 0)
            await wait_reload(bench, repair, cut, edges)
            check_timing(bench, cut, words, edges)
        bench.dut.win_gnt.value = 0
    bench.finish()
