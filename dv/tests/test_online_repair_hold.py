import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import _bit  # noqa: E402
from env.online import ResetAtGrant, WindowTracker  # noqa: E402
from env.repair import RepairBench  # noqa: E402
from env.resets import set_func_rst  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import RunSettings, SpareState  # noqa: E402
from model import fuse as fuse_model  # noqa: E402
from model.online import Engine, offline_cycles, offline_limit, window_addresses  # noqa: E402

TABLE = os.environ.get("GMB_TABLE", "safety")
INTERVAL = 60
TIMEOUT = 256
LONG_WORDS = 64
# a cut in a March element: -1 is the prediction pass
GRANT_OFFSETS = (0, 1, 2, 3, 4)
ELEMENTS = (-1, 0, 1, 2, 3, 4)
FUSE_CMD_LOAD = 1
FUSE_CMD_SOFT_REPAIR = 2
STALL_LIMIT = 40_000


def pick_macros(table):
    """A macro with spare rows and spare columns, and a macro of the same controller with no
    spares and no power-up test."""
    for spared in range(len(table)):
        entry = table[spared]
        if not (entry["spare_rows"] and entry["spare_cols"]):
            continue
        plain = [m for m in range(len(table)) if table[m]["ctrl"] == entry["ctrl"] and m != spared
                 and not table[m]["spare_rows"] and not table[m]["spare_cols"] and not table[m].get("powerup", 1)]
        if plain:
            return spared, plain[0]
    raise RuntimeError(f"table {table.name} has no controller with a spared macro and a plain one")


class RepairMonitor:
    """win_req, func_stall and the repair outputs of one macro at every falling edge of clk."""

    def __init__(self, bench, repair, macro):
        self.bench = bench
        self.repair = repair
        self.macro = macro
        self.samples = {}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            self.samples[self.bench.cycle()] = (_bit(dut.win_req.value, self.macro),
                                                _bit(dut.func_stall.value, self.macro), self.repair.pins(self.macro))

    def req(self, cycle):
        return self.samples[cycle][0]

    def stall(self, cycle):
        return self.samples[cycle][1]

    def pins(self, cycle):
        return self.samples[cycle][2]

    def first(self, after, test, limit=None):
        cycles = sorted(c for c in self.samples if c >= after and (limit is None or c <= limit))
        return next((c for c in cycles if test(self.samples[c])), None)

    def stop(self):
        self.task.cancel()


@dataclass
class Cut:
    """What a cut window showed, in clk cycles."""

    what: str
    request: int = None
    rise: int = None
    release: int = None
    asserted: int = None
    grant: int = None
    stall_fall: int = None
    reload: int = None
    held: object = None
    length: int = 0
    normal: int = 0
    statuses: list = field(default_factory=list)


