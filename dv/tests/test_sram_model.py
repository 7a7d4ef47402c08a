import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402

import model  # noqa: E402
from env.clocks import CLK_PERIOD_PS, start_clk  # noqa: E402
from env.faults import Fault, FaultKind, FaultPort  # noqa: E402
from env.functional import _field  # noqa: E402
from env.simulator import four_state_only  # noqa: E402
from env.table import load_table  # noqa: E402

TABLE = "small"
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

    def drive(self):
        def pack(values, width):
            return sum((v & ((1 << width) - 1)) << (i * width) for i, v in enumerate(values))

        self.dut.mem_ce.value = pack(self.ce, 1)
        self.dut.mem_we.value = pack(self.we, 1)
        self.dut.mem_addr.value = pack(self.addr, ADDR_W)
        self.dut.mem_wdata.value = pack(self.wdata, DATA_W)
        self.dut.mem_mask.value = pack(self.mask, DATA_W)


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
    table = load_table(TABLE)
    start_clk(dut)
    dut.tb_check_en.value = 0
    pins = Pins(dut, len(table))
    pins.drive()
    drive_repair(dut, {}, len(table))
    port = FaultPort(dut)
    await FallingEdge(dut.clk)
    dut.tb_check_en.value = 1
    return table, model.Table.load(table.path), pins, port


def random_fault(rng, macro, window):
    kind = FaultKind(rng.randint(1, 11))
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
    """A read returns its word RL - 1 edges after it is sampled, for one cycle, and X otherwise."""
    table, _, pins, port = await setup(dut)
    for macro in range(len(table)):
        width = table[macro]["width"]
        latency = table[macro]["read_latency"]
        await port.fill(macro, 0)
        word = (0x5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A >> 3) & ((1 << width) - 1)
        await FallingEdge(dut.clk)
        pins.ce[macro], pins.we[macro], pins.addr[macro] = 1, 1, 7
        pins.wdata[macro], pins.mask[macro] = word, (1 << DATA_W) - 1
        pins.drive()
        await FallingEdge(dut.clk)
        pins.we[macro] = 0
        pins.drive()
        await FallingEdge(dut.clk)
        pins.ce[macro] = 0
        pins.drive()
        seen = []
        for _ in range(3):
            seen.append(_field(dut.mem_rdata.value, macro, DATA_W))
            await FallingEdge(dut.clk)
        expected = [None] * 3
        expected[latency - 1] = word
        assert seen == expected, f"macro {macro} RL {latency}: seen {seen}, expected {expected}"


async def random_ops(dut, seed, with_faults, with_repair, operations=1500):
    table, mtable, pins, port = await setup(dut)
    rng = random.Random(seed)
    memories = {}
    repairs = {}
    windows = {}
    for index in range(len(table)):
        macro = mtable[index]
        base = rng.randrange(0, macro.depth - 16)
        window = list(range(base, base + 16))
        windows[index] = window
        faults = [random_fault(rng, macro, window) for _ in range(rng.randint(1, 6))] if with_faults else []
        # overlapping decoder faults on one address are not part of the semantics
        seen = set()
        faults = [
            f for f in faults
            if f.kind not in (FaultKind.AD_ALIAS, FaultKind.AD_MULTI) or not (f.addr_a in seen or seen.add(f.addr_a))
        ]
        rows = cols = ()
        if with_repair:
            rows = tuple(sorted({macro.physical(a)[0] for a in rng.sample(window, macro.spare_rows)}))
            cols = tuple(sorted(rng.sample(range(macro.width), macro.spare_cols)))
        repairs[index] = model.Repair(rows=rows, cols=cols)
        fill = rng.getrandbits(macro.width)
        await port.fill(index, fill)
        await port.program(index, faults)
        memories[index] = model.MacroMemory(
            macro, faults=[model.Fault(**f.as_dict()) for f in faults], initial=fill, repair=repairs[index]
        )
    drive_repair(dut, repairs, len(table))

    pending = []
    mismatches = []
    reads = 0
    for _ in range(operations):
        await FallingEdge(dut.clk)
        edge = now()
        for index, expected_at, expected in [p for p in pending if p[1] == edge - 1]:
            got = _field(dut.mem_rdata.value, index, DATA_W)
            if expected is None:
                if got is not None:
                    mismatches.append(f"macro {index} cycle {expected_at}: expected X bits, seen {got:#x}")
            elif got != expected:
                mismatches.append(f"macro {index} cycle {expected_at}: expected {expected:#x}, seen {got}")
        pending = [p for p in pending if p[1] >= edge]
        pins.clear()
        for index in range(len(table)):
            if rng.random() < 0.3:
                continue
            macro = mtable[index]
            address = rng.choice(windows[index])
            pins.ce[index] = 1
            pins.addr[index] = address
            if rng.random() < 0.45:
                data = rng.getrandbits(macro.width)
                pins.we[index] = 1
                pins.wdata[index] = data
                pins.mask[index] = (1 << DATA_W) - 1
                memories[index].write(address, data, edge)
            else:
                try:
                    value = memories[index].read(address, edge)
                except model.UndefinedRead:
                    value = None
                reads += 1
                pending.append((index, edge + macro.read_latency - 1, value))
        pins.drive()
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut._log.info("%d reads compared, %d mismatches", reads, len(mismatches))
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
