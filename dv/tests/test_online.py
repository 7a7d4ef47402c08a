import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import DATA_W, _bit, _field  # noqa: E402
from env.apb import ApbPins  # noqa: E402
from env.online import EdgeLog, PinRecorder, ResetAtGrant, WindowTracker  # noqa: E402
from env.pkg import CONST  # noqa: E402
from env.predict import model_faults  # noqa: E402
from env.resets import ALL_CTRL, set_func_rst  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import MacroMemory, MacroSetup, RunSettings  # noqa: E402
from model.online import (  # noqa: E402
    Engine,
    fault_info_word,
    offline_cycles,
    offline_limit,
    transparent_window,
    window_addresses,
)
from model.powerup import run_powerup  # noqa: E402

TABLE = "safety"
# controller 0 holds the power-up macro and stays in functional reset
RELEASED = ALL_CTRL & ~0x01
ONLINE_MACROS = (2, 3, 4, 5)
FUNC_MASK = 0x5
INTERVAL = 200
TIMEOUT = 256
RESET_KINDS = ("rst_n", "func_rst_n", "both")
# the model's clk of the reads in a window with a retention fault, long after the last write
LATE = 1 << 40

FAMILIES = (
    FaultKind.STUCK,
    FaultKind.TRANS_UP,
    FaultKind.TRANS_DOWN,
    FaultKind.CFIN_RISE,
    FaultKind.CFIN_FALL,
    FaultKind.CFID_RISE,
    FaultKind.CFID_FALL,
    FaultKind.AD_ALIAS,
    FaultKind.AD_MULTI,
    FaultKind.READ_DESTRUCTIVE,
    FaultKind.RETENTION,
)


def ctrl_of(bench, macro):
    return bench.table[macro]["ctrl"]


async def bring_up(dut, **kwargs):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=kwargs.pop("watchdog_cycles", 600_000), **kwargs)
    await bench.start(release=RELEASED)
    return bench


class Online:
    """The online engines as the tests drive them, beside the model's window order and a
    Python copy of every online macro."""

    def __init__(self, bench, macros=ONLINE_MACROS):
        self.bench = bench
        self.engines = {ctrl: Engine(bench.mtable, ctrl) for ctrl in range(8)}
        self.memories = {}
        self.tracker = WindowTracker(bench, macros)
        self.windows = {ctrl: 0 for ctrl in range(8)}

    async def load(self, macro, faults=()):
        """Random contents through the back door and a model memory that holds them."""
        bench = self.bench
        words = bench.random_words(macro)
        self.memories[macro] = MacroMemory(bench.mtable[macro], faults=model_faults(faults), initial=words)
        await bench.load_words(macro, self.memories[macro].words)

    async def set_faults(self, macro, faults):
        bench = self.bench
        await bench.set_faults({macro: faults} if faults else {})
        memory = self.memories[macro]
        self.memories[macro] = MacroMemory(bench.mtable[macro], faults=model_faults(faults), initial=list(memory.words))
        # a stuck cell holds its value in the stored word as well
        for fault in faults:
            if fault.kind == FaultKind.STUCK:
                await bench.faults.poke(macro, fault.addr_a, self.memories[macro].words[fault.addr_a])

    async def window(self, macro, words, timeout=TIMEOUT, max_cycles=20_000, interval=INTERVAL):
        """Enables the engine of the macro's controller for this macro alone, waits for one
        window to be released, disables the engine and returns (trace, model window)."""
        bench = self.bench
        ctrl = ctrl_of(bench, macro)
        expected = self.engines[ctrl].take({macro}, words)
        seen_before = len(self.tracker.opened(macro))
        await bench.online_setup(enable=1 << ctrl, words=words, interval=interval, timeout=timeout, macros=(macro,))
        waited = 0
        while True:
            opened = self.tracker.opened(macro)
            if len(opened) > seen_before and opened[seen_before].stall_fall is not None:
                break
            waited += 16
            if waited > max_cycles:
                bench.scoreboard.error(f"macro {macro}: no window released after {waited} clk")
                await bench.write(REG["ONLINE_CTRL"], 0)
                return None, expected
            await bench.clk_cycles(16)
        await bench.write(REG["ONLINE_CTRL"], 0)
        self.windows[ctrl] += 1
        return self.tracker.opened(macro)[seen_before], expected

    def check_ops(self, trace, macro, expected, outcome, what):
        """The engine's pin operations against the model's: order, addresses and write data."""
        bench = self.bench
        seen = [(write, addr, data if write else None) for _, write, addr, data in trace.ops]
        model = [(a.write, a.addr, a.data if a.write else None) for a in outcome.accesses]
        if seen != model:
            first = next((i for i, (s, m) in enumerate(zip(seen, model)) if s != m), min(len(seen), len(model)))
            bench.scoreboard.error(
                f"{what}: {len(seen)} pin operations, model {len(model)}, first difference at {first}: "
                f"seen {seen[first] if first < len(seen) else None}, "
                f"model {model[first] if first < len(model) else None}"
            )
        bench.scoreboard.check_equal(f"{what}: window of macro {macro}", trace.addresses(expected.length),
                                     window_addresses(bench.mtable[macro], expected.start, expected.length))

    def check_offline(self, trace, macro, length, what):
        bench = self.bench
        exact = offline_cycles(length, bench.table[macro]["read_latency"], bench.link_stages)
        bench.scoreboard.check_equal(f"{what}: clk cycles offline", trace.offline, exact)

    def check_interval(self, traces, interval, what):
        """Each request rises two cycles after the interval that the fall of the one before
        started has run out."""
        bench = self.bench
        gaps = [b.req - a.req_fall for a, b in zip(traces, traces[1:]) if a.req_fall is not None]
        bench.scoreboard.check_equal(f"{what}: cycles from a request's fall to the next request", gaps,
                                     [interval + 2] * len(gaps))

    async def check_contents(self, macro, addresses, what):
        bench = self.bench
        memory = self.memories[macro]
        seen = await bench.dump_words(macro, addresses)
        wrong = [(a, s, memory.words[a]) for a, s in zip(addresses, seen) if s != memory.words[a]]
        if wrong:
            bench.scoreboard.error(f"{what}: {len(wrong)} words differ after the window, first (addr, seen, "
                                   f"model) {wrong[0]}")


def touched(faults, addresses):
    extra = set(addresses)
    for fault in faults:
        extra.update((fault.addr_a, fault.addr_v))
    return sorted(extra)


def fault_in(bench, rng, macro, kind, addresses):
    """One fault of a family with its aggressor or cell in the window; the victim or second
    address is in the window or anywhere in the macro. A retention cell here holds for no
    clk cycle at all, so that its reads do not depend on the engine's timing."""
    entry = bench.table[macro]
    width = entry["width"]
    inside = rng.choice(addresses)
    anywhere = rng.choice(addresses) if rng.random() < 0.5 else rng.randrange(entry["depth"])
    while kind in (FaultKind.AD_ALIAS, FaultKind.AD_MULTI) and anywhere == inside:
        anywhere = rng.randrange(entry["depth"])
    bit_a, bit_v = rng.randrange(width), rng.randrange(width)
    if FaultKind.CFIN_RISE <= kind <= FaultKind.CFID_FALL and (anywhere, bit_v) == (inside, bit_a):
        bit_v = (bit_a + 1) % width
    return Fault(kind, inside, bit_a, anywhere, bit_v, rng.randint(0, 1), 0)