class Hold:
    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.repair = RepairBench(bench)
        self.spared, self.plain = pick_macros(bench.table)
        self.ctrl = bench.table[self.spared]["ctrl"]
        self.powerup = bool(bench.table[self.spared].get("powerup", 1))
        self.ctrl_powerup = any(bench.table[m].get("powerup", 1) for m in range(len(bench.table))
                                if bench.table[m]["ctrl"] == self.ctrl)
        self.engine = Engine(bench.mtable, self.ctrl)
        self.tracker = WindowTracker(bench, (self.spared, self.plain))
        self.monitors = {m: RepairMonitor(bench, self.repair, m) for m in (self.spared, self.plain)}
        self.states = fuse_model.blank_states(bench.mtable)
        self.owner = {}
        self.figures = []

    def blank(self):
        config = self.bench.mtable[self.spared]
        return SpareState.blank(config.spare_rows, config.spare_cols)

    def state(self, rows=(), cols=()):
        return self.blank().with_new(rows, cols).normal()

    # fuses

    async def write_fuses(self, state):
        self.states[self.spared] = state
        words = fuse_model.image_words(self.bench.mtable, self.states)
        await self.bench.fuse.write_image(dict(enumerate(words)))

    async def wait_stall_low(self, macros, what):
        for _ in range(STALL_LIMIT):
            if all(self.bench.stall(m) == 0 for m in macros):
                return self.bench.cycle()
            await FallingEdge(self.dut.clk)
        self.bench.scoreboard.error(f"{what}: func_stall of {macros} still high after {STALL_LIMIT} clk")
        return None

    async def reload(self, state, what):
        """The repair of the spared macro in the eFuse image, loaded by the load that the end of
        a func_rst_n pulse of its controller starts."""
        await self.write_fuses(state)
        await FallingEdge(self.dut.clk)
        await Timer(700, unit="ps")
        set_func_rst(self.dut, self.bench.all_ctrls & ~(1 << self.ctrl))
        await self.bench.clk_cycles(4)
        set_func_rst(self.dut, self.bench.all_ctrls)
        await self.wait_stall_low((self.spared, self.plain), what)
        if self.ctrl_powerup:
            await self.bench.wait_powerup([self.ctrl])
        await self.bench.clk_cycles(4)
        self.bench.scoreboard.check_equal(f"{what}: repair outputs after the load", self.repair.pins(self.spared),
                                          state)

    # owner

    async def owner_write(self, macro, addresses, what):
        bench = self.bench
        width = bench.table[macro]["width"]
        words = {}
        for address in addresses:
            word = bench.rng_data.getrandbits(width)
            while word in words.values():
                word = bench.rng_data.getrandbits(width)
            words[address] = word
            await bench.func.write(macro, address, word)
        for address in addresses:
            _, seen = await bench.func.read(macro, address)
            bench.scoreboard.check_equal(f"{what}: owner read of {address} before the window", seen, words[address])
        self.owner[macro] = words

    async def owner_check(self, macro, what, skip=lambda address: False, bit_mask=None):
        bench = self.bench
        mask = bench.mtable[macro].width_mask if bit_mask is None else bit_mask
        wrong = []
        for address, word in sorted(self.owner[macro].items()):
            if skip(address):
                continue
            _, seen = await bench.func.read(macro, address)
            if seen is None or (seen & mask) != (word & mask):
                wrong.append((address, None if seen is None else hex(seen), hex(word)))
        bench.scoreboard.check_equal(f"{what}: owner words that differ (addr, read, written)", wrong, [])

    # windows

    def next_window(self, macro, words):
        window = self.engine.take({macro}, words)
        return window, window_addresses(self.bench.mtable[macro], window.start, window.length)

    async def enable(self, macro, words):
        await self.bench.write(REG["ONLINE_SEL"], self.ctrl)
        await self.bench.online_setup(enable=1 << self.ctrl, words=words, interval=INTERVAL, timeout=TIMEOUT,
                                      macros=(macro,))

    async def opened(self, macro, index, limit=20_000):
        for _ in range(limit):
            opened = self.tracker.opened(macro)
            if len(opened) > index:
                return opened[index]
            await FallingEdge(self.dut.clk)
        return None

    async def poll_status(self, cut, trace):
        """ONLINE_STATUS over APB until some cycles after the release, as (cycle, word)."""
        while True:
            word = await self.bench.read(REG["ONLINE_STATUS"])
            cycle = self.bench.cycle()
            cut.statuses.append((cycle, word))
            if trace.req_fall is not None and cycle > trace.req_fall + 8:
                return

    def check_cut(self, cut, macro, kind, expect_release, fused, words):
        """Hold, release and timing rules of one cut window."""
        bench = self.bench
        score = bench.scoreboard
        monitor = self.monitors[macro]
        what = cut.what
        if cut.rise is None:
            bench.log.info("%s: no window opened", what)
            return
        cut.release = monitor.first(cut.rise, lambda s: s[0] == 0)
        if cut.release is None:
            score.error(f"{what}: window never released")
            return
        # a func_rst_n in the grant cycle raises the stall one cycle early, for the repair load
        hold_start = cut.grant + 2 if cut.grant is not None else cut.rise
        before = monitor.pins(hold_start - 1)
        cut.held = monitor.pins(hold_start)
        # The monitor samples at the falling edge, and the hold takes the outputs at the edge that
        # ends cycle g + 1. A func_rst_n asserted in cycle g or g + 1 has cleared them by then.
        early = kind == "func_rst_n" and cut.asserted is not None and cut.asserted < hold_start
        if cut.held != before and not (early and cut.held == expect_release):
            score.error(f"{what}: repair outputs {before} in cycle g + 1 and {cut.held} in cycle g + 2")
        changed = [c for c in range(hold_start, cut.release) if monitor.pins(c) != cut.held]
        if changed:
            first = changed[0]
            score.error(f"{what}: repair outputs left {cut.held} {first - hold_start + 2} cycles after the grant "
                        f"for {monitor.pins(first)}, release {cut.release - hold_start + 2} cycles after it")
        if macro == self.spared and kind == "func_rst_n":
            score.check_equal(f"{what}: repair outputs in the release cycle", monitor.pins(cut.release),
                              expect_release)
        elif macro == self.spared:
            score.check_equal(f"{what}: repair outputs in the release cycle", monitor.pins(cut.release), fused)

        read_latency = bench.table[macro]["read_latency"]
        cut.normal = offline_cycles(cut.length, read_latency, bench.link_stages)
        offline = cut.release - cut.rise
        bound = min(cut.normal + cut.length + bench.link_stages + 2, offline_limit(words))
        if offline > bound:
            score.error(f"{what}: released {offline} clk after func_stall rose, bound {bound} (normal release "
                        f"{cut.normal}, 16W + 32 = {offline_limit(words)})")
        late = [(c, w) for c, w in cut.statuses if c >= cut.release + 2 and w >> 1 & 3]
        score.check_equal(f"{what}: ONLINE_STATUS reads with OPEN or RESTORE after the release", late, [])

    def settle(self, cut, macro):
        """Stall and reload figures of a cut window once the macro is free again."""
        monitor = self.monitors[macro]
        if cut.release is None:
            return
        cut.stall_fall = monitor.first(cut.release, lambda s: s[1] == 0)
        if macro == self.spared:
            state = self.states[self.spared]
            cut.reload = monitor.first(cut.release, lambda s: s[2] == state)

    async def cut(self, macro, words, kind, where, fused, hold=4):
        """One window of the macro with the reset kind asserted at where: ("grant", offset) or
        ("element", e)."""
        bench = self.bench
        dut = self.dut
        score = bench.scoreboard
        point = f"{where[1]} clk after the grant" if where[0] == "grant" else (
            "in the prediction pass" if where[1] < 0 else f"in element {where[1]}")
        what = f"macro {macro}: {kind} {point}, held {hold} clk"
        window, addresses = self.next_window(macro, words)
        await self.owner_write(macro, addresses, what)
        index = len([t for t in self.tracker.traces if t.macro == macro])
        cut = Cut(what, length=window.length)
        strike = None
        if where[0] == "grant":
            strike = ResetAtGrant(bench, macro, self.ctrl, kind, where[1], hold=hold, released=bench.all_ctrls)
        await self.enable(macro, words)
        if where[0] == "element":
            trace = await self.opened(macro, len(self.tracker.opened(macro)))
            if trace is None:
                score.error(f"{what}: no window opened")
                return cut
            threshold = 3 if where[1] < 0 else window.length + 2 * window.length * where[1] + 3
            if await self.tracker.reach(macro, len(self.tracker.opened(macro)) - 1, threshold) is None:
                score.error(f"{what}: the window did not reach the cut")
            await Timer(700, unit="ps")
            cut.asserted = bench.cycle()
            if kind == "rst_n":
                dut.rst_n.value = 0
            else:
                set_func_rst(dut, bench.all_ctrls & ~(1 << self.ctrl))
            await bench.clk_cycles(hold)
            dut.rst_n.value = 1
            set_func_rst(dut, bench.all_ctrls)
        else:
            for _ in range(20_000):
                if strike.done:
                    break
                await FallingEdge(dut.clk)
            strike.detach()
            cut.asserted = strike.asserted
            traces = [t for t in self.tracker.traces if t.macro == macro]
            if not strike.done or len(traces) <= index:
                score.error(f"{what}: no window requested or no reset")
                return cut
            trace = traces[index]
        cut.rise = trace.stall_rise
        grants = [c for name, m, c in bench.granter.events if name == "gnt" and m == macro]
        cut.grant = grants[-1] if grants else None
        if kind == "rst_n":
            # rst_n has cleared ENABLE and the other online registers
            bench.forget_settings()
            while trace.req_fall is None:
                await FallingEdge(dut.clk)
            await bench.write(REG["ONLINE_SEL"], self.ctrl)
        await self.poll_status(cut, trace)
        if kind == "func_rst_n":
            await bench.write(REG["ONLINE_CTRL"], 0)

        expect_release = self.blank() if macro == self.spared else None
        self.check_cut(cut, macro, kind, expect_release, fused, words)
        await self.wait_stall_low((macro,), what)
        if self.ctrl_powerup and kind == "func_rst_n":
            await bench.wait_powerup([self.ctrl])
        self.settle(cut, macro)
        self.check_stall(cut, macro, kind)
        if macro == self.spared and kind == "func_rst_n" and cut.reload is None:
            score.error(f"{what}: repair outputs never came back after the release")
        if macro == self.spared:
            score.check_equal(f"{what}: repair outputs after the reload", self.repair.pins(macro),
                              self.states[self.spared])
        if macro == self.spared and self.powerup and kind == "func_rst_n":
            bench.log.info("%s: the power-up run has rewritten the macro, its words are not checked", what)
        else:
            await self.owner_check(macro, what)
        score.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
        self.figures.append(cut)
        return cut

    def check_stall(self, cut, macro, kind):
        score = self.bench.scoreboard
        if cut.release is None or cut.stall_fall is None:
            return
        what = cut.what
        if kind == "func_rst_n" and macro == self.plain:
            score.check_equal(f"{what}: func_stall falls in the release cycle", cut.stall_fall - cut.release, 0)
        elif kind == "func_rst_n":
            if cut.reload is None or cut.stall_fall < cut.reload or cut.stall_fall == cut.release:
                score.error(f"{what}: func_stall fell {cut.stall_fall - cut.release} clk after the release, "
                            f"repair back {None if cut.reload is None else cut.reload - cut.release} clk after it")

    def report(self):
        log = self.bench.log
        for cut in self.figures:
            if cut.rise is None or cut.release is None:
                log.info("%s: window not opened or not released", cut.what)
                continue
            log.info("%s: grant raised in cycle %s, reset in cycle %s, stall rose in cycle %d, n %d, released in "
                     "cycle %d, %d clk after the stall rose (completed window %d, write-back %+d), stall fell %s clk "
                     "after the release, repair back %s clk after it, held %s", cut.what, cut.grant, cut.asserted,
                     cut.rise, cut.length, cut.release, cut.release - cut.rise, cut.normal,
                     cut.release - cut.rise - cut.normal,
                     None if cut.stall_fall is None else cut.stall_fall - cut.release,
                     None if cut.reload is None else cut.reload - cut.release, cut.held)

    def row_of(self, macro, position):
        return position // self.bench.mtable[macro].col_mux

    def stop(self):
        self.tracker.stop()
        for monitor in self.monitors.values():
            monitor.stop()


