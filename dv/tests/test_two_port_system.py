import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import ADDR_W, DATA_W, _bit, _field  # noqa: E402
from env.predict import model_faults  # noqa: E402
from env.repair import FUSE_SOFT_REPAIR, RepairBench  # noqa: E402
from env.safety import REG as SAFETY_REG  # noqa: E402
from env.safety import SafetyBench  # noqa: E402
from env.two_port import PORT_READ_DISTURB, PORT_WRITE_DISTURB  # noqa: E402
from model import Backgrounds, RunSettings, SpareState  # noqa: E402
from model import fuse as fuse_model  # noqa: E402
from model.repair import spare_memory  # noqa: E402

TABLE = "tpsys"
ALGO_2P = 3
ALGO_PROG = 2
# the two-port March C- as the specification gives its element words
MARCH_CM_2P_WORDS = (0x0000_0222, 0x0080_0C40, 0x00C0_0940, 0x0080_0C41, 0x00C0_0941, 0x0000_0022)
CONCURRENT_LSB = 20

CTRL0 = (0, 1, 2)
SPARED = (1, 2, 3, 4, 5)
HEAVY = (6, 7, 8, 9)
HEAVY_CTRL = 2
HEAVY_BUDGET = 100
# a single-port macro and two two-port macros with spare rows and spare columns
CROSSED = (1, 2, 3)
SAFETY_TOP = "gmb_tb_safety"


# two-port helpers shared by the other two-port suites

def two_port(bench, macro):
    return int(bench.table[macro].get("ports", 1)) == 2


def concurrent_field(word, op):
    """(enable, polarity) of the concurrent read of operation op of an element word."""
    value = (word >> (CONCURRENT_LSB + 2 * op)) & 3
    return value >> 1, value & 1


def program_words(settings, ctrl):
    if settings.algo == ALGO_2P:
        return MARCH_CM_2P_WORDS
    if settings.algo == ALGO_PROG and settings.programs is not None:
        programs = settings.programs
        return tuple(programs.get(ctrl, ()) if isinstance(programs, dict) else programs)
    return ()


def concurrent_reads(bench, result, macro):
    """Every concurrent read of a macro in a run as (run cycle, addr, row, col, elem, op,
    expected word), from the rule of the specification's Test operations: the next position
    of the element's order, in the write's run cycle, none at the last position."""
    if not two_port(bench, macro):
        return []
    config = bench.mtable[macro]
    plan = result.plans[macro]
    words = program_words(result.settings, config.ctrl)
    backgrounds = Backgrounds(result.settings.bg, config.width, config.col_mux)
    first = result.lanes[macro].start + 2
    reads = []
    for segment in plan.segments:
        if segment.is_pause:
            continue
        word = words[segment.elem] if segment.elem < len(words) else 0
        order = list(reversed(plan.order)) if segment.down else plan.order
        ops = segment.element.ops
        for index in range(len(order) - 1):
            row, col, addr = order[index + 1]
            for op_index, op in enumerate(ops):
                enable, polarity = concurrent_field(word, op_index)
                if op.write and enable:
                    expected = backgrounds.word(row, col, segment.walk) ^ (config.width_mask if polarity else 0)
                    cycle = first + segment.offset + index * len(ops) + op_index
                    reads.append((cycle, addr, row, col, segment.elem, op_index, expected))
    return reads


def expected_ports(bench, result, macro):
    """The run's operations of a macro on each port, in issue order: writes as (run cycle,
    addr, data) and reads as (run cycle, addr). A single-port macro has every operation on
    its one port, listed as writes and reads all the same."""
    lane = result.lanes[macro]
    accesses = list(result.plans[macro].accesses(lane.start))
    writes = [(a.cycle, a.addr, a.data) for a in accesses if a.write]
    reads = [(a.cycle, a.addr) for a in accesses if not a.write]
    concurrent = [(a.cycle, a.concurrent.addr) for a in accesses if a.concurrent is not None]
    ruled = [(c[0], c[1]) for c in concurrent_reads(bench, result, macro)]
    if concurrent != ruled:
        bench.scoreboard.error(f"model: {len(concurrent)} concurrent reads of macro {macro}, the rule gives "
                               f"{len(ruled)}, first difference "
                               f"{next(((c, r) for c, r in zip(concurrent, ruled) if c != r), None)}")
    return writes, sorted(reads + concurrent)


def concurrent_entries(result, ctrl):
    return [e for e in result.logs[ctrl] if getattr(e, "concurrent", 0)]