@cocotb.test()
async def windows_with_faults(dut):
    """Windows on macros of several depths, widths, column muxes and both read latencies,
    good and with every fault family inside: the pin operations are the model's, a mismatch
    is reported exactly when the model predicts one, with its fault record, and every word
    holds what the model holds after the window."""
    bench = await bring_up(dut)
    online = Online(bench)
    rng = bench.rng
    predicted = {True: 0, False: 0}
    for macro in ONLINE_MACROS:
        await online.load(macro)
        ctrl = ctrl_of(bench, macro)
        words = 64 if macro == 5 else 16
        cases = [None] + list(FAMILIES) + [rng.choice(FAMILIES) for _ in range(3)]
        for kind in cases:
            engine = online.engines[ctrl]
            start = engine.positions.get(macro, 0)
            length = min(words, bench.table[macro]["depth"] - start)
            addresses = window_addresses(bench.mtable[macro], start, length)
            faults = [] if kind is None else [fault_in(bench, rng, macro, kind, addresses)]
            what = f"macro {macro} window at {start} with {kind.name if kind is not None else 'no fault'}"
            await online.set_faults(macro, faults)
            now = LATE if kind == FaultKind.RETENTION else 0
            outcome = transparent_window(online.memories[macro], addresses, now=now)
            trace, expected = await online.window(macro, words)
            if trace is None:
                continue
            predicted[outcome.mismatch] += 1
            online.check_ops(trace, macro, expected, outcome, what)
            online.check_offline(trace, macro, expected.length, what)
            error = (int(dut.safety_error.value) >> ctrl) & 1
            bench.scoreboard.check_equal(f"{what}: safety_error", error, int(outcome.mismatch))
            if outcome.mismatch:
                # the mismatch reaches the fault report in the cycle in which win_req falls
                rise = next((k for k, bits in enumerate(trace.errors) if bits is not None and bits >> ctrl & 1), None)
                bench.scoreboard.check_equal(f"{what}: safety_error up within a cycle of the release",
                                             rise is not None and rise <= 1, True)
            info, where = await bench.fault_record(ctrl)
            if outcome.mismatch:
                bench.scoreboard.check_equal(f"{what}: FAULT_INFO", info,
                                             fault_info_word(macro, outcome.mismatch_elem))
                bench.scoreboard.check_equal(f"{what}: FAULT_WHERE", where, start)
                await bench.write(REG["SAFETY_CLEAR"], 1 << ctrl)
            else:
                bench.scoreboard.check_equal(f"{what}: fault record", (info, where), (0, 0))
            await online.check_contents(macro, touched(faults, addresses), what)
            count, timeouts = await bench.online_count(ctrl)
            bench.scoreboard.check_equal(f"{what}: ONLINE_COUNT", (count, timeouts), (online.windows[ctrl], 0))
            bench.log.info("%s: mismatch %s (element %s), offline %s clk", what, outcome.mismatch,
                           outcome.mismatch_elem, trace.offline)
        await online.set_faults(macro, [])
    bench.log.info("windows with a predicted mismatch %d, without %d", predicted[True], predicted[False])
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def window_order_and_short_last_window(dut):
    """Two macros of one controller take turns, each macro's windows follow each other, the
    last window of a depth that is not a multiple of W is short and the next starts at 0."""
    bench = await bring_up(dut)
    online = Online(bench)
    macros = (2, 3)
    ctrl = ctrl_of(bench, macros[0])
    for macro in macros:
        await online.load(macro)
    words = 64
    engine = online.engines[ctrl]
    expected = [engine.take(set(macros), words) for _ in range(10)]
    await bench.online_setup(enable=1 << ctrl, words=words, interval=INTERVAL, timeout=TIMEOUT, macros=macros)
    waited = 0
    while len([t for t in online.tracker.opened() if t.stall_fall is not None]) < len(expected) and waited < 60_000:
        await bench.clk_cycles(64)
        waited += 64
    await bench.write(REG["ONLINE_CTRL"], 0)
    await bench.clk_cycles(1000)
    traces = [t for t in online.tracker.opened() if t.stall_fall is not None]
    seen = []
    for trace in traces[:len(expected)]:
        addresses = trace.addresses(words)
        macro_table = bench.mtable[trace.macro]
        starts = [s for s in range(0, macro_table.depth, words) if window_addresses(macro_table, s, words) == addresses]
        seen.append((trace.macro, starts[0] if starts else None, len(addresses)))
    bench.scoreboard.check_equal("windows in order", seen, [(w.macro, w.start, w.length) for w in expected])
    count, _ = await bench.online_count(ctrl)
    bench.scoreboard.check_equal("ONLINE_COUNT.WINDOWS", count, len(traces))
    status = await bench.read(REG["ONLINE_STATUS"])
    if traces:
        bench.scoreboard.check_equal("ONLINE_STATUS.MACRO of the last window", (status >> 4) & 0x7F, traces[-1].macro)
    for trace, window in zip(traces, expected):
        limit = offline_limit(window.length)
        if trace.offline is None or trace.offline > limit:
            bench.scoreboard.error(f"window of macro {trace.macro}: offline {trace.offline} clk, limit {limit}")
        online.check_offline(trace, window.macro, window.length, f"window of macro {window.macro} at {window.start}")
    online.check_interval(traces[:len(expected)], INTERVAL, "windows in turn")
    for macro in macros:
        await online.check_contents(macro, list(range(bench.table[macro]["depth"])), f"macro {macro}")
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def offline_time(dut):
    """func_stall of a window of W words stays high at most 16W + 32 clk cycles, for W of 1,
    16 and 64 at read latency 1 and 2."""
    bench = await bring_up(dut)
    online = Online(bench)
    figures = []
    for macro in (2, 3):
        await online.load(macro)
        for words in (1, 16, 64):
            for _ in range(2):
                trace, expected = await online.window(macro, words)
                if trace is None:
                    continue
                limit = offline_limit(expected.length)
                figures.append((macro, bench.table[macro]["read_latency"], words, expected.length, trace.offline,
                                limit))
                if trace.offline is None or trace.offline > limit:
                    bench.scoreboard.error(f"macro {macro} W {words}: offline {trace.offline} clk, limit {limit}")
                online.check_offline(trace, macro, expected.length, f"macro {macro} W {words}")
                bench.scoreboard.check_equal(f"macro {macro} W {words}: stall and request fall together",
                                             trace.req_fall, trace.stall_fall)
        await online.check_contents(macro, list(range(bench.table[macro]["depth"])), f"macro {macro}")
    for macro, latency, words, length, offline, limit in figures:
        bench.log.info("offline time: macro %d RL %d W %d (%d words): %s clk, limit 16W + 32 = %d", macro, latency,
                       words, length, offline, limit)
    online.tracker.stop()
    bench.finish()


async def reset_in_element(bench, online, macro, words, element, kind):
    """Opens a window, asserts the reset kind a few operations into element (-1 is the
    prediction pass), and checks the restore, the stall and the owner's held read."""
    dut = bench.dut
    ctrl = ctrl_of(bench, macro)
    what = f"{kind} in element {element}"
    before = len(online.tracker.opened(macro))
    expected = online.engines[ctrl].take({macro}, words)
    await bench.online_setup(enable=1 << ctrl, words=words, interval=INTERVAL, timeout=TIMEOUT, macros=(macro,))
    threshold = 3 if element < 0 else words + 2 * words * element + 3
    trace = await online.tracker.reach(macro, before, threshold)
    if trace is None:
        bench.scoreboard.error(f"{what}: the window did not reach element {element}")
        await bench.write(REG["ONLINE_CTRL"], 0)
        return
    addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
    # a window cut by a reset is not repeated, so the engine goes on with the next one
    bench.scoreboard.check_equal(f"{what}: window start", trace.addresses(words)[:3], addresses[:3])
    reader = cocotb.start_soon(bench.func.read(macro, addresses[0]))
    await Timer(700, unit="ps")
    if kind in ("rst_n", "both"):
        dut.rst_n.value = 0
    if kind in ("func_rst_n", "both"):
        set_func_rst(dut, RELEASED & ~(1 << ctrl))
    await bench.clk_cycles(4)
    dut.rst_n.value = 1
    set_func_rst(dut, RELEASED)
    waited = 0
    while trace.stall_fall is None and waited < 5000:
        await FallingEdge(dut.clk)
        waited += 1
    await bench.write(REG["ONLINE_CTRL"], 0)
    held, data = await reader
    owner_done = bench.cycle()
    memory = online.memories[macro]
    seen = await bench.dump_words(macro, addresses)
    if kind == "both":
        online.engines[ctrl] = Engine(bench.mtable, ctrl)
        mask = bench.mtable[macro].width_mask
        odd = [a for a, s in zip(addresses, seen) if s not in (memory.words[a], memory.words[a] ^ mask)]
        bench.scoreboard.check_equal(f"{what}: words neither kept nor complemented", odd, [])
        for address, word in zip(addresses, seen):
            if word is not None:
                memory.words[address] = word
    else:
        wrong = [(a, s, memory.words[a]) for a, s in zip(addresses, seen) if s != memory.words[a]]
        bench.scoreboard.check_equal(f"{what}: words not restored", wrong, [])
        if trace.stall_fall is None:
            bench.scoreboard.error(f"{what}: window never released")
        else:
            bench.scoreboard.check_equal(f"{what}: owner read completed after the release",
                                         owner_done >= trace.stall_fall, True)
        bench.scoreboard.check_equal(f"{what}: owner read data", data, memory.words[addresses[0]])
        bench.scoreboard.check_equal(f"{what}: owner stalled", held > 0, True)
    bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
    await bench.clk_cycles(40)
    count, _ = await bench.online_count(ctrl)
    if kind == "func_rst_n":
        bench.scoreboard.check_equal(f"{what}: windows counted", count, online.windows[ctrl])
    else:
        online.windows = {c: 0 for c in range(8)}
        bench.forget_settings()
    bench.log.info("%s: window at address %s released %s clk after the reset", what, addresses[:1], waited)


