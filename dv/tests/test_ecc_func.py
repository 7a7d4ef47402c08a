import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, Timer  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.ecc import (  # noqa: E402
    ECC_ADDR,
    ECC_CLEAR,
    ECC_COUNT,
    ECC_EVENT,
    ECC_SEL,
    EccOwner,
    EccRegs,
    FlagMonitor,
    Op,
    RUN_CFG_ECC_SHIFT,
    data_width,
    ecc_macros,
    model_ecc_macro,
)
from env.faults import Fault, FaultKind, fill_words, random_faults  # noqa: E402
from env.functional import _bit  # noqa: E402
from env.predict import model_faults  # noqa: E402
from env.resets import ALL_CTRL, set_func_rst  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import MacroMemory, MacroSetup, RunSettings  # noqa: E402
from model.ecc import CLASS_CORRECTED, CLASS_UNCORRECTABLE, encode  # noqa: E402
from model.ecc_record import EccEvent, ErrorRecord, FaultReport, RecordBank, replay  # noqa: E402
from model.online import offline_cycles, offline_limit, transparent_window, window_addresses  # noqa: E402
from model.powerup import run_powerup  # noqa: E402
from test_ctrl_table import ApbPort, TapPort, read, refused, write  # noqa: E402
from test_online import Online, apb_write_when  # noqa: E402

TABLE = "eccfunc"
SAFETY_TOP = "gmb_tb_safety"

# macros of the table: f0 and f1 are ECC entries of controller 0 (f0 the power-up macro), f2 a
# plain macro beside them, f3 a two-port ECC entry and f4 an ECC entry of controller 1
F0, F1, F2, F3, F4 = range(5)
CTRL_OF = {F0: 0, F1: 0, F2: 0, F3: 1, F4: 1}

ERR_READ_ONLY = 1 << 1
ERR_BAD_VALUE = 1 << 5


def safety_build():
    return os.environ.get("COCOTB_TOPLEVEL") == SAFETY_TOP


async def bring_up(dut, watchdog_cycles=3_000_000):
    if safety_build():
        pytest.skip("a test of the production build, this suite runs the safety build")
    bench = Bench(dut, TABLE, watchdog_cycles=watchdog_cycles)
    await bench.start()
    check_table(bench)
    return bench


async def bring_up_safety(dut, watchdog_cycles=3_000_000):
    if not safety_build():
        pytest.skip("a test of the safety build, this suite runs the production build")
    bench = SafetyBench(dut, TABLE, watchdog_cycles=watchdog_cycles)
    await bench.start()
    check_table(bench)
    status = await bench.safety_status()
    bench.scoreboard.check_equal("SAFETY_STATUS after the power-up run", (status.powerup_pass & 1, status.safety_error),
                                 (1, 0))
    return bench


def check_table(bench):
    widths = [data_width(bench.table, m) for m in range(len(bench.table))]
    assert widths[F2] == 0 and all(widths[m] for m in (F0, F1, F3, F4)), f"table {TABLE} has data widths {widths}"
    assert bench.table[F3].get("ports", 1) == 2, f"macro {F3} of table {TABLE} is not two-port"


def rl(bench, macro):
    return bench.table[macro]["read_latency"]


def flag_delay(bench, macro):
    """Cycles from the issue of a functional read to the sample of its data and flags."""
    return rl(bench, macro) + (1 if data_width(bench.table, macro) else 0)


def ctrl_mask(*ctrls):
    return sum(1 << c for c in ctrls)


class Owner:
    """The owner of every macro beside the model: each operation is applied to the model's
    memories in its cycle, and every read's data, flags and event are predicted."""

    def __init__(self, bench):
        self.bench = bench
        self.driver = EccOwner(bench)
        self.monitor = FlagMonitor(bench)
        self.bank = RecordBank.for_table(bench.mtable)
        self.reports = [FaultReport() for _ in range(bench.num_ctrls)]
        self.safety = isinstance(bench, SafetyBench)
        self.models = {}
        self.plain = {}
        self.expected = []
        self.events = []
        self.first = None
        self.last = None
        self.rng = bench.rng

    async def set_faults(self, faults):
        """Fault tables of the SRAM models, every word of every macro refilled from its seed,
        and model memories that start from those words, so that transition and coupling
        faults see the cells' previous values."""
        bench = self.bench
        await bench.set_faults(faults)
        for macro in range(len(bench.table)):
            entry = bench.table[macro]
            seed = bench.fill_seed(macro)
            await bench.faults.fill_seeded(macro, seed)
            initial = fill_words(seed, entry["depth"], entry["width"])
            if data_width(bench.table, macro):
                self.models[macro] = model_ecc_macro(bench, macro, faults.get(macro, ()), initial)
            else:
                self.plain[macro] = MacroMemory(bench.mtable[macro], faults=model_faults(faults.get(macro, ())),
                                                initial=initial)

    async def wait_ready(self, macros=None, limit=20_000):
        """Waits for every stall of the macros to be low, as after a repair load."""
        dut = self.bench.dut
        macros = list(range(len(self.bench.table))) if macros is None else macros
        for _ in range(limit):
            await FallingEdge(dut.clk)
            stall = dut.func_stall.value
            if all(_bit(stall, m) == 0 for m in macros):
                return
        self.bench.scoreboard.error(f"func_stall still high after {limit} clk: {stall}")

    def _predict(self, cycle, ops):
        bench = self.bench
        if self.first is None:
            self.first = cycle
        for op in ops:
            macro = op.macro
            delay = flag_delay(bench, macro)
            collision = op.read_addr is not None and op.read_addr == op.write_addr
            if op.read_addr is not None:
                if macro in self.models:
                    model = self.models[macro]
                    if collision:
                        # the macro's own answer, never a flag
                        self.expected.append((cycle, macro, op.read_addr, None, 0, 0))
                    else:
                        result = model.read(op.read_addr)
                        self.expected.append((cycle, macro, op.read_addr, result.data, result.corrected,
                                              result.uncorrectable))
                        event = model.event(op.read_addr, result)
                        if event is not None:
                            self.events.append((cycle + delay, event))
                else:
                    self.expected.append((cycle, macro, op.read_addr, self.plain[macro].read(op.read_addr), 0, 0))
            if op.write_addr is not None:
                if macro in self.models:
                    self.models[macro].write(op.write_addr, op.data)
                else:
                    self.plain[macro].write(op.write_addr, op.data)
            self.last = max(self.last or 0, cycle + delay)

    async def step(self, ops):
        cycle = await self.driver.issue(ops)
        self._predict(cycle, ops)
        return cycle

    def step_now(self, ops):
        cycle = self.driver.drive_now(ops)
        self._predict(cycle, ops)
        return cycle

    def write_op(self, macro, addr, data):
        """A write of an ECC entry carries a random func_mask and random bits from D up, which
        the collar ignores."""
        if macro in self.models:
            d = data_width(self.bench.table, macro)
            mask = self.rng.getrandbits(144)
            data |= self.rng.getrandbits(144 - d) << d
        else:
            mask = (1 << self.bench.table[macro]["width"]) - 1
        return Op(macro, write_addr=addr, data=data, mask=mask)

    def cut(self, cycle, macro):
        """A read whose flag a reset suppresses: no flag, no event, its data not checked, and
        nothing at all when it stalled."""
        delay = flag_delay(self.bench, macro)
        self.events = [(c, e) for c, e in self.events if not (c == cycle + delay and e.macro == macro)]
        stalled = (cycle, macro) in self.driver.stalled
        self.driver.stalled = [s for s in self.driver.stalled if s != (cycle, macro)]
        kept = []
        for entry in self.expected:
            if entry[0] == cycle and entry[1] == macro:
                if not stalled:
                    kept.append((cycle, macro, entry[2], None, 0, 0))
            else:
                kept.append(entry)
        self.expected = kept

    async def write_words(self, words):
        """Writes {macro: {addr: data}}, one word per macro and cycle, func_mask random on the
        ECC entries, where it is not used."""
        queues = {m: list(w.items()) for m, w in words.items()}
        while any(queues.values()):
            ops = [self.write_op(m, *q.pop(0)) for m, q in queues.items() if q]
            await self.step(ops)
        await self.driver.release()

    async def finish(self, what, check_records=True, regs=None):
        """Ends a stream: every read's data and flags against the model, the flags of every
        cycle of the stream against the model's, and the records, whose events are applied
        to the model bank in flag order."""
        bench = self.bench
        score = bench.scoreboard
        await self.driver.release()
        await self.driver.settle()
        await bench.clk_cycles(2)
        reads = sorted(self.driver.take(), key=lambda r: (r.cycle, r.macro))
        expected = sorted(self.expected, key=lambda e: (e[0], e[1]))
        if len(reads) != len(expected):
            score.error(f"{what}: {len(reads)} reads sampled, {len(expected)} issued")
        wrong = 0
        for seen, (cycle, macro, addr, data, corrected, uncorrectable) in zip(reads, expected):
            got = (seen.cycle, seen.macro, seen.addr, seen.corrected, seen.uncorrectable)
            want = (cycle, macro, addr, corrected, uncorrectable)
            if got != want or (data is not None and seen.data != data):
                wrong += 1
                if wrong <= 4:
                    score.error(f"{what}: read of macro {macro} address {addr} issued in cycle {cycle}: data "
                                f"{seen.data if seen.data is None else hex(seen.data)} flags "
                                f"({seen.corrected}, {seen.uncorrectable}), model "
                                f"{data if data is None else hex(data)} ({corrected}, {uncorrectable})")
        if wrong > 4:
            score.error(f"{what}: {wrong} reads differ from the model")
        if self.driver.stalled:
            score.error(f"{what}: requests stalled (cycle, macro) {self.driver.stalled[:4]}")
        if self.first is not None:
            seen_flags = sorted((s.cycle, s.macro, s.corrected, s.uncorrectable)
                                for s in self.monitor.between(self.first, self.last + 1))
            model_flags = sorted((cycle, e.macro, int(e.cls == CLASS_CORRECTED), int(e.cls == CLASS_UNCORRECTABLE))
                                 for cycle, e in self.events)
            score.check_equal(f"{what}: cycles with a flag (cycle, macro, corrected, uncorrectable)", seen_flags,
                              model_flags)
        if self.monitor.unknown:
            score.error(f"{what}: unknown flags in (cycle, macro) {self.monitor.unknown[:4]}")
        replay(self.bank, self.events)
        self._report(self.events)
        self.events = []
        self.expected = []
        self.driver.stalled = []
        self.first = self.last = None
        await bench.clk_cycles(bench.link_stages + 8)
        if check_records:
            regs = regs or EccRegs(bench, apb=self.safety)
            for ctrl in range(bench.num_ctrls):
                await regs.check(ctrl, self.bank[ctrl], what)
            if self.safety:
                for ctrl in range(bench.num_ctrls):
                    await check_report(bench, ctrl, self.reports[ctrl], what)

    def _report(self, events):
        """Cause 3 of the safety build's fault reports, the events of one flag cycle together."""
        by_cycle = {}
        for cycle, event in events:
            by_cycle.setdefault(cycle, []).append(event)
        for cycle in sorted(by_cycle):
            for ctrl, report in enumerate(self.reports):
                report.step(events=[e for e in by_cycle[cycle] if CTRL_OF[e.macro] == ctrl])

    async def clear(self, regs, mask):
        if await regs.clear(mask):
            self.bench.scoreboard.error(f"ECC_CLEAR write of {mask:#x} failed")
        self.bank.step(clear=mask)

    async def safety_clear(self, mask):
        await self.bench.write(REG["SAFETY_CLEAR"], mask)
        for ctrl, report in enumerate(self.reports):
            if (mask >> ctrl) & 1:
                report.step(clear=True)
        await self.bench.clk_cycles(2)