async def bring_up(dut):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start(release=bench.all_ctrls)
    hold = Hold(bench)
    bench.log.info("spared macro %d, plain macro %d, controller %d, power-up %s", hold.spared, hold.plain, hold.ctrl,
                   hold.powerup)
    return bench, hold


def repair_for(hold, start, rng):
    """A spare row on the physical row of the window's first position and a spare column on a
    random data bit."""
    width = hold.bench.table[hold.spared]["width"]
    return hold.state(rows=(hold.row_of(hold.spared, start),), cols=(rng.randrange(width),))


@cocotb.test()
async def func_rst_n_cut_keeps_repair(dut):
    """func_rst_n of the window's controller alone, in the cycle of the grant and the cycles
    after it, in the prediction pass and in each element, on a macro with a fused spare row
    on the window's row and a fused spare column. The repair outputs keep their value from the
    cycle before the stall rises until the release, read 0 in the release cycle and come back
    with the reload, and the owner reads every window word as written."""
    bench, hold = await bring_up(dut)
    macro = hold.spared
    words = 2 * bench.mtable[macro].col_mux
    points = [("grant", offset) for offset in GRANT_OFFSETS] + [("element", e) for e in ELEMENTS]
    for number, where in enumerate(points):
        start = hold.engine.positions.get(macro, 0)
        fused = repair_for(hold, start, bench.rng)
        await hold.reload(fused, f"repair before cut {number}")
        await hold.cut(macro, words, "func_rst_n", where, fused, hold=(4, 21, 2)[number % 3])
    hold.report()
    hold.stop()
    bench.finish()


