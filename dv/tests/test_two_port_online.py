import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import ADDR_W, DATA_W, _bit, _field  # noqa: E402
from env.online import PinCycle, PinRecorder, WindowTrace, WindowTracker  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import MacroMemory, RunSettings  # noqa: E402
from model.online import Engine, fault_info_word, offline_limit, transparent_window, window_addresses  # noqa: E402
from test_online import (  # noqa: E402
    INTERVAL,
    RELEASED,
    TIMEOUT,
    Online,
    apb_write_when,
    ctrl_of,
    first_difference,
    grant_met,
    grant_when,
    reset_in_element,
    run_status_when,
)
from env.predict import model_faults  # noqa: E402

TABLE = "tpsafety"
TWO_PORT = (1, 2, 3)
FUNC_MASK = 0x5


class TwoPortTracker(WindowTracker):
    """Window traces of two-port macros: writes from the write port and reads from the
    read port in one list, with every read on the write port and every cycle with both
    ports busy noted apart."""

    def __init__(self, bench, macros):
        self.port_reads = []
        self.both = []
        super().__init__(bench, macros)

    def _sample(self, macro, cycle):
        dut = self.dut
        req = _bit(dut.win_req.value, macro) == 1
        stall = _bit(dut.func_stall.value, macro) == 1
        trace = self.current.get(macro)
        if trace is None:
            if not req:
                return
            trace = WindowTrace(macro, cycle)
            self.current[macro] = trace
            self.traces.append(trace)
        if stall and trace.stall_rise is None and trace.req_fall is None:
            trace.stall_rise = cycle
        if trace.stall_rise is not None and trace.stall_fall is None:
            if not stall or not req:
                trace.stall_fall = cycle
                trace.stall_held = stall
            else:
                write = read = None
                if _bit(dut.mem_ce.value, macro) == 1:
                    if _bit(dut.mem_we.value, macro) == 1:
                        write = (cycle, True, _field(dut.mem_addr.value, macro, 14),
                                 _field(dut.mem_wdata.value, macro, DATA_W))
                    else:
                        self.port_reads.append((macro, cycle))
                if _bit(dut.mem_re.value, macro) == 1:
                    read = (cycle, False, _field(dut.mem_raddr.value, macro, 14), None)
                if write and read:
                    self.both.append((macro, cycle))
                trace.ops += [op for op in (read, write) if op]
        if not req and trace.req_fall is None:
            trace.req_fall = cycle
            self.closing.append(trace)
        if trace.req_fall is not None and (trace.stall_rise is None or trace.stall_fall is not None):
            del self.current[macro]


class TwoPortOnline(Online):
    def __init__(self, bench, macros=TWO_PORT):
        self.bench = bench
        self.engines = {ctrl: Engine(bench.mtable, ctrl) for ctrl in range(8)}
        self.memories = {}
        self.tracker = TwoPortTracker(bench, macros)
        self.windows = {ctrl: 0 for ctrl in range(8)}

    def check_ports(self, what):
        score = self.bench.scoreboard
        score.check_equal(f"{what}: window reads on the write port", self.tracker.port_reads[:4], [])
        score.check_equal(f"{what}: cycles with a window read and write", self.tracker.both[:4], [])


async def bring_up(dut, **kwargs):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=kwargs.pop("watchdog_cycles", 900_000), **kwargs)
    await bench.start(release=RELEASED)
    for macro in TWO_PORT:
        assert bench.table[macro].get("ports", 1) == 2, f"macro {macro} of table {TABLE} is not two-port"
    return bench