def word_cases(bench, rng, macro, addresses):
    """Data and stuck cells for a handful of addresses of an ECC entry: clean, one data bit,
    one check bit, two bits, three bits and a data bit of another word. Returns
    ({addr: data}, [faults])."""
    d = data_width(bench.table, macro)
    width = bench.table[macro]["width"]
    words = {}
    faults = []
    kinds = [(), (rng.randrange(d),), (rng.randrange(d, width),), tuple(rng.sample(range(width), 2)),
             tuple(rng.sample(range(width), 3)), (rng.randrange(d),)]
    for address, bits in zip(addresses, kinds):
        data = rng.getrandbits(d)
        words[address] = data
        raw = encode(d, data)
        faults += [Fault(FaultKind.STUCK, address, bit, value=((raw >> bit) & 1) ^ 1) for bit in bits]
    return words, faults


def stuck(address, bit, value):
    return Fault(FaultKind.STUCK, address, bit, value=value)


def inverting(bench, macro, address, data, bits):
    """Stuck cells that invert raw bits of the word that data encodes to."""
    raw = encode(data_width(bench.table, macro), data)
    return [stuck(address, bit, ((raw >> bit) & 1) ^ 1) for bit in bits]


async def read_together(owner, reads):
    """Reads {macro: address} issued so that every flag rises in one cycle: a macro with a
    longer path reads earlier."""
    bench = owner.bench
    longest = max(flag_delay(bench, m) for m in reads)
    for lead in range(longest, min(flag_delay(bench, m) for m in reads) - 1, -1):
        ops = [Op(m, read_addr=a) for m, a in reads.items() if flag_delay(bench, m) == lead]
        if ops:
            await owner.step(ops)
        else:
            await owner.driver.release()


# functional reads through the code


@cocotb.test()
async def reads_through_the_code(dut):
    """Owner's writes with random func_mask and reads of every ECC entry with clean words,
    one data bit, one check bit, two and three bits in error, several macros read in one
    cycle and the two-port entry read beside a write: corrected data and flags RL + 1 cycles
    after each read, no flag on the plain macro, and the counts, first event and overflow
    of both controllers against the model."""
    bench = await bring_up(dut)
    rng = bench.rng
    owner = Owner(bench)
    words = {}
    faults = {}
    for macro in ecc_macros(bench.table):
        addresses = rng.sample(range(bench.table[macro]["depth"]), 6)
        words[macro], faults[macro] = word_cases(bench, rng, macro, addresses)
    plain = rng.sample(range(bench.table[F2]["depth"]), 4)
    words[F2] = {a: rng.getrandbits(bench.table[F2]["width"]) for a in plain}
    faults[F2] = [stuck(plain[0], 3, ((words[F2][plain[0]] >> 3) & 1) ^ 1)]
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")

    for round_index in range(4):
        queues = {m: rng.sample(list(w), len(w)) for m, w in words.items()}
        while any(queues.values()):
            ops = []
            for macro, queue in queues.items():
                if queue and rng.random() < 0.7:
                    ops.append(Op(macro, read_addr=queue.pop()))
            if ops:
                await owner.step(ops)
            else:
                await owner.driver.release()
        await owner.finish(f"round {round_index} of reads")

    # the two-port entry: a write and a read of another word in one cycle, then the new word
    targets = list(words[F3])
    for index in range(len(targets)):
        read_addr = targets[index]
        write_addr = targets[(index + 1) % len(targets)]
        data = rng.getrandbits(data_width(bench.table, F3))
        await owner.step([Op(F3, write_addr=write_addr, data=data, mask=rng.getrandbits(144), read_addr=read_addr)])
        await owner.step([Op(F3, read_addr=write_addr)])
    await owner.finish("two-port entry read beside a write")
    bench.log.info("records: %s", [owner.bank[c] for c in range(bench.num_ctrls)])
    bench.finish()


