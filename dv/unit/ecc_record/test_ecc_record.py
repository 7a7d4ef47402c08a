import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

NUM_MACROS = 20
# ecc entries of each controller in macro order; macros 1, 5 and 19 have no ecc
CTRL_MACROS = ([m for m in range(18) if m not in (1, 5)], [18])
COUNT_MAX = 0xFFFF
CLASS_CORRECTED, CLASS_UNCORRECTABLE = 1, 2

# gmb_ecc_record_t from its lowest bit: syndrome, addr, macro, class, overflow, valid,
# uncorrectable, corrected
FIELDS = (("syndrome", 9), ("addr", 14), ("macro", 7), ("ecc_class", 2), ("overflow", 1),
          ("valid", 1), ("uncorrectable", 16), ("corrected", 16))
RECORD_W = sum(width for _, width in FIELDS)


class Record:
    """Functional error record of one controller as the specification gives it."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.corrected = self.uncorrectable = 0
        self.valid = self.overflow = 0
        self.ecc_class = self.macro = self.addr = self.syndrome = 0

    def take(self, clear, events):
        """One clk cycle: a clear, then the events that reach the record in that cycle,
        each (macro, uncorrectable, addr, syndrome)."""
        if clear:
            self.clear()
        if not events:
            return
        uncorrectable = [event for event in events if event[1]]
        corrected = [event for event in events if not event[1]]
        self.corrected = min(COUNT_MAX, self.corrected + len(corrected))
        self.uncorrectable = min(COUNT_MAX, self.uncorrectable + len(uncorrectable))
        if self.valid:
            self.overflow = 1
            return
        first = min(uncorrectable or corrected)
        self.valid = 1
        self.ecc_class = CLASS_UNCORRECTABLE if first[1] else CLASS_CORRECTED
        self.macro, _, self.addr, self.syndrome = first
        if len(events) > 1:
            self.overflow = 1

    def fields(self):
        return {name: getattr(self, name) for name, _ in FIELDS}


def unpack(value):
    fields, shift = {}, 0
    for name, width in FIELDS:
        fields[name] = value >> shift & ((1 << width) - 1)
        shift += width
    return fields


class Bench:
    """Drives one cycle of events and clears at a time and checks both records after every
    edge. Events driven in cycle t reach the record at the edge that ends cycle t + 1."""

    def __init__(self, dut):
        self.dut = dut
        self.model = [Record(), Record()]
        self.pending = [[], []]
        self.fault = [None, None]
        self.cycles = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2352, unit="ps").start())
        self.drive({}, (0, 0))
        dut.rst_n.value = 0
        await Timer(5000, unit="ps")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive(self, events, clear):
        dut = self.dut
        valid = uncorrectable = addr = syndrome = 0
        for macro, (is_uncorrectable, address, value) in events.items():
            valid |= 1 << macro
            uncorrectable |= int(is_uncorrectable) << macro
            addr |= address << (14 * macro)
            syndrome |= value << (9 * macro)
        dut.event_valid.value = valid
        dut.event_uncorrectable.value = uncorrectable
        dut.event_addr.value = addr
        dut.event_syndrome.value = syndrome
        dut.clear.value = clear[0] | clear[1] << 1

    def check(self):
        dut = self.dut
        records = int(dut.rec.value)
        fault_valid = int(dut.fault_valid.value)
        for ctrl in (0, 1):
            got = unpack(records >> (RECORD_W * ctrl))
            want = self.model[ctrl].fields()
            assert got == want, f"cycle {self.cycles} controller {ctrl}: {got} != {want}"
            fault = self.fault[ctrl]
            assert (fault_valid >> ctrl & 1) == int(fault is not None), \
                f"cycle {self.cycles} controller {ctrl}: fault valid"
            if fault is not None:
                macro = int(dut.fault_macro.value) >> (7 * ctrl) & 0x7F
                address = int(dut.fault_addr.value) >> (14 * ctrl) & 0x3FFF
                assert (macro, address) == fault, f"cycle {self.cycles} controller {ctrl}: fault"

    async def cycle(self, events=None, clear=(0, 0)):
        events = events or {}
        await FallingEdge(self.dut.clk)
        self.check()
        self.drive(events, clear)
        await RisingEdge(self.dut.clk)
        for ctrl in (0, 1):
            self.model[ctrl].take(clear[ctrl], self.pending[ctrl])
            mine = sorted((macro, int(unc), addr, syn) for macro, (unc, addr, syn) in events.items()
                          if macro in CTRL_MACROS[ctrl])
            self.pending[ctrl] = mine
            uncorrectable = [event for event in mine if event[1]]
            self.fault[ctrl] = (uncorrectable[0][0], uncorrectable[0][2]) if uncorrectable else None
        self.cycles += 1

    async def idle(self, count):
        for _ in range(count):
            await self.cycle()

    async def reset(self):
        """rst_n asserted between two edges while events are in flight."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check()
        await Timer(300, unit="ps")
        dut.rst_n.value = 0
        self.drive({}, (0, 0))
        await Timer(100, unit="ps")
        for ctrl in (0, 1):
            self.model[ctrl].clear()
            self.pending[ctrl] = []
            self.fault[ctrl] = None
        self.check()
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.check()
        dut.rst_n.value = 1