@cocotb.test()
async def windows_on_two_port_macros(dut):
    """Windows of 1, 16 and 64 words on two-port macros of both read latencies, one with
    spares: reads on the read port, writes on the write port, never both in a cycle, the
    model's operations, the exact offline time within 16W + 32, every word restored, and a
    stuck cell in a window reported with its fault record."""
    bench = await bring_up(dut)
    online = TwoPortOnline(bench)
    rng = bench.rng
    figures = []
    for macro in TWO_PORT:
        await online.load(macro)
        ctrl = ctrl_of(bench, macro)
        for words in (1, 16, 64):
            for faulty in (False, False, True):
                engine = online.engines[ctrl]
                start = engine.positions.get(macro, 0)
                length = min(words, bench.table[macro]["depth"] - start)
                addresses = window_addresses(bench.mtable[macro], start, length)
                faults = []
                if faulty:
                    address = rng.choice(addresses)
                    faults = [Fault(FaultKind.STUCK, address, rng.randrange(bench.table[macro]["width"]),
                                    value=rng.randint(0, 1))]
                what = f"macro {macro} W {words} window at {start}{' with a stuck cell' if faulty else ''}"
                await online.set_faults(macro, faults)
                outcome = transparent_window(online.memories[macro], addresses)
                trace, expected = await online.window(macro, words)
                if trace is None:
                    continue
                online.check_ops(trace, macro, expected, outcome, what)
                online.check_offline(trace, macro, expected.length, what)
                limit = offline_limit(expected.length)
                if trace.offline is None or trace.offline > limit:
                    bench.scoreboard.error(f"{what}: offline {trace.offline} clk, limit {limit}")
                figures.append((macro, bench.table[macro]["read_latency"], words, expected.length, trace.offline,
                                limit))
                error = (int(dut.safety_error.value) >> ctrl) & 1
                bench.scoreboard.check_equal(f"{what}: safety_error", error, int(outcome.mismatch))
                info, where = await bench.fault_record(ctrl)
                if outcome.mismatch:
                    bench.scoreboard.check_equal(f"{what}: FAULT_INFO", info,
                                                 fault_info_word(macro, outcome.mismatch_elem))
                    bench.scoreboard.check_equal(f"{what}: FAULT_WHERE", where, start)
                    await bench.write(REG["SAFETY_CLEAR"], 1 << ctrl)
                else:
                    bench.scoreboard.check_equal(f"{what}: fault record", (info, where), (0, 0))
                await online.check_contents(macro, addresses, what)
                await online.set_faults(macro, [])
        await online.check_contents(macro, list(range(bench.table[macro]["depth"])), f"macro {macro}")
    online.check_ports("windows")
    for macro, latency, words, length, offline, limit in figures:
        bench.log.info("two-port offline time: macro %d RL %d W %d (%d words): %s clk, limit 16W + 32 = %d", macro,
                       latency, words, length, offline, limit)
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def resets_in_two_port_windows(dut):
    """rst_n alone, func_rst_n alone and both together in the prediction pass and in each
    element of a window on a two-port macro: every word is restored (or, with both, kept or
    complemented), the owner's read on the read port stays stalled until the release."""
    bench = await bring_up(dut)
    online = TwoPortOnline(bench)
    # depths that are multiples of W, so that every window reaches element 4; a reset of
    # both kinds leaves the engine at position 0 for the next series
    for macro, words in ((2, 16), (3, 16), (2, 64)):
        if macro not in online.memories:
            await online.load(macro)
        for kind in ("rst_n", "func_rst_n", "both"):
            for element in range(-1, 5):
                await reset_in_element(bench, online, macro, words, element, kind)
    online.check_ports("windows cut by a reset")
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def functional_burst_in_two_port_window(dut):
    """A burst on both functional ports in the middle of a window, writes, reads and one
    write beside a read, is held: the window's pin operations stay the model's, and after
    the release every access completes in order with the right data."""
    bench = await bring_up(dut)
    online = TwoPortOnline(bench)
    macro = 2
    await online.load(macro)
    ctrl = ctrl_of(bench, macro)
    words = 64
    expected = online.engines[ctrl].take({macro}, words)
    addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
    outcome = transparent_window(
        MacroMemory(bench.mtable[macro], faults=model_faults(()), initial=list(online.memories[macro].words)),
        addresses,
    )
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
    memory = online.memories[macro]
    width = bench.table[macro]["width"]
    rng = bench.rng
    results = []
    for step in range(7):
        address = rng.choice(addresses)
        if step == 3:
            other = rng.choice([a for a in addresses if a != address])
            value = rng.getrandbits(width)
            _, data = await bench.func.write_read(macro, address, value, other)
            results.append(("both", address, value, other, data, bench.cycle()))
        elif step % 2 == 0:
            value = rng.getrandbits(width)
            await bench.func.write(macro, address, value, mask=FUNC_MASK)
            results.append(("write", address, value, None, None, bench.cycle()))
        else:
            _, data = await bench.func.read(macro, address)
            results.append(("read", None, None, address, data, bench.cycle()))
    await bench.write(REG["ONLINE_CTRL"], 0)
    online.check_ops(trace, macro, expected, outcome, "window with a functional burst")
    for kind, address, value, other, data, cycle in results:
        if trace.stall_fall is None or cycle < trace.stall_fall:
            bench.scoreboard.error(f"{kind} access completed at {cycle}, release at {trace.stall_fall}")
        if other is not None:
            bench.scoreboard.check_equal(f"functional {kind} read of word {other}", data, memory.words[other])
        if kind == "write":
            memory.words[address] = (memory.words[address] & ~FUNC_MASK) | (value & FUNC_MASK)
        elif kind == "both":
            memory.words[address] = value
    await online.check_contents(macro, list(range(bench.table[macro]["depth"])), "after the burst")
    bench.scoreboard.check_equal("safety_error", int(dut.safety_error.value), 0)
    online.check_ports("window with a functional burst")
    online.tracker.stop()
    bench.finish()