@cocotb.test()
async def cuts_on_macro_without_spares(dut):
    """func_rst_n alone in elements 1 and 3 and rst_n alone in element 2, on the macro without
    spares of the same controller and on the spared macro. Without spares the stall falls in
    the release cycle and the window words come back; rst_n keeps every repair output and the
    report gives when func_stall falls against win_req."""
    bench, hold = await bring_up(dut)
    start = hold.engine.positions.get(hold.spared, 0)
    fused = repair_for(hold, start, bench.rng)
    await hold.reload(fused, "repair before the cuts")
    cases = [(hold.plain, "func_rst_n", ("element", 1)), (hold.plain, "func_rst_n", ("element", 3)),
             (hold.plain, "rst_n", ("element", 2)), (hold.spared, "rst_n", ("element", 2)),
             (hold.spared, "rst_n", ("element", 0))]
    together = []
    for macro, kind, where in cases:
        words = 2 * bench.mtable[macro].col_mux
        cut = await hold.cut(macro, words, kind, where, fused)
        if kind == "rst_n" and cut.release is not None and cut.stall_fall is not None:
            together.append((macro, where[1], cut.stall_fall - cut.release))
    bench.log.info("rst_n alone: (macro, element, cycles from the fall of win_req to the fall of func_stall) %s",
                   together)
    hold.report()
    hold.stop()
    bench.finish()