def event(unc, addr=0, syndrome=0):
    return (unc, addr, syndrome)


@cocotb.test()
async def test_both_classes_in_one_cycle(dut):
    """A corrected event on a lower macro and an uncorrectable one on a higher macro in
    one cycle: both counted, the uncorrectable one taken, overflow set."""
    bench = Bench(dut)
    await bench.start()
    await bench.idle(3)
    await bench.cycle({2: event(0, 0x123, 0x0B), 4: event(1, 0x2AA, 0x1C)})
    await bench.idle(3)
    rec = bench.model[0]
    assert (rec.corrected, rec.uncorrectable, rec.valid, rec.overflow) == (1, 1, 1, 1)
    assert (rec.ecc_class, rec.macro, rec.addr, rec.syndrome) == (CLASS_UNCORRECTABLE, 4, 0x2AA, 0x1C)
    assert bench.model[1].valid == 0


@cocotb.test()
async def test_lowest_macro_of_a_class(dut):
    """Two corrected events: the lower macro is taken. One event alone sets no overflow."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycle({9: event(0, 7, 3), 3: event(0, 8, 5)})
    await bench.idle(3)
    assert (bench.model[0].macro, bench.model[0].overflow) == (3, 1)
    await bench.cycle(clear=(1, 0))
    await bench.idle(2)
    await bench.cycle({17: event(1, 0x3FFF, 0x1FF)})
    await bench.idle(3)
    rec = bench.model[0]
    assert (rec.valid, rec.overflow, rec.macro, rec.addr, rec.syndrome) == (1, 0, 17, 0x3FFF, 0x1FF)
    await bench.cycle({18: event(0, 5, 1)})
    await bench.idle(3)
    assert (bench.model[1].valid, bench.model[1].macro, bench.model[1].overflow) == (1, 18, 0)
    assert bench.model[0].corrected == 0


@cocotb.test()
async def test_overflow_after_first_event(dut):
    """An event after the first sets overflow and leaves the first event."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycle({6: event(0, 0x10, 0x07)})
    await bench.idle(4)
    assert (bench.model[0].valid, bench.model[0].overflow) == (1, 0)
    await bench.cycle({0: event(1, 0x20, 0x11)})
    await bench.idle(4)
    rec = bench.model[0]
    assert (rec.overflow, rec.macro, rec.ecc_class, rec.uncorrectable) == (1, 6, CLASS_CORRECTED, 1)


@cocotb.test()
async def test_clear_in_the_cycle_of_an_event(dut):
    """A clear in the cycle in which events reach the record leaves them recorded."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycle({7: event(0, 1, 1)})
    await bench.idle(3)
    await bench.cycle({8: event(1, 0x55, 0x33), 10: event(1, 0x66, 0x44)})
    # the events of the last cycle reach the record with this clear
    await bench.cycle(clear=(1, 0))
    await bench.idle(3)
    rec = bench.model[0]
    assert (rec.corrected, rec.uncorrectable, rec.valid, rec.overflow) == (0, 2, 1, 1)
    assert (rec.macro, rec.addr) == (8, 0x55)
    # a clear in a cycle without events empties the record
    await bench.cycle(clear=(1, 1))
    await bench.idle(3)
    assert bench.model[0].fields() == Record().fields()


@cocotb.test()
async def test_saturation(dut):
    """Sixteen events per cycle saturate both counts at 0xFFFF."""
    bench = Bench(dut)
    await bench.start()
    every = {macro: event(index % 2, macro, index) for index, macro in enumerate(CTRL_MACROS[0])}
    for _ in range(COUNT_MAX // 8 + 2):
        await bench.cycle(every)
    await bench.idle(3)
    rec = bench.model[0]
    assert (rec.corrected, rec.uncorrectable) == (COUNT_MAX, COUNT_MAX)
    await bench.cycle({0: event(0)})
    await bench.idle(3)
    await bench.cycle(clear=(1, 0))
    await bench.idle(3)
    assert bench.model[0].corrected == 0


@cocotb.test()
async def test_reset_with_events_in_flight(dut):
    """rst_n clears the record and loses the events still in the pipeline."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycle({2: event(1, 9, 9), 18: event(0, 4, 4)})
    await bench.idle(3)
    await bench.cycle({3: event(0, 1, 2), 18: event(1, 3, 4)})
    await bench.reset()
    await bench.idle(4)
    assert bench.model[0].valid == 0 and bench.model[1].valid == 0
    await bench.cycle({4: event(0, 6, 6)})
    await bench.idle(3)
    assert (bench.model[0].valid, bench.model[0].macro) == (1, 4)


@cocotb.test()
async def test_random(dut):
    """Random events on every ecc entry of both controllers and random clears."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(7)
    macros = CTRL_MACROS[0] + CTRL_MACROS[1]
    for _ in range(3000):
        density = rng.choice((0.0, 0.05, 0.3, 0.9))
        events = {macro: event(rng.random() < 0.4, rng.getrandbits(14), rng.getrandbits(9))
                  for macro in macros if rng.random() < density}
        clear = (int(rng.random() < 0.05), int(rng.random() < 0.05))
        await bench.cycle(events, clear)
    await bench.idle(3)
