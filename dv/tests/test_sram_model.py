import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402

import model  # noqa: E402
from env.clocks import CLK_PERIOD_PS, start_clk  # noqa: E402
from env.faults import PORT_KINDS, Fault, FaultKind, FaultPort  # noqa: E402
from env.functional import _field  # noqa: E402
from env.repair import pack_spare_stuck  # noqa: E402
from env.simulator import four_state_only, two_state  # noqa: E402
from env.table import load_table  # noqa: E402

TABLES = ("small", "twoport")
DATA_W = 144
ADDR_W = 14


class Pins:
    def __init__(self, dut, count):
        self.dut = dut
        self.count = count
        self.clear()

    def clear(self):
        self.ce = [0] * self.count
        self.we = [0] * self.count
        self.addr = [0] * self.count
        self.wdata = [0] * self.count
        self.mask = [0] * self.count
        self.re = [0] * self.count
        self.raddr = [0] * self.count

    def drive(self):
        def pack(values, width):
            return sum((v & ((1 << width) - 1)) << (i * width) for i, v in enumerate(values))

        self.dut.mem_ce.value = pack(self.ce, 1)
        self.dut.mem_we.value = pack(self.we, 1)
        self.dut.mem_addr.value = pack(self.addr, ADDR_W)
        self.dut.mem_wdata.value = pack(self.wdata, DATA_W)
        self.dut.mem_mask.value = pack(self.mask, DATA_W)
        self.dut.mem_re.value = pack(self.re, 1)
        self.dut.mem_raddr.value = pack(self.raddr, ADDR_W)


def now():
    return int(get_sim_time("ps")) // CLK_PERIOD_PS


def drive_repair(dut, repairs, count):
    row_en = row_addr = col_en = col_addr = 0
    for macro, repair in repairs.items():
        for k, row in enumerate(repair.rows):
            row_en |= 1 << (2 * macro + k)
            row_addr |= row << (14 * (2 * macro + k))
        for k, bit in enumerate(repair.cols):
            col_en |= 1 << (2 * macro + k)
            col_addr |= bit << (8 * (2 * macro + k))
    dut.mem_spare_row_en.value = row_en
    dut.mem_spare_row_addr.value = row_addr
    dut.mem_spare_col_en.value = col_en
    dut.mem_spare_col_addr.value = col_addr


async def setup(dut):
    table = load_table(TABLES)
    start_clk(dut)
    dut.tb_check_en.value = 0
    pins = Pins(dut, len(table))
    pins.drive()
    drive_repair(dut, {}, len(table))
    port = FaultPort(dut)
    await FallingEdge(dut.clk)
    dut.tb_check_en.value = 1
    return table, model.Table.load(table.path), pins, port


def ports_of(table, index):
    return table[index].get("ports", 1)


def random_fault(rng, macro, window, ports=1, kinds=None):
    if kinds is not None:
        kind = FaultKind(rng.choice(kinds))
    else:
        kind = FaultKind(rng.randint(1, 13 if ports == 2 else 11))
    return Fault(
        kind,
        addr_a=rng.choice(window),
        bit_a=rng.randrange(macro.width),
        addr_v=rng.choice(window),
        bit_v=rng.randrange(macro.width),
        value=rng.randint(0, 1),
        cycles=rng.randint(5, 60),
    )