@cocotb.test()
async def reads_with_fault_families(dut):
    """Every static fault family of the SRAM models on the words that the owners write and
    read on ECC entries of both controllers, three random faults per macro and round: the
    reads' data and flags and the records against the model."""
    bench = await bring_up(dut)
    rng = bench.rng
    owner = Owner(bench)
    macros = (F0, F1, F3, F4)
    for round_index in range(4):
        words = {}
        faults = {}
        for macro in macros:
            addresses = rng.sample(range(bench.table[macro]["depth"]), 8)
            words[macro] = {a: rng.getrandbits(data_width(bench.table, macro)) for a in addresses}
            faults[macro] = random_faults(rng, bench.mtable[macro], 3, addresses)
        await owner.set_faults(faults)
        await owner.wait_ready()
        await owner.write_words(words)
        for _ in range(2):
            queues = {m: rng.sample(list(w), len(w)) for m, w in words.items()}
            while any(queues.values()):
                await owner.step([Op(m, read_addr=q.pop()) for m, q in queues.items() if q])
        shown = {m: [(f.kind.name, f.addr_a, f.bit_a, f.addr_v, f.bit_v) for f in fs] for m, fs in faults.items()}
        bench.log.info("round %d: faults %s", round_index, shown)
        await owner.finish(f"fault families, round {round_index}")
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def same_cycle_events(dut):
    """Flags of two macros of one controller in one cycle, for every pair of classes on both
    controllers: both counted, the uncorrectable event taken first and then the lower macro,
    the other setting OVERFLOW; a lone event sets no OVERFLOW, and later events never replace
    the first one."""
    bench = await bring_up(dut)
    rng = bench.rng
    owner = Owner(bench)
    regs = EccRegs(bench)
    pairs = ((F0, F1), (F4, F3))
    words = {}
    faults = {}
    # per macro: address 0 clean, 1 corrected, 2 uncorrectable
    for macro in (F0, F1, F3, F4):
        d = data_width(bench.table, macro)
        width = bench.table[macro]["width"]
        words[macro] = {a: rng.getrandbits(d) for a in (0, 1, 2)}
        faults[macro] = (inverting(bench, macro, 1, words[macro][1], [rng.randrange(width)])
                         + inverting(bench, macro, 2, words[macro][2], rng.sample(range(width), 2)))
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")

    classes = {CLASS_CORRECTED: 1, CLASS_UNCORRECTABLE: 2}
    for first_class in classes:
        for second_class in classes:
            for low, high in pairs:
                ctrl = CTRL_OF[low]
                what = f"controller {ctrl}: macro {low} class {first_class} with macro {high} class {second_class}"
                await owner.clear(regs, 1 << ctrl)
                await read_together(owner, {low: classes[first_class], high: classes[second_class]})
                await owner.finish(what, regs=regs)
                record = owner.bank[ctrl]
                bench.scoreboard.check_equal(f"{what}: both counted", record.corrected + record.uncorrectable, 2)
                bench.scoreboard.check_equal(f"{what}: OVERFLOW", record.overflow, True)

    for low, high in pairs:
        ctrl = CTRL_OF[low]
        await owner.clear(regs, 1 << ctrl)
        await owner.step([Op(high, read_addr=1)])
        await owner.finish(f"controller {ctrl}: one corrected event", regs=regs)
        bench.scoreboard.check_equal(f"controller {ctrl}: OVERFLOW after one event", owner.bank[ctrl].overflow, False)
        await owner.step([Op(low, read_addr=2)])
        await owner.step([Op(high, read_addr=2)])
        await owner.finish(f"controller {ctrl}: uncorrectable events after a corrected first event", regs=regs)
        bench.scoreboard.check_equal(f"controller {ctrl}: first event kept", owner.bank[ctrl].macro, high)
        await owner.clear(regs, 1 << ctrl)
        await owner.finish(f"controller {ctrl}: cleared", regs=regs)
    bench.finish()


@cocotb.test()
async def counts_saturate(dut):
    """Reads of controller 0 held for 65,540 cycles, a corrected one on macro 0 and an
    uncorrectable one on macro 1 with flags in the same cycles: both counts stop at 0xFFFF,
    the uncorrectable event of the first cycle is the first event and OVERFLOW is set."""
    bench = await bring_up(dut, watchdog_cycles=4_000_000)
    rng = bench.rng
    owner = Owner(bench)
    regs = EccRegs(bench)
    words = {F0: {5: rng.getrandbits(32)}, F1: {7: rng.getrandbits(8)}}
    faults = {F0: inverting(bench, F0, 5, words[F0][5], [3]), F1: inverting(bench, F1, 7, words[F1][7], [0, 12])}
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    owner.monitor.stop()
    driver = owner.driver
    held = 65_540
    # macro 1 starts one cycle earlier, so that its flags rise with those of macro 0
    start = await driver.issue([Op(F1, read_addr=7)])
    await driver.issue([Op(F1, read_addr=7), Op(F0, read_addr=5)])
    await ClockCycles(dut.clk, held, rising=False)
    stall = int(dut.func_stall.value)
    driver.release_now()
    end = bench.cycle()
    await driver.settle()
    driver.take()
    await bench.clk_cycles(bench.link_stages + 16)
    f0_event = owner.models[F0].event(5, owner.models[F0].read(5))
    f1_event = owner.models[F1].event(7, owner.models[F1].read(7))
    flag = start + flag_delay(bench, F1)
    flags = [(flag + k, f1_event) for k in range(end - start)]
    flags += [(flag + k, f0_event) for k in range(end - start - 1)]
    bank = replay(RecordBank.for_table(bench.mtable), flags)
    bench.log.info("reads held for %d cycles, model record %s", end - start, bank[0])
    bench.scoreboard.check_equal("stalls at the end of the held reads", stall, 0)
    bench.scoreboard.check_equal("stalled requests", driver.stalled, [])
    await regs.check(0, bank[0], "after the held reads")
    bench.scoreboard.check_equal("model counts", bank[0].count_word(), 0xFFFF_FFFF)
    await regs.clear(1)
    await regs.check(0, ErrorRecord(), "after ECC_CLEAR")
    bench.finish()


@cocotb.test()
async def reads_across_func_rst_n(dut):
    """func_rst_n of the reading controller asserted while an uncorrectable read is in
    flight, for every cycle from the read's edge to the one before its flag, and in the
    cycle of the read itself: no flag rises and nothing is counted. A corrected read whose
    flag rose two cycles before the reset stays counted, and func_rst_n leaves the record as
    it was. An uncorrectable read of the other controller in the cycle of the cut read
    raises its flag and is counted. A read after the repair reload raises its flag again."""
    bench = await bring_up(dut)
    rng = bench.rng
    owner = Owner(bench)
    regs = EccRegs(bench)
    words = {m: {a: rng.getrandbits(data_width(bench.table, m)) for a in (9, 10)} for m in (F0, F1, F3, F4)}
    faults = {
        F0: inverting(bench, F0, 9, words[F0][9], [6, 36]),
        F1: inverting(bench, F1, 9, words[F1][9], [1, 2]) + inverting(bench, F1, 10, words[F1][10], [4]),
        F3: inverting(bench, F3, 9, words[F3][9], [0, 20]) + inverting(bench, F3, 10, words[F3][10], [7]),
        F4: inverting(bench, F4, 9, words[F4][9], [100, 125]),
    }
    others = {F1: F4, F3: F0}
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    for macro in (F1, F3):
        ctrl = CTRL_OF[macro]
        delay = flag_delay(bench, macro)
        for in_flight in range(0, delay):
            what = f"macro {macro}: func_rst_n {in_flight} cycles after the read's cycle"
            await FallingEdge(dut.clk)
            asserted = bench.cycle() + delay + 4
            earlier = asserted - 2 - delay
            cut = asserted - in_flight
            while True:
                cycle = bench.cycle()
                if cycle == earlier:
                    owner.step_now([Op(macro, read_addr=10)])
                elif cycle == cut:
                    owner.step_now([Op(macro, read_addr=9), Op(others[macro], read_addr=9)])
                else:
                    owner.driver.release_now()
                if cycle == asserted:
                    break
                await FallingEdge(dut.clk)
            # asserted before the rising edge of the cycle
            await Timer(700, unit="ps")
            set_func_rst(dut, ALL_CTRL & ~(1 << ctrl))
            await FallingEdge(dut.clk)
            owner.driver.release_now()
            await ClockCycles(dut.clk, 6)
            await Timer(700, unit="ps")
            set_func_rst(dut, ALL_CTRL)
            owner.cut(cut, macro)
            await owner.driver.settle()
            await owner.wait_ready()
            await owner.finish(what, regs=regs)
            await owner.step([Op(macro, read_addr=9)])
            await owner.finish(f"{what}: read after the reload", regs=regs)
    bench.finish()