@cocotb.test()
async def resets_in_each_element(dut):
    """rst_n alone, func_rst_n alone and both together in the prediction pass and in each
    element: the engine restores every word it wrote and releases the window, the owner stays
    stalled until then; with both resets every word is its old value or its complement."""
    bench = await bring_up(dut, watchdog_cycles=900_000)
    online = Online(bench)
    macro = 2
    await online.load(macro)
    for kind in ("rst_n", "func_rst_n", "both"):
        for element in range(-1, 5):
            await reset_in_element(bench, online, macro, 16, element, kind)
    online.tracker.stop()
    bench.finish()


class PinLeak:
    """Flags a write with the functional mask on the macro's pins."""

    def __init__(self, bench, macro):
        self.bench = bench
        self.macro = macro
        self.leaks = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            if _bit(dut.mem_ce.value, self.macro) == 1 and _bit(dut.mem_we.value, self.macro) == 1:
                if _field(dut.mem_mask.value, self.macro, DATA_W) == FUNC_MASK:
                    self.leaks.append(self.bench.cycle())


@cocotb.test()
async def functional_burst_in_window(dut):
    """A burst of functional writes and reads in the middle of a window is held: nothing
    reaches the macro before the release, then every access completes in order with the
    right data."""
    bench = await bring_up(dut)
    online = Online(bench)
    macro = 3
    await online.load(macro)
    ctrl = ctrl_of(bench, macro)
    words = 64
    await bench.online_setup(enable=1 << ctrl, words=words, interval=INTERVAL, timeout=TIMEOUT, macros=(macro,))
    waited = 0
    while not online.tracker.opened(macro) or len(online.tracker.opened(macro)[0].ops) < 300:
        await FallingEdge(dut.clk)
        waited += 1
        if waited > 20_000:
            bench.scoreboard.error("no window opened")
            bench.finish()
            return
    trace = online.tracker.opened(macro)[0]
    leak = PinLeak(bench, macro)
    memory = online.memories[macro]
    addresses = trace.addresses(words)
    width = bench.table[macro]["width"]
    plan = []
    for step in range(6):
        address = bench.rng.choice(addresses)
        value = bench.rng.getrandbits(width) if step % 2 == 0 else None
        plan.append((address, value))

    results = []
    for address, value in plan:
        if value is not None:
            await bench.func.write(macro, address, value, mask=FUNC_MASK)
            results.append((address, value, None, bench.cycle()))
        else:
            _, data = await bench.func.read(macro, address)
            results.append((address, None, data, bench.cycle()))
    await bench.write(REG["ONLINE_CTRL"], 0)
    leak.task.cancel()
    bench.scoreboard.check_equal("functional writes on the pins during the window",
                                 [c for c in leak.leaks if trace.stall_fall is None or c < trace.stall_fall], [])
    for address, value, data, cycle in results:
        if trace.stall_fall is None or cycle < trace.stall_fall:
            bench.scoreboard.error(f"access to word {address} completed at {cycle}, release at {trace.stall_fall}")
        if value is not None:
            memory.words[address] = (memory.words[address] & ~FUNC_MASK) | (value & FUNC_MASK)
        else:
            bench.scoreboard.check_equal(f"functional read of word {address}", data, memory.words[address])
    await online.check_contents(macro, list(range(bench.table[macro]["depth"])), "after the burst")
    bench.scoreboard.check_equal("safety_error", int(dut.safety_error.value), 0)
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def grants(dut):
    """A grant that never comes, or comes first in the last cycle of a request, is a counted
    timeout and no fault; a late grant, a grant dropped in mid-window and a grant high for one
    cycle give normal windows; func_stall rises two cycles after the grant is first high, and
    functional writes in the grant's cycle and the next are performed."""
    bench = await bring_up(dut)
    online = Online(bench)
    macro = 4
    ctrl = ctrl_of(bench, macro)
    await online.load(macro)
    timeout = 40

    bench.granter.set_delay(macro, None)
    await bench.online_setup(enable=1 << ctrl, words=16, interval=INTERVAL, timeout=timeout, macros=(macro,))
    await bench.clk_cycles(3 * (timeout + INTERVAL) + 60)
    await bench.write(REG["ONLINE_CTRL"], 0)
    await bench.clk_cycles(timeout + 10)
    requests = [t for t in online.tracker.traces if t.macro == macro]
    count, timeouts = await bench.online_count(ctrl)
    bench.scoreboard.check_equal("windows without a grant", count, 0)
    bench.scoreboard.check_equal("timeouts counted", timeouts, len(requests))
    bench.scoreboard.check_equal("stall without a grant", [t.stall_rise for t in requests], [None] * len(requests))
    if not requests:
        bench.scoreboard.error("no window requested")
    bench.scoreboard.check_equal("cycles of each request without a grant",
                                 [t.req_fall - t.req for t in requests if t.req_fall is not None],
                                 [timeout] * len([t for t in requests if t.req_fall is not None]))
    online.check_interval(requests, INTERVAL, "requests that timed out")
    bench.scoreboard.check_equal("safety_error after timeouts", int(dut.safety_error.value), 0)
    bench.log.info("%d requests timed out", len(requests))
    # a window that timed out is skipped: the next request takes the window after it
    for _ in requests:
        online.engines[ctrl].take({macro}, 16)

    # The engine and the collar see win_gnt a cycle after the owner drives it, so a grant
    # first high in the last cycle of a request comes too late: the request falls, is counted
    # as a timeout, and the owner is not stalled.
    bench.granter.set_delay(macro, timeout - 1)
    before = len(online.tracker.traces)
    await bench.online_setup(enable=1 << ctrl, words=16, interval=INTERVAL, timeout=timeout, macros=(macro,))
    await bench.clk_cycles(2 * (timeout + INTERVAL) + 60)
    await bench.write(REG["ONLINE_CTRL"], 0)
    await bench.clk_cycles(timeout + 10)
    late = [t for t in online.tracker.traces[before:] if t.macro == macro]
    full = [t for t in late if t.req_fall is not None and t.req_fall - t.req == timeout]
    granted = {c for kind, m, c in bench.granter.events if kind == "gnt" and m == macro}
    count, late_timeouts = await bench.online_count(ctrl)
    if not full:
        bench.scoreboard.error("no request lasted its timeout with a grant in its last cycle")
    bench.scoreboard.check_equal("grants in the last cycle of each request",
                                 [t.req_fall - 1 in granted for t in full], [True] * len(full))
    bench.scoreboard.check_equal("windows with a grant in the last cycle of the request", count, 0)
    bench.scoreboard.check_equal("timeouts with a grant in the last cycle of the request",
                                 late_timeouts - timeouts, len(full))
    bench.scoreboard.check_equal("stall with a grant in the last cycle of the request",
                                 [t.stall_rise for t in late], [None] * len(late))
    bench.log.info("%d requests granted in their last cycle timed out", len(full))
    for _ in late:
        online.engines[ctrl].take({macro}, 16)

    for delay, drop in ((timeout - 6, None), (timeout - 2, None), (2, 30), (2, 1)):
        bench.granter.set_delay(macro, delay)
        if drop is not None:
            bench.granter.drop_after[macro] = drop
        start = online.engines[ctrl].positions.get(macro, 0)
        addresses = window_addresses(bench.mtable[macro], start, min(16, bench.table[macro]["depth"] - start))
        outcome = transparent_window(online.memories[macro], addresses)
        trace, expected = await online.window(macro, 16, timeout=timeout)
        bench.granter.drop_after.pop(macro, None)
        if trace is None:
            continue
        what = f"grant after {delay} clk" + (f", dropped after {drop}" if drop else "")
        online.check_ops(trace, macro, expected, outcome, what)
        granted = [c for kind, m, c in bench.granter.events if kind == "gnt" and m == macro]
        if granted and trace.stall_rise is not None:
            bench.scoreboard.check_equal(f"{what}: stall rise after the grant", trace.stall_rise - granted[-1], 2)
        await online.check_contents(macro, addresses, what)
        bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
    count, timeouts = await bench.online_count(ctrl)
    bench.scoreboard.check_equal("windows after the late, dropped and one-cycle grants", count, 4)

    # functional writes presented in the cycle in which the grant is first high and in the
    # cycle after it are performed, and the stall rises in the cycle after those
    bench.granter.set_delay(macro, 3)
    start = online.engines[ctrl].positions.get(macro, 0)
    addresses = window_addresses(bench.mtable[macro], start, min(16, bench.table[macro]["depth"] - start))
    writes = [(addresses[5], bench.rng.getrandbits(bench.table[macro]["width"])),
              (addresses[9], bench.rng.getrandbits(bench.table[macro]["width"]))]
    func = bench.func
    presented = []

    def drive(target, value):
        func.ce |= 1 << macro
        func.we |= 1 << macro
        func.addr[macro] = target
        func.wdata[macro] = value
        func.mask[macro] = (1 << DATA_W) - 1
        func._drive()
        presented.append(bench.cycle())

    async def follow():
        # one falling edge after the grant's, then the next: the second write, then none
        await FallingEdge(dut.clk)
        drive(*writes[1])
        await FallingEdge(dut.clk)
        func.ce &= ~(1 << macro)
        func.we &= ~(1 << macro)
        func._drive()

    following = []

    def present(granted_macro):
        if granted_macro != macro or presented:
            return
        drive(*writes[0])
        following.append(cocotb.start_soon(follow()))

    bench.granter.on_grant = present
    memory = online.memories[macro]
    for target, value in writes:
        memory.write(target, value)
    outcome = transparent_window(memory, addresses)
    trace, expected = await online.window(macro, 16)
    for task in following:
        await task
    bench.granter.on_grant = None
    what = "writes in the grant cycle and the next"
    if trace is not None:
        bench.scoreboard.check_equal(f"{what}: cycles of the writes and of the stall rise from the grant",
                                     [c - presented[0] for c in presented] + [trace.stall_rise - presented[0]],
                                     [0, 1, 2])
        online.check_ops(trace, macro, expected, outcome, what)
        await online.check_contents(macro, addresses, what)
    online.tracker.stop()
    bench.finish()