ALGO_2P = 3
# after the falling edge and 177 ps before the rising edge at which the macro samples its pins
SAMPLE_DELAY_PS = 1000
MEET_MACROS = (1, 2, 3)


def port_pins(dut, prefix, macro, width):
    """Both ports of one side of the collar in this cycle: the write port as (ce, we, addr,
    data, mask), data and mask under the macro's width, and the read port as (re, raddr)."""
    width_mask = (1 << width) - 1

    def word(name, size):
        return _field(getattr(dut, f"{prefix}_{name}").value, macro, size)

    data = word("wdata", DATA_W)
    mask = word("mask", DATA_W)
    write = (_bit(getattr(dut, f"{prefix}_ce").value, macro), _bit(getattr(dut, f"{prefix}_we").value, macro),
             word("addr", ADDR_W), None if data is None else data & width_mask,
             None if mask is None else mask & width_mask)
    read = (_bit(getattr(dut, f"{prefix}_re").value, macro), word("raddr", ADDR_W))
    return write, read


@cocotb.test()
async def both_ports_on_one_address(dut):
    """The owner presents a write and a read of one address in one cycle on two-port macros
    of both read latencies, one with spares, outside test mode and windows: in that cycle
    func_stall is low and the macro pins carry both requests as presented, with partial and
    full masks and on several macros at once, and in the cycles before and after the pins
    carry no request. The read data is the macro's own and is not checked."""
    bench = await bring_up(dut)
    func = bench.func
    rng = bench.rng
    score = bench.scoreboard
    cases = []
    for macro in MEET_MACROS:
        depth = bench.table[macro]["depth"]
        width = bench.table[macro]["width"]
        for address in (0, depth - 1, rng.randrange(depth), rng.randrange(depth)):
            for mask in (FUNC_MASK, (1 << DATA_W) - 1, rng.getrandbits(width)):
                cases.append(((macro, address, rng.getrandbits(width), mask),))
    cases.append(tuple((m, rng.randrange(bench.table[m]["depth"]), rng.getrandbits(bench.table[m]["width"]),
                        rng.getrandbits(DATA_W)) for m in MEET_MACROS))
    # a macro with spares is stalled until the repair chain has loaded it
    for _ in range(20_000):
        if not any(bench.stall(m) for m in MEET_MACROS):
            break
        await FallingEdge(dut.clk)
    checked = 0
    for requests in cases:
        what = "both ports on one address: " + ", ".join(f"macro {m} word {a} mask {k:#x}" for m, a, _, k in requests)
        await FallingEdge(dut.clk)
        await Timer(SAMPLE_DELAY_PS, unit="ps")
        for macro, *_ in requests:
            write, read = port_pins(dut, "mem", macro, bench.table[macro]["width"])
            score.check_equal(f"{what}: macro {macro} pins in the cycle before", (write[0], read[0]), (0, 0))
        await FallingEdge(dut.clk)
        for macro, address, data, mask in requests:
            bit = 1 << macro
            func.ce |= bit
            func.we |= bit
            func.re |= bit
            func.addr[macro] = address
            func.raddr[macro] = address
            func.wdata[macro] = data
            func.mask[macro] = mask
        func._drive()
        await Timer(SAMPLE_DELAY_PS, unit="ps")
        for macro, address, data, mask in requests:
            width = bench.table[macro]["width"]
            width_mask = (1 << width) - 1
            score.check_equal(f"{what}: func_stall of macro {macro}", bench.stall(macro), 0)
            seen = port_pins(dut, "mem", macro, width)
            presented = port_pins(dut, "func", macro, width)
            score.check_equal(f"{what}: macro {macro} pins against the functional ports", seen, presented)
            score.check_equal(f"{what}: macro {macro} pins", seen,
                              ((1, 1, address, data & width_mask, mask & width_mask), (1, address)))
        await FallingEdge(dut.clk)
        for macro, *_ in requests:
            bit = 1 << macro
            func.ce &= ~bit
            func.we &= ~bit
            func.re &= ~bit
        func._drive()
        await Timer(SAMPLE_DELAY_PS, unit="ps")
        for macro, *_ in requests:
            write, read = port_pins(dut, "mem", macro, bench.table[macro]["width"])
            score.check_equal(f"{what}: macro {macro} pins in the cycle after", (write[0], read[0]), (0, 0))
        checked += 1
    bench.log.info("%d cycles with both ports of two-port macros on one address", checked)
    bench.finish()