class PortMonitor:
    """Samples both ports of a few macros at every falling edge of clk: writes, reads on
    the write port, reads on the read port, each with the clk cycle and func_stall."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = list(macros)
        self.writes = {m: [] for m in self.macros}
        self.port_reads = {m: [] for m in self.macros}
        self.reads = {m: [] for m in self.macros}
        self.partial = {m: [] for m in self.macros}
        self.read_pins_of_single = {m: [] for m in self.macros}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle()
            stall = str(dut.func_stall.value)
            ce = str(dut.mem_ce.value)
            re = str(dut.mem_re.value)
            we = wdata = mask = addr = raddr = None
            for macro in self.macros:
                width_mask = (1 << self.bench.table[macro]["width"]) - 1
                held = _bit(stall, macro)
                if _bit(ce, macro) == 1:
                    we = str(dut.mem_we.value) if we is None else we
                    addr = str(dut.mem_addr.value) if addr is None else addr
                    address = _field(addr, macro, ADDR_W)
                    if _bit(we, macro) == 1:
                        wdata = str(dut.mem_wdata.value) if wdata is None else wdata
                        mask = str(dut.mem_mask.value) if mask is None else mask
                        word = _field(wdata, macro, DATA_W)
                        bits = _field(mask, macro, DATA_W)
                        self.writes[macro].append((cycle, held, address, word))
                        if bits is None or bits & width_mask != width_mask:
                            self.partial[macro].append((cycle, held, address, bits))
                    else:
                        self.port_reads[macro].append((cycle, held, address))
                if not two_port(self.bench, macro):
                    raddr = str(dut.mem_raddr.value) if raddr is None else raddr
                    if _bit(re, macro) != 0 or _field(raddr, macro, ADDR_W) != 0:
                        self.read_pins_of_single[macro].append((cycle, _bit(re, macro)))
                    continue
                if _bit(re, macro) == 1:
                    raddr = str(dut.mem_raddr.value) if raddr is None else raddr
                    self.reads[macro].append((cycle, held, _field(raddr, macro, ADDR_W)))

    def stop(self):
        self.task.cancel()


def cycle_groups(writes, reads):
    """Operations of both ports grouped by cycle, in cycle order: a tuple of the write and
    the read of each cycle that has one."""
    cycles = {}
    for cycle, addr, data in writes:
        cycles.setdefault(cycle, [None, None])[0] = (addr, data)
    for cycle, addr in reads:
        cycles.setdefault(cycle, [None, None])[1] = addr
    return [(cycle, tuple(cycles[cycle])) for cycle in sorted(cycles)]


def compare_ports(bench, monitor, result, macro, what):
    """The operations seen on the pins of a macro while it was stalled against the model's
    run and the concurrent-read rule: the same writes and reads in the same order, each
    concurrent read in the clk cycle of its write. A stop of the run clock only puts gaps
    between cycles, so the clk cycles lost against the run cycles are returned, not checked."""
    score = bench.scoreboard
    writes, reads = expected_ports(bench, result, macro)
    seen_writes = [(c, a, d) for c, held, a, d in monitor.writes[macro] if held == 1]
    if two_port(bench, macro):
        seen_reads = [(c, a) for c, held, a in monitor.reads[macro] if held == 1]
        score.check_equal(f"{what}: reads on the write port of macro {macro}",
                          [r for r in monitor.port_reads[macro] if r[1] == 1][:4], [])
    else:
        seen_reads = [(c, a) for c, held, a in monitor.port_reads[macro] if held == 1]
        score.check_equal(f"{what}: read port pins of single-port macro {macro}",
                          monitor.read_pins_of_single[macro][:4], [])
    score.check_equal(f"{what}: partial-mask writes of macro {macro} in test mode",
                      [p for p in monitor.partial[macro] if p[1] == 1][:4], [])
    score.check_equal(f"{what}: write count of macro {macro}", len(seen_writes), len(writes))
    score.check_equal(f"{what}: read count of macro {macro}", len(seen_reads), len(reads))
    seen = cycle_groups(seen_writes, seen_reads)
    model = cycle_groups(writes, reads)
    first = next((i for i, (s, m) in enumerate(zip(seen, model)) if s[1] != m[1]), None)
    if first is not None:
        score.error(f"{what}: operations of macro {macro} differ first in cycle {first} of the lane: seen "
                    f"(write (addr, data), read addr) {seen[first][1]}, model {model[first][1]} in run cycle "
                    f"{model[first][0]}")
    if not seen or not model:
        return 0
    return (seen[-1][0] - seen[0][0]) - (model[-1][0] - model[0][0])


class Toggler:
    """Drives random values on every functional pin of the given macros in every cycle.
    A request (func_ce, func_re) is raised only in a cycle whose func_stall was seen high at
    the falling edge before, so none may ever be performed; func_re and func_raddr of a
    single-port macro toggle throughout, since the macro ignores them."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = list(macros)
        self.rng = bench.rng
        self.requests = 0
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        bench = self.bench
        func = bench.func
        dut = bench.dut
        while self.running:
            await FallingEdge(dut.clk)
            stall = str(dut.func_stall.value)
            for macro in self.macros:
                entry = bench.table[macro]
                depth = entry["depth"]
                held = _bit(stall, macro) == 1
                bit = 1 << macro
                ce = held and self.rng.random() < 0.7
                func.ce = (func.ce | bit) if ce else (func.ce & ~bit)
                func.we = (func.we | bit) if self.rng.random() < 0.5 else (func.we & ~bit)
                func.addr[macro] = self.rng.randrange(depth)
                func.wdata[macro] = self.rng.getrandbits(DATA_W)
                # never the full mask, so that a leaked write shows on the pins
                func.mask[macro] = self.rng.getrandbits(entry["width"]) & ~1
                re = (held or not two_port(bench, macro)) and self.rng.random() < 0.7
                func.re = (func.re | bit) if re else (func.re & ~bit)
                func.raddr[macro] = self.rng.randrange(1 << ADDR_W if not two_port(bench, macro) else depth)
                self.requests += int(ce) + int(re)
            func._drive()

    async def stop(self):
        self.running = False
        await FallingEdge(self.bench.dut.clk)
        func = self.bench.func
        for macro in self.macros:
            bit = 1 << macro
            func.ce &= ~bit
            func.we &= ~bit
            func.re &= ~bit
        func._drive()