async def command_in_window(hold, command, what):
    """Opens a long window on the spared macro, writes FUSE_CMD once the stall has risen and
    waits for the fuse controller. Returns the cut, the cycle in which FUSE_STATUS read idle
    and the window's addresses."""
    bench = hold.bench
    macro = hold.spared
    index = len(hold.tracker.opened(macro))
    window, addresses = hold.next_window(macro, LONG_WORDS)
    await hold.owner_write(macro, addresses, what)
    cut = Cut(what, length=window.length)
    await hold.enable(macro, LONG_WORDS)
    trace = await hold.opened(macro, index)
    if trace is None:
        bench.scoreboard.error(f"{what}: no window opened")
        return cut, None, addresses
    cut.rise = trace.stall_rise
    grants = [c for name, m, c in bench.granter.events if name == "gnt" and m == macro]
    cut.grant = grants[-1] if grants else None
    await bench.write(REG["FUSE_CMD"], command)
    idle = None
    for _ in range(2000):
        if not await bench.read(REG["FUSE_STATUS"]) & 1:
            idle = bench.cycle()
            break
    while trace.req_fall is None:
        await FallingEdge(bench.dut.clk)
    await hold.poll_status(cut, trace)
    await bench.write(REG["ONLINE_CTRL"], 0)
    return cut, idle, addresses


@cocotb.test()
async def fuse_load_in_window(dut):
    """FUSE_CMD LOAD of an image with another spare row and spare column while a window holds
    the spared macro: the outputs keep the old repair until the release and show the new one
    from the release cycle."""
    bench, hold = await bring_up(dut)
    macro = hold.spared
    config = bench.mtable[macro]
    start = hold.engine.positions.get(macro, 0)
    old = repair_for(hold, start, bench.rng)
    await hold.reload(old, "repair before the window")
    last = (start + LONG_WORDS - 1) % config.depth
    row = (hold.row_of(macro, last) + 1) % config.rows
    col = (old.used_cols[0] + 1) % config.width
    new = hold.state(rows=(row,), cols=(col,))
    await hold.write_fuses(new)
    what = "LOAD in a window"
    cut, idle, addresses = await command_in_window(hold, FUSE_CMD_LOAD, what)
    monitor = hold.monitors[macro]
    if cut.rise is not None:
        cut.release = monitor.first(cut.rise, lambda s: s[0] == 0)
        hold.check_cut(cut, macro, "load", None, new, LONG_WORDS)
        if idle is None or cut.release is None or idle >= cut.release:
            bench.scoreboard.error(f"{what}: the load ended at {idle}, not inside the window released at "
                                   f"{cut.release}")
        bench.scoreboard.check_equal(f"{what}: repair outputs after the release", hold.repair.pins(macro), new)
        bench.log.info("%s: stall rose at %d, load done at %s, released at %s, outputs %s -> %s", what, cut.rise,
                       idle, cut.release, old, new)
    # the words of the rows and bits that either repair replaces move with the repair
    rows = set(old.used_rows) | set(new.used_rows)
    mask = config.width_mask
    for bit in set(old.used_cols) | set(new.used_cols):
        mask &= ~(1 << bit)
    await hold.wait_stall_low((macro,), what)
    hold.settle(cut, macro)
    await hold.owner_check(macro, what, skip=lambda a: config.physical(a)[0] in rows, bit_mask=mask)
    hold.figures.append(cut)
    hold.report()
    hold.stop()
    bench.finish()