class PortRecorder(PinRecorder):
    """PinRecorder for two-port macros, with ctrl_done: op is (write, read), the write as
    (addr, data) under the macro's width and the read as the read port's address, and a read
    on the write port is kept apart."""

    def __init__(self, bench, macros):
        self.port_reads = []
        self.done = []
        super().__init__(bench, macros)

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle()
            req = str(dut.win_req.value)
            gnt = str(dut.win_gnt.value)
            stall = str(dut.func_stall.value)
            ce = str(dut.mem_ce.value)
            re = str(dut.mem_re.value)
            done = dut.ctrl_done.value
            self.done.append((cycle, int(done) if done.is_resolvable else None))
            for macro in self.macros:
                write = read = None
                if _bit(ce, macro) != 0:
                    addr = _field(dut.mem_addr.value, macro, ADDR_W)
                    if _bit(dut.mem_we.value, macro) == 1:
                        data = _field(dut.mem_wdata.value, macro, DATA_W)
                        width_mask = (1 << self.bench.table[macro]["width"]) - 1
                        write = (addr, None if data is None else data & width_mask)
                    else:
                        self.port_reads.append((macro, cycle, addr))
                if _bit(re, macro) != 0:
                    read = _field(dut.mem_raddr.value, macro, ADDR_W)
                op = None if write is None and read is None else (write, read)
                self.samples[macro].append(PinCycle(cycle, _bit(req, macro), _bit(gnt, macro), _bit(stall, macro), op))


def window_port_ops(outcome):
    return [((a.addr, a.data), None) if a.write else (None, a.addr) for a in outcome.accesses]


def lane_port_ops(result, macro):
    """Every write on the write port with its concurrent read beside it, every read on the
    read port."""
    ops = []
    for access in result.plans[macro].accesses(result.lanes[macro].start):
        if access.write:
            ops.append(((access.addr, access.data), None if access.concurrent is None else access.concurrent.addr))
        else:
            ops.append((None, access.addr))
    return ops