def safety_build():
    return os.environ.get("COCOTB_TOPLEVEL") == SAFETY_TOP


async def bring_up(dut, watchdog_cycles=2_000_000):
    # suite two_port_system_safety runs this module on the safety testbench
    if safety_build():
        pytest.skip("a test of the production build, this suite runs the safety build")
    bench = Bench(dut, TABLE, watchdog_cycles=watchdog_cycles)
    await bench.start()
    return bench


def neighbour_faults(bench, rng, macro, count, kind=PORT_READ_DISTURB):
    """Port-interaction faults whose aggressor and victim follow each other in row-fast
    order, so that a concurrent read of the two-port March C- sensitizes them."""
    config = bench.mtable[macro]
    order = config.order(0, 0x3FFF, False)
    faults = []
    used = set()
    while len(faults) < count:
        index = rng.randrange(len(order) - 1)
        if order[index][1] != order[index + 1][1] or index in used:
            continue
        used.update((index, index + 1))
        aggressor, victim = order[index][2], order[index + 1][2]
        if rng.random() < 0.5:
            aggressor, victim = victim, aggressor
        faults.append(Fault(kind, aggressor, rng.randrange(config.width), victim, rng.randrange(config.width)))
    return faults


def stuck_faults(bench, rng, macro, count):
    config = bench.mtable[macro]
    addresses = rng.sample(bench.addresses(macro), count)
    return [Fault(FaultKind.STUCK, a, rng.randrange(config.width), value=rng.randint(0, 1)) for a in addresses]


def aligned_faults(bench, rng, result, macro, others, count):
    """Stuck cells on reads of a macro whose fails come in the run cycle of a fail of
    another lane, taken from the model's run without them."""
    config = bench.mtable[macro]
    stamps = {f.stamp for other in others for f in result.fails.get(other, ())}
    delay = config.read_latency + 5
    reads = [a for a in result.plans[macro].accesses(result.lanes[macro].start)
             if not a.write and a.cycle + delay in stamps]
    faults = []
    for access in rng.sample(reads, min(count, len(reads))):
        bit = rng.randrange(config.width)
        faults.append(Fault(FaultKind.STUCK, access.addr, bit, value=1 - ((access.data >> bit) & 1)))
    return faults


def same_cycle_fails(result, ctrl):
    stamps = [entry.stamp for entry in result.logs[ctrl]]
    return len(stamps) - len(set(stamps))


def stop_faults(bench, settings):
    """Stuck cells and port-interaction faults on controller 0 that give concurrent fails and
    fails of two lanes in one run cycle."""
    rng = bench.rng
    for _ in range(50):
        faults = {}
        for macro in CTRL0:
            faults[macro] = stuck_faults(bench, rng, macro, 3)
            kind = rng.choice((PORT_READ_DISTURB, PORT_WRITE_DISTURB))
            faults[macro] += neighbour_faults(bench, rng, macro, 3, kind)
        prediction = bench.predict(settings, faults)
        faults[1] = faults[1] + aligned_faults(bench, rng, prediction, 1, (0, 2), 2)
        prediction = bench.predict(settings, faults)
        if same_cycle_fails(prediction, 0) >= 2 and len(concurrent_entries(prediction, 0)) >= 4:
            return faults, prediction
    raise AssertionError("no fault set found with concurrent fails and two lanes failing in one run cycle")


@cocotb.test()
async def stop_and_resume_with_concurrent_fails(dut):
    """The macros of controller 0 fail on operation and concurrent reads into a log of four
    entries, some in the same run cycle; the log is drained at random times and must equal
    the unbroken run's, entry by entry, concurrent bits included."""
    bench = await bring_up(dut)
    assert bench.log_depth <= 8, f"LOG_DEPTH {bench.log_depth}: this suite needs a small log"
    settings = RunSettings(algo=ALGO_2P, bg=1, select=frozenset(CTRL0))
    faults, prediction = stop_faults(bench, settings)
    bench.log.info("%d entries predicted on controller 0, %d concurrent, %d in a run cycle shared with another lane",
                   len(prediction.logs[0]), len(concurrent_entries(prediction, 0)), same_cycle_fails(prediction, 0))
    singles = [e for e in concurrent_entries(prediction, 0) if not two_port(bench, e.macro)]
    bench.scoreboard.check_equal("model: concurrent entries of the single-port macro", singles, [])
    _, seen, stopped = await bench.run_with_drain(settings, faults, gap_cycles=(100, 1500))
    bench.log.info("RUN_STATUS.STOPPED seen in %d snapshots", stopped)
    bench.scoreboard.check_equal("STOPPED seen during the run", stopped > 0, True)
    bench.finish()