async def run_status_when(bench, bit, limit=2000):
    """Polls RUN_STATUS over APB until bit is set; returns the clk cycle or None."""
    for _ in range(limit):
        if (await bench.read(REG["RUN_STATUS"])) >> bit & 1:
            return bench.cycle()
    return None


@cocotb.test()
async def start_and_abort_during_window(dut):
    """START from the TAP and from APB while a window is open is accepted, and no macro
    enters test mode before the window is released; ABORT from either side leaves the
    window alone, which completes, is counted and restores its words. A TAP access is
    launched as the window opens and its effect is seen through RUN_STATUS over APB."""
    bench = await bring_up(dut)
    online = Online(bench)
    macro = 5
    other = 2
    ctrl = ctrl_of(bench, macro)
    settings = RunSettings(algo=1, bg=0, select=frozenset({macro, other}))
    counted = 0
    for start_side, abort in (("tap", False), ("apb", False), ("apb", True), ("tap", True)):
        what = f"START from {start_side}" + (" then ABORT" if abort else "")
        await bench.prepare(settings)
        await online.load(macro)
        before = len(online.tracker.opened(macro))
        await bench.online_setup(enable=1 << ctrl, words=64, interval=INTERVAL, timeout=TIMEOUT, macros=(macro,))
        waited = 0
        while len(online.tracker.opened(macro)) <= before and waited < 20_000:
            await FallingEdge(dut.clk)
            waited += 1
        if waited >= 20_000:
            bench.scoreboard.error(f"{what}: no window opened")
            continue
        trace = online.tracker.opened(macro)[before]

        tap_task = None
        if start_side == "tap":
            tap_task = cocotb.start_soon(bench.reg.write(REG["RUN_CTRL"], 1))
        else:
            await bench.write(REG["RUN_CTRL"], 1)
        started = await run_status_when(bench, 0)
        aborted = None
        if abort:
            if start_side == "tap":
                await bench.write(REG["RUN_CTRL"], 2)
            else:
                tap_task = cocotb.start_soon(bench.reg.write(REG["RUN_CTRL"], 2))
            aborted = await run_status_when(bench, 2)
        await bench.write(REG["ONLINE_CTRL"], 0)
        acted = aborted if abort else started
        if acted is None or (trace.stall_fall is not None and trace.stall_fall <= acted):
            bench.scoreboard.error(f"{what}: the window was released at {trace.stall_fall}, the run state changed "
                                   f"at {acted}")

        other_stall = None
        while trace.stall_fall is None:
            await FallingEdge(dut.clk)
            if other_stall is None and _bit(dut.func_stall.value, other) == 1:
                other_stall = bench.cycle()
        if tap_task is not None:
            await tap_task
        counted += 1
        bench.log.info("%s: window open at %d, run active at %s, aborted at %s, window released at %d", what,
                       trace.stall_rise, started, aborted, trace.stall_fall)
        if other_stall is not None:
            bench.scoreboard.error(f"{what}: macro {other} in test mode at {other_stall}, window released at "
                                   f"{trace.stall_fall}")
        addresses = trace.addresses(64)
        if abort:
            await bench.clk_cycles(50)
            memory = online.memories[macro]
            seen = await bench.dump_words(macro, addresses)
            wrong = [a for a, s in zip(addresses, seen) if s != memory.words[a]]
            bench.scoreboard.check_equal(f"{what}: words not restored", wrong, [])
            await bench.wait_done(max_cycles=20_000)
        else:
            result = bench.predict(settings)
            await bench.wait_done(max_cycles=200_000)
            seen = await bench.read_results(sorted({ctrl_of(bench, other), ctrl}), method="apb")
            bench.scoreboard.compare_result(result, seen)
        count, _ = await bench.online_count(ctrl)
        bench.scoreboard.check_equal(f"{what}: windows counted", count, counted)
        bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def clear_meets_new_fault(dut):
    """SAFETY_CLEAR swept over the cycle in which a window reports a new mismatch: a clear
    before or with the new fault leaves the new fault recorded and safety_error high, a
    later clear leaves nothing, and the old fault is never what remains."""
    bench = await bring_up(dut)
    online = Online(bench)
    macro = 4
    ctrl = ctrl_of(bench, macro)
    words = 16
    depth = bench.table[macro]["depth"]
    faults = []
    for start in range(0, depth, words):
        address = window_addresses(bench.mtable[macro], start, words)[3]
        faults.append(Fault(FaultKind.STUCK, address, 0, value=1))
    await online.load(macro)
    await online.set_faults(macro, faults)
    await bench.write(REG["FAULT_SEL"], ctrl)

    trace, expected = await online.window(macro, words)
    if trace is None:
        bench.finish()
        return
    duration = trace.stall_fall - trace.stall_rise
    outcomes = {}
    for offset in list(range(-24, -8, 4)) + list(range(-8, 6)):
        old = expected.start
        if not (int(dut.safety_error.value) >> ctrl) & 1:
            bench.scoreboard.error(f"offset {offset}: no fault pending before the window")
        before = len(online.tracker.opened(macro))
        expected = online.engines[ctrl].take({macro}, words)
        await bench.online_setup(enable=1 << ctrl, words=words, interval=INTERVAL, timeout=TIMEOUT, macros=(macro,))
        while len(online.tracker.opened(macro)) <= before:
            await FallingEdge(dut.clk)
        await bench.clk_cycles(duration + offset - 3)
        await bench.write(REG["SAFETY_CLEAR"], 1 << ctrl)
        cleared_at = bench.cycle()
        while online.tracker.opened(macro)[before].stall_fall is None:
            await FallingEdge(dut.clk)
        await bench.write(REG["ONLINE_CTRL"], 0)
        await bench.clk_cycles(8)
        error = (int(dut.safety_error.value) >> ctrl) & 1
        where = await bench.read(REG["FAULT_WHERE"])
        info = await bench.read(REG["FAULT_INFO"])
        release = online.tracker.opened(macro)[before].stall_fall
        if error and where == expected.start and info & 1:
            outcomes[offset] = "new fault kept"
        elif not error and info == 0:
            outcomes[offset] = "cleared"
            # the next step needs a fault pending
            trace, expected = await online.window(macro, words)
        else:
            outcomes[offset] = f"error {error} FAULT_INFO {info:#x} FAULT_WHERE {where} (old window {old})"
            bench.scoreboard.error(f"SAFETY_CLEAR at {cleared_at}, window released at {release}: "
                                   f"{outcomes[offset]}")
        online.windows[ctrl] += 1
    bench.log.info("SAFETY_CLEAR against a new fault, by offset from the expected release: %s", outcomes)
    kinds = list(outcomes.values())
    if "cleared" not in kinds or "new fault kept" not in kinds:
        bench.scoreboard.error(f"the sweep did not reach both sides of the new fault: {outcomes}")
    await online.set_faults(macro, [])
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def withdrawn_requests(dut):
    """A request not yet granted is withdrawn, without a count, by a START, by func_rst_n of
    its controller and by clearing ENABLE; no request rises while a run is active or the
    reset is asserted, and the next window granted follows the withdrawn ones."""
    bench = await bring_up(dut)
    online = Online(bench)
    macro = 4
    ctrl = ctrl_of(bench, macro)
    engine = online.engines[ctrl]
    await online.load(macro)
    bench.granter.set_delay(macro, None)
    run = RunSettings(algo=1, bg=0, select=frozenset({5}))
    await bench.prepare(run)

    async def requested():
        before = len(online.tracker.traces)
        await bench.online_setup(enable=1 << ctrl, words=16, interval=INTERVAL, timeout=4000, macros=(macro,))
        for _ in range(INTERVAL + 40):
            if len(online.tracker.traces) > before:
                return online.tracker.traces[before]
            await FallingEdge(dut.clk)
        bench.scoreboard.error("no window requested")
        return None

    async def withdrawn(trace, what, limit=40):
        for _ in range(limit):
            if trace is None or trace.req_fall is not None:
                break
            await FallingEdge(dut.clk)
        if trace is not None and trace.req_fall is None:
            bench.scoreboard.error(f"{what}: request still up")

    trace = await requested()
    await bench.write(REG["RUN_CTRL"], 1)
    await withdrawn(trace, "START")
    quiet = len(online.tracker.traces)
    for _ in range(20_000):
        if not (await bench.read(REG["RUN_STATUS"])) & 1:
            break
    run_end = bench.cycle()
    early = [t.req for t in online.tracker.traces[quiet:] if t.req < run_end - 8]
    bench.scoreboard.check_equal("requests while the run was active", early, [])
    await bench.write(REG["ONLINE_CTRL"], 0)

    trace = await requested()
    await FallingEdge(dut.clk)
    set_func_rst(dut, RELEASED & ~(1 << ctrl))
    await withdrawn(trace, "func_rst_n")
    quiet = len(online.tracker.traces)
    await bench.clk_cycles(INTERVAL + 200)
    bench.scoreboard.check_equal("requests while func_rst_n is asserted", len(online.tracker.traces), quiet)
    set_func_rst(dut, RELEASED)
    await bench.write(REG["ONLINE_CTRL"], 0)
    await bench.clk_cycles(200)

    trace = await requested()
    await bench.write(REG["ONLINE_CTRL"], 0)
    await withdrawn(trace, "clearing ENABLE")
    count, timeouts = await bench.online_count(ctrl)
    bench.scoreboard.check_equal("ONLINE_COUNT after the withdrawn requests", (count, timeouts), (0, 0))

    # every request so far took its window
    for _ in [t for t in online.tracker.traces if t.macro == macro]:
        engine.take({macro}, 16)
    await bench.clk_cycles(50)
    bench.granter.set_delay(macro, 2)
    start = engine.positions.get(macro, 0)
    addresses = window_addresses(bench.mtable[macro], start, 16)
    outcome = transparent_window(online.memories[macro], addresses)
    trace, expected = await online.window(macro, 16)
    if trace is not None:
        online.check_ops(trace, macro, expected, outcome, "the window after the withdrawn ones")
    online.tracker.stop()
    bench.finish()