@cocotb.test()
async def reads_across_rst_n(dut):
    """rst_n asserted for four cycles while the owners read corrected and uncorrectable words
    of both controllers every cycle: every read returns its data and flags as the model
    predicts and no request stalls. The record after the reset holds the last events of the
    stream, with the earliest of them as its first event, none whose flag rose before
    rst_n was released, and at least one."""
    bench = await bring_up(dut)
    await rst_n_stream(bench, 24, 24, (6, 11))
    bench.finish()


@cocotb.test()
async def reads_across_rst_n_safety(dut):
    """The same in the safety build with uncorrectable reads on both controllers: the fault
    report after the reset holds cause 3 of the first uncorrectable event that the record
    kept, and safety_error is high again."""
    bench = await bring_up_safety(dut)
    await rst_n_stream(bench, 16, 32, (5, 9))
    bench.finish()


async def rst_n_stream(bench, depth, length, offsets):
    """Reads of depth words of macros 0 and 4 in every cycle, length cycles in all, with
    rst_n asserted after the read of each offset."""
    rng = bench.rng
    owner = Owner(bench)
    safety = isinstance(bench, SafetyBench)
    regs = EccRegs(bench, apb=safety)
    words = {m: {a: rng.getrandbits(data_width(bench.table, m)) for a in range(depth)} for m in (F0, F4)}
    # macro 0: every even word corrected and, in the safety build, every word 1 mod 4
    # uncorrectable; macro 4: every word 1 mod 3 uncorrectable
    faults = {
        F0: [f for a in range(0, depth, 2) for f in inverting(bench, F0, a, words[F0][a], [a % 39])],
        F4: [f for a in range(1, depth, 3) for f in inverting(bench, F4, a, words[F4][a], [a, a + 60])],
    }
    if safety:
        faults[F0] += [f for a in range(1, depth, 4) for f in inverting(bench, F0, a, words[F0][a], [a, a + 20])]
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    for offset in offsets:
        reset_task = None
        for index in range(length):
            await owner.step([Op(F0, read_addr=index % depth), Op(F4, read_addr=(index * 7) % depth)])
            if index == offset:
                reset_task = cocotb.start_soon(pulse_rst_n(bench, 4))
        asserted, released = await reset_task
        bench.forget_settings()
        events = list(owner.events)
        await owner.finish(f"reads across rst_n at read {offset}", check_records=False)
        for ctrl in (0, 1):
            mine = sorted(((cycle, e) for cycle, e in events if CTRL_OF[e.macro] == ctrl), key=lambda x: x[0])
            seen = ErrorRecord.from_words(*await regs.words(ctrl))
            counted = min(seen.corrected + seen.uncorrectable, len(mine))
            kept = mine[len(mine) - counted:]
            bank = replay(RecordBank.for_table(bench.mtable), kept)
            what = f"controller {ctrl} after rst_n at read {offset}"
            bench.scoreboard.check_equal(f"{what}: record", seen, bank[ctrl])
            early = [cycle for cycle, _ in kept if cycle <= released]
            if early or not counted:
                bench.scoreboard.error(f"{what}: {counted} of {len(mine)} events counted, flags of the kept ones "
                                       f"in cycles {[c for c, _ in kept]}, rst_n released in cycle {released}")
            first_kept = kept[0][0] - released if kept else None
            bench.log.info("%s: rst_n from cycle %d to %d, %d of %d events counted, the first flagged %s cycles "
                           "after the release", what, asserted, released, counted, len(mine), first_kept)
            owner.bank.records[ctrl] = bank[ctrl]
            if safety:
                # the fault report keeps the events that the record kept
                report = FaultReport()
                by_cycle = {}
                for cycle, event in kept:
                    by_cycle.setdefault(cycle, []).append(event)
                for cycle in sorted(by_cycle):
                    report.step(events=by_cycle[cycle])
                await check_report(bench, ctrl, report, what)
                owner.reports[ctrl] = report
        if safety:
            await owner.safety_clear(0x03)