@cocotb.test()
async def log_full_on_concurrent_entries(dut):
    """A lone two-port macro fails only on concurrent reads until its log is full: the run
    stops, the log reads full, and draining it an entry or two at a time resumes the run
    to the model's log."""
    bench = await bring_up(dut)
    macro = 0
    config = bench.mtable[macro]
    order = config.order(0, 0x3FFF, False)
    depth = bench.log_depth
    # write of order[2k] with the concurrent read of order[2k + 1] in the up elements; each
    # link stage lets the fail FIFO and the controller's slots hold more entries before the
    # log's stop, so the count grows with it, up to the SRAM model's 16 faults a macro
    count = min(depth + 2 + 8 * bench.link_stages, len(order) // 2, 16)
    faults = [Fault(PORT_READ_DISTURB, order[2 * k][2], 0, order[2 * k + 1][2], k % config.width)
              for k in range(count)]
    settings = RunSettings(algo=ALGO_2P, bg=0, select=frozenset({macro}))
    prediction = bench.predict(settings, {macro: faults})
    log = prediction.logs[config.ctrl]
    bench.scoreboard.check_equal("model: first entries concurrent", [e.concurrent for e in log[:depth + 1]],
                                 [1] * (depth + 1))

    await bench.prepare(settings, {macro: faults})
    await bench.start_run()
    await bench.clk_cycles(4 * config.depth)
    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal("RUN_STATUS.STOPPED with a full log", (status >> 1) & 1, 1)
    await bench.reg.write(Reg.LOG_SEL, config.ctrl)
    log_status = await bench.reg.read(Reg.LOG_STATUS)
    level = log_status & 0xFF
    bench.log.info("stopped with LOG_STATUS %#x", log_status)
    if not 1 <= level <= depth:
        bench.scoreboard.error(f"LOG_STATUS.LEVEL {level} while stopped, LOG_DEPTH {depth}")
    bench.scoreboard.check_equal("ctrl_done while stopped", (int(dut.ctrl_done.value) >> config.ctrl) & 1, 0)

    logs = {config.ctrl: []}
    while not (int(dut.ctrl_done.value) >> config.ctrl) & 1:
        logs[config.ctrl] += await bench.drain.drain_tdr(config.ctrl, limit=bench.rng.randint(1, 2))
        await bench.clk_cycles(bench.rng.randint(50, 1500))
    await bench.wait_done()
    logs[config.ctrl] += await bench.drain.drain_tdr(config.ctrl)
    seen = await bench.read_results()
    seen["logs"] = logs
    bench.scoreboard.compare_result(prediction, seen)
    bench.check_status(seen, prediction)
    bench.finish()


def repair_faults(bench, rng):
    """Faults on every macro with spares: stuck cells and port-interaction faults, with
    a row of three failing bits on the two macros with two spare rows, so that the analyzer
    must use a row."""
    faults = {}
    for macro in SPARED:
        config = bench.mtable[macro]
        entries = stuck_faults(bench, rng, macro, 1)
        if two_port(bench, macro):
            entries += neighbour_faults(bench, rng, macro, 1, rng.choice((PORT_READ_DISTURB, PORT_WRITE_DISTURB)))
        if config.spare_rows == 2:
            address = rng.choice(bench.addresses(macro))
            bits = rng.sample(range(config.width), 3)
            entries += [Fault(FaultKind.STUCK, address, bit, value=rng.randint(0, 1)) for bit in bits]
        faults[macro] = entries
    return faults


def concurrent_only_cells(result, macro):
    """Cells that fail on a concurrent read and on no operation read."""
    cells = {}
    for fail in result.fails[macro]:
        for bit in range(DATA_W):
            if (fail.fail_bits >> bit) & 1:
                cells.setdefault((fail.row, fail.col, bit), set()).add(int(getattr(fail, "concurrent", 0)))
    return sorted(cell for cell, kinds in cells.items() if kinds == {1})


@cocotb.test()
async def repair_with_concurrent_fails(dut):
    """Two-port macros with spares fail on concurrent and operation reads; the analyzer's
    verdicts and allocations match the model's exhaustive search, soft repair loads them,
    the retest gives the model's log, and functional writes and reads on both ports of the
    repaired macros, one write and one read of another address in the same cycle included,
    return what the model memory with the repair holds."""
    bench = await bring_up(dut)
    repair = RepairBench(bench)
    rng = bench.rng
    settings = RunSettings(algo=ALGO_2P, bg=3, select=frozenset(SPARED))
    for _ in range(40):
        faults = repair_faults(bench, rng)
        result, verdicts, _ = repair.predict(settings, faults)
        only = {m: concurrent_only_cells(result, m) for m in SPARED if two_port(bench, m)}
        fixable = [m for m in SPARED if verdicts[m].repairable and result.fails[m]]
        if sum(1 for cells in only.values() if cells) >= 2 and len(fixable) >= 3:
            break
    else:
        raise AssertionError("no fault set found with repairable concurrent-only fails")
    bench.log.info("cells failing on concurrent reads only: %s", only)

    result, verdicts, start, stopped = await repair.run(settings, faults)
    await repair.check_analyzer(result, verdicts, start)
    for macro, cells in only.items():
        plan = verdicts[macro]
        if plan.repairable and cells:
            rows = {r for r in plan.rows}
            cols = {c for c in plan.cols}
            missed = [c for c in cells if c[0] not in rows and c[2] not in cols]
            bench.scoreboard.check_equal(f"model: concurrent-only cells of macro {macro} left uncovered", missed, [])

    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after soft repair")

    result, verdicts, start, _ = await repair.run(settings, faults)
    for macro in SPARED:
        if verdicts[macro].repairable or not result.fails[macro]:
            continue
        bench.log.info("macro %d not repairable, its retest fails %d times", macro, len(result.fails[macro]))

    for macro in SPARED:
        if not two_port(bench, macro):
            continue
        config = bench.mtable[macro]
        # the retest wrote every word, so its model memory holds what the macro holds
        memory = result.memories[macro]
        touched = {f.addr_a for f in faults[macro]} | {f.addr_v for f in faults[macro]}
        addresses = sorted(touched) + rng.sample(range(config.depth), 12)
        for address in addresses:
            data = rng.getrandbits(config.width)
            held = await bench.func.write(macro, address, data)
            memory.write(address, data)
            bench.scoreboard.check_equal(f"macro {macro}: write port stalled after the run", held, 0)
        for address in addresses:
            held, data = await bench.func.read_port(macro, address)
            bench.scoreboard.check_equal(f"macro {macro}: read port at {address} after repair", data,
                                         memory.read(address))
            bench.scoreboard.check_equal(f"macro {macro}: read port stalled after the run", held, 0)
        quiet = [a for a in range(config.depth) if a not in touched]
        for _ in range(8):
            write_address, read_address = rng.sample(quiet, 2)
            before = memory.read(read_address)
            data = rng.getrandbits(config.width)
            _, seen = await bench.func.write_read(macro, write_address, data, read_address)
            memory.write(write_address, data)
            bench.scoreboard.check_equal(f"macro {macro}: read of {read_address} beside a write of {write_address}",
                                         seen, before)
            _, seen = await bench.func.read_port(macro, write_address)
            bench.scoreboard.check_equal(f"macro {macro}: word written beside a read", seen,
                                         memory.read(write_address))
    bench.finish()


@cocotb.test()
async def functional_toggling_reaches_neither_port(dut):
    """Every functional pin of every macro toggles in every cycle of a two-port March C- run,
    with requests raised only while the macro is stalled: the pins show exactly the model's
    operations and concurrent reads on the right ports, the single-port macro keeps its read
    port pins at 0, and the contents after the run are the model's."""
    bench = await bring_up(dut)
    select = frozenset(range(6))
    settings = RunSettings(algo=ALGO_2P, bg=1, select=select)
    result = bench.predict(settings)
    await bench.prepare(settings)
    monitor = PortMonitor(bench, sorted(select))
    toggler = Toggler(bench, range(len(bench.table)))
    await bench.start_run()
    await bench.wait_done()
    await toggler.stop()
    monitor.stop()
    bench.log.info("%d functional requests raised in test mode", toggler.requests)
    bench.scoreboard.check_equal("functional requests raised", toggler.requests > 1000, True)
    ctrls = sorted({bench.table[m]["ctrl"] for m in select})
    seen = await bench.read_results(ctrls)
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    for macro in sorted(select):
        lost = compare_ports(bench, monitor, result, macro, "functional toggling")
        bench.log.info("macro %d: clk cycles from its first to its last operation exceed its run cycles by %d",
                       macro, lost)
        memory = result.memories[macro]
        config = bench.mtable[macro]
        wrong = []
        for address in range(config.depth):
            word = await bench.faults.peek(macro, address)
            if word != memory.peek(address)[0]:
                wrong.append((address, word, memory.peek(address)[0]))
        bench.scoreboard.check_equal(f"contents of macro {macro} after the run", wrong[:4], [])
    bench.finish()


def first_read_faults(bench, macros):
    """A stuck cell on the first position of each macro, so that the first read of element 1
    fails and its stamp shows when the lane started."""
    faults = {}
    for macro in macros:
        config = bench.mtable[macro]
        address = config.order(0, 0x3FFF, False)[0][2]
        faults[macro] = [Fault(FaultKind.STUCK, address, config.width - 1, value=1)]
    return faults


def element_word(text, concurrent=()):
    """An element word with concurrent reads given as (operation, polarity)."""
    from model import encode_program

    word = encode_program([text])[0]
    for op, polarity in concurrent:
        word |= (2 | polarity) << (CONCURRENT_LSB + 2 * op)
    return word


# loadable programs with and without a concurrent read on a write, the words of the
# program store and the charged weight that the Scheduler's rule gives each
LOADED_PROGRAMS = {
    "concurrent read on a write": ([
        element_word("up(w0)"), element_word("up(r0,w1)", [(1, 0)]), element_word("down(r1)"),
    ], "weight_concurrent"),
    "no concurrent read": ([
        element_word("up(w0)"), element_word("up(r0,w1)"), element_word("down(r1,w0)"),
    ], "weight"),
    "concurrent enable on a read only": ([
        element_word("up(w0)"), element_word("up(r0,w1)", [(0, 1)]), element_word("down(r1)"),
    ], "weight"),
    "concurrent enable past op_count": ([
        element_word("up(w0)"), element_word("up(r0,w1)", [(2, 0), (5, 1)]), element_word("down(r1)"),
    ], "weight"),
}


def check_budget(bench, result, charged, what):
    """Effective weights of the model's lanes and the budget in every run cycle."""
    score = bench.scoreboard
    for macro, lane in sorted(result.lanes.items()):
        entry = bench.table[macro]
        weight = min(entry[charged], HEAVY_BUDGET)
        score.check_equal(f"{what}: model's effective weight of macro {macro}", lane.effective_weight, weight)
    events = sorted({lane.start for lane in result.lanes.values()})
    for cycle in events:
        drawn = sum(lane.effective_weight for lane in result.lanes.values()
                    if lane.start <= cycle < lane.weight_return)
        if drawn > HEAVY_BUDGET:
            score.error(f"{what}: {drawn} drawn in run cycle {cycle}, budget {HEAVY_BUDGET}")
    starts = {m: lane.start for m, lane in sorted(result.lanes.items())}
    return starts


@cocotb.test()
async def budget_with_concurrent_reads(dut):
    """Four two-port macros of weight 25 (weight_concurrent 50) under a budget of 100:
    two at a time with ALGO 3 and with a loaded program that has a concurrent read on a
    write, all four together with ALGO 0 and with loaded programs without one. The stamps
    of a fail on each lane's first read show the start times, which must be the model's."""
    bench = await bring_up(dut)
    select = frozenset(HEAVY)
    faults = first_read_faults(bench, HEAVY)
    runs = [
        ("ALGO 3", RunSettings(algo=ALGO_2P, bg=0, budget=HEAVY_BUDGET, select=select), "weight_concurrent"),
        ("ALGO 0", RunSettings(algo=0, bg=0, budget=HEAVY_BUDGET, select=select), "weight"),
    ]
    for name, (words, charged) in LOADED_PROGRAMS.items():
        settings = RunSettings(algo=ALGO_PROG, bg=0, budget=HEAVY_BUDGET, select=select, programs={HEAVY_CTRL: words})
        runs.append((f"ALGO 2, {name}", settings, charged))
    figures = []
    for what, settings, charged in runs:
        if settings.algo == ALGO_PROG:
            await bench.load_program(HEAVY_CTRL, settings.programs[HEAVY_CTRL])
        result = bench.predict(settings, faults)
        starts = check_budget(bench, result, charged, what)
        together = sum(1 for s in starts.values() if s < min(l.weight_return for l in result.lanes.values()))
        bench.scoreboard.check_equal(f"{what}: lanes started before the first weight returns", together,
                                     2 if charged == "weight_concurrent" else 4)
        _, seen, _ = await bench.run_with_drain(settings, faults, gap_cycles=(50, 400))
        figures.append((what, starts, seen["run_cycles"]))
    for what, starts, cycles in figures:
        bench.log.info("%s: lane starts %s, RUN_CYCLES %d", what, starts, cycles)
    bench.finish()


async def masked_cycle(bench, memory, macro, write, read=None, what="", read_back=True):
    """A masked write (address, data, mask), alone or beside a read of another word on the
    read port, then the written word read back; each read is compared with the model."""
    address, data, mask = write
    if read is None:
        held = await bench.func.write(macro, address, data, mask)
        memory.write_masked(address, data, mask)
    else:
        expected = memory.read_write(read, address, data, mask=mask)
        held, seen = await bench.func.port_access(macro, address, data, read, mask)
        bench.scoreboard.check_equal(f"macro {macro}: read of {read} beside a write of {address} {what}", seen,
                                     expected)
    bench.scoreboard.check_equal(f"macro {macro}: masked write stalled after the load", held, 0)
    if not read_back:
        return
    held, seen = await bench.func.read(macro, address)
    bench.scoreboard.check_equal(f"macro {macro}: word {address} after a write of mask {mask:#x} {what}", seen,
                                 memory.read(address))


@cocotb.test()
async def masked_writes_at_spare_crossings(dut):
    """After a fuse load that enables every spare of macros 1 to 3, the owner writes masked
    words at the cells where the spare rows and columns cross, elsewhere in the replaced
    rows, in the replaced data bits of plain words, and beside a read of another word on a
    two-port macro. Each word is read back on the read port of the two-port macros and
    through func_ce on the single-port one, and compared with the model's spare memory."""
    bench = await bring_up(dut)
    repair = RepairBench(bench)
    rng = bench.rng
    table = repair.mtable
    states = fuse_model.blank_states(table)
    for macro in CROSSED:
        config = table[macro]
        rows = rng.sample(range(config.rows), config.spare_rows)
        cols = rng.sample(range(config.width), config.spare_cols)
        states[macro] = SpareState(tuple((True, r) for r in rows), tuple((True, b) for b in cols))
    image = dict(enumerate(fuse_model.image_words(table, states)))
    await bench.fuse.write_image(image)
    await repair.power_on()
    await repair.wait_loaded()
    repair.expect_load(image)
    repair.check_pins("after the load of every spare of macros 1 to 3")

    for macro in CROSSED:
        config = table[macro]
        state = states[macro]
        memory = spare_memory(config, state)
        full = config.width_mask
        spare_bits = sum(1 << b for b in state.used_cols)
        row_words = [[config.logical(r, c) for c in range(config.col_mux)] for r in state.used_rows]
        crossings = sorted(a for words in row_words for a in words)
        plain = rng.sample([a for a in range(config.depth) if a not in crossings], 3)
        targets = crossings + plain
        bench.log.info("macro %d: spares %s, %d words in spare rows, plain words %s", macro, state, len(crossings),
                       plain)

        # spares not yet written: two writes of complementary masks make every bit known
        for address in targets:
            mask = rng.getrandbits(config.width) | spare_bits
            await masked_cycle(bench, memory, macro, (address, rng.getrandbits(config.width), mask), read_back=False)
            await masked_cycle(bench, memory, macro, (address, rng.getrandbits(config.width), full & ~mask),
                               what="that completes the word")

        masks = (spare_bits, full & ~spare_bits)
        masks += tuple(1 << b for b in state.used_cols)
        for address in targets:
            for mask in masks + (rng.getrandbits(config.width) | spare_bits, rng.getrandbits(config.width)):
                await masked_cycle(bench, memory, macro, (address, rng.getrandbits(config.width), mask))

        if not two_port(bench, macro):
            continue
        pairs = [tuple(rng.sample(words, 2)) for words in row_words for _ in range(4)]
        pairs += [(row_words[0][0], plain[0]), (plain[1], row_words[-1][-1])]
        for write_address, read_address in pairs:
            mask = rng.getrandbits(config.width) | spare_bits
            await masked_cycle(bench, memory, macro, (write_address, rng.getrandbits(config.width), mask),
                               read=read_address, what="beside a read")
    bench.finish()


def crossing_faults(bench, rng, macro):
    """Stuck cells that the analyzer can cover in one way only, with every spare of the
    macro: each of spare_rows rows fails on one data bit more than there are spare columns,
    and each of spare_cols other data bits fails in one row more than there are spare rows.
    Returns the faults and the rows and data bits that the repair must take."""
    config = bench.mtable[macro]
    per_col = config.spare_rows + 1
    rows = rng.sample(range(config.rows), config.spare_rows + config.spare_cols * per_col)
    spare_rows, other_rows = rows[:config.spare_rows], rows[config.spare_rows:]
    bits = rng.sample(range(config.width), config.spare_cols)
    others = [b for b in range(config.width) if b not in bits]
    faults = []
    for row in spare_rows:
        for bit in rng.sample(others, config.spare_cols + 1):
            address = config.logical(row, rng.randrange(config.col_mux))
            faults.append(Fault(FaultKind.STUCK, address, bit, value=rng.randint(0, 1)))
    for index, bit in enumerate(bits):
        for row in other_rows[index * per_col:(index + 1) * per_col]:
            address = config.logical(row, rng.randrange(config.col_mux))
            faults.append(Fault(FaultKind.STUCK, address, bit, value=rng.randint(0, 1)))
    return faults, tuple(sorted(spare_rows)), tuple(sorted(bits))


async def crossing_writes(bench, memory, macro, state, extra):
    """Masked writes into every word of the spare rows of a macro and into the words of
    extra, each read back: first two writes of complementary masks that leave every bit
    known, then masks of the spare columns alone, of every other bit, of each spare column
    and random ones. A two-port macro also takes masked writes beside a read of another word."""
    rng = bench.rng
    config = bench.mtable[macro]
    full = config.width_mask
    spare_bits = sum(1 << b for b in state.used_cols)
    row_words = [[config.logical(r, c) for c in range(config.col_mux)] for r in state.used_rows]
    crossings = sorted(a for words in row_words for a in words)
    targets = crossings + sorted(set(extra) - set(crossings))
    bench.log.info("macro %d: spares %s, %d words in spare rows, %d other words", macro, state, len(crossings),
                   len(targets) - len(crossings))

    # spare cells start undefined
    for address in targets:
        mask = rng.getrandbits(config.width) | spare_bits
        await masked_cycle(bench, memory, macro, (address, rng.getrandbits(config.width), mask), read_back=False)
        await masked_cycle(bench, memory, macro, (address, rng.getrandbits(config.width), full & ~mask),
                           what="that completes the word")

    masks = (spare_bits, full & ~spare_bits) + tuple(1 << b for b in state.used_cols)
    for address in targets:
        for mask in masks + (rng.getrandbits(config.width) | spare_bits, rng.getrandbits(config.width)):
            await masked_cycle(bench, memory, macro, (address, rng.getrandbits(config.width), mask))

    if not two_port(bench, macro):
        return
    outside = targets[len(crossings):]
    pairs = [tuple(rng.sample(words, 2)) for words in row_words for _ in range(4)]
    pairs += [(row_words[0][0], outside[0]), (outside[-1], row_words[-1][-1])]
    for write_address, read_address in pairs:
        mask = rng.getrandbits(config.width) | spare_bits
        await masked_cycle(bench, memory, macro, (write_address, rng.getrandbits(config.width), mask),
                           read=read_address, what="beside a read")


async def soft_repair_crossings(bench, repair, apb=False):
    """A two-port March C- run over macros 1 to 3 with faults that need every spare, the
    analyzer's verdicts against the model, SOFT_REPAIR (over APB with apb), then masked
    writes at the crossing cells, in the replaced rows, over the faulty cells and in plain
    words, checked against the model's spare memory with the faults under it."""
    rng = bench.rng
    table = repair.mtable
    repair.check_pins("before the run, blank eFuse")

    faults = {}
    wanted = {}
    for macro in CROSSED:
        faults[macro], rows, cols = crossing_faults(bench, rng, macro)
        wanted[macro] = (rows, cols)
    # walking backgrounds repeat the run for every data bit, which the 144-bit macro makes long
    settings = RunSettings(algo=ALGO_2P, bg=rng.randrange(4), select=frozenset(CROSSED))
    result, verdicts, start, _ = await repair.run(settings, faults)
    await repair.check_analyzer(result, verdicts, start)
    for macro in CROSSED:
        plan = verdicts[macro]
        bench.scoreboard.check_equal(f"model: repair of macro {macro}", (plan.repairable, plan.rows, plan.cols),
                                     (True, *wanted[macro]))

    if apb:
        await bench.write(SAFETY_REG["FUSE_CMD"], FUSE_SOFT_REPAIR)
        await bench.wait_fuse_idle()
    else:
        await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after soft repair")
    waited = await repair.wait_loaded(list(CROSSED))
    bench.scoreboard.check_equal("func_stall of macros 1 to 3 after soft repair", waited, 0)

    for macro in CROSSED:
        config = table[macro]
        rows, cols = wanted[macro]
        state = SpareState.blank(config.spare_rows, config.spare_cols).with_new(rows, cols)
        seen = repair.pins(macro)
        bench.scoreboard.check_equal(f"macro {macro}: spares on the pins after soft repair",
                                     (tuple(sorted(seen.used_rows)), tuple(sorted(seen.used_cols))), (rows, cols))
        memory = spare_memory(config, state, model_faults(faults[macro]))
        crossings = {config.logical(r, c) for r in rows for c in range(config.col_mux)}
        faulty = {f.addr_a for f in faults[macro]}
        plain = rng.sample([a for a in range(config.depth) if a not in crossings | faulty], 3)
        await crossing_writes(bench, memory, macro, state, sorted(faulty) + plain)


@cocotb.test()
async def masked_writes_at_crossings_after_soft_repair(dut):
    """Spares of macros 1 to 3 set by a run and SOFT_REPAIR in the production build, then
    masked writes and reads across the crossing cells against the model."""
    bench = await bring_up(dut)
    repair = RepairBench(bench)
    # an earlier test of this simulation may have left a fuse image that the reset reloads
    await repair.restore_blank()
    await soft_repair_crossings(bench, repair)
    bench.finish()


@cocotb.test()
async def masked_writes_at_crossings_after_soft_repair_safety(dut):
    """The same in the safety build, after the power-up run of every macro, with
    SOFT_REPAIR written over APB."""
    if not safety_build():
        pytest.skip("a test of the safety build, this suite runs the production build")
    bench = SafetyBench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    status = await bench.safety_status()
    bench.scoreboard.check_equal("SAFETY_STATUS.POWERUP_PASS after the power-up run", status.powerup_pass,
                                 bench.all_ctrls)
    repair = RepairBench(bench)
    await soft_repair_crossings(bench, repair, apb=True)
    bench.finish()