@cocotb.test()
async def soft_repair_in_window(dut):
    """SOFT_REPAIR while a window holds the spared macro, after a run whose analyzer gave it a
    spare row for a row outside the window: the outputs keep the fused spare column alone
    until the release and add the spare row from the release cycle."""
    bench, hold = await bring_up(dut)
    macro = hold.spared
    config = bench.mtable[macro]
    rng = bench.rng
    fused_col = rng.randrange(config.width)
    fused = hold.state(cols=(fused_col,))
    await hold.reload(fused, "repair before the run")

    # a row outside the next window with two stuck cells outside the spare column
    start = hold.engine.positions.get(macro, 0)
    length = min(LONG_WORDS, config.depth - start)
    window_rows = {hold.row_of(macro, p) for p in range(start, start + length)}
    row = next(r for r in range(config.rows - 1, -1, -1) if r not in window_rows)
    bits = [b for b in range(config.width) if b != fused_col][:2]
    address = config.logical(row, 0)
    faults = [Fault(FaultKind.STUCK, address, bit, value=1) for bit in bits]
    await bench.set_faults({macro: faults})
    await bench.configure_apb(RunSettings(algo=0, bg=0, select=frozenset({macro})))
    await bench.write(REG["RUN_CTRL"], 1)
    for _ in range(50_000):
        run_status = await bench.read(REG["RUN_STATUS"])
        if not run_status & 1 and run_status >> (8 + hold.ctrl) & 1:
            break
    else:
        bench.scoreboard.error(f"run on macro {macro} not done: RUN_STATUS {run_status:#x}")
    await bench.set_faults({})
    await bench.write(REG["REPAIR_SEL"], macro)
    status = await bench.read(REG["REPAIR_STATUS"])
    bench.scoreboard.check_equal("analyzer result (DONE, REPAIRABLE, ROW_NEW, COL_NEW)",
                                 (status & 1, status >> 1 & 1, status >> 2 & 3, status >> 4 & 3), (1, 1, 1, 0))
    repaired = hold.state(rows=(row,), cols=(fused_col,))

    what = "SOFT_REPAIR in a window"
    cut, idle, addresses = await command_in_window(hold, FUSE_CMD_SOFT_REPAIR, what)
    monitor = hold.monitors[macro]
    if cut.rise is not None:
        cut.release = monitor.first(cut.rise, lambda s: s[0] == 0)
        bench.scoreboard.check_equal(f"{what}: repair outputs held through the window", monitor.pins(cut.rise - 1),
                                     fused)
        hold.check_cut(cut, macro, "soft repair", None, repaired, LONG_WORDS)
        if idle is None or cut.release is None or idle >= cut.release:
            bench.scoreboard.error(f"{what}: the soft repair ended at {idle}, not inside the window released at "
                                   f"{cut.release}")
        bench.scoreboard.check_equal(f"{what}: repair outputs after the release", hold.repair.pins(macro), repaired)
        bench.log.info("%s: stall rose at %d, soft repair done at %s, released at %s, outputs %s -> %s", what,
                       cut.rise, idle, cut.release, fused, repaired)
    await hold.wait_stall_low((macro,), what)
    hold.settle(cut, macro)
    await hold.owner_check(macro, what)
    hold.figures.append(cut)
    hold.report()
    hold.stop()
    bench.finish()