def check_held_start(bench, recorder, macro, others, outcome, result, opened, accepted, what, aborted=None):
    """A START accepted in cycle accepted (the cycle of its response) beside a window
    request on macro: the window, if it opened, runs whole before any run operation on its
    macro and on the others, which enter test mode only after the request has fallen; an
    unanswered request falls in the third cycle after RUN_STATUS.ACTIVE reads 1, and no
    request rises after that; the other macros enter test mode at the latest LINK_STAGES + 3
    cycles after the hold; every ctrl_done stays low through the hold, or up to the response
    of an ABORT in cycle aborted. Returns the cycles of the request's rise and fall relative
    to accepted."""
    score = bench.scoreboard
    window = window_port_ops(outcome) if opened else []
    ops = recorder.ops(macro)
    seen = [op for _, op in ops]
    expected = window + ([] if aborted else lane_port_ops(result, macro))
    if (seen[:len(window)] if aborted else seen) != expected:
        score.error(f"{what}: macro {macro} pins: {first_difference(seen, expected)}")
    for other in others:
        seen_other = [op for _, op in recorder.ops(other)]
        if not aborted and seen_other != lane_port_ops(result, other):
            score.error(f"{what}: macro {other} pins: {first_difference(seen_other, lane_port_ops(result, other))}")
    score.check_equal(f"{what}: reads on the write port", recorder.port_reads[:4], [])
    req_edges = recorder.edges(macro, "req")
    rises = [c for c, v in req_edges if v == 1]
    req_rise = rises[0] if rises else None
    req_fall = next((c for c, v in req_edges if v == 0 and req_rise is not None and c > req_rise), None)
    score.check_equal(f"{what}: window opened exactly when the grant met the request", int(opened),
                      int(grant_met(recorder.samples[macro])))
    # ACTIVE reads 1 in the cycle after the START's response
    late = [c for c in rises if c >= accepted + 4]
    score.check_equal(f"{what}: requests rising three cycles after RUN_STATUS.ACTIVE reads 1", late, [])
    if len(rises) > 1:
        score.error(f"{what}: {len(rises)} requests, rising at {rises}")
    if req_rise is not None and not opened and req_rise <= accepted + 3:
        score.check_equal(f"{what}: cycle of the withdrawal after the START's response", None if req_fall is None
                          else req_fall - accepted, 4)
    for other in others:
        other_rise = next((c for c, v in recorder.edges(other, "stall") if v == 1), None)
        if aborted:
            if opened and other_rise is not None and (req_fall is None or other_rise < req_fall):
                score.error(f"{what}: macro {other} stalled at {other_rise}, window released at {req_fall}")
        elif other_rise is None or (req_fall is not None and other_rise <= req_fall):
            score.error(f"{what}: macro {other} entered test mode at {other_rise}, the request on macro {macro} "
                        f"fell at {req_fall}")
    if opened and req_fall is not None and len(ops) >= len(window) > 0:
        first, last = ops[0][0], ops[len(window) - 1][0]
        for other in others:
            inside = [c for c, _ in recorder.ops(other) if first <= c <= req_fall]
            score.check_equal(f"{what}: operations on macro {other} while the window was open", inside[:4], [])
        if not aborted and len(ops) > len(window):
            stall_low = [s.cycle for s in recorder.samples[macro] if first <= s.cycle <= ops[-1][0] and not s.stall]
            score.check_equal(f"{what}: cycles of func_stall low between the window and the run, from the release",
                              [c - req_fall for c in stall_low], list(range(bench.link_stages + 3)))
        if last >= req_fall:
            score.error(f"{what}: last window operation at {last}, release at {req_fall}")
    # the run goes on once no request is up and RUN_STATUS.ACTIVE has read 1 for two cycles
    go_on = max(accepted + 3, req_fall if req_fall is not None else 0)
    entry = min((c for m in others for c, v in recorder.edges(m, "stall") if v == 1), default=None)
    if not aborted and (entry is None or entry > go_on + bench.link_stages + 3):
        score.error(f"{what}: test mode entered at {entry}, {None if entry is None else entry - go_on} cycles after "
                    f"the end of the hold at {go_on}")
    hold_end = max(accepted + 3, (req_fall - 1) if req_fall is not None else 0)
    if aborted:
        hold_end = min(hold_end, aborted)
    early = [(c, v) for c, v in recorder.done if accepted + 2 <= c <= hold_end and v != 0]
    score.check_equal(f"{what}: ctrl_done during the hold", early[:4], [])
    return (None if req_rise is None else req_rise - accepted, None if req_fall is None else req_fall - accepted)


REQUEST_MACRO = 2
REQUEST_OTHER = 3
REQUEST_WORDS = 16
REQUEST_GRANT_OFFSETS = range(-3, 9)