# the check that rdata is X outside its read cycle needs four-state values: a model that
# drove stale data there would pass on a two-state simulator
@cocotb.test()
@four_state_only("rdata outside its read cycle is checked to be X")
async def read_latency_and_x(dut):
    """A read returns its word RL - 1 edges after it is sampled, for one cycle, and X otherwise.
    A two-port macro reads on its read port, and ce without we reads nothing there."""
    table, _, pins, port = await setup(dut)
    for macro in range(len(table)):
        width = table[macro]["width"]
        latency = table[macro]["read_latency"]
        two_port = ports_of(table, macro) == 2
        await port.fill(macro, 0)
        word = (0x5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A >> 3) & ((1 << width) - 1)
        await FallingEdge(dut.clk)
        pins.ce[macro], pins.we[macro], pins.addr[macro] = 1, 1, 7
        pins.wdata[macro], pins.mask[macro] = word, (1 << DATA_W) - 1
        pins.drive()
        await FallingEdge(dut.clk)
        pins.we[macro] = 0
        if two_port:
            pins.re[macro], pins.raddr[macro] = 1, 7
        pins.drive()
        await FallingEdge(dut.clk)
        pins.ce[macro] = 0
        pins.re[macro] = 0
        pins.drive()
        seen = []
        for _ in range(3):
            seen.append(_field(dut.mem_rdata.value, macro, DATA_W))
            await FallingEdge(dut.clk)
        expected = [None] * 3
        expected[latency - 1] = word
        assert seen == expected, f"macro {macro} RL {latency}: seen {seen}, expected {expected}"
        if not two_port:
            continue
        pins.ce[macro], pins.addr[macro] = 1, 7
        pins.drive()
        await FallingEdge(dut.clk)
        pins.ce[macro] = 0
        pins.drive()
        seen = []
        for _ in range(3):
            seen.append(_field(dut.mem_rdata.value, macro, DATA_W))
            await FallingEdge(dut.clk)
        assert seen == [None] * 3, f"macro {macro}: ce without we read {seen}"


class Stream:
    """Random requests on every macro of the table, checked against the Python memory."""

    def __init__(self, dut, table, mtable, pins, port):
        self.dut = dut
        self.table = table
        self.mtable = mtable
        self.pins = pins
        self.port = port

    async def load(self, rng, with_faults, with_repair, kinds=None, window_size=16):
        """Fills every macro, loads random faults and spares into the models and the memories."""
        table, mtable = self.table, self.mtable
        self.rng = rng
        self.memories = {}
        self.windows = {}
        self.port_pairs = {}
        repairs = {}
        for index in range(len(table)):
            macro = mtable[index]
            ports = ports_of(table, index)
            base = rng.randrange(0, macro.depth - window_size)
            window = list(range(base, base + window_size))
            self.windows[index] = window
            faults = []
            if with_faults:
                faults = [random_fault(rng, macro, window, ports, kinds) for _ in range(rng.randint(1, 6))]
            # overlapping decoder faults on one address are not part of the semantics
            seen = set()
            faults = [
                f for f in faults
                if f.kind not in (FaultKind.AD_ALIAS, FaultKind.AD_MULTI) or not (f.addr_a in seen or seen.add(f.addr_a))
            ]
            self.port_pairs[index] = [f for f in faults if f.kind in PORT_KINDS and f.addr_a != f.addr_v]
            rows = cols = ()
            if with_repair:
                rows = tuple(sorted({macro.physical(a)[0] for a in rng.sample(window, macro.spare_rows)}))
                cols = tuple(sorted(rng.sample(range(macro.width), macro.spare_cols)))
            repairs[index] = model.Repair(rows=rows, cols=cols)
            fill = rng.getrandbits(macro.width)
            await self.port.fill(index, fill)
            await self.port.program(index, faults)
            self.memories[index] = model.MacroMemory(
                macro,
                faults=[model.Fault(**f.as_dict()) for f in faults],
                initial=fill,
                repair=repairs[index],
                ports=ports,
            )
        drive_repair(self.dut, repairs, len(table))

    def single_port(self, index, edge, pending):
        rng, pins, macro = self.rng, self.pins, self.mtable[index]
        address = rng.choice(self.windows[index])
        pins.ce[index] = 1
        pins.addr[index] = address
        if rng.random() < 0.45:
            data = rng.getrandbits(macro.width)
            pins.we[index] = 1
            pins.wdata[index] = data
            pins.mask[index] = (1 << DATA_W) - 1
            self.memories[index].write(address, data, edge)
            return 0
        try:
            value = self.memories[index].read(address, edge)
        except model.UndefinedRead:
            value = None
        pending.append((index, edge + macro.read_latency - 1, value))
        return 1

    def two_port(self, index, edge, pending):
        """A write, a read or both in one cycle; ce without we and a read address without re
        carry noise that the model must ignore."""
        rng, pins, macro = self.rng, self.pins, self.mtable[index]
        memory = self.memories[index]
        window = self.windows[index]
        write = rng.random() < 0.5
        read = not write or rng.random() < 0.6
        write_address = rng.choice(window)
        read_address = rng.choice(window)
        pairs = self.port_pairs[index]
        if pairs and rng.random() < 0.25:
            fault = rng.choice(pairs)
            write, read = True, True
            write_address, read_address = fault.addr_a, fault.addr_v
        elif write and read and rng.random() < 0.05:
            read_address = write_address
        data = rng.getrandbits(macro.width)
        mask = None if rng.random() < 0.75 else rng.getrandbits(macro.width)

        pins.ce[index] = int(write or rng.random() < 0.3)
        pins.we[index] = int(write)
        pins.addr[index] = write_address
        pins.wdata[index] = data
        pins.mask[index] = (1 << DATA_W) - 1 if mask is None else mask
        pins.re[index] = int(read)
        pins.raddr[index] = read_address

        value = None
        try:
            if write and read:
                value = memory.read_write(read_address, write_address, data, edge, mask)
            elif write:
                memory.write_masked(write_address, data, macro.width_mask if mask is None else mask, edge)
            else:
                value = memory.read(read_address, edge)
        except model.UndefinedRead:
            value = None
        if not read:
            return 0
        pending.append((index, edge + macro.read_latency - 1, value))
        return 1

    async def run(self, operations, label):
        dut, table, pins, rng = self.dut, self.table, self.pins, self.rng
        pending = []
        mismatches = []
        reads = 0
        for _ in range(operations):
            await FallingEdge(dut.clk)
            edge = now()
            for index, expected_at, expected in [p for p in pending if p[1] == edge - 1]:
                got = _field(dut.mem_rdata.value, index, DATA_W)
                if expected is None:
                    # a two-state simulator has no X to compare
                    if got is not None and not two_state():
                        mismatches.append(f"macro {index} cycle {expected_at}: expected X bits, seen {got:#x}")
                elif got != expected:
                    mismatches.append(f"macro {index} cycle {expected_at}: expected {expected:#x}, seen {got}")
            pending = [p for p in pending if p[1] >= edge]
            pins.clear()
            for index in range(len(table)):
                if rng.random() < 0.3:
                    continue
                if ports_of(table, index) == 2:
                    reads += self.two_port(index, edge, pending)
                else:
                    reads += self.single_port(index, edge, pending)
            pins.drive()
        pins.clear()
        pins.drive()
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut._log.info("%s: %d reads compared, %d mismatches", label, reads, len(mismatches))
        return mismatches


