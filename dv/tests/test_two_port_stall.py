import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import ADDR_W, DATA_W, _bit, _field  # noqa: E402
from env.repair import FUSE_SOFT_REPAIR, RepairBench  # noqa: E402
from env.resets import set_func_rst  # noqa: E402
from env.safety import REG  # noqa: E402
from model import RunSettings, SpareState  # noqa: E402
from model.online import Engine, offline_cycles, offline_limit, transparent_window, window_addresses  # noqa: E402
from model.powerup import run_powerup  # noqa: E402
from test_online import INTERVAL, RELEASED, TIMEOUT, ctrl_of  # noqa: E402
from test_repair import program_and_verify, stored_image  # noqa: E402
from test_two_port_online import TwoPortOnline, bring_up  # noqa: E402
from test_two_port_system import ALGO_2P, PortMonitor, compare_ports  # noqa: E402

TABLE = "tpsafety"
# controller 1, read latency 1 and 2
RUN_MACROS = (1, 2)
WINDOW_MACROS = (1, 3)
# the one two-port macro with spares, on controller 2
SPARED = 3
# flagged powerup, on controller 0, which the bring-up keeps in functional reset
POWERUP_MACRO = 0
# never the full mask, so that the owner's write is told from every test and window write
OWNER_MASK = 0x5
VARIANTS = ("read", "write", "both")
# the window size of the reset cases: 200 and 96 words leave last windows of 8 and 32
LAST_WINDOW_WORDS = 64
# the prediction pass (-1) and the five elements
RESET_POINTS = tuple(range(-1, 5))
# resets that overlap, in the order of assertion, and whether the second waits for the
# write-back that the first alone starts
OVERLAPS = {
    "rst_n, then func_rst_n": ("rst_n", "func_rst_n", False),
    "func_rst_n, then rst_n": ("func_rst_n", "rst_n", False),
    "rst_n, then func_rst_n in the write-back": ("rst_n", "func_rst_n", True),
    "func_rst_n, then rst_n in the write-back": ("func_rst_n", "rst_n", True),
}
# after the falling edge and 177 ps before the rising edge, once a reset asserted between them has settled
SAMPLE_DELAY_PS = 1000


@dataclass
class Sample:
    cycle: int
    stall: object
    func: tuple
    mem: tuple
    rdata: object


def port_requests(ce, we, addr, wdata, mask, re, raddr, macro, width):
    """(write port, read port) of one side of the collar in one cycle: the write port as
    (we, addr, data, mask) under the macro's width, the read port as its address."""
    width_mask = (1 << width) - 1
    write = read = None
    if _bit(ce, macro) != 0:
        enable = _bit(we, macro)
        data = _field(wdata, macro, DATA_W)
        bits = _field(mask, macro, DATA_W)
        write = (enable, _field(addr, macro, ADDR_W), None if data is None or not enable else data & width_mask,
                 None if bits is None or not enable else bits & width_mask)
    if _bit(re, macro) != 0:
        read = _field(raddr, macro, ADDR_W)
    return write, read