async def check_run_and_windows(bench, ctrl, settings, result, count, timeouts, what):
    """Compare the run's results with the model and return the windows counted since count and
    the counter read now, which may have moved by one window and no timeout."""
    ctrls = sorted({ctrl_of(bench, m) for m in settings.select})
    seen = await bench.read_results(ctrls, method="apb")
    bench.scoreboard.compare_result(result, seen)
    after, timeouts_after = await bench.online_count(ctrl)
    opened = after - count
    bench.scoreboard.check_equal(f"{what}: timeouts", timeouts_after, timeouts)
    if opened not in (0, 1):
        bench.scoreboard.error(f"{what}: {opened} windows counted")
    return opened, after


@cocotb.test()
async def start_while_two_port_request_waits(dut):
    """START written over APB while a window request on a two-port macro waits for its
    grant, with the grant raised from three cycles before the START's setup phase to eight
    after it, on a March C- run of that macro and of a two-port macro with spares and stuck
    cells on another controller. The window opens exactly when the grant meets the request,
    and runs whole before the run, or the request is withdrawn in the third cycle after
    RUN_STATUS.ACTIVE reads 1. Both ports of both macros carry the model's operations, the
    other macro enters test mode only after the request has fallen, ctrl_done stays low
    through the hold, and the log and RUN_CYCLES match the model."""
    bench = await bring_up(dut, watchdog_cycles=1_500_000)
    macro, other = REQUEST_MACRO, REQUEST_OTHER
    online = TwoPortOnline(bench, macros=(macro,))
    ctrl = ctrl_of(bench, macro)
    engine = online.engines[ctrl]
    settings = RunSettings(algo=0, bg=1, select=frozenset({macro, other}))
    other_faults = {other: [Fault(FaultKind.STUCK, a, 1, value=1) for a in bench.addresses(other)[10:13]]}
    bench.granter.set_delay(macro, None)
    outcomes = {}
    for offset in REQUEST_GRANT_OFFSETS:
        what = f"grant {offset:+d} clk from the START's setup phase"
        await bench.prepare_apb(settings, other_faults)
        await online.load(macro)
        words = list(online.memories[macro].words)
        expected = engine.take({macro}, REQUEST_WORDS)
        addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
        outcome = transparent_window(MacroMemory(bench.mtable[macro], initial=list(words)), addresses)
        result = bench.predict(settings, other_faults, initial={macro: words})
        count, timeouts = await bench.online_count(ctrl)

        recorder = PortRecorder(bench, (macro, other))
        await bench.online_setup(enable=1 << ctrl, words=REQUEST_WORDS, interval=INTERVAL, timeout=4000,
                                 macros=(macro,))
        for _ in range(INTERVAL + 100):
            if bench.win_req(macro):
                break
            await FallingEdge(dut.clk)
        else:
            bench.scoreboard.error(f"{what}: no request")
            recorder.stop()
            continue
        setup = bench.cycle() + 6
        granter = cocotb.start_soon(grant_when(bench, macro, setup + offset))
        ready = await apb_write_when(bench, setup, REG["RUN_CTRL"], 1)
        await bench.clk_cycles(setup + max(offset, 0) + 24 - bench.cycle())
        await bench.write(REG["ONLINE_CTRL"], 0)
        await bench.wait_done(max_cycles=100_000)
        await bench.clk_cycles(8)
        recorder.stop()
        if not granter.done():
            granter.cancel()
            dut.win_gnt.value = 0

        opened, after = await check_run_and_windows(bench, ctrl, settings, result, count, timeouts, what)
        # apb_write_when returns the cycle in which PREADY is high, that of the START's response
        rise, fall = check_held_start(bench, recorder, macro, (other,), outcome, result, opened == 1, ready, what)
        bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
        online.windows[ctrl] = after
        outcomes[offset] = ("window" if opened else "withdrawn", rise, fall)
    bench.log.info("grant offset from the START's setup phase: (outcome, request rise, request fall) from the "
                   "START's response: %s", outcomes)
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def start_during_two_port_window(dut):
    """The two-port March C- started from APB and from the TAP while a window of 64 words
    on a two-port macro it selects is open, and once aborted over APB: the window runs
    whole and is counted, no macro enters test mode and no run operation reaches a pin
    before the release, func_stall of the window's macro falls at the release and rises
    LINK_STAGES + 3 cycles later, ctrl_done stays low until the release, and the log and
    RUN_CYCLES match the model. After the ABORT the window's words are restored."""
    bench = await bring_up(dut, watchdog_cycles=1_500_000)
    macro, other = REQUEST_MACRO, REQUEST_OTHER
    online = TwoPortOnline(bench, macros=(macro,))
    ctrl = ctrl_of(bench, macro)
    engine = online.engines[ctrl]
    settings = RunSettings(algo=ALGO_2P, bg=1, select=frozenset({macro, other}))
    counted = 0
    for start_side, abort in (("apb", False), ("tap", False), ("apb", True)):
        what = f"START from {start_side}" + (" then ABORT" if abort else "")
        await bench.prepare_apb(settings)
        await online.load(macro)
        words = list(online.memories[macro].words)
        expected = engine.take({macro}, 64)
        addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
        outcome = transparent_window(MacroMemory(bench.mtable[macro], initial=list(words)), addresses)
        result = bench.predict(settings, initial={macro: words})
        recorder = PortRecorder(bench, (macro, other))
        before = len(online.tracker.opened(macro))
        await bench.online_setup(enable=1 << ctrl, words=64, interval=INTERVAL, timeout=TIMEOUT, macros=(macro,))
        waited = 0
        while len(online.tracker.opened(macro)) <= before and waited < 20_000:
            await FallingEdge(dut.clk)
            waited += 1
        if waited >= 20_000:
            bench.scoreboard.error(f"{what}: no window opened")
            recorder.stop()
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
            aborted = await apb_write_when(bench, bench.cycle() + 2, REG["RUN_CTRL"], 2)
            if await run_status_when(bench, 2) is None:
                bench.scoreboard.error(f"{what}: RUN_STATUS.ABORTED not set")
        await bench.write(REG["ONLINE_CTRL"], 0)
        acted = aborted if abort else started
        if acted is None or (trace.stall_fall is not None and trace.stall_fall <= acted):
            bench.scoreboard.error(f"{what}: the window was released at {trace.stall_fall}, the run state changed "
                                   f"at {acted}")
        while trace.stall_fall is None:
            await FallingEdge(dut.clk)
        if tap_task is not None:
            await tap_task
        counted += 1
        if abort:
            await bench.clk_cycles(50)
            memory = online.memories[macro]
            seen = await bench.dump_words(macro, addresses)
            wrong = [a for a, s in zip(addresses, seen) if s != memory.words[a]]
            bench.scoreboard.check_equal(f"{what}: words not restored", wrong, [])
            await bench.wait_done(max_cycles=20_000)
        else:
            await bench.wait_done(max_cycles=200_000)
            seen = await bench.read_results(sorted({ctrl_of(bench, other), ctrl}), method="apb")
            bench.scoreboard.compare_result(result, seen)
        await bench.clk_cycles(8)
        recorder.stop()
        # a read returns RUN_STATUS.ACTIVE at 1 two cycles or more after the START's response
        rise, fall = check_held_start(bench, recorder, macro, (other,), outcome, result, True,
                                      (started or 0) - 1, what, aborted=aborted)
        bench.log.info("%s: window open at %d, run active at %s, aborted at %s, window released at %d, request "
                       "rise and fall %s", what, trace.stall_rise, started, aborted, trace.stall_fall, (rise, fall))
        count, _ = await bench.online_count(ctrl)
        bench.scoreboard.check_equal(f"{what}: windows counted", count, counted)
        bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
    online.check_ports("windows with a START")
    online.tracker.stop()
    bench.finish()