async def random_ops(dut, seed, with_faults, with_repair, operations=1500):
    stream = Stream(dut, *(await setup(dut)))
    await stream.load(random.Random(seed), with_faults, with_repair)
    mismatches = await stream.run(operations, "random")
    assert not mismatches, f"{len(mismatches)} mismatches, first: {mismatches[:5]}"


@cocotb.test()
async def random_fault_free(dut):
    await random_ops(dut, 11, False, False)


@cocotb.test()
async def random_faults(dut):
    await random_ops(dut, 12, True, False, operations=3000)


# spare rows and columns start unknown in the model, and a read of one that was never
# written is expected to be X
@cocotb.test()
@four_state_only("a spare read before its first write is expected to be X")
async def random_faults_repaired(dut):
    await random_ops(dut, 13, True, True, operations=3000)


@cocotb.test()
async def every_kind_in_a_small_window(dut):
    """One fault kind at a time on four words of every macro, so that most two-port cycles
    write and read neighbouring faulty cells together. A single-port macro ignores kinds
    12 and 13 and its read port."""
    stream = Stream(dut, *(await setup(dut)))
    rng = random.Random(14)
    mismatches = []
    for kind in range(1, 14):
        await stream.load(rng, True, False, kinds=(kind,), window_size=4)
        mismatches += await stream.run(400, FaultKind(kind).name)
    assert not mismatches, f"{len(mismatches)} mismatches, first: {mismatches[:5]}"