async def pulse_rst_n(bench, cycles):
    """rst_n asserted between edges for cycles rising edges; returns the cycles of the
    assertion and of the release."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    asserted = bench.cycle()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    await Timer(700, unit="ps")
    released = bench.cycle()
    dut.rst_n.value = 1
    return asserted, released


async def func_rst_pulses(bench, ctrls, count, gap):
    """Pulses func_rst_n of ctrls every gap cycles; returns how many pulses began while a
    controller of ctrls was not done."""
    landed = 0
    for _ in range(count):
        await bench.clk_cycles(gap)
        done = int(bench.dut.ctrl_done.value)
        landed += int(any(not (done >> ctrl) & 1 for ctrl in ctrls))
        await bench.resets.pulse_func(ctrl_mask(*ctrls), cycles=5)
    return landed


@cocotb.test()
async def runs_with_func_rst_n(dut):
    """A through-mode run, a single-injection run and a double-injection run over every ECC
    entry and the plain macro with stuck cells, with func_rst_n of both controllers pulsed
    during each: the logs entry by entry, the verdicts and RUN_CYCLES as the model predicts
    without the pulses, and no flag or event from the test reads."""
    bench = await bring_up(dut)
    rng = bench.rng
    owner = Owner(bench)
    regs = EccRegs(bench)
    select = frozenset({F0, F1, F2, F3, F4})
    for mode, bg in ((1, 1), (2, 0), (3, 2)):
        settings = RunSettings(algo=0, bg=bg, select=select, ecc=mode)
        faults = {}
        for macro in sorted(select):
            addresses = bench.addresses(macro)
            width = bench.table[macro]["width"]
            cells = [Fault(FaultKind.STUCK, rng.choice(addresses), rng.randrange(width), value=rng.randint(0, 1))]
            if macro in (F1, F4):
                address = rng.choice(addresses)
                cells += [Fault(FaultKind.STUCK, address, bit, value=rng.randint(0, 1))
                          for bit in rng.sample(range(width), 2)]
            faults[macro] = cells
        result = bench.predict(settings, faults)
        await bench.prepare(settings, faults)
        start = await bench.start_run()
        pulses = cocotb.start_soon(func_rst_pulses(bench, (0, 1), 3, max(40, result.run_cycles // 10)))
        await bench.wait_done()
        landed = await pulses
        if landed < 2:
            bench.scoreboard.error(f"ECC {mode} run: {landed} of 3 func_rst_n pulses fell inside the run")
        seen = await bench.read_results(sorted({CTRL_OF[m] for m in select}))
        bench.scoreboard.compare_result(result, seen)
        bench.check_status(seen, result)
        bench.scoreboard.check_equal(f"ECC {mode} run: flags during the run", owner.monitor.since(start), [])
        for ctrl in (0, 1):
            await regs.check(ctrl, ErrorRecord(), f"ECC {mode} run")
        bench.log.info("ECC %d run: %d entries, RUN_CYCLES %d", mode, sum(len(v) for v in seen["logs"].values()),
                       seen["run_cycles"])
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def reads_during_a_run(dut):
    """The owners of macros 1 and 4 read corrected and uncorrectable words in every cycle
    while a through-mode run with stuck cells tests macros 0 and 3 of the same controllers:
    the run's log, verdicts and RUN_CYCLES are the model's, and so are every read's data and
    flags and both records."""
    bench = await bring_up(dut)
    rng = bench.rng
    owner = Owner(bench)
    words = {m: {a: rng.getrandbits(data_width(bench.table, m)) for a in range(8)} for m in (F1, F4)}
    faults = {}
    for macro in (F1, F4):
        width = bench.table[macro]["width"]
        faults[macro] = [f for a in range(0, 8, 2) for f in inverting(bench, macro, a, words[macro][a],
                                                                      [rng.randrange(width)])]
        faults[macro] += [f for a in range(1, 8, 4) for f in inverting(bench, macro, a, words[macro][a],
                                                                       rng.sample(range(width), 2))]
    for macro in (F0, F3):
        addresses = bench.addresses(macro)
        width = bench.table[macro]["width"]
        faults[macro] = [stuck(rng.choice(addresses), rng.randrange(width), rng.randint(0, 1)) for _ in range(2)]
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")

    settings = RunSettings(algo=0, bg=1, select=frozenset({F0, F3}), ecc=1)
    result = bench.predict(settings, {m: faults[m] for m in (F0, F3)})
    await bench.configure(settings)
    running = [True]

    async def reader():
        index = 0
        while running[0]:
            await owner.step([Op(F1, read_addr=index % 8), Op(F4, read_addr=(index * 3) % 8)])
            index += 1
        return index

    first = bench.cycle()
    task = cocotb.start_soon(reader())
    await bench.clk_cycles(20)
    await bench.start_run()
    await bench.wait_done()
    await bench.clk_cycles(20)
    running[0] = False
    reads = await task
    last = bench.cycle()
    # the reads span the whole run, from the fall of ctrl_done to its rise
    changes = [(cycle, value) for cycle, value in bench.done_events if first <= cycle <= last]
    spans = bool(changes) and changes[0][1] != bench.all_ctrls and changes[-1][1] == bench.all_ctrls
    bench.scoreboard.check_equal(f"ctrl_done falls and rises while the owners read, changes {changes}", spans, True)
    await owner.finish("reads during the run")
    seen = await bench.read_results([0, 1])
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.log.info("%d cycles of reads on two macros, %d log entries, records %s", reads,
                   sum(len(v) for v in seen["logs"].values()), [owner.bank[c] for c in (0, 1)])
    await bench.set_faults({})
    bench.finish()


# registers


async def register_checks(bench, port):
    """Reset values (or the values that absent_clear_bits leaves), ECC_SEL naming absent
    controllers, writes of the read-only registers and the ECC field of RUN_CFG."""
    what = port.name
    score = bench.scoreboard
    for address, name in ((ECC_SEL, "ECC_SEL"), (ECC_COUNT, "ECC_COUNT"), (ECC_EVENT, "ECC_EVENT"),
                          (ECC_ADDR, "ECC_ADDR"), (ECC_CLEAR, "ECC_CLEAR")):
        score.check_equal(f"{what}: {name} before any event", await read(bench, port, address), 0)
    await write(bench, port, ECC_SEL, 1)
    score.check_equal(f"{what}: ECC_SEL written 1", await read(bench, port, ECC_SEL), 1)
    # reserved bits above CTRL are ignored and read 0
    await write(bench, port, ECC_SEL, 0xFFFF_FFF8)
    score.check_equal(f"{what}: ECC_SEL written 0xfffffff8", await read(bench, port, ECC_SEL), 0)
    await write(bench, port, ECC_SEL, 0x0000_0109)
    score.check_equal(f"{what}: ECC_SEL written 0x109", await read(bench, port, ECC_SEL), 1)
    for absent in range(bench.num_ctrls, 8):
        await refused(bench, port, ERR_BAD_VALUE, ECC_SEL, True, absent, f"{what} ECC_SEL naming controller {absent}")
        score.check_equal(f"{what}: ECC_SEL after naming controller {absent}", await read(bench, port, ECC_SEL), 1)
    for address in (ECC_COUNT, ECC_EVENT, ECC_ADDR):
        await refused(bench, port, ERR_READ_ONLY, address, True, 0, f"{what} write of read-only 0x{address:03x}")
    await write(bench, port, ECC_SEL, 0)
    for ecc in (1, 2, 3, 0):
        word = (ecc << RUN_CFG_ECC_SHIFT) | (1 << 2) | (1 << 13)
        await write(bench, port, Reg.RUN_CFG, word)
        score.check_equal(f"{what}: RUN_CFG with ECC {ecc}", await read(bench, port, Reg.RUN_CFG), word)
    bench.forget_settings()


async def absent_clear_bits(bench, port, owner):
    """Events on both controllers, then ECC_CLEAR with the bits of absent controllers only,
    which changes nothing, and with each present controller's bit."""
    regs = EccRegs(bench, apb=port.name == "APB")
    rng = bench.rng
    words = {F1: {3: rng.getrandbits(8)}, F4: {3: rng.getrandbits(120)}}
    faults = {F1: inverting(bench, F1, 3, words[F1][3], [5]), F4: inverting(bench, F4, 3, words[F4][3], [1, 2])}
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.step([Op(F1, read_addr=3), Op(F4, read_addr=3)])
    await owner.finish(f"{port.name}: events on both controllers", regs=regs)
    absent = 0xFF & ~((1 << bench.num_ctrls) - 1)
    await write(bench, port, ECC_CLEAR, absent)
    owner.bank.step(clear=absent)
    for ctrl in range(bench.num_ctrls):
        await regs.check(ctrl, owner.bank[ctrl], f"{port.name}: ECC_CLEAR of absent controllers {absent:#04x}")
    for ctrl in range(bench.num_ctrls):
        await write(bench, port, ECC_CLEAR, 1 << ctrl)
        owner.bank.step(clear=1 << ctrl)
        for other in range(bench.num_ctrls):
            await regs.check(other, owner.bank[other], f"{port.name}: ECC_CLEAR of controller {ctrl}")
    await write(bench, port, ECC_SEL, 0)
    await bench.set_faults({})


@cocotb.test()
async def registers_tap(dut):
    """Production build through the TAP: reset values of the ECC registers, ECC_SEL refused
    with BAD_VALUE for every absent controller and kept, read-only registers refused, the
    ECC field of RUN_CFG read back, and ECC_CLEAR bits of absent controllers ignored."""
    bench = await bring_up(dut)
    owner = Owner(bench)
    await register_checks(bench, TapPort(bench))
    await absent_clear_bits(bench, TapPort(bench), owner)
    bench.finish()


@cocotb.test()
async def registers_apb_and_tap(dut):
    """The same in the safety build over APB and then through the TAP."""
    bench = await bring_up_safety(dut)
    owner = Owner(bench)
    for port in (ApbPort(bench), TapPort(bench)):
        await register_checks(bench, port)
        await absent_clear_bits(bench, port, owner)
    bench.finish()


# the safety build


async def check_report(bench, ctrl, report, what):
    info, where = await bench.fault_record(ctrl)
    bench.scoreboard.check_equal(f"{what}: FAULT_INFO of controller {ctrl}", info, report.info_word())
    bench.scoreboard.check_equal(f"{what}: FAULT_WHERE of controller {ctrl}", where, report.where_word())
    error = (int(bench.dut.safety_error.value) >> ctrl) & 1
    bench.scoreboard.check_equal(f"{what}: safety_error[{ctrl}]", error, int(report.safety_error))