MEET_INTERVAL = 40
MEET_OFFSETS = range(-4, 6)
MEET_GRANTS = ("none", "after one cycle", "held")


@cocotb.test()
async def window_request_meets_two_port_start(dut):
    """A window request on a two-port macro rises from four cycles before the cycle in which
    the two-port March C- START (RUN_CFG.ALGO 3) is accepted to five cycles after it, with
    no grant, a grant one cycle after the request, and a grant held high throughout. Where
    the request comes, a grant that meets it opens the window, which runs whole before the
    run; otherwise it falls in the third cycle after RUN_STATUS.ACTIVE reads 1. No request
    rises later, no macro enters test mode while a request is up or a window open, both
    ports of every selected macro carry the model's operations, concurrent reads included,
    ctrl_done stays low through the hold, and the log and RUN_CYCLES match the model."""
    bench = await bring_up(dut, watchdog_cycles=1_500_000)
    macro = REQUEST_MACRO
    others = (1, REQUEST_OTHER)
    online = TwoPortOnline(bench, macros=(macro,))
    ctrl = ctrl_of(bench, macro)
    engine = online.engines[ctrl]
    settings = RunSettings(algo=ALGO_2P, bg=0, select=frozenset({macro, *others}))
    bit = 1 << macro
    bench.granter.set_delay(macro, None)

    # the request's first cycle after ENABLE is written
    await bench.online_setup(enable=0, words=REQUEST_WORDS, interval=MEET_INTERVAL, timeout=4000, macros=(macro,))
    setup = bench.cycle() + 4
    enabled = await apb_write_when(bench, setup, REG["ONLINE_CTRL"], 1 << ctrl)
    lag = enabled - setup
    for _ in range(MEET_INTERVAL + 100):
        await FallingEdge(dut.clk)
        if bench.win_req(macro):
            break
    else:
        bench.scoreboard.error("no request after ENABLE")
        bench.finish()
        return
    delay = bench.cycle() - enabled
    engine.take({macro}, REQUEST_WORDS)
    await bench.write(REG["ONLINE_CTRL"], 0)
    await bench.clk_cycles(20)
    bench.log.info("request rises %d cycles after the response of the ENABLE write, which came %d cycles after "
                   "the cycle given for its setup phase", delay, lag)

    outcomes = {}
    met = {grant: False for grant in MEET_GRANTS}
    for grant in MEET_GRANTS:
        for offset in MEET_OFFSETS:
            what = f"request {offset:+d} clk from the START, grant {grant}"
            await bench.prepare_apb(settings)
            await online.load(macro)
            words = list(online.memories[macro].words)
            positions, last = dict(engine.positions), engine.last_macro
            expected = engine.take({macro}, REQUEST_WORDS)
            addresses = window_addresses(bench.mtable[macro], expected.start, expected.length)
            outcome = transparent_window(MacroMemory(bench.mtable[macro], initial=list(words)), addresses)
            result = bench.predict(settings, initial={macro: words})
            count, timeouts = await bench.online_count(ctrl)

            bench.granter.set_delay(macro, 1 if grant == "after one cycle" else None)
            if grant == "held":
                dut.win_gnt.value = int(dut.win_gnt.value) | bit
            recorder = PortRecorder(bench, (macro, *others))
            enabled = await apb_write_when(bench, bench.cycle() + 4, REG["ONLINE_CTRL"], 1 << ctrl)
            accepted = await apb_write_when(bench, enabled + delay - offset - lag, REG["RUN_CTRL"], 1)
            await bench.clk_cycles(accepted + 24 - bench.cycle())
            await bench.write(REG["ONLINE_CTRL"], 0)
            await bench.wait_done(max_cycles=100_000)
            await bench.clk_cycles(8)
            recorder.stop()
            bench.granter.set_delay(macro, None)
            dut.win_gnt.value = int(dut.win_gnt.value) & ~bit

            opened, after = await check_run_and_windows(bench, ctrl, settings, result, count, timeouts, what)
            rise, fall = check_held_start(bench, recorder, macro, others, outcome, result, opened == 1, accepted,
                                          what)
            if rise is None:
                engine.positions, engine.last_macro = positions, last
            elif rise == 0:
                met[grant] = True
            if grant == "held" and rise is not None:
                bench.scoreboard.check_equal(f"{what}: window opened under a held grant", opened, 1)
            if grant == "none":
                bench.scoreboard.check_equal(f"{what}: window opened without a grant", opened, 0)
            bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
            entry = min((c for m in others for c, v in recorder.edges(m, "stall") if v == 1), default=None)
            outcomes[(grant, offset)] = ("window" if opened else "no window", rise, fall,
                                         None if entry is None else entry - accepted)
    for grant, hit in met.items():
        if not hit:
            bench.scoreboard.error(f"grant {grant}: no request rose in the cycle in which the START was accepted")
    bench.log.info("(grant, request offset aimed at): (outcome, request rise, request fall, first test mode of "
                   "the other macros) from the START's response: %s", outcomes)
    online.tracker.stop()
    bench.finish()