@cocotb.test()
async def port_faults_by_hand(dut):
    """Kinds 12 and 13 on every macro with values worked out by hand: bit 1 of word 2 reads
    inverted while word 1 is written, bit 1 of word 4 is inverted after a read of it while
    word 3 is written. A single-port macro ignores both and its read port."""
    table, _, pins, port = await setup(dut)
    drive_repair(dut, {}, len(table))
    faults = [
        Fault(FaultKind.PORT_READ_DISTURB, addr_a=1, bit_a=0, addr_v=2, bit_v=1),
        Fault(FaultKind.PORT_WRITE_DISTURB, addr_a=3, bit_a=5, addr_v=4, bit_v=1),
    ]
    for macro in range(len(table)):
        await port.fill(macro, 0)
        await port.program(macro, faults)

    def cycle(write=None, read=None):
        pins.clear()
        for macro in range(len(table)):
            two_port = ports_of(table, macro) == 2
            if write is not None:
                pins.ce[macro], pins.we[macro], pins.addr[macro] = 1, 1, write
                pins.mask[macro] = (1 << DATA_W) - 1
            if read is not None and two_port:
                pins.re[macro], pins.raddr[macro] = 1, read
            elif read is not None and write is None:
                pins.ce[macro], pins.addr[macro] = 1, read
            else:
                # noise on the read port of a single-port macro
                pins.re[macro], pins.raddr[macro] = 1, 2
        pins.drive()

    # (write, read, word read on a two-port macro, on a single-port macro)
    steps = [
        (1, 2, 0x2, None),
        (None, 2, 0x0, 0x0),
        (3, 4, 0x0, None),
        (None, 4, 0x2, 0x0),
        (3, 4, 0x2, None),
        (None, 4, 0x0, 0x0),
        (2, 1, 0x0, None),
        (4, 3, 0x0, None),
        (None, 3, 0x0, 0x0),
    ]
    mismatches = []
    for write, read, two_port_word, single_port_word in steps:
        await FallingEdge(dut.clk)
        cycle(write, read)
        await FallingEdge(dut.clk)
        pins.clear()
        pins.drive()
        seen = {}
        for step in range(2):
            for macro in range(len(table)):
                if table[macro]["read_latency"] == step + 1:
                    seen[macro] = _field(dut.mem_rdata.value, macro, DATA_W)
            await FallingEdge(dut.clk)
        for macro in range(len(table)):
            expected = two_port_word if ports_of(table, macro) == 2 else single_port_word
            if expected is None:
                continue
            if seen[macro] != expected:
                mismatches.append(
                    f"macro {macro} write {write} read {read}: expected {expected:#x}, seen {seen[macro]}"
                )
    assert not mismatches, f"{len(mismatches)} mismatches: {mismatches}"


def read_bits(value, index, width):
    """(word, known mask) of macro index on a packed rdata bus."""
    text = str(value)
    chunk = text[len(text) - (index + 1) * DATA_W : len(text) - index * DATA_W][-width:]
    word = known = 0
    for char in chunk:
        word <<= 1
        known <<= 1
        if char in "01":
            word |= int(char)
            known |= 1
    return word, known


class SpareCycles:
    """Single cycles on one macro at a time, each read checked against two model memories:
    one with the spares as a Repair and one behind slot-by-slot repair outputs. No fault is
    programmed, so a read returns what peek gives before the edge."""

    def __init__(self, dut, pins, index, macro, memories):
        self.dut = dut
        self.pins = pins
        self.index = index
        self.macro = macro
        self.memories = memories
        self.two_port = macro.ports == 2
        self.mismatches = []
        self.reads = 0

    def expect(self, address):
        seen = {memory.peek(address) for memory in self.memories}
        return seen.pop() if len(seen) == 1 else None

    async def cycle(self, write=None, read=None, label="", expected=None):
        """write is (address, data, mask), read an address; a single-port macro takes one of them.
        expected, a (word, known mask) pair, replaces the models' contents for the read."""
        pins, index, macro = self.pins, self.index, self.macro
        await FallingEdge(self.dut.clk)
        pins.clear()
        if write is not None:
            address, data, mask = write
            pins.ce[index], pins.we[index], pins.addr[index] = 1, 1, address
            pins.wdata[index], pins.mask[index] = data, mask
        if read is not None and self.two_port:
            pins.re[index], pins.raddr[index] = 1, read
        elif read is not None:
            pins.ce[index], pins.addr[index] = 1, read
        pins.drive()
        if read is not None and expected is None:
            expected = self.expect(read)
        if write is not None:
            for memory in self.memories:
                memory.write_masked(*write)
        await FallingEdge(self.dut.clk)
        pins.clear()
        pins.drive()
        if read is None:
            return
        for _ in range(macro.read_latency - 1):
            await FallingEdge(self.dut.clk)
        self.check(read, expected, read_bits(self.dut.mem_rdata.value, index, macro.width), label)

    def check(self, address, expected, seen, label):
        self.reads += 1
        name = f"macro {self.index} word {address} {label}"
        if expected is None:
            self.mismatches.append(f"{name}: the two model memories differ")
            return
        word, known = expected
        if (seen[0] ^ word) & known or seen[1] & known != known:
            self.mismatches.append(f"{name}: expected {word:#x} over {known:#x}, seen {seen[0]:#x} over {seen[1]:#x}")
        elif not two_state() and seen[1] & ~known:
            self.mismatches.append(f"{name}: bits {seen[1] & ~known:#x} never written read as known")


