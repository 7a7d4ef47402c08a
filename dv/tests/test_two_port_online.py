import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import DATA_W, _bit, _field  # noqa: E402
from env.online import WindowTrace, WindowTracker  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import MacroMemory  # noqa: E402
from model.online import Engine, fault_info_word, offline_limit, transparent_window, window_addresses  # noqa: E402
from test_online import INTERVAL, RELEASED, TIMEOUT, Online, ctrl_of, reset_in_element  # noqa: E402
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