SWEEP_WORDS = 4
SWEEP_INTERVAL = 30


async def refresh(bench, online, macro, addresses):
    """New random words on the given addresses, in the macro and in its model."""
    memory = online.memories[macro]
    width = bench.table[macro]["width"]
    for address in addresses:
        memory.words[address] = bench.rng_data.getrandbits(width)
        await bench.faults.poke(macro, address, memory.words[address])


async def completed_window(bench, online, macro, words, what):
    """One window left to complete, against the model, with ONLINE_STATUS read over APB
    throughout. RESTORE must read 0 in a window that no reset met. Returns the clk cycles
    from the grant to the first write of the first element."""
    dut = bench.dut
    ctrl = ctrl_of(bench, macro)
    expected = online.engines[ctrl].take({macro}, words)
    addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
    outcome = transparent_window(online.memories[macro], addresses)
    before = len(online.tracker.opened(macro))
    await bench.write(REG["ONLINE_SEL"], ctrl)
    await bench.online_setup(enable=1 << ctrl, words=words, interval=SWEEP_INTERVAL, timeout=TIMEOUT,
                             macros=(macro,))
    statuses = []
    trace = None
    for _ in range(4000):
        statuses.append(await bench.read(REG["ONLINE_STATUS"]))
        opened = online.tracker.opened(macro)
        if len(opened) > before and opened[before].stall_fall is not None:
            trace = opened[before]
            break
    await bench.write(REG["ONLINE_CTRL"], 0)
    if trace is None:
        bench.scoreboard.error(f"{what}: no window released")
        return None
    online.windows[ctrl] += 1

    open_words = [word for word in statuses if word >> 1 & 1]
    if not open_words:
        bench.scoreboard.error(f"{what}: ONLINE_STATUS never read OPEN")
    bench.scoreboard.check_equal(f"{what}: ONLINE_STATUS while open (RESTORE, MACRO)",
                                 sorted({(word >> 2 & 1, word >> 4 & 0x7F) for word in open_words}), [(0, macro)])
    online.check_ops(trace, macro, expected, outcome, what)
    online.check_offline(trace, macro, expected.length, what)
    bench.scoreboard.check_equal(f"{what}: safety_error", (int(dut.safety_error.value) >> ctrl) & 1, 0)
    await online.check_contents(macro, addresses, what)
    count, timeouts = await bench.online_count(ctrl)
    bench.scoreboard.check_equal(f"{what}: ONLINE_COUNT", (count, timeouts), (online.windows[ctrl], 0))
    granted = [c for kind, m, c in bench.granter.events if kind == "gnt" and m == macro]
    first_write = next((c for c, write, _, _ in trace.ops if write), None)
    if not granted or first_write is None:
        return None
    return first_write - granted[-1]


async def reset_from_grant(bench, online, macro, words, kind, offset, hold=4):
    """One window with the reset kind asserted offset clk cycles after its grant. Every word
    of the macro must hold its contents from before the window, except that with both resets
    a word the engine wrote may be left complemented."""
    dut = bench.dut
    ctrl = ctrl_of(bench, macro)
    what = f"{kind} {offset} clk after the grant"
    expected = online.engines[ctrl].take({macro}, words)
    before = len([t for t in online.tracker.traces if t.macro == macro])
    strike = ResetAtGrant(bench, macro, ctrl, kind, offset, hold=hold, released=RELEASED)
    await bench.online_setup(enable=1 << ctrl, words=words, interval=SWEEP_INTERVAL, timeout=TIMEOUT,
                             macros=(macro,))
    trace = None
    for _ in range(20_000):
        traces = [t for t in online.tracker.traces if t.macro == macro]
        if len(traces) > before:
            trace = traces[before]
        if strike.done and trace is not None and online.tracker.current.get(macro) is not trace:
            break
        await FallingEdge(dut.clk)
    strike.detach()
    await bench.clk_cycles(4)
    await bench.write(REG["ONLINE_CTRL"], 0)
    if trace is None or not strike.done:
        bench.scoreboard.error(f"{what}: no window requested, or the window never ended")
        return False, False
    addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
    if trace.ops:
        bench.scoreboard.check_equal(f"{what}: first address of the window", trace.ops[0][2], addresses[0])

    memory = online.memories[macro]
    seen = await bench.dump_words(macro)
    if kind == "both":
        mask = bench.mtable[macro].width_mask
        written = {addr for _, write, addr, _ in trace.ops if write}
        wrong = [(a, s, memory.words[a]) for a, s in enumerate(seen)
                 if s != memory.words[a] and not (a in written and s == memory.words[a] ^ mask)]
        for address in written:
            if seen[address] is not None:
                memory.words[address] = seen[address]
    else:
        wrong = [(a, s, memory.words[a]) for a, s in enumerate(seen) if s != memory.words[a]]
        if trace.stall_rise is not None:
            # a write-back adds at most n + L + 2 cycles to a completed window
            completed = offline_cycles(expected.length, bench.table[macro]["read_latency"], bench.link_stages)
            limit = min(offline_limit(expected.length), completed + expected.length + bench.link_stages + 2)
            if trace.offline is None or trace.offline > limit:
                bench.scoreboard.error(f"{what}: offline {trace.offline} clk, limit {limit}")
    if wrong:
        bench.scoreboard.error(f"{what}: {len(wrong)} words changed by the window at {expected.start}, first "
                               f"(addr, seen, before) {wrong[0]}")
    bench.scoreboard.check_equal(f"{what}: safety_error", (int(dut.safety_error.value) >> ctrl) & 1, 0)
    bench.scoreboard.check_equal(f"{what}: fault record", await bench.fault_record(ctrl), (0, 0))

    if kind == "func_rst_n":
        count, timeouts = await bench.online_count(ctrl)
        bench.scoreboard.check_equal(f"{what}: ONLINE_COUNT", (count, timeouts), (online.windows[ctrl], 0))
    else:
        online.windows = {c: 0 for c in range(8)}
        bench.forget_settings()
        count, timeouts = await bench.online_count(ctrl)
        bench.scoreboard.check_equal(f"{what}: ONLINE_COUNT after rst_n", (count, timeouts), (0, 0))
    if kind == "both":
        online.engines[ctrl] = Engine(bench.mtable, ctrl)
    return trace.stall_rise is not None, any(write for _, write, _, _ in trace.ops)