@cocotb.test()
async def masked_writes_in_spares(dut):
    """Masked writes on every macro with spares, all of them enabled: into spares never
    written, then over whole words at plain cells, in the replaced rows and data bits and
    at the cells where they cross, each read checked bit by bit against the model. A
    two-port macro also writes one crossing while its read port reads another word of the
    same spare row."""
    table, mtable, pins, port = await setup(dut)
    rng = random.Random(15)
    spared = [i for i in range(len(table)) if mtable[i].spare_rows or mtable[i].spare_cols]
    repairs = {}
    states = {}
    for index in spared:
        macro = mtable[index]
        rows = tuple(rng.sample(range(macro.rows), macro.spare_rows))
        cols = tuple(rng.sample(range(macro.width), macro.spare_cols))
        repairs[index] = model.Repair(rows=rows, cols=cols)
        states[index] = model.SpareState(tuple((True, r) for r in rows), tuple((True, b) for b in cols))
    drive_repair(dut, repairs, len(table))

    mismatches = []
    reads = 0
    for index in spared:
        macro = mtable[index]
        await port.clear(index)
        await port.forget(index)
        fill = rng.getrandbits(macro.width)
        await port.fill(index, fill)
        memories = [
            model.MacroMemory(macro, initial=fill, repair=repairs[index], ports=macro.ports),
            model.repair.spare_memory(macro, states[index], initial=fill),
        ]
        cycles = SpareCycles(dut, pins, index, macro, memories)
        row_words = [[macro.logical(r, c) for c in range(macro.col_mux)] for r in repairs[index].rows]
        in_rows = {a for words in row_words for a in words}
        plain = rng.sample([a for a in range(macro.depth) if a not in in_rows], 4)
        targets = plain + sorted(in_rows)
        spare_bits = sum(1 << b for b in repairs[index].cols)
        full = macro.width_mask

        # spares never written: only the bits of the mask become known
        for address in targets:
            await cycles.cycle(write=(address, rng.getrandbits(macro.width), rng.getrandbits(macro.width)))
            await cycles.cycle(read=address, label="after a masked write into unwritten spares")

        for address in targets:
            await cycles.cycle(write=(address, rng.getrandbits(macro.width), full))
        masks = (spare_bits, full & ~spare_bits, 1 << rng.randrange(macro.width))
        for address in targets:
            for mask in masks + (rng.getrandbits(macro.width) | spare_bits, rng.getrandbits(macro.width) & ~spare_bits):
                await cycles.cycle(write=(address, rng.getrandbits(macro.width), mask))
                await cycles.cycle(read=address, label=f"after a write of mask {mask:#x}")

        if cycles.two_port:
            for words in row_words:
                for _ in range(2 * macro.col_mux):
                    if len(words) < 2:
                        break
                    write_address, read_address = rng.sample(words, 2)
                    mask = rng.getrandbits(macro.width) | spare_bits
                    await cycles.cycle(write=(write_address, rng.getrandbits(macro.width), mask), read=read_address,
                                       label=f"beside a write of word {write_address}")
                    await cycles.cycle(read=write_address, label=f"written beside a read of word {read_address}")
                # a crossing cell beside a plain word, in both directions
                for write_address, read_address in ((words[0], plain[0]), (plain[1], words[-1])):
                    mask = rng.getrandbits(macro.width) | spare_bits
                    await cycles.cycle(write=(write_address, rng.getrandbits(macro.width), mask), read=read_address,
                                       label=f"beside a write of word {write_address}")
                    await cycles.cycle(read=write_address, label=f"written beside a read of word {read_address}")
        for address in targets:
            await cycles.cycle(read=address, label="at the end")
        dut._log.info("macro %d (%d ports, spares %s): %d reads compared, %d mismatches", index, macro.ports,
                      repairs[index], cycles.reads, len(cycles.mismatches))
        mismatches += cycles.mismatches
        reads += cycles.reads
    drive_repair(dut, {}, len(table))
    assert reads and not mismatches, f"{len(mismatches)} mismatches, first: {mismatches[:5]}"