class CollarMonitor:
    """Samples func_stall, both functional ports, both macro ports and func_rdata of a few
    macros in every clk cycle, just before the rising edge at which the macro samples its
    pins."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = list(macros)
        self.samples = {m: {} for m in self.macros}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            await Timer(SAMPLE_DELAY_PS, unit="ps")
            cycle = self.bench.cycle()
            stall = str(dut.func_stall.value)
            func = [str(s.value) for s in (dut.func_ce, dut.func_we, dut.func_addr, dut.func_wdata, dut.func_mask,
                                           dut.func_re, dut.func_raddr)]
            mem = [str(s.value) for s in (dut.mem_ce, dut.mem_we, dut.mem_addr, dut.mem_wdata, dut.mem_mask,
                                          dut.mem_re, dut.mem_raddr)]
            rdata = str(dut.func_rdata.value)
            for macro in self.macros:
                width = self.bench.table[macro]["width"]
                word = _field(rdata, macro, DATA_W)
                self.samples[macro][cycle] = Sample(
                    cycle, _bit(stall, macro), port_requests(*func, macro, width), port_requests(*mem, macro, width),
                    None if word is None else word & ((1 << width) - 1))

    def stop(self):
        self.task.cancel()


class HeldOwner:
    """Owner of one two-port macro that presents its request from the next falling edge
    on and keeps it through the next stall: it is performed in every cycle whose func_stall
    is low just before the rising edge, and the owner removes it after the first such cycle
    that follows a high one."""

    def __init__(self, bench, macro, write=None, read=None, limit=200_000):
        self.bench = bench
        self.macro = macro
        self.write = write
        self.read = read
        self.limit = limit
        self.start = None
        self.performed = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        bench = self.bench
        func = bench.func
        macro = self.macro
        bit = 1 << macro
        await FallingEdge(bench.dut.clk)
        self.start = bench.cycle()
        if self.write is not None:
            func.ce |= bit
            func.we |= bit
            func.addr[macro], func.wdata[macro], func.mask[macro] = self.write
        if self.read is not None:
            func.re |= bit
            func.raddr[macro] = self.read
        func._drive()
        seen_high = False
        for _ in range(self.limit):
            # sampled as the monitor does, because func_stall can fall between the edges when
            # a reset drops a window, and the request is then performed on the next edge
            await Timer(SAMPLE_DELAY_PS, unit="ps")
            if func.stall(macro) == 1:
                seen_high = True
            elif seen_high:
                self.performed = bench.cycle()
                break
            await FallingEdge(bench.dut.clk)
        await FallingEdge(bench.dut.clk)
        func.ce &= ~bit
        func.we &= ~bit
        func.re &= ~bit
        func._drive()

    async def done(self):
        await self.task
        return self.performed


def owner_request(bench, macro, variant, write_address, read_address):
    width = bench.table[macro]["width"]
    write = read = None
    if variant in ("write", "both"):
        write = (write_address, bench.rng.getrandbits(width), OWNER_MASK)
    if variant in ("read", "both"):
        read = read_address
    return write, read


def merged(word, write):
    _, data, mask = write
    return (word & ~mask) | (data & mask)


def check_held(bench, monitor, owner, what, mode, read_before=None, read_after=None, area=None):
    """Checks one owner's request held through one stall, cycle by cycle at the macro pins.

    While func_stall is low the macro pins carry the functional pins. While it is high no
    request of the owner reaches either port: in mode idle the pins carry nothing, in a
    window every access stays inside the window's addresses (area), and in a run the pins
    are compared with the model elsewhere. The held request is performed once after the
    fall, in the first cycle with func_stall low, and each read returns at its latency.
    Returns (rise, fall)."""
    score = bench.scoreboard
    macro = owner.macro
    samples = monitor.samples[macro]
    latency = bench.table[macro]["read_latency"]
    write = None if owner.write is None else (1, owner.write[0], owner.write[1], owner.write[2])
    cycles = sorted(c for c in samples if c >= owner.start)
    rise = next((c for c in cycles if samples[c].stall == 1), None)
    fall = next((c for c in cycles if rise is not None and c > rise and samples[c].stall == 0), None)
    if rise is None or fall is None:
        score.error(f"{what}: func_stall of macro {macro} rose at {rise} and fell at {fall} while the owner held")
        return rise, fall
    score.check_equal(f"{what}: cycle in which the owner saw its request performed", owner.performed, fall)

    differ = []
    leaks = []
    for cycle in cycles:
        sample = samples[cycle]
        if sample.stall == 0:
            if sample.mem != sample.func:
                differ.append((cycle, sample.func, sample.mem))
            continue
        mem_write, mem_read = sample.mem
        if mode == "idle":
            if mem_write is not None or mem_read is not None:
                leaks.append((cycle, sample.mem))
        elif write is not None and mem_write == write and mode == "run":
            leaks.append((cycle, sample.mem))
        elif mode == "window":
            if mem_write is not None and mem_write[1] not in area:
                leaks.append((cycle, sample.mem))
            if mem_read is not None and mem_read not in area:
                leaks.append((cycle, sample.mem))
        if sample.stall is None:
            leaks.append((cycle, "func_stall unknown"))
    score.check_equal(f"{what}: cycles with func_stall low whose macro pins differ from the functional pins",
                      differ[:3], [])
    score.check_equal(f"{what}: cycles with func_stall high whose macro pins carry what they must not",
                      leaks[:3], [])

    # the held request after the fall: on the pins in the cycle of the fall and never again
    after = [c for c in cycles if c >= fall]
    seen = [c for c in after if (write is not None and samples[c].mem[0] == write)
            or (owner.read is not None and samples[c].mem[1] == owner.read and samples[c].func[1] == owner.read)]
    score.check_equal(f"{what}: cycles after the fall with the owner's request on the macro pins", seen, [fall])
    if write is not None:
        stalled = [c for c in cycles if rise <= c < fall and samples[c].mem[0] == write]
        score.check_equal(f"{what}: owner's write on the pins during the stall", stalled[:3], [])

    # every read performed returns its word at the read latency
    if owner.read is not None:
        wrong = []
        reads = [c for c in cycles if samples[c].stall == 0 and samples[c].func[1] == owner.read
                 and (c < rise or c == fall)]
        for cycle in reads:
            expected = read_before if cycle < rise else read_after
            returned = samples.get(cycle + latency)
            data = None if returned is None else returned.rdata
            if data != expected:
                wrong.append((cycle, data, expected))
        score.check_equal(f"{what}: owner reads with a wrong word (cycle, seen, expected)", wrong[:3], [])
        score.check_equal(f"{what}: owner read performed in the last cycle before the rise", rise - 1 in reads,
                          owner.start < rise)
        score.check_equal(f"{what}: owner read performed in the cycle of the fall", fall in reads, True)
    before = sum(1 for c in cycles if c < rise and samples[c].func != (None, None))
    bench.log.info("%s: func_stall of macro %d high from cycle %d to %d, owner from %d, its request on the pins in "
                   "%d cycles before the rise and performed again at %s", what, macro, rise, fall - 1, owner.start,
                   before, owner.performed)
    return rise, fall


def spread_addresses(bench, macro, count):
    return bench.rng.sample(range(bench.table[macro]["depth"]), count)


@cocotb.test()
async def request_held_through_a_run(dut):
    """The owners of two two-port macros of read latency 1 and 2 hold a read, a write, or a
    write beside a read from before START until after their stall falls at the end of a
    two-port March C- run: the pins carry the functional request while func_stall is low
    and the model's operations while it is high, the held request is performed once in the
    cycle of the fall, and every read returns its word at the read latency."""
    bench = await bring_up(dut)
    settings = RunSettings(algo=ALGO_2P, bg=1, select=frozenset(RUN_MACROS))
    for variant in VARIANTS:
        what = f"{variant} held through a run"
        result = bench.predict(settings)
        await bench.prepare(settings)
        owners = []
        befores = {}
        for macro in RUN_MACROS:
            write_address, read_address = spread_addresses(bench, macro, 2)
            write, read = owner_request(bench, macro, variant, write_address, read_address)
            befores[macro] = await bench.faults.peek(macro, read_address)
            owners.append((macro, write, read))
        monitor = CollarMonitor(bench, RUN_MACROS)
        ports = PortMonitor(bench, RUN_MACROS)
        held = [HeldOwner(bench, macro, write, read) for macro, write, read in owners]
        await bench.clk_cycles(8)
        await bench.start_run()
        await bench.wait_done()
        for owner in held:
            await owner.done()
        await bench.clk_cycles(4)
        monitor.stop()
        ports.stop()
        seen = await bench.read_results([1])
        bench.scoreboard.compare_result(result, seen)
        bench.check_status(seen, result)
        for owner in held:
            macro = owner.macro
            memory = result.memories[macro]
            after = None if owner.read is None else memory.peek(owner.read)[0]
            check_held(bench, monitor, owner, f"{what}, macro {macro}", "run", befores[macro], after)
            compare_ports(bench, ports, result, macro, f"{what}, macro {macro}")
            if owner.write is not None:
                address = owner.write[0]
                word = await bench.faults.peek(macro, address)
                bench.scoreboard.check_equal(f"{what}, macro {macro}: word {address} after the run",
                                             word, merged(memory.peek(address)[0], owner.write))
    bench.finish()


@cocotb.test()
async def request_held_through_a_window(dut):
    """The owner holds a read, a write, or a write beside a read on words of the next window
    from before the request until after the release, on two-port macros of read latency 1
    and 2: the window's pin operations are the model's with the owner's write applied
    before it, nothing outside the window reaches the pins while func_stall is high, the
    held request is performed once in the cycle of the release, and the words read and
    written after it are the restored ones."""
    bench = await bring_up(dut)
    online = TwoPortOnline(bench)
    words = 16
    for macro in WINDOW_MACROS:
        await online.load(macro)
        ctrl = ctrl_of(bench, macro)
        memory = online.memories[macro]
        for variant in VARIANTS:
            what = f"{variant} held through a window, macro {macro}"
            engine = online.engines[ctrl]
            start = engine.positions.get(macro, 0)
            length = min(words, bench.table[macro]["depth"] - start)
            area = window_addresses(bench.mtable[macro], start, length)
            write_address, read_address = bench.rng.sample(area, 2)
            write, read = owner_request(bench, macro, variant, write_address, read_address)
            monitor = CollarMonitor(bench, (macro,))
            owner = HeldOwner(bench, macro, write, read)
            await bench.clk_cycles(4)
            if write is not None:
                memory.words[write_address] = merged(memory.words[write_address], write)
            before = None if read is None else memory.words[read_address]
            outcome = transparent_window(memory, area)
            trace, expected = await online.window(macro, words)
            await owner.done()
            await bench.clk_cycles(4)
            monitor.stop()
            if trace is None:
                continue
            online.check_ops(trace, macro, expected, outcome, what)
            online.check_offline(trace, macro, expected.length, what)
            rise, fall = check_held(bench, monitor, owner, what, "window", before, before, set(area))
            bench.scoreboard.check_equal(f"{what}: stall from the window's rise to its release",
                                         (rise, fall), (trace.stall_rise, trace.stall_fall))
            await online.check_contents(macro, list(range(bench.table[macro]["depth"])), what)
            bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
    online.check_ports("windows with a held request")
    online.tracker.stop()
    bench.finish()


async def hold_through_func_rst(bench, ctrl, macro, write, read, lead):
    """Present the owner's request, assert func_rst_n[ctrl] between edges lead cycles later for
    four cycles, and return the monitor, the owner and the cycle of the assertion once the held
    request has been performed and four more cycles have passed."""
    dut = bench.dut
    monitor = CollarMonitor(bench, (macro,))
    owner = HeldOwner(bench, macro, write, read)
    while owner.start is None:
        await FallingEdge(dut.clk)
    for _ in range(lead):
        await FallingEdge(dut.clk)
    # between edges: the reset is asynchronous
    await Timer(700, unit="ps")
    asserted = bench.cycle()
    set_func_rst(dut, RELEASED & ~(1 << ctrl))
    await bench.clk_cycles(4)
    await Timer(700, unit="ps")
    set_func_rst(dut, RELEASED)
    await owner.done()
    await bench.clk_cycles(4)
    monitor.stop()
    return monitor, owner, asserted


@cocotb.test()
async def request_held_through_a_repair_reload(dut):
    """The owner of the two-port macro with spares holds a read, a write, or a write beside a
    read while func_rst_n of its controller is pulsed: both ports stay idle while func_stall
    is high, the held request is performed once in the cycle in which the reloaded macro's
    stall falls, and the word read is the one from before the reset."""
    bench = await bring_up(dut)
    macro = SPARED
    ctrl = ctrl_of(bench, macro)
    entry = bench.table[macro]
    assert entry.get("spare_rows", 0) or entry.get("spare_cols", 0), f"macro {macro} has no spares"
    words = bench.random_words(macro)
    await bench.load_words(macro, words)
    for variant in VARIANTS:
        for lead in (0, 1, 6):
            what = f"{variant} held through the reload of controller {ctrl}, reset {lead} cycles after the request"
            write_address, read_address = spread_addresses(bench, macro, 2)
            write, read = owner_request(bench, macro, variant, write_address, read_address)
            monitor, owner, asserted = await hold_through_func_rst(bench, ctrl, macro, write, read, lead)
            before = None if read is None else words[read_address]
            rise, _ = check_held(bench, monitor, owner, what, "idle", before, before)
            bench.log.info("%s: func_rst_n asserted in cycle %d, func_stall high from cycle %s", what, asserted, rise)
            if write is not None:
                words[write_address] = merged(words[write_address], write)
            seen = await bench.dump_words(macro)
            wrong = [(a, s, w) for a, (s, w) in enumerate(zip(seen, words)) if s != w]
            bench.scoreboard.check_equal(f"{what}: words that differ (addr, seen, expected)", wrong[:3], [])
    bench.finish()


@cocotb.test()
async def request_held_through_a_powerup_hold(dut):
    """The owner of the two-port macro flagged powerup holds a read, a write, or a write
    beside a read while func_rst_n of its controller is pulsed: the macro is held until its
    test in the power-up run that follows has finished, the pins carry the functional
    request while func_stall is low and the power-up run's operations while it is high, and
    the held request is performed once in the cycle in which the stall falls."""
    bench = await bring_up(dut)
    macro = POWERUP_MACRO
    ctrl = ctrl_of(bench, macro)
    entry = bench.table[macro]
    assert entry.get("powerup", 1), f"macro {macro} is not flagged powerup"
    released = RELEASED | (1 << ctrl)
    set_func_rst(dut, released)
    await bench.wait_powerup([ctrl])
    budget = bench.table.data.get("budget", 0xFFFF)
    for variant in VARIANTS:
        what = f"{variant} held through the power-up hold of controller {ctrl}"
        prediction = run_powerup(bench.mtable, {ctrl}, budget, bench.link_stages)
        bench.scoreboard.check_equal(f"{what}: macros of the predicted power-up run",
                                     sorted(prediction.run.lanes), [macro])
        write_address, read_address = spread_addresses(bench, macro, 2)
        write, read = owner_request(bench, macro, variant, write_address, read_address)
        before = None if read is None else await bench.faults.peek(macro, read_address)
        monitor = CollarMonitor(bench, (macro,))
        ports = PortMonitor(bench, (macro,))
        owner = HeldOwner(bench, macro, write, read)
        while owner.start is None:
            await FallingEdge(dut.clk)
        await bench.clk_cycles(3)
        await Timer(700, unit="ps")
        asserted = bench.cycle()
        set_func_rst(dut, released & ~(1 << ctrl))
        await bench.clk_cycles(4)
        await Timer(700, unit="ps")
        set_func_rst(dut, released)
        await owner.done()
        await bench.clk_cycles(4)
        monitor.stop()
        ports.stop()
        memory = prediction.run.memories[macro]
        after = None if read is None else memory.peek(read_address)[0]
        rise, _ = check_held(bench, monitor, owner, what, "run", before, after)
        bench.log.info("%s: func_rst_n asserted in cycle %d, func_stall high from cycle %s", what, asserted, rise)
        bench.scoreboard.check_equal(f"{what}: func_stall high from the cycle of the assertion", rise, asserted)
        compare_ports(bench, ports, prediction.run, macro, what)
        if write is not None:
            word = await bench.faults.peek(macro, write_address)
            bench.scoreboard.check_equal(f"{what}: word {write_address} after the power-up run", word,
                                         merged(memory.peek(write_address)[0], write))
        status = await bench.wait_powerup([ctrl])
        bench.scoreboard.check_equal(f"{what}: POWERUP_PASS of controller {ctrl}", status.powerup_pass >> ctrl & 1, 1)
    bench.finish()


def drive_reset(bench, ctrl, name, level):
    if name == "rst_n":
        bench.dut.rst_n.value = level
    else:
        set_func_rst(bench.dut, RELEASED if level else RELEASED & ~(1 << ctrl))


async def pulse_resets(bench, ctrl, kind):
    """Asserts the resets of kind in the current cycle. A single reset and both together
    are held for four cycles. An overlap asserts its second reset a lead after the first,
    releases the first two cycles later and the second a lead after that, so both are low
    for two cycles. The lead is two cycles, or 8 + L, which asserts the second reset while
    the write-back that the first alone starts is under way in every element, and after
    the release of a window cut in its prediction pass."""
    if kind in OVERLAPS:
        first, second, write_back = OVERLAPS[kind]
        lead = 8 + bench.link_stages if write_back else 2
        drive_reset(bench, ctrl, first, 0)
        await bench.clk_cycles(lead)
        drive_reset(bench, ctrl, second, 0)
        await bench.clk_cycles(2)
        drive_reset(bench, ctrl, first, 1)
        await bench.clk_cycles(lead)
        drive_reset(bench, ctrl, second, 1)
        return
    for name in ("rst_n", "func_rst_n"):
        if kind in (name, "both"):
            drive_reset(bench, ctrl, name, 0)
    await bench.clk_cycles(4)
    drive_reset(bench, ctrl, "rst_n", 1)
    drive_reset(bench, ctrl, "func_rst_n", 1)


async def reset_in_last_window(bench, online, macro, element, kind):
    """Runs the macro's full windows, then asserts rst_n, func_rst_n of its controller or
    both a few operations into element (-1 is the prediction pass) of its shorter last
    window, with the owner holding a write beside a read outside the window. After one
    reset the window's words must be restored, and after both each must be kept or
    complemented. The owner is held until the release, and the stall stays within 16n + 32,
    and within the write-back bound where one reset alone leaves the window restored."""
    dut = bench.dut
    ctrl = ctrl_of(bench, macro)
    depth = bench.table[macro]["depth"]
    words = LAST_WINDOW_WORDS
    engine = online.engines[ctrl]
    what = f"macro {macro}: {kind} in element {element} of the last window"
    while depth - engine.positions.get(macro, 0) >= words:
        trace, expected = await online.window(macro, words)
        if trace is None:
            return
        online.check_offline(trace, macro, expected.length, f"{what}: full window at {expected.start}")
    start = engine.positions.get(macro, 0)
    length = depth - start
    assert 0 < length < words, f"macro {macro}: window at {start} of {length} words is not a shorter last window"
    area = window_addresses(bench.mtable[macro], start, length)
    memory = online.memories[macro]
    await online.check_contents(macro, list(range(depth)), f"{what}: before the window")
    outside = [a for a in range(depth) if a not in set(area)]
    write_address, read_address = bench.rng.sample(outside, 2)
    write = (write_address, bench.rng.getrandbits(bench.table[macro]["width"]), OWNER_MASK)

    before = len(online.tracker.opened(macro))
    expected = engine.take({macro}, words)
    await bench.online_setup(enable=1 << ctrl, words=words, interval=INTERVAL, timeout=TIMEOUT, macros=(macro,))
    threshold = 3 if element < 0 else length + 2 * length * element + 3
    trace = await online.tracker.reach(macro, before, threshold)
    if trace is None:
        bench.scoreboard.error(f"{what}: the window did not reach element {element}")
        await bench.write(REG["ONLINE_CTRL"], 0)
        return
    bench.scoreboard.check_equal(f"{what}: window start", trace.addresses(length)[:3], area[:3])
    monitor = CollarMonitor(bench, (macro,))
    owner = HeldOwner(bench, macro, write, read_address)
    while owner.start is None:
        await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    asserted = bench.cycle()
    await pulse_resets(bench, ctrl, kind)
    waited = 0
    while trace.stall_fall is None and waited < 5000:
        await FallingEdge(dut.clk)
        waited += 1
    stall_fall = bench.cycle()
    while bench.func.stall(macro) == 1 and waited < 20_000:
        await FallingEdge(dut.clk)
        waited += 1
        stall_fall = bench.cycle()
    performed = await owner.done()
    await bench.clk_cycles(4)
    monitor.stop()
    await bench.write(REG["ONLINE_CTRL"], 0)

    seen = await bench.dump_words(macro, area)
    dropped = kind not in ("rst_n", "func_rst_n")
    if dropped:
        mask = bench.mtable[macro].width_mask
        odd = [(a, s, memory.words[a]) for a, s in zip(area, seen)
               if s not in (memory.words[a], memory.words[a] ^ mask)]
        bench.scoreboard.check_equal(f"{what}: window words neither kept nor complemented (addr, seen, before)",
                                     odd[:3], [])
        complemented = sum(1 for a, s in zip(area, seen) if s != memory.words[a])
        for address, word in zip(area, seen):
            if word is not None:
                memory.words[address] = word
        online.engines[ctrl] = Engine(bench.mtable, ctrl)
    else:
        wrong = [(a, s, memory.words[a]) for a, s in zip(area, seen) if s != memory.words[a]]
        bench.scoreboard.check_equal(f"{what}: window words not restored (addr, seen, before)", wrong[:3], [])
    if trace.stall_fall is None:
        bench.scoreboard.error(f"{what}: window never released")
        return
    release = trace.stall_fall
    word = memory.words[read_address]
    rise, fall = check_held(bench, monitor, owner, what, "window", word, word, set(area))
    # a dropped window lets func_stall fall between the edges, which the tracker sees one
    # cycle late, and the owner's request is then performed in the cycle before
    early = 1 if dropped else 0
    bench.scoreboard.check_equal(f"{what}: owner's write and read performed after the release",
                                 performed is not None and performed >= release - early, True)
    bench.scoreboard.check_equal(f"{what}: owner stalled from the reset", rise, owner.start)
    memory.words[write_address] = merged(memory.words[write_address], write)
    stray = [op for op in trace.ops if op[2] not in set(area)]
    bench.scoreboard.check_equal(f"{what}: accesses outside the window while it was open", stray[:3], [])
    latency = bench.table[macro]["read_latency"]
    limit = offline_limit(length)
    bound = offline_cycles(length, latency, bench.link_stages) + length + bench.link_stages + 2
    offline = trace.offline
    if dropped:
        # the write-back bound holds for a restored window only
        bench.log.info("%s: %d of %d window words left complemented, func_stall low from cycle %s", what,
                       complemented, length, fall)
        if offline is None or offline > min(limit, offline_limit(words)):
            bench.scoreboard.error(f"{what}: offline {offline} clk, limits 16n + 32 = {limit}, 16W + 32 = "
                                   f"{offline_limit(words)}")
    elif offline is None or offline > min(limit, offline_limit(words), bound):
        bench.scoreboard.error(f"{what}: offline {offline} clk, limits 16n + 32 = {limit}, 16W + 32 = "
                               f"{offline_limit(words)}, write-back bound {bound}")
    bench.scoreboard.check_equal(f"{what}: safety_error", int(dut.safety_error.value), 0)
    await online.check_contents(macro, list(range(depth)), f"{what}: after the release")
    await bench.clk_cycles(40)
    count, _ = await bench.online_count(ctrl)
    if kind == "func_rst_n":
        bench.scoreboard.check_equal(f"{what}: windows counted", count, online.windows[ctrl])
    else:
        online.windows = {c: 0 for c in range(8)}
        bench.forget_settings()
    bench.log.info("%s: window of %d words at %d, reset at cycle %d, stall from %s to the release at %d "
                   "(%s clk, limit %d, write-back bound %d), func_stall low again at %d, owner performed at %s",
                   what, length, start, asserted, trace.stall_rise, release, offline, limit, bound, stall_fall,
                   performed)


@cocotb.test()
async def resets_in_the_shorter_last_window(dut):
    """rst_n alone and func_rst_n alone in the prediction pass and in each element of the
    shorter last window of two-port macros whose depth is not a multiple of W (200 and
    96 words at W = 64, read latency 1 and 2, the second with spares): the window's words
    are those from before it, the owner's write and read outside the window wait for the
    release, and the stall stays within 16n + 32 and the write-back bound."""
    bench = await bring_up(dut)
    online = TwoPortOnline(bench)
    for macro in WINDOW_MACROS:
        depth = bench.table[macro]["depth"]
        assert depth % LAST_WINDOW_WORDS, f"macro {macro}: depth {depth} is a multiple of W"
        await online.load(macro)
        for kind in ("rst_n", "func_rst_n"):
            for element in RESET_POINTS:
                await reset_in_last_window(bench, online, macro, element, kind)
    online.check_ports("last windows cut by a reset")
    online.tracker.stop()
    bench.finish()


@cocotb.test()
async def both_resets_in_the_shorter_last_window(dut):
    """rst_n and func_rst_n asserted together, in one cycle or overlapping for two cycles in
    either order with the second 2 or 8 + L cycles after the first, in the prediction pass
    and in each element of the shorter last window of two-port macros whose depth is not a
    multiple of W (200 and 96 words at W = 64, read latency 1 and 2, the second with
    spares): the window is dropped, each of its words is kept or complemented, the owner's
    write and read outside the window wait for the release, and the stall stays within
    16n + 32."""
    bench = await bring_up(dut)
    online = TwoPortOnline(bench)
    for macro in WINDOW_MACROS:
        depth = bench.table[macro]["depth"]
        assert depth % LAST_WINDOW_WORDS, f"macro {macro}: depth {depth} is a multiple of W"
        await online.load(macro)
        for kind in ("both", *OVERLAPS):
            for element in RESET_POINTS:
                await reset_in_last_window(bench, online, macro, element, kind)
    online.check_ports("last windows dropped by both resets")
    online.tracker.stop()
    bench.finish()


def spare_faults(config, row, column_rows):
    """Stuck cells that the analyzer can cover only with the spare row on row and the
    spare column on data bit 2: bits 0 and 9 of one word of row, and bit 2 of one word
    of each of column_rows."""
    faults = [Fault(FaultKind.STUCK, config.logical(row, 0), bit, value=value) for bit, value in ((0, 1), (9, 0))]
    faults += [Fault(FaultKind.STUCK, config.logical(r, 1), 2, value=1) for r in column_rows]
    return faults


def avoid_stuck(word, address, faults):
    """The word with every stuck bit of its address set against the stuck value, so that a
    read without the spares returns another word."""
    for fault in faults:
        if fault.addr_a == address:
            word = word & ~(1 << fault.bit_a) | ((fault.value ^ 1) << fault.bit_a)
    return word


@cocotb.test()
async def request_held_through_a_reload_of_programmed_fuses(dut):
    """A run with stuck cells on the two-port macro with spares, soft repair of the
    analyzer's spare row and spare column, and PROGRAM and VERIFY of that image. The owner
    then holds a read, a write, or a write beside a read of words in the replaced row and
    data bit while func_rst_n of its controller is pulsed: both ports stay idle while
    func_stall is high, the reload reads the programmed fuses, the held request is
    performed once in the cycle of the fall through the spares that the image names, and
    every word reads back through them as the owner left it."""
    bench = await bring_up(dut)
    repair = RepairBench(bench)
    macro = SPARED
    ctrl = ctrl_of(bench, macro)
    config = repair.mtable[macro]
    rng = bench.rng
    score = bench.scoreboard
    assert (config.spare_rows, config.spare_cols) == (1, 1), f"macro {macro} has not one spare row and one column"

    # program the analyzer's spares
    rows = rng.sample(range(config.rows), 3)
    faults = spare_faults(config, rows[0], rows[1:])
    settings = RunSettings(algo=ALGO_2P, bg=1, select=frozenset({macro}))
    result, verdicts, start, _ = await repair.run(settings, {macro: faults})
    await repair.check_analyzer(result, verdicts, start)
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after soft repair")
    state = repair.outputs[macro]
    score.check_equal(f"macro {macro}: spares after soft repair", state.normal(),
                      SpareState(((True, rows[0]),), ((True, 2),)).normal())
    await program_and_verify(repair)
    image = await stored_image(bench, repair)
    score.check_equal(f"macro {macro}: fuse records", [image[1 + k] & 1 for k in range(2)], [1, 1])

    # contents written through the spares
    words = []
    for address in range(config.depth):
        words.append(avoid_stuck(rng.getrandbits(config.width), address, faults))
        await bench.func.write(macro, address, words[address])
    row_words = [config.logical(rows[0], column) for column in range(config.col_mux)]
    column_words = [fault.addr_a for fault in faults if fault.bit_a == 2]
    targets = row_words + column_words

    for variant in VARIANTS:
        for lead in (0, 1, 6):
            what = (f"{variant} held through the reload of programmed fuses of controller {ctrl}, reset {lead} "
                    f"cycles after the request")
            write_address, read_address = rng.sample(targets, 2)
            write, read = owner_request(bench, macro, variant, write_address, read_address)
            reads = bench.fuse.reads()
            monitor, owner, asserted = await hold_through_func_rst(bench, ctrl, macro, write, read, lead)
            before = None if read is None else words[read_address]
            rise, fall = check_held(bench, monitor, owner, what, "idle", before, before)
            bench.log.info("%s: func_rst_n asserted in cycle %d, func_stall high from cycle %s to %s, %d fuse words "
                           "read", what, asserted, rise, fall, bench.fuse.reads() - reads)
            score.check_equal(f"{what}: fuse words read by the reload", bench.fuse.reads() > reads, True)
            repair.check_pins(f"{what}: repair outputs after the reload")
            if write is not None:
                words[write_address] = merged(words[write_address], write)
            seen = []
            for address in range(config.depth):
                _, data = await bench.func.read(macro, address)
                seen.append(data)
            wrong = [(a, s, w) for a, (s, w) in enumerate(zip(seen, words)) if s != w]
            score.check_equal(f"{what}: words read through the spares that differ (addr, seen, expected)",
                              wrong[:3], [])
    bench.finish()