@cocotb.test()
async def reset_at_window_start(dut):
    """rst_n alone, func_rst_n alone and both together asserted in every clk cycle from the
    grant through the prediction pass into the first writes of the first element. Each reset
    window follows a completed window whose buffer held other words, so a write-back of stale
    buffer words would change the memory. Every word keeps its contents, no fault is reported,
    and the next window completes against the model."""
    bench = await bring_up(dut)
    online = Online(bench)
    macro = 3
    words = SWEEP_WORDS
    ctrl = ctrl_of(bench, macro)
    depth = bench.table[macro]["depth"]
    await online.load(macro)

    first_write = await completed_window(bench, online, macro, words, "first window")
    if first_write is None:
        bench.scoreboard.error("first window: no grant or no write seen")
        first_write = 2 * words + 8
    last = max(2 * words + 8, first_write + 4)
    bench.log.info("first write %d clk after the grant, offsets 0 to %d", first_write, last)

    opened = {kind: 0 for kind in RESET_KINDS}
    written = {kind: 0 for kind in RESET_KINDS}
    for kind in RESET_KINDS:
        for offset in range(last + 1):
            start = online.engines[ctrl].positions.get(macro, 0)
            following = [(start + k) % depth for k in range(2 * words)]
            await refresh(bench, online, macro,
                          [a for p in following for a in window_addresses(bench.mtable[macro], p, 1)])
            await completed_window(bench, online, macro, words, f"window before {kind} at {offset}")
            was_open, wrote = await reset_from_grant(bench, online, macro, words, kind, offset)
            opened[kind] += was_open
            written[kind] += wrote
    await completed_window(bench, online, macro, words, "last window")
    bench.log.info("reset windows that opened %s, that wrote the macro %s", opened, written)
    online.tracker.stop()
    bench.finish()


ELIGIBLE_INTERVAL = 40
# slack for the first request once the macro may be tested again
RESUME_LIMIT = 4 * ELIGIBLE_INTERVAL + 200


async def released_window(bench, online, macro, index, max_cycles=20_000):
    """Waits for the index-th window opened on the macro to be released."""
    for _ in range(max_cycles):
        opened = online.tracker.opened(macro)
        if len(opened) > index and opened[index].stall_fall is not None:
            return opened[index]
        await FallingEdge(bench.dut.clk)
    bench.scoreboard.error(f"macro {macro}: window {index} not released after {max_cycles} clk")
    return None


def check_observed(bench, online, trace, macro, words, what):
    """A window that the engine opened on its own, against the model's next window."""
    ctrl = ctrl_of(bench, macro)
    expected = online.engines[ctrl].take({macro}, words)
    addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
    outcome = transparent_window(online.memories[macro], addresses)
    online.check_ops(trace, macro, expected, outcome, what)
    online.check_offline(trace, macro, expected.length, what)
    online.windows[ctrl] += 1


@cocotb.test()
async def no_window_while_repair_unloaded(dut):
    """func_rst_n of controller 2 pulsed while its engine is enabled on macro 4, which has
    spares. From the reset until the repair is loaded again no window is requested on the
    macro, and afterwards its windows resume where they left off and pass."""
    bench = await bring_up(dut)
    online = Online(bench)
    macro = 4
    ctrl = ctrl_of(bench, macro)
    words = SWEEP_WORDS
    await online.load(macro)
    # with the marker present the load shifts the whole chain, so the repair stays unloaded
    # for a few hundred cycles after the reset instead of a few
    await bench.fuse.write(0, CONST["FUSE_MARKER"])
    await bench.write(REG["REPAIR_SEL"], macro)
    edges = EdgeLog(bench, macro)

    await bench.online_setup(enable=1 << ctrl, words=words, interval=ELIGIBLE_INTERVAL, timeout=TIMEOUT,
                             macros=(macro,))
    for index in range(2):
        trace = await released_window(bench, online, macro, index)
        if trace is None:
            bench.finish()
            return
        check_observed(bench, online, trace, macro, words, f"window {index} before the reset")
    last_fall = trace.req_fall

    # func_rst_n in the gap before the next request
    await Timer(700, unit="ps")
    set_func_rst(dut, RELEASED & ~(1 << ctrl))
    asserted = bench.cycle()
    await bench.clk_cycles(8)
    set_func_rst(dut, RELEASED)
    released = bench.cycle()

    samples = []
    for _ in range(2000):
        status = await bench.read(REG["REPAIR_STATUS"])
        samples.append((bench.cycle(), status >> 10 & 1))
        if samples[-1][1]:
            break
    trace = await released_window(bench, online, macro, 2, max_cycles=RESUME_LIMIT + 2000)
    await bench.write(REG["ONLINE_CTRL"], 0)
    edges.stop()

    unloaded = [cycle for cycle, loaded in samples if not loaded]
    stall_falls = edges.falls("func_stall", after=asserted)
    loaded_at = stall_falls[0] if stall_falls else None
    requests = edges.rises("win_req", after=asserted)
    first_request = requests[0] if requests else None
    bench.log.info("func_rst_n at %d to %d, last request fell at %d, LOADED 0 read until %s, stall fell at %s, "
                   "next request at %s", asserted, released, last_fall, unloaded[-1] if unloaded else None,
                   loaded_at, first_request)
    if not unloaded or unloaded[-1] < released:
        bench.scoreboard.error("REPAIR_STATUS.LOADED never read 0 after the reset")
    if loaded_at is None or loaded_at - last_fall <= ELIGIBLE_INTERVAL + 2:
        bench.scoreboard.error(f"the repair was loaded at {loaded_at}, before the interval from {last_fall} ran "
                               "out, so the case was not opened")
    if first_request is None or loaded_at is None:
        bench.scoreboard.error("no request after the reset")
    else:
        if first_request <= loaded_at:
            bench.scoreboard.error(f"window requested at {first_request} while the repair was not loaded "
                                   f"(loaded at {loaded_at})")
        if first_request - loaded_at > RESUME_LIMIT:
            bench.scoreboard.error(f"first request {first_request - loaded_at} clk after the load")
    if trace is not None:
        check_observed(bench, online, trace, macro, words, "window after the reload")
    await online.check_contents(macro, list(range(bench.table[macro]["depth"])), "after the reload")
    count, timeouts = await bench.online_count(ctrl)
    bench.scoreboard.check_equal("ONLINE_COUNT", (count, timeouts), (online.windows[ctrl], 0))
    bench.scoreboard.check_equal("safety_error", int(dut.safety_error.value), 0)
    await bench.fuse.clear()
    online.tracker.stop()
    bench.finish()


async def check_powerup_pass(bench, ctrl, what):
    status = await bench.safety_status()
    bench.scoreboard.check_equal(f"{what}: POWERUP_DONE and POWERUP_PASS",
                                 (status.powerup_done >> ctrl & 1, status.powerup_pass >> ctrl & 1), (1, 1))