class ErrorWatch:
    """Cycles in which safety_error bits rise, sampled at falling edges of clk."""

    def __init__(self, bench):
        self.bench = bench
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        from cocotb.triggers import ValueChange

        dut = self.bench.dut
        last = int(dut.safety_error.value)
        while True:
            await ValueChange(dut.safety_error)
            await FallingEdge(dut.clk)
            value = dut.safety_error.value
            now = int(value) if value.is_resolvable else 0
            for ctrl in range(8):
                if (now >> ctrl) & 1 and not (last >> ctrl) & 1:
                    self.rises.append((self.bench.cycle(), ctrl))
            last = now

    def rise(self, ctrl, after):
        return next((c for c, k in self.rises if k == ctrl and c >= after), None)


@cocotb.test()
async def uncorrectable_reads_raise_safety_error(dut):
    """Safety build: corrected reads on every ECC entry never raise safety_error; an
    uncorrectable read raises safety_error of its controller within L + 5 cycles of its flag
    with cause 3, its macro and address; later faults leave the record; flags of two macros
    of one controller in one cycle give the uncorrectable event of the lower macro;
    ECC_CLEAR leaves the report and SAFETY_CLEAR the error record as they are, and the error
    record counts every event."""
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    watch = ErrorWatch(bench)
    words = {m: {a: rng.getrandbits(data_width(bench.table, m)) for a in (20, 21, 22)} for m in (F0, F1, F3, F4)}
    faults = {}
    for macro in words:
        width = bench.table[macro]["width"]
        faults[macro] = (inverting(bench, macro, 21, words[macro][21], [rng.randrange(width)])
                         + inverting(bench, macro, 22, words[macro][22], rng.sample(range(width), 2)))
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")

    for macro in (F0, F1, F3, F4):
        await owner.step([Op(macro, read_addr=21)])
        await owner.step([Op(macro, read_addr=20)])
    await owner.finish("corrected reads")
    bench.scoreboard.check_equal("safety_error rises after corrected reads", watch.rises, [])

    limit = bench.link_stages + 5
    delays = []

    async def uncorrectable(macro, what):
        """An uncorrectable read, then a corrected one; checks the rise of safety_error when
        it was low."""
        ctrl = CTRL_OF[macro]
        low = not (int(dut.safety_error.value) >> ctrl) & 1
        issued = await owner.step([Op(macro, read_addr=22)])
        await owner.step([Op(macro, read_addr=21)])
        flag = issued + flag_delay(bench, macro)
        await owner.finish(what)
        if low:
            rise = watch.rise(ctrl, issued)
            delays.append((macro, None if rise is None else rise - flag))
            if rise is None or rise - flag > limit:
                bench.scoreboard.error(f"{what}: safety_error[{ctrl}] rose in cycle {rise}, flag in {flag}, "
                                       f"limit {limit} cycles")

    regs = EccRegs(bench, apb=True)
    for first, second in ((F1, F0), (F4, F3)):
        ctrl = CTRL_OF[first]
        await uncorrectable(first, f"uncorrectable read of macro {first}")
        await uncorrectable(second, f"uncorrectable read of macro {second} after one of macro {first}")
        # each clear leaves the other record as it is
        await owner.clear(regs, 1 << ctrl)
        await owner.finish(f"controller {ctrl} after ECC_CLEAR")
        await owner.safety_clear(1 << ctrl)
        await owner.finish(f"controller {ctrl} after SAFETY_CLEAR")
        await uncorrectable(second, f"uncorrectable read of macro {second} after SAFETY_CLEAR")
        await owner.safety_clear(1 << ctrl)
    bench.log.info("(macro, cycles from the flag to safety_error): %s", delays)

    # flags of two macros of one controller in one cycle
    for low, high in ((F0, F1), (F4, F3)):
        ctrl = CTRL_OF[low]
        for low_addr, high_addr in ((22, 22), (21, 22), (22, 21)):
            await read_together(owner, {low: low_addr, high: high_addr})
            await owner.finish(f"controller {ctrl}: macro {low} address {low_addr} and macro {high} address "
                               f"{high_addr}, flags in one cycle")
            await owner.safety_clear(1 << ctrl)
    await bench.set_faults({})
    bench.finish()


def powerup_faults(bench):
    order = bench.addresses(F0)
    return {F0: [stuck(order[10], 4, 1), stuck(order[30], 35, 0)]}


def expected_report(cause_first, fault, event, same):
    """The fault report after a fault (cause, macro, elem, where) of cause 1 or 2 and an
    uncorrectable event: the event arrived first when cause_first is 3, else the fault
    arrived first or, with same, both in one cycle."""
    report = FaultReport()
    if cause_first == 3:
        report.step(events=[event])
    elif fault[0] == 1:
        report.step(powerup=fault[1:], events=[event] if same else ())
    else:
        report.step(online=fault[1:], events=[event] if same else ())
    return report