@cocotb.test()
async def both_spares_on_one_row_and_bit(dut):
    """Both spare rows enabled on one physical row and both spare columns on one data bit,
    on every macro with two of either: spare 0 is used. Full and masked writes in the row,
    in the data bit and at their crossing are read back against both model memories. Then
    a stuck cell of spare 1 must stay hidden and the same cell of spare 0 must show."""
    table, mtable, pins, port = await setup(dut)
    rng = random.Random(16)
    doubled = [i for i in range(len(table)) if mtable[i].spare_rows == 2 or mtable[i].spare_cols == 2]
    assert doubled, "the table has no macro with two spares of one kind"

    mismatches = []
    reads = 0
    for index in doubled:
        macro = mtable[index]
        row = rng.randrange(macro.rows)
        bit = rng.randrange(macro.width)
        rows = (row,) * macro.spare_rows
        cols = (bit,) * macro.spare_cols
        repair = model.Repair(rows=rows, cols=cols)
        state = model.SpareState(tuple((True, r) for r in rows), tuple((True, b) for b in cols))
        drive_repair(dut, {index: repair}, len(table))
        await port.clear(index)
        await port.forget(index)
        fill = rng.getrandbits(macro.width)
        await port.fill(index, fill)
        memories = [
            model.MacroMemory(macro, initial=fill, repair=repair, ports=macro.ports),
            model.repair.spare_memory(macro, state, initial=fill),
        ]
        cycles = SpareCycles(dut, pins, index, macro, memories)
        row_words = [macro.logical(row, c) for c in range(macro.col_mux)] if rows else []
        plain = rng.sample([a for a in range(macro.depth) if a not in row_words], 4)
        targets = plain + row_words
        full = macro.width_mask

        for address in targets:
            await cycles.cycle(write=(address, rng.getrandbits(macro.width), full))
        for address in targets:
            for mask in (1 << bit, full & ~(1 << bit), rng.getrandbits(macro.width)):
                await cycles.cycle(write=(address, rng.getrandbits(macro.width), mask))
                await cycles.cycle(read=address, label=f"after a write of mask {mask:#x}")

        # a stuck cell in spare 1 and then in spare 0, away from the crossing
        stuck_bit = (bit + 1) % macro.width
        for slot in (1, 0):
            stuck = []
            if rows:
                stuck.append(model.repair.SpareStuck(False, slot, row_words[0], stuck_bit, 1))
            if cols:
                stuck.append(model.repair.SpareStuck(True, slot, plain[0], bit, 1))
            await FallingEdge(dut.clk)
            dut.g_macro[index].u_sram.spare_faults.value = pack_spare_stuck(stuck)
            for entry in stuck:
                written = full & ~(1 << entry.bit)
                await cycles.cycle(write=(entry.addr, written, full))
                shown = written | (1 << entry.bit) if slot == 0 else written
                kind = "column" if entry.column else "row"
                await cycles.cycle(read=entry.addr, expected=(shown, full),
                                   label=f"with a stuck cell in spare {kind} {slot}")
        await FallingEdge(dut.clk)
        dut.g_macro[index].u_sram.spare_faults.value = 0

        dut._log.info("macro %d (%d ports, spare rows %s, spare columns %s): %d reads compared, %d mismatches",
                      index, macro.ports, rows, cols, cycles.reads, len(cycles.mismatches))
        mismatches += cycles.mismatches
        reads += cycles.reads
    drive_repair(dut, {}, len(table))
    assert reads and not mismatches, f"{len(mismatches)} mismatches, first: {mismatches[:5]}"