@cocotb.test()
async def no_window_while_held_for_powerup(dut):
    """Macro 0 is held for its power-up test while controller 0 is in functional reset and
    until its test in the power-up run has finished. With the engine enabled on it, no window
    is requested while it is held, both after the reset held since power-on and after a
    second pulse, and the windows that follow restore the contents the power-up run left."""
    bench = await bring_up(dut)
    online = Online(bench, macros=(0,))
    macro = 0
    ctrl = ctrl_of(bench, macro)
    words = SWEEP_WORDS
    await online.load(macro)
    edges = EdgeLog(bench, macro)
    await bench.online_setup(enable=1 << ctrl, words=words, interval=ELIGIBLE_INTERVAL, timeout=TIMEOUT,
                             macros=(macro,))
    await bench.clk_cycles(ELIGIBLE_INTERVAL + 40)
    bench.scoreboard.check_equal("requests while func_rst_n is held", edges.rises("win_req"), [])

    windows = 0
    rounds = ("reset from power-on", "second reset")
    for what in rounds:
        if windows:
            # right at the release of the window before, so that no window is open
            await Timer(700, unit="ps")
            set_func_rst(dut, RELEASED)
            asserted = bench.cycle()
            await check_powerup_pass(bench, ctrl, rounds[windows - 1])
            await bench.clk_cycles(8)
        else:
            asserted = 0
        setups = {macro: MacroSetup(initial=list(online.memories[macro].words))}
        powerup = run_powerup(bench.mtable, {ctrl}, bench.table.data["budget"], bench.link_stages, setups)
        online.memories[macro] = MacroMemory(bench.mtable[macro], initial=list(powerup.run.memories[macro].words))
        await Timer(700, unit="ps")
        set_func_rst(dut, RELEASED | 1 << ctrl)
        released = bench.cycle()

        trace = await released_window(bench, online, macro, windows)
        stall_falls = edges.falls("func_stall", after=released)
        hold_end = stall_falls[0] if stall_falls else None
        requests = edges.rises("win_req", after=asserted)
        first_request = requests[0] if requests else None
        if trace is not None:
            check_observed(bench, online, trace, macro, words, f"{what}: first window")
        windows += 1
        bench.log.info("%s: func_rst_n released at %d, hold ended at %s, next request at %s", what, released,
                       hold_end, first_request)
        if hold_end is None or first_request is None:
            bench.scoreboard.error(f"{what}: hold end {hold_end}, first request {first_request}")
        else:
            if first_request <= hold_end:
                bench.scoreboard.error(f"{what}: window requested at {first_request} while the macro was held "
                                       f"(hold ended at {hold_end})")
            if first_request - hold_end > RESUME_LIMIT:
                bench.scoreboard.error(f"{what}: first request {first_request - hold_end} clk after the hold")

    trace = await released_window(bench, online, macro, windows)
    await bench.write(REG["ONLINE_CTRL"], 0)
    edges.stop()
    if trace is not None:
        check_observed(bench, online, trace, macro, words, "window after the second power-up run")
    await check_powerup_pass(bench, ctrl, rounds[-1])
    await bench.clk_cycles(ELIGIBLE_INTERVAL)
    await online.check_contents(macro, list(range(bench.table[macro]["depth"])), "after the windows")
    count, timeouts = await bench.online_count(ctrl)
    bench.scoreboard.check_equal("ONLINE_COUNT", (count, timeouts), (online.windows[ctrl], 0))
    bench.scoreboard.check_equal("safety_error", int(dut.safety_error.value), 0)
    online.tracker.stop()
    bench.finish()


START_MACRO = 3
START_OTHER = 4
START_WORDS = 16
# grant offsets from the START's setup phase, in clk cycles
START_GRANT_OFFSETS = range(-3, 9)


def lane_ops(result, macro):
    start = result.lanes[macro].start
    return [(a.write, a.addr, a.data if a.write else None) for a in result.plans[macro].accesses(start)]


def window_ops(outcome):
    return [(a.write, a.addr, a.data if a.write else None) for a in outcome.accesses]


def grant_met(samples):
    """True when a grant counted: the engine and the collar take win_gnt through a flop, so a
    grant counts when win_req is still high in the cycle after the one in which it is high."""
    return any(a.gnt and b.req and b.cycle == a.cycle + 1 for a, b in zip(samples, samples[1:]))


def first_difference(seen, expected):
    index = next((i for i, (s, e) in enumerate(zip(seen, expected)) if s != e), min(len(seen), len(expected)))
    return (f"{len(seen)} operations, expected {len(expected)}, first difference at {index}: seen "
            f"{seen[index] if index < len(seen) else None}, expected {expected[index] if index < len(expected) else None}")


async def grant_when(bench, macro, cycle):
    """Raises win_gnt[macro] so that the falling edge of clk cycle samples it high, and drops
    it once win_req[macro] has fallen."""
    dut = bench.dut
    while bench.cycle() < cycle - 1:
        await FallingEdge(dut.clk)
    dut.win_gnt.value = int(dut.win_gnt.value) | (1 << macro)
    while True:
        await FallingEdge(dut.clk)
        if not bench.win_req(macro):
            break
    dut.win_gnt.value = int(dut.win_gnt.value) & ~(1 << macro)


async def apb_write_when(bench, cycle, address, data):
    """One APB write whose setup phase the falling edge of clk cycle samples; returns the clk
    cycle in which PREADY is sampled high."""
    dut = bench.dut
    pins = ApbPins(dut)
    while bench.cycle() < cycle - 1:
        await FallingEdge(dut.clk)
    pins.setup(True, address, data)
    await pins.complete()
    ready = bench.cycle()
    pins.idle()
    return ready


@cocotb.test()
async def start_while_request_waits(dut):
    """START written over APB while a window request waits for its grant, with the grant
    raised from three cycles before the START's setup phase to eight after it, on a run that
    tests the requested macro and one of another controller. The window opens exactly when the
    request is still up in the cycle after a cycle in which the grant is high. The requested macro's pins carry the model's complete
    window followed by the model's March C-, or the March C- alone when the request was
    withdrawn, never the two interleaved. func_stall stays high from the window into test mode,
    or, where the START was held for the window, falls with the request and rises LINK_STAGES + 3
    cycles later.
    The other macro enters test mode only after the request has fallen and takes no run
    operation while the window is open. A withdrawn request is not counted, and the run's log
    and RUN_CYCLES match the model."""
    bench = await bring_up(dut, watchdog_cycles=1_500_000)
    online = Online(bench, macros=(START_MACRO,))
    macro, other = START_MACRO, START_OTHER
    ctrl = ctrl_of(bench, macro)
    engine = online.engines[ctrl]
    settings = RunSettings(algo=0, bg=0, select=frozenset({macro, other}))
    other_faults = {other: [Fault(FaultKind.STUCK, a, 1, value=1) for a in bench.addresses(other)[10:13]]}
    bench.granter.set_delay(macro, None)
    outcomes = {}
    for offset in START_GRANT_OFFSETS:
        what = f"grant {offset:+d} clk from the START's setup phase"
        await bench.prepare_apb(settings, other_faults)
        await online.load(macro)
        words = list(online.memories[macro].words)
        expected = engine.take({macro}, START_WORDS)
        addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
        outcome = transparent_window(MacroMemory(bench.mtable[macro], initial=list(words)), addresses)
        result = bench.predict(settings, other_faults, initial={macro: words})
        count, timeouts = await bench.online_count(ctrl)
        requests = len([t for t in online.tracker.traces if t.macro == macro])

        await bench.online_setup(enable=1 << ctrl, words=START_WORDS, interval=INTERVAL, timeout=4000,
                                 macros=(macro,))
        for _ in range(INTERVAL + 100):
            if bench.win_req(macro):
                break
            await FallingEdge(dut.clk)
        else:
            bench.scoreboard.error(f"{what}: no request")
            continue
        recorder = PinRecorder(bench, (macro, other))
        setup = bench.cycle() + 6
        granter = cocotb.start_soon(grant_when(bench, macro, setup + offset))
        ready = await apb_write_when(bench, setup, REG["RUN_CTRL"], 1)
        # no new request once the run ends: ENABLE is cleared well after the grant, so that
        # it withdraws nothing that the START left waiting
        await bench.clk_cycles(setup + max(offset, 0) + 24 - bench.cycle())
        await bench.write(REG["ONLINE_CTRL"], 0)
        await bench.wait_done(max_cycles=100_000)
        await bench.clk_cycles(8)
        recorder.stop()
        if not granter.done():
            granter.cancel()
            dut.win_gnt.value = 0
        bench.scoreboard.check_equal(f"{what}: requests", len([t for t in online.tracker.traces
                                                               if t.macro == macro]) - requests, 1)

        seen = await bench.read_results([ctrl_of(bench, m) for m in sorted(settings.select)], method="apb")
        bench.scoreboard.compare_result(result, seen)
        after, timeouts_after = await bench.online_count(ctrl)
        opened = after - count
        bench.scoreboard.check_equal(f"{what}: timeouts", timeouts_after, timeouts)
        if opened not in (0, 1):
            bench.scoreboard.error(f"{what}: {opened} windows counted")
        model_ops = (window_ops(outcome) if opened == 1 else []) + lane_ops(result, macro)
        ops = recorder.ops(macro)
        seen_ops = [op for _, op in ops]
        if seen_ops != model_ops:
            bench.scoreboard.error(f"{what}: macro {macro} pins: {first_difference(seen_ops, model_ops)}")
        other_ops = recorder.ops(other)
        if [op for _, op in other_ops] != lane_ops(result, other):
            bench.scoreboard.error(f"{what}: macro {other} pins: "
                                   f"{first_difference([op for _, op in other_ops], lane_ops(result, other))}")
        req_fall = next((c for c, v in recorder.edges(macro, "req") if v == 0), None)
        # a grant opens the window when the request is still up in the cycle after it
        met = grant_met(recorder.samples[macro])
        bench.scoreboard.check_equal(f"{what}: window opened exactly when the grant met the request", opened,
                                     int(met))
        other_rise = next((c for c, v in recorder.edges(other, "stall") if v == 1), None)
        if req_fall is None or other_rise is None or other_rise <= req_fall:
            bench.scoreboard.error(f"{what}: macro {other} entered test mode at {other_rise}, the request on "
                                   f"macro {macro} fell at {req_fall}")
        if opened == 1 and len(ops) > len(window_ops(outcome)) and req_fall is not None:
            window_last = ops[len(window_ops(outcome)) - 1][0]
            inside = [c for c, _ in other_ops if ops[0][0] <= c <= window_last]
            bench.scoreboard.check_equal(f"{what}: run operations on macro {other} while the window was open",
                                         inside[:4], [])
            stall_low = [s.cycle for s in recorder.samples[macro] if ops[0][0] <= s.cycle <= ops[-1][0] and not s.stall]
            # a START held for the window clears the run only after the release, so the stall
            # falls with the request and rises LINK_STAGES + 3 cycles later
            held_gap = list(range(req_fall, req_fall + bench.link_stages + 3))
            if stall_low and stall_low != held_gap:
                bench.scoreboard.error(
                    f"{what}: func_stall low in {len(stall_low)} cycles between the window and the run, from "
                    f"{stall_low[0] - req_fall} to {stall_low[-1] - req_fall} cycles after the request fell; "
                    f"first run operation {ops[len(window_ops(outcome))][0] - req_fall} cycles after it")
        bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
        online.windows[ctrl] = after
        outcomes[offset] = ("window" if opened else "withdrawn", None if req_fall is None else req_fall - setup,
                            ready - setup)
    bench.log.info("grant offset from the START setup phase: (outcome, request fall, PREADY) from the setup "
                   "phase: %s", outcomes)
    online.tracker.stop()
    bench.finish()