@cocotb.test()
async def uncorrectable_read_meets_powerup_fail(dut):
    """Safety build: the power-up run of controller 0 after func_rst_n finds stuck cells on
    macro 0 while the owner of macro 1 reads an uncorrectable word, its flag swept over the
    cycles around the power-up fail. When both faults reach the report in one cycle, which
    safety_error shows by rising once, in the power-up fail's cycle, the record holds cause
    1; when the read's fault comes first, cause 3. Every run's log and results are the
    model's."""
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    watch = ErrorWatch(bench)
    words = {F1: {40: rng.getrandbits(8)}}
    read_faults = {F1: inverting(bench, F1, 40, words[F1][40], [2, 9])}
    cells = powerup_faults(bench)
    await owner.set_faults(read_faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    prediction = run_powerup(bench.mtable, {0}, bench.table.data["budget"], bench.link_stages,
                             {F0: MacroSetup(faults=model_faults(cells[F0]))})
    first = prediction.fault_records()[0]
    fault = (1, first.macro, first.elem, first.where)
    event = EccEvent(F1, CLASS_UNCORRECTABLE, 40, 0)

    async def powerup_round(read_at=None):
        """func_rst_n of controller 0 and the power-up run that follows, with the read issued
        read_at cycles after ctrl_done[0] falls. Returns (fall, issue cycle)."""
        await bench.set_faults({**read_faults, **cells})
        await FallingEdge(dut.clk)
        set_func_rst(dut, ALL_CTRL & ~1)
        await ClockCycles(dut.clk, 4, rising=False)
        set_func_rst(dut, ALL_CTRL)
        fall = None
        for _ in range(20_000):
            await FallingEdge(dut.clk)
            if _bit(dut.ctrl_done.value, 0) == 0:
                fall = bench.cycle()
                break
        if fall is None:
            bench.scoreboard.error("no power-up run after func_rst_n")
            return None, None
        issued = None
        if read_at is not None:
            while bench.cycle() < fall + read_at - 1:
                await FallingEdge(dut.clk)
            issued = await owner.step([Op(F1, read_addr=40)])
            await owner.driver.release()
        await bench.wait_powerup([0], 40_000)
        return fall, issued

    async def end_round(what):
        seen = await bench.read_results([0], method="apb")
        bench.scoreboard.compare_result(prediction.run, seen)
        info, where = await bench.fault_record(0)
        await owner.safety_clear(1)
        await bench.set_faults(read_faults)
        return info, where

    # the power-up fail alone and the read alone place both faults in time
    fall, _ = await powerup_round()
    if fall is None:
        bench.finish()
        return
    info, where = await end_round("power-up fail alone")
    report = expected_report(1, fault, event, False)
    bench.scoreboard.check_equal("power-up fail alone: fault record", (info, where),
                                 (report.info_word(), report.where_word()))
    powerup_delay = watch.rise(0, fall) - fall
    issued = await owner.step([Op(F1, read_addr=40)])
    await owner.finish("uncorrectable read alone", check_records=False)
    read_delay = watch.rise(0, issued) - issued
    await owner.safety_clear(1)
    bench.log.info("safety_error rises %d cycles after ctrl_done falls and %d after the read", powerup_delay,
                   read_delay)

    outcomes = []
    for offset in range(-3, 4):
        fall, issued = await powerup_round(powerup_delay - read_delay + offset)
        if fall is None:
            break
        await owner.finish(f"read {offset} cycles from the power-up fail", check_records=False)
        info, where = await end_round(f"offset {offset}")
        rise = watch.rise(0, fall)
        read_rise = issued + read_delay
        fail_rise = fall + powerup_delay
        same = read_rise == fail_rise
        report = expected_report(3 if read_rise < fail_rise else 1, fault, event, same)
        what = f"read's safety_error {read_rise - fail_rise} cycles from the power-up fail's"
        bench.scoreboard.check_equal(f"{what}: fault record", (info, where), (report.info_word(), report.where_word()))
        bench.scoreboard.check_equal(f"{what}: safety_error rise", rise, min(read_rise, fail_rise))
        outcomes.append((read_rise - fail_rise, info, where))
    bench.log.info("(read's rise from the fail's, FAULT_INFO, FAULT_WHERE): %s", outcomes)
    if not any(o[0] == 0 for o in outcomes):
        bench.scoreboard.error(f"no read met the power-up fail in one cycle: {outcomes}")
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def uncorrectable_read_meets_online_mismatch(dut):
    """Safety build: windows of 16 words on macro 4 with stuck cells in their first word,
    whose mismatch reaches the report when win_req falls, while the owner of macro 3 of the
    same controller reads an uncorrectable word with its flag swept over the cycles around
    the release. Faults of one cycle leave cause 2, an earlier read cause 3."""
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    watch = ErrorWatch(bench)
    online = Online(bench, macros=(F4,))
    words = {F3: {50: rng.getrandbits(16)}}
    read_faults = {F3: inverting(bench, F3, 50, words[F3][50], [3, 18])}
    await owner.set_faults(read_faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    await online.load(F4)
    event = EccEvent(F3, CLASS_UNCORRECTABLE, 50, 0)

    issued = await owner.step([Op(F3, read_addr=50)])
    await owner.finish("uncorrectable read alone", check_records=False)
    read_delay = watch.rise(1, issued) - issued
    await owner.safety_clear(2)
    timing = {}

    async def read_at_release(offset):
        index = len(online.tracker.opened(F4))
        trace = await online.tracker.reach(F4, index, 0)
        if trace is None:
            return None
        release = trace.stall_rise + offline_cycles(16, rl(bench, F4), bench.link_stages)
        target = release + timing["mismatch"] - read_delay + offset
        while bench.cycle() < target - 1:
            await FallingEdge(dut.clk)
        cycle = await owner.step([Op(F3, read_addr=50)])
        await owner.driver.release()
        return cycle

    async def window_round(offset=None):
        start = online.engines[1].positions.get(F4, 0)
        addresses = window_addresses(bench.mtable[F4], start, 16)
        cells = [stuck(addresses[0], 17, 1), stuck(addresses[0], 90, 0)]
        await online.set_faults(F4, cells)
        await bench.set_faults({**read_faults, F4: cells})
        outcome = transparent_window(online.memories[F4], addresses)
        task = cocotb.start_soon(read_at_release(offset)) if offset is not None else None
        trace, window = await online.window(F4, 16)
        issued = await task if task is not None else None
        return trace, window, outcome, issued

    trace, window, outcome, _ = await window_round()
    if trace is None or not outcome.mismatch:
        bench.scoreboard.error(f"window alone: trace {trace}, model mismatch {outcome.mismatch}")
        bench.finish()
        return
    timing["mismatch"] = watch.rise(1, trace.req) - trace.stall_fall
    info, where = await bench.fault_record(1)
    report = expected_report(2, (2, F4, outcome.mismatch_elem, window.start), event, False)
    bench.scoreboard.check_equal("window alone: fault record", (info, where), (report.info_word(), report.where_word()))
    await owner.safety_clear(2)
    bench.log.info("safety_error rises %d cycles after the release and %d after the read", timing["mismatch"],
                   read_delay)

    outcomes = []
    for offset in range(-3, 4):
        trace, window, outcome, issued = await window_round(offset)
        await owner.finish(f"read {offset} cycles from the mismatch", check_records=False)
        if trace is None or issued is None or not outcome.mismatch:
            bench.scoreboard.error(f"offset {offset}: window {trace}, read {issued}, mismatch {outcome.mismatch}")
            continue
        info, where = await bench.fault_record(1)
        rise = watch.rise(1, min(trace.req, issued))
        await owner.safety_clear(2)
        read_rise = issued + read_delay
        window_rise = trace.stall_fall + timing["mismatch"]
        same = read_rise == window_rise
        report = expected_report(3 if read_rise < window_rise else 2, (2, F4, outcome.mismatch_elem, window.start),
                                 event, same)
        what = f"read's safety_error {read_rise - window_rise} cycles from the mismatch's"
        bench.scoreboard.check_equal(f"{what}: fault record", (info, where), (report.info_word(), report.where_word()))
        bench.scoreboard.check_equal(f"{what}: safety_error rise", rise, min(read_rise, window_rise))
        outcomes.append((read_rise - window_rise, info, where))
    bench.log.info("(read's rise from the mismatch's, FAULT_INFO, FAULT_WHERE): %s", outcomes)
    if not any(o[0] == 0 for o in outcomes):
        bench.scoreboard.error(f"no read met the mismatch in one cycle: {outcomes}")
    online.tracker.stop()
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def two_port_collision(dut):
    """Safety build: on the two-port ECC entry a functional read and a write of the same
    address in one cycle, over words with one and with two bits in error, raise no flag and
    leave the record and safety_error as they were. A write and a read of different
    addresses in one cycle and the reads that follow raise their flags as usual."""
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    words = {F3: {a: rng.getrandbits(16) for a in (30, 31, 32)}}
    faults = {F3: inverting(bench, F3, 30, words[F3][30], [5]) + inverting(bench, F3, 31, words[F3][31], [1, 21])}
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    for address in (30, 31, 30, 31):
        data = rng.getrandbits(16)
        await owner.step([Op(F3, write_addr=address, data=data, mask=rng.getrandbits(144), read_addr=address)])
        await owner.finish(f"read and write of address {address} in one cycle")
    # the original words again, so that address 30 reads corrected and 31 uncorrectable
    await owner.write_words({F3: {30: words[F3][30], 31: words[F3][31]}})
    await owner.step([Op(F3, write_addr=32, data=rng.getrandbits(16), read_addr=30)])
    await owner.step([Op(F3, write_addr=30, data=words[F3][30], read_addr=31)])
    await owner.step([Op(F3, read_addr=30)])
    await owner.finish("reads beside writes of other words")
    bench.scoreboard.check_equal("fault report after the uncorrectable read", owner.reports[1].cause, 3)
    await owner.safety_clear(0x02)
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def online_window_on_ecc_entries(dut):
    """Safety build: windows of 1, 16 and 64 words on ECC entries of both read latencies,
    over raw contents that are mostly not code words and with a stuck cell: the model's
    window operations on the raw words, every raw word restored, no flag and no event, the
    exact offline time and at most 16W + 32 cycles."""
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    regs = EccRegs(bench, apb=True)
    online = Online(bench, macros=(F1, F4))
    figures = []
    for macro in (F4, F1):
        await online.load(macro)
        ctrl = CTRL_OF[macro]
        for words in (1, 16, 64):
            for faulty in (False, True):
                engine = online.engines[ctrl]
                start = engine.positions.get(macro, 0)
                length = min(words, bench.table[macro]["depth"] - start)
                addresses = window_addresses(bench.mtable[macro], start, length)
                faults = []
                if faulty:
                    faults = [stuck(rng.choice(addresses), rng.randrange(bench.table[macro]["width"]),
                                    rng.randint(0, 1))]
                what = f"macro {macro} W {words} at {start}{' with a stuck cell' if faulty else ''}"
                await online.set_faults(macro, faults)
                outcome = transparent_window(online.memories[macro], addresses)
                flags_before = len(owner.monitor.samples)
                trace, expected = await online.window(macro, words)
                if trace is None:
                    continue
                online.check_ops(trace, macro, expected, outcome, what)
                online.check_offline(trace, macro, expected.length, what)
                limit = offline_limit(expected.length)
                if trace.offline is None or trace.offline > limit:
                    bench.scoreboard.error(f"{what}: offline {trace.offline} clk, limit {limit}")
                figures.append((macro, rl(bench, macro), words, expected.length, trace.offline, limit))
                await online.check_contents(macro, addresses, what)
                bench.scoreboard.check_equal(f"{what}: flags", owner.monitor.samples[flags_before:], [])
                for record_ctrl in (0, 1):
                    await regs.check(record_ctrl, ErrorRecord(), what)
                if outcome.mismatch:
                    await bench.write(REG["SAFETY_CLEAR"], 1 << ctrl)
                await online.set_faults(macro, [])
    bench.log.info("(macro, RL, W, words, offline, limit): %s", figures)
    online.tracker.stop()
    await bench.set_faults({})
    bench.finish()


async def read_until_stall(owner, macro, addresses):
    """Reads the addresses in turn, one per cycle, until func_stall of the macro is high at
    a falling edge; returns the number of reads performed."""
    dut = owner.bench.dut
    count = 0
    while True:
        await FallingEdge(dut.clk)
        if _bit(dut.func_stall.value, macro) != 0:
            owner.driver.release_now()
            return count
        owner.step_now([Op(macro, read_addr=addresses[count % len(addresses)])])
        count += 1


@cocotb.test()
async def reads_at_the_stall_rise(dut):
    """Safety build: the owner reads corrected words of an ECC entry in every cycle until
    func_stall rises for an online window, and again until it rises for the test mode of a
    run: every read performed, the one on the last edge before the rise included, returns
    its data and flag RL + 1 cycles later and is counted, and the run's results are the
    model's."""
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    online = Online(bench, macros=(F1, F4))
    for macro in (F1, F4):
        start = online.engines[CTRL_OF[macro]].positions.get(macro, 0)
        window = set(window_addresses(bench.mtable[macro], start, 16))
        addresses = [a for a in range(bench.table[macro]["depth"]) if a not in window][:8]
        d = data_width(bench.table, macro)
        words = {macro: {a: rng.getrandbits(d) for a in addresses}}
        faults = {macro: [f for a in addresses
                          for f in inverting(bench, macro, a, words[macro][a], [rng.randrange(d)])]}
        await owner.set_faults(faults)
        await owner.wait_ready()
        await owner.write_words(words)
        await owner.finish(f"macro {macro}: writes")

        task = cocotb.start_soon(read_until_stall(owner, macro, addresses))
        trace, _ = await online.window(macro, 16)
        count = await task
        bench.log.info("macro %d: %d reads before the window's stall rose in cycle %s", macro, count,
                       trace.stall_rise if trace else None)
        await owner.finish(f"macro {macro}: reads up to the window")

        settings = RunSettings(algo=0, bg=1, select=frozenset({macro}))
        result = bench.predict(settings, faults)
        await bench.configure_apb(settings)
        task = cocotb.start_soon(read_until_stall(owner, macro, addresses))
        await bench.clk_cycles(40)
        await bench.write(REG["RUN_CTRL"], 1)
        count = await task
        await bench.wait_done()
        await owner.finish(f"macro {macro}: reads up to the run's test mode")
        seen = await bench.read_results([CTRL_OF[macro]])
        bench.scoreboard.compare_result(result, seen)
        bench.log.info("macro %d: %d reads before the run's stall rose, %d log entries", macro, count,
                       len(seen["logs"][CTRL_OF[macro]]))
    online.tracker.stop()
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def clear_near_events(dut):
    """Safety build: ECC_CLEAR written over APB with its setup phase swept over the cycles
    around a burst of corrected events and one uncorrectable event of controller 0. For one
    fixed skew between the clear and the events, the same for every offset, each outcome is
    the model's record, where events reaching the record in the cycle of the clear are kept;
    the sweep runs from every event kept to none kept. The skew keeps every event flagged
    in the cycles of the write and clears every one flagged L + 5 cycles before them."""
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    regs = EccRegs(bench, apb=True)
    words = {F0: {a: rng.getrandbits(32) for a in range(8)}, F1: {12: rng.getrandbits(8)}}
    faults = {F0: [f for a in range(8) for f in inverting(bench, F0, a, words[F0][a], [a + 1])],
              F1: inverting(bench, F1, 12, words[F1][12], [0, 1])}
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    await regs.clear(1)
    owner.bank.step(clear=1)

    outcomes = []
    span = bench.link_stages + 24
    for offset in range(-6, span):
        await regs.clear(1)
        await bench.clk_cycles(8)
        await FallingEdge(dut.clk)
        base = bench.cycle() + 4
        clear_task = cocotb.start_soon(apb_write_when(bench, base + offset, ECC_CLEAR, 1))
        flags = []
        while bench.cycle() < base - 1:
            await FallingEdge(dut.clk)
        for index in range(8):
            ops = [Op(F0, read_addr=index)]
            if index == 2:
                ops.append(Op(F1, read_addr=12))
            cycle = owner.step_now(ops)
            await FallingEdge(dut.clk)
        owner.driver.release_now()
        ready = await clear_task
        flags = list(owner.events)
        await owner.finish(f"clear at offset {offset}", check_records=False)
        seen = ErrorRecord.from_words(*await regs.words(0))
        outcomes.append((offset, ready, flags, seen))
        bench.log.debug("offset %d: clear ready at %d, %s", offset, ready, seen)

    fits = []
    for skew in range(-10, span + 30):
        good = True
        for offset, ready, flags, seen in outcomes:
            bank = replay(RecordBank.for_table(bench.mtable), flags, [(ready, 1)], skew=skew)
            if bank[0] != seen:
                good = False
                break
        if good:
            fits.append(skew)
    counts = [o[3].corrected + o[3].uncorrectable for o in outcomes]
    bench.log.info("counts kept by offset %s, skews that fit every outcome %s", counts, fits)
    if not fits:
        bench.scoreboard.error(f"no single skew between the clear and the events explains every outcome: "
                               f"{[(o[0], o[3]) for o in outcomes]}")
    if max(counts) != 9 or min(counts) != 0:
        bench.scoreboard.error(f"the sweep did not run from every event kept to none: {counts}")
    # the write executes in one of the three cycles of its transfer, which ends in the cycle
    # noted as ready: flags from that cycle on are kept and flags L + 5 or more cycles before
    # its first cycle are cleared, so the skew is 0 to L + 6, with one cycle more on each side
    # for the edge that ends the transfer
    low, high = -1, bench.link_stages + 7
    if fits and not any(low <= skew <= high for skew in fits):
        bench.scoreboard.error(f"skews {fits} outside {low} to {high}: an event flagged in the cycle of the clear "
                               f"was lost or one flagged L + 5 cycles before it was kept")
    await bench.set_faults({})
    bench.finish()