SETTINGS_MACRO = 5
# rst_n asserted from two cycles before a settings write's setup phase to five after it, without
# a grant and with a grant in each of the first three cycles of the reset
RESET_OFFSETS = range(-2, 6)
RESET_GRANTS = (None, 0, 1, 2)
RESET_HOLD = 8
NEW_WORDS = 8


@cocotb.test()
async def rst_n_during_settings_writes(dut):
    """rst_n alone asserted around an APB write of ONLINE_WORDS while a window request waits for
    its grant, with no grant or a grant in one of the first cycles of the reset. The request is
    down before the reset ends; a window that the grant opened is restored and released with
    every word unchanged and no fault; the reset clears the counts and ENABLE; the write is
    performed once, before the reset or after it; and the next window follows the withdrawn one
    with the settings written after the reset and passes."""
    bench = await bring_up(dut, watchdog_cycles=1_500_000)
    macro = SETTINGS_MACRO
    online = Online(bench, macros=(macro,))
    ctrl = ctrl_of(bench, macro)
    engine = online.engines[ctrl]
    await online.load(macro)
    depth = bench.table[macro]["depth"]
    outcomes = {}
    for grant in RESET_GRANTS:
        for offset in RESET_OFFSETS:
            what = f"rst_n {offset:+d} clk from the write's setup phase, grant " + (
                "none" if grant is None else f"{grant} clk into the reset")
            bench.granter.set_delay(macro, None)
            await bench.online_setup(enable=1 << ctrl, words=START_WORDS, interval=INTERVAL, timeout=4000,
                                     macros=(macro,))
            for _ in range(INTERVAL + 100):
                if bench.win_req(macro):
                    break
                await FallingEdge(dut.clk)
            else:
                bench.scoreboard.error(f"{what}: no request")
                continue
            engine.take({macro}, START_WORDS)
            recorder = PinRecorder(bench, (macro,))
            setup = bench.cycle() + 4
            strike = setup + offset

            async def reset():
                while bench.cycle() < strike:
                    await FallingEdge(dut.clk)
                await Timer(700, unit="ps")
                dut.rst_n.value = 0
                await bench.clk_cycles(RESET_HOLD)
                dut.rst_n.value = 1
                return bench.cycle()

            resetter = cocotb.start_soon(reset())
            granter = None
            if grant is not None:
                granter = cocotb.start_soon(grant_when(bench, macro, strike + 1 + grant))
            ready = await apb_write_when(bench, setup, REG["ONLINE_WORDS"], NEW_WORDS)
            released = await resetter
            for _ in range(2000):
                if not bench.win_req(macro) and not bench.stall(macro):
                    break
                await FallingEdge(dut.clk)
            await bench.clk_cycles(20)
            recorder.stop()
            if granter is not None and not granter.done():
                granter.cancel()
                dut.win_gnt.value = 0
            bench.forget_settings()

            req_fall = next((c for c, v in recorder.edges(macro, "req") if v == 0), None)
            stall_rise = next((c for c, v in recorder.edges(macro, "stall") if v == 1), None)
            opened = stall_rise is not None
            met = grant_met(recorder.samples[macro])
            bench.scoreboard.check_equal(f"{what}: window opened exactly when the grant met the request", opened,
                                         met)
            if req_fall is None:
                bench.scoreboard.error(f"{what}: request never fell")
            elif not opened and req_fall > released:
                bench.scoreboard.error(f"{what}: request fell at {req_fall}, after the reset ended at {released}")
            rises = [c for c, v in recorder.edges(macro, "req") if v == 1 and req_fall is not None and c > req_fall]
            bench.scoreboard.check_equal(f"{what}: requests after the reset", rises, [])
            await online.check_contents(macro, list(range(depth)), what)
            bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
            bench.scoreboard.check_equal(f"{what}: ONLINE_COUNT", await bench.online_count(ctrl), (0, 0))
            bench.scoreboard.check_equal(f"{what}: ONLINE_CTRL", await bench.read(REG["ONLINE_CTRL"]), 0)
            # performed once: before the reset, which then clears it, or after it. PREADY seen in
            # the cycle of the reset leaves either, because the master takes PREADY at the
            # falling edge and the reset may drop it before the rising edge
            words = await bench.read(REG["ONLINE_WORDS"])
            if ready == strike:
                if words not in (START_WORDS, NEW_WORDS):
                    bench.scoreboard.error(f"{what}: ONLINE_WORDS {words}")
            else:
                bench.scoreboard.check_equal(f"{what}: ONLINE_WORDS", words,
                                             START_WORDS if ready < strike else NEW_WORDS)
            online.windows[ctrl] = 0
            outcomes[(grant, offset)] = ("restored" if opened else "withdrawn",
                                         None if req_fall is None else req_fall - strike, ready - setup)

    # the next window follows the withdrawn ones, with settings written after the reset
    bench.granter.set_delay(macro, 2)
    start = engine.positions.get(macro, 0)
    addresses = window_addresses(bench.mtable[macro], start, min(NEW_WORDS, depth - start))
    outcome = transparent_window(online.memories[macro], addresses)
    trace, expected = await online.window(macro, NEW_WORDS)
    if trace is not None:
        online.check_ops(trace, macro, expected, outcome, "window after the resets")
        online.check_offline(trace, macro, expected.length, "window after the resets")
    await online.check_contents(macro, list(range(depth)), "after the window that followed the resets")
    bench.log.info("rst_n against a settings write with a request waiting, (grant, offset): (outcome, request "
                   "fall from the reset, PREADY from the setup phase): %s", outcomes)
    online.tracker.stop()
    bench.finish()
