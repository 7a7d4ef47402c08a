import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer, with_timeout
from cocotbext.jtag import JTAGBus, JTAGDevice, JTAGDriver

IDCODE = 0x1B150001
ID_VALUE = 0x474D4231
VERSION_VALUE = 0x00010001
NUM_MACROS = 20
LOG_DEPTH = 8
LINK_STAGES = 2
BUDGET_RESET = 0x0123

READY, BUSY, ERROR, ABORTED = range(4)

IR_IDCODE, IR_REG_ACCESS, IR_STATUS, IR_LOG, IR_BYPASS = 0x1, 0x2, 0x3, 0x4, 0xF

ERR_UNMAPPED, ERR_READ_ONLY, ERR_PROG_LOCKED = 1, 2, 4
ERR_RUN_ACTIVE, ERR_LOG_EMPTY, ERR_BAD_VALUE = 8, 16, 32

# register map, byte addresses
ID, CONFIG, RUN_CTRL, RUN_CFG, RUN_RANGE, BUDGET = 0x000, 0x004, 0x010, 0x014, 0x018, 0x01C
VERSION = 0x008
RUN_SEL0, RUN_STATUS, RUN_CYCLES, ERR = 0x020, 0x030, 0x034, 0x038
MACRO_DONE0, MACRO_FAIL0, PROG_SEL, PROG_DATA = 0x040, 0x050, 0x060, 0x064
LOG_SEL, LOG_STATUS, LOG_POP, LOG_HEAD0, CTRL_STATUS0 = 0x070, 0x074, 0x078, 0x080, 0x0A0

MARCH_CM = [0x00000222, 0x00000C40, 0x00000940, 0x00000C41, 0x00000941, 0x00000022, 0, 0]

# gmb_log_t fields from the least significant bit
LOG_FIELDS = [("fail_bits", 144), ("walk", 8), ("bg", 3), ("op", 3), ("elem", 3),
              ("col", 3), ("row", 14), ("addr", 14), ("stamp", 32), ("concurrent", 1),
              ("syndrome", 9), ("ecc_class", 2), ("info", 1), ("macro", 7)]
LOG_W = sum(width for _, width in LOG_FIELDS)


def pack_log(fields):
    value, shift = 0, 0
    for name, width in LOG_FIELDS:
        value |= (fields[name] & ((1 << width) - 1)) << shift
        shift += width
    return value


def random_log(rng, macro):
    fields = {name: rng.getrandbits(width) for name, width in LOG_FIELDS}
    fields["macro"] = macro
    return fields


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.clk_ps = int(os.environ.get("CLK_PS", "2352"))
        self.tck_ns = int(os.environ.get("TCK_NS", "20"))
        device = JTAGDevice(name="gerbil", idcode=IDCODE, ir_len=4)
        device.add_jtag_reg("IDCODE", 32, IR_IDCODE)
        device.add_jtag_reg("REG_ACCESS", 46, IR_REG_ACCESS)
        device.add_jtag_reg("STATUS", 32, IR_STATUS)
        device.add_jtag_reg("LOG", LOG_W + 3, IR_LOG)
        device.add_jtag_reg("UNUSED0", 9, 0x0)
        device.add_jtag_reg("UNUSED7", 9, 0x7)
        device.add_jtag_reg("BYPASS9", 9, IR_BYPASS)
        self.device = device

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("status_active", "status_stopped", "status_aborted", "status_cycles",
                     "status_ctrl_busy", "status_ctrl_done", "status_ctrl_pass",
                     "status_macro_done", "status_macro_fail", "log_push", "log_push_ctrl",
                     "log_push_entry"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, self.clk_ps, unit="ps").start())
        self.jtag = JTAGDriver(JTAGBus(dut), period=self.tck_ns, unit="ns", logging_enabled=False)
        self.jtag.add_device(self.device)
        await Timer(20 * self.tck_ns, unit="ns")
        dut.rst_n.value = 1
        await self.jtag.reset_finished()
        await ClockCycles(dut.clk, 4)

    def clk_cycles(self, count):
        return ClockCycles(self.dut.clk, count)

    async def scan(self, name, value=0):
        await self.jtag.write(name, value)
        return self.jtag.ret_val

    async def reg_go(self, write, addr, data=0):
        word = (1 << 45) | (int(write) << 44) | ((addr & 0xFFF) << 32) | (data & 0xFFFFFFFF)
        captured = await self.scan("REG_ACCESS", word)
        return (captured >> 32) & 3

    async def reg_poll(self, limit=200):
        for _ in range(limit):
            captured = await self.scan("REG_ACCESS", 0)
            status = (captured >> 32) & 3
            if status != BUSY:
                return status, captured & 0xFFFFFFFF
        raise AssertionError("bridge stays busy")

    async def access(self, write, addr, data=0):
        status, _ = await self.reg_poll()
        await self.reg_go(write, addr, data)
        return await self.reg_poll()

    async def read(self, addr, expect=None, status=READY):
        got_status, data = await self.access(False, addr)
        assert got_status == status, f"read {addr:#05x}: status {got_status}"
        if expect is not None:
            assert data == expect, f"read {addr:#05x}: {data:#x} != {expect:#x}"
        return data

    async def write(self, addr, data, status=READY):
        got_status, rdata = await self.access(True, addr, data)
        assert got_status == status, f"write {addr:#05x}: status {got_status}"
        assert rdata == 0

    async def expect_error(self, write, addr, data, err_bit):
        got_status, rdata = await self.access(write, addr, data)
        assert got_status == ERROR, f"{addr:#05x}: status {got_status}"
        assert rdata == 0
        err = await self.read(ERR)
        assert err == err_bit, f"{addr:#05x}: ERR {err:#x} != {err_bit:#x}"
        await self.write(ERR, err)
        await self.read(ERR, 0)

    async def push_log(self, ctrl, fields):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.log_push.value = 1
        dut.log_push_ctrl.value = ctrl
        dut.log_push_entry.value = pack_log(fields)
        await FallingEdge(dut.clk)
        dut.log_push.value = 0

    async def run_tck_idle(self, cycles):
        # the driver leaves tms high for its next scan: hold Run-Test/Idle instead
        await FallingEdge(self.dut.clk)
        self.dut.tms.value = 0
        self.jtag.tx_fsm.state = "RUN_TEST_IDLE"
        self.jtag.clock_gated = True
        await ClockCycles(self.dut.tck, cycles)
        await FallingEdge(self.dut.tck)
        self.jtag.clock_gated = False

    async def run_tck_until(self, condition, limit=200):
        await FallingEdge(self.dut.clk)
        self.dut.tms.value = 0
        self.jtag.tx_fsm.state = "RUN_TEST_IDLE"
        self.jtag.clock_gated = True
        for _ in range(limit):
            await RisingEdge(self.dut.tck)
            await Timer(1, unit="ns")
            if condition():
                break
        else:
            raise AssertionError("condition not reached")
        await FallingEdge(self.dut.tck)
        self.jtag.clock_gated = False

    def count(self, name):
        return int(getattr(self.dut, name).value)


async def setup(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_idcode_bypass(dut):
    bench = await setup(dut)
    # IDCODE is selected after reset without an instruction scan
    value = await bench.jtag.shift_dr(32)
    assert value == IDCODE, f"{value:#x}"
    await bench.jtag.read("IDCODE", IDCODE)
    assert bench.jtag.capture_ir() == 0b0001
    pattern = 0b101100111
    for name in ("BYPASS9", "UNUSED0", "UNUSED7"):
        captured = await bench.scan(name, pattern)
        assert captured == (pattern << 1) & 0x1FF, f"{name}: {captured:#x}"
    await bench.jtag.reset_fsm(5)
    value = await bench.jtag.shift_dr(32)
    assert value == IDCODE


@cocotb.test()
async def test_tdo_enable(dut):
    bench = await setup(dut)
    enabled = []

    async def watch():
        while True:
            await FallingEdge(dut.tck)
            await Timer(1, unit="ns")
            enabled.append((int(dut.tdo_en.value), bench.jtag.rx_fsm.state))

    task = cocotb.start_soon(watch())
    await bench.jtag.read("IDCODE", IDCODE)
    task.cancel()
    for en, state in enabled:
        assert en == (state in ("SHIFT_DR", "SHIFT_IR")), f"tdo_en {en} in {state}"


@cocotb.test()
async def test_registers(dut):
    bench = await setup(dut)
    await bench.read(ID, ID_VALUE)
    await bench.read(VERSION, VERSION_VALUE)
    config = NUM_MACROS | (8 << 8) | (LOG_DEPTH << 16) | (LINK_STAGES << 24)
    await bench.read(CONFIG, config)

    # reset values
    await bench.read(RUN_CFG, 0)
    await bench.read(RUN_RANGE, 0x3FFF0000)
    await bench.read(BUDGET, BUDGET_RESET)
    for word in range(4):
        await bench.read(RUN_SEL0 + 4 * word, 0)
    await bench.read(ERR, 0)
    await bench.read(PROG_SEL, 0)
    await bench.read(LOG_SEL, 0)
    await bench.read(RUN_CTRL, 0)
    await bench.read(LOG_POP, 0)

    # read and write
    await bench.write(RUN_CFG, 0xFFFF7FF6)
    await bench.read(RUN_CFG, 0x17FF6)
    await bench.write(RUN_CFG, (2 << 0) | (5 << 2) | (0xA5 << 5) | (1 << 14))
    await bench.read(RUN_CFG, (2 << 0) | (5 << 2) | (0xA5 << 5) | (1 << 14))
    await bench.write(RUN_RANGE, 0xFFFFFFFF)
    await bench.read(RUN_RANGE, 0x3FFF3FFF)
    await bench.write(RUN_RANGE, 0x01230004)
    await bench.read(RUN_RANGE, 0x01230004)
    await bench.write(BUDGET, 0xFFFF1234)
    await bench.read(BUDGET, 0x1234)
    await bench.write(RUN_SEL0, 0xFFFFFFFF)
    await bench.write(RUN_SEL0 + 4, 0xFFFFFFFF)
    await bench.read(RUN_SEL0, (1 << NUM_MACROS) - 1)
    await bench.read(RUN_SEL0 + 4, 0)
    await bench.write(LOG_SEL, 0xFFFFFFFD)
    await bench.read(LOG_SEL, 5)
    await bench.write(LOG_SEL, 0)
    await bench.write(PROG_SEL, 0x7F)
    await bench.read(PROG_SEL, 0x7F)

    # status registers from the scheduler stand-in
    dut.status_active.value = 1
    dut.status_stopped.value = 1
    dut.status_ctrl_busy.value = 0x81
    dut.status_ctrl_done.value = 0x42
    dut.status_ctrl_pass.value = 0x24
    dut.status_cycles.value = 0xDEADBEEF
    macro_done = random.getrandbits(NUM_MACROS)
    macro_fail = random.getrandbits(NUM_MACROS)
    dut.status_macro_done.value = macro_done
    dut.status_macro_fail.value = macro_fail
    await bench.read(RUN_STATUS, 0x81244203)
    await bench.read(RUN_CYCLES, 0xDEADBEEF)
    await bench.read(MACRO_DONE0, macro_done)
    await bench.read(MACRO_FAIL0, macro_fail)
    await bench.read(MACRO_DONE0 + 12, 0)
    await bench.read(CTRL_STATUS0 + 0, 0x1)
    await bench.read(CTRL_STATUS0 + 4, 0x2)
    await bench.read(CTRL_STATUS0 + 20, 0x4)
    await bench.read(CTRL_STATUS0 + 28, 0x1)
    dut.status_active.value = 0
    dut.status_stopped.value = 0
    dut.status_aborted.value = 1
    dut.status_ctrl_busy.value = 0
    await bench.read(RUN_STATUS, 0x00244204)
    dut.status_aborted.value = 0


@cocotb.test()
async def test_register_errors(dut):
    bench = await setup(dut)
    for addr in (0x00C, 0x03C, 0x068, 0x07C, 0x0F0, 0xFFC, 0x001, 0x016, 0x00A):
        await bench.expect_error(False, addr, 0, ERR_UNMAPPED)
        await bench.expect_error(True, addr, 0, ERR_UNMAPPED)
    for addr in (ID, CONFIG, VERSION, RUN_STATUS, RUN_CYCLES, MACRO_DONE0, MACRO_FAIL0 + 12,
                 LOG_STATUS, LOG_HEAD0, LOG_HEAD0 + 28, CTRL_STATUS0 + 8):
        await bench.expect_error(True, addr, 0x1, ERR_READ_ONLY)
    await bench.read(ID, ID_VALUE)

    # bad values change nothing
    await bench.write(RUN_CFG, 0x21)
    await bench.expect_error(True, RUN_CFG, 3 | 6 << 2, ERR_BAD_VALUE)
    await bench.expect_error(True, RUN_CFG, 6 << 2, ERR_BAD_VALUE)
    await bench.expect_error(True, RUN_CFG, 7 << 2, ERR_BAD_VALUE)
    await bench.read(RUN_CFG, 0x21)

    # ALGO 3 is the two-port March C-, a value like any other
    await bench.write(RUN_CFG, 0x23)
    await bench.read(RUN_CFG, 0x23)
    await bench.read(ERR, 0)
    await bench.write(RUN_CFG, 0x21)
    await bench.write(RUN_RANGE, 0x00040005)
    await bench.expect_error(True, RUN_CTRL, 1, ERR_BAD_VALUE)
    assert bench.count("start_count") == 0
    await bench.write(RUN_RANGE, 0x3FFF0000)

    # START, ABORT and their cases
    await bench.write(RUN_CTRL, 2)
    assert bench.count("abort_count") == 0
    await bench.write(RUN_CTRL, 1)
    await bench.clk_cycles(4)
    assert bench.count("start_count") == 1
    dut.status_active.value = 1
    await bench.expect_error(True, RUN_CTRL, 1, ERR_RUN_ACTIVE)
    assert bench.count("start_count") == 1
    await bench.write(RUN_CTRL, 3)
    await bench.clk_cycles(4)
    assert bench.count("abort_count") == 1
    assert bench.count("start_count") == 1
    dut.status_active.value = 0

    # neither START nor ABORT
    for active in (1, 0):
        dut.status_active.value = active
        await bench.write(RUN_CTRL, 0)
        await bench.clk_cycles(4)
        assert bench.count("abort_count") == 1
        assert bench.count("start_count") == 1
    dut.status_active.value = 0

    # program store
    await bench.write(PROG_SEL, 0x20)
    for index, word in enumerate(MARCH_CM):
        await bench.write(PROG_SEL, 0x20 | index)
        await bench.read(PROG_DATA, word)
    await bench.write(PROG_SEL, 0x28)
    await bench.read(PROG_DATA, 6)
    await bench.write(PROG_DATA, 3)
    await bench.read(PROG_DATA, 3)
    await bench.expect_error(True, PROG_DATA, 0, ERR_BAD_VALUE)
    await bench.expect_error(True, PROG_DATA, 9, ERR_BAD_VALUE)
    await bench.write(PROG_SEL, 0x21)
    await bench.write(PROG_DATA, 0x00000AC0)
    await bench.read(PROG_DATA, 0x00000AC0)
    await bench.expect_error(True, PROG_DATA, 0x00000C00, ERR_BAD_VALUE)
    await bench.expect_error(True, PROG_DATA, 0x00000CE0, ERR_BAD_VALUE)
    await bench.write(PROG_DATA, 0x000010E3)
    await bench.read(PROG_DATA, 0x000010E3)
    writes = bench.count("prog_write_count")
    dut.status_ctrl_busy.value = 1 << 2
    await bench.expect_error(True, PROG_DATA, 0x00000C20, ERR_PROG_LOCKED)
    await bench.read(PROG_DATA, 0x000010E3)
    await bench.write(PROG_SEL, 0x31)
    await bench.write(PROG_DATA, 0x00000C20)
    dut.status_ctrl_busy.value = 0
    assert bench.count("prog_write_count") == writes + 1
    await bench.write(PROG_SEL, 0x2F)
    await bench.read(PROG_DATA, 0)
    await bench.expect_error(True, PROG_DATA, 1, ERR_BAD_VALUE)

    # log registers
    await bench.expect_error(True, LOG_POP, 1, ERR_LOG_EMPTY)
    await bench.read(LOG_STATUS, 0)
    for word in range(8):
        await bench.read(LOG_HEAD0 + 4 * word, 0)
    rng = random.Random(5)
    entries = [random_log(rng, 3 + n) for n in range(LOG_DEPTH)]
    for fields in entries:
        await bench.push_log(6, fields)
    await bench.write(LOG_SEL, 6)
    await bench.read(LOG_STATUS, 0x100 | LOG_DEPTH)
    await bench.read(CTRL_STATUS0 + 24, LOG_DEPTH << 8)
    for level, fields in zip(range(LOG_DEPTH, 0, -1), entries):
        await bench.read(LOG_STATUS, (0x100 if level == LOG_DEPTH else 0) | level)
        head0 = (1 | fields["macro"] << 1 | fields["elem"] << 8 | fields["op"] << 11
                 | fields["bg"] << 14 | fields["concurrent"] << 17 | fields["ecc_class"] << 18
                 | fields["info"] << 20 | fields["walk"] << 24)
        await bench.read(LOG_HEAD0, head0)
        await bench.read(LOG_HEAD0 + 4, fields["row"] | fields["col"] << 14 | fields["addr"] << 18)
        await bench.read(LOG_HEAD0 + 8, fields["stamp"])
        for word in range(4):
            await bench.read(LOG_HEAD0 + 12 + 4 * word, (fields["fail_bits"] >> (32 * word)) & 0xFFFFFFFF)
        await bench.read(LOG_HEAD0 + 28, fields["fail_bits"] >> 128 | fields["syndrome"] << 16)
        await bench.write(LOG_POP, 0)
    await bench.read(LOG_STATUS, 0)
    await bench.read(LOG_HEAD0, 0)
    await bench.expect_error(True, LOG_POP, 0, ERR_LOG_EMPTY)
    assert bench.count("pop_count") == LOG_DEPTH


@cocotb.test()
async def test_status_tdr(dut):
    bench = await setup(dut)
    dut.status_ctrl_done.value = 0x0F
    dut.status_ctrl_pass.value = 0x05
    dut.status_ctrl_busy.value = 0xF0
    dut.status_active.value = 1
    dut.status_stopped.value = 1
    await bench.jtag.write("STATUS", 0)
    for _ in range(50):
        value = await bench.scan("STATUS", 0)
        if value & 0xFFFFFF == 0xF0050F:
            break
    assert value == (1 << 31) | (READY << 28) | (3 << 24) | 0xF0050F, f"{value:#x}"
    dut.status_active.value = 0
    dut.status_stopped.value = 0
    dut.status_aborted.value = 1
    for _ in range(50):
        value = await bench.scan("STATUS", 0)
        if (value >> 24) & 7 == 4:
            break
    assert value == (1 << 31) | (READY << 28) | (4 << 24) | 0xF0050F, f"{value:#x}"


async def log_scan(bench, ctrl, pop):
    captured = await bench.scan("LOG", ctrl | (int(pop) << 3))
    return captured & 3, (captured >> 2) & 1, captured >> 3


@cocotb.test()
async def test_log_tdr(dut):
    bench = await setup(dut)
    rng = random.Random(11)
    entries = [random_log(rng, 40 + n) for n in range(5)]
    for fields in entries:
        await bench.push_log(2, fields)
    await bench.push_log(1, random_log(rng, 99))

    # select controller 2, then one scan shifts out an entry and pops it
    status, valid, _ = await log_scan(bench, 2, False)
    got = []
    for _ in range(400):
        status, valid, entry = await log_scan(bench, 2, True)
        if status == READY and valid:
            got.append(entry)
        elif status == READY and len(got) == len(entries):
            break
    assert got == [pack_log(fields) for fields in entries]
    assert bench.count("pop_count") == len(entries)
    assert int(dut.log_levels.value) >> 8 & 0xFF == 1
    assert int(dut.log_levels.value) >> 16 & 0xFF == 0

    # a pop of another controller than the one captured is only a select
    for _ in range(50):
        status, valid, entry = await log_scan(bench, 1, True)
        if status == READY:
            break
    assert not valid
    assert bench.count("pop_count") == len(entries)
    for _ in range(50):
        status, valid, entry = await log_scan(bench, 1, False)
        if status == READY and valid:
            break
    assert (entry >> (LOG_W - 7)) == 99
    assert bench.count("pop_count") == len(entries)


@cocotb.test()
async def test_log_concurrent_bit(dut):
    bench = await setup(dut)
    assert LOG_W == 244
    zero = {name: 0 for name, _ in LOG_FIELDS}
    lone = dict(zero, concurrent=1, macro=5)
    plain = dict(zero, macro=6, walk=0xFF, bg=7)
    await bench.push_log(3, lone)
    await bench.push_log(3, plain)

    # LOG_HEAD0[17], with bits 23:18 and the other words at 0
    await bench.write(LOG_SEL, 3)
    await bench.read(LOG_HEAD0, 1 | 5 << 1 | 1 << 17)
    for word in range(1, 8):
        await bench.read(LOG_HEAD0 + 4 * word, 0)
    await bench.write(LOG_POP, 0)
    await bench.read(LOG_HEAD0, 1 | 6 << 1 | 7 << 14 | 0xFF << 24)
    await bench.push_log(3, lone)

    # on the LOG TDR the bit sits at 227, below the syndrome, class and info at 239:228 and
    # the macro index at 246:240
    await log_scan(bench, 3, False)
    got = []
    for _ in range(400):
        status, valid, entry = await log_scan(bench, 3, True)
        if status == READY and valid:
            got.append(entry)
        elif status == READY and len(got) == 2:
            break
    assert got[0] << 3 == (6 << 240) | (7 << 155) | (0xFF << 147)
    assert got[1] << 3 == (5 << 240) | (1 << 227)


async def cut_by_rst(bench, park_tck, hold_ns):
    dut = bench.dut
    await bench.reg_go(True, RUN_CFG, 0x42)
    await Timer(random.randint(0, 5 * bench.tck_ns), unit="ns")
    dut.rst_n.value = 0
    if park_tck:
        await Timer(hold_ns, unit="ns")
    else:
        await bench.run_tck_idle(max(4, hold_ns // bench.tck_ns))
        captured = await bench.scan("REG_ACCESS", 0)
        assert (captured >> 32) & 3 == BUSY
    dut.rst_n.value = 1


async def finish_after_reset(bench):
    seen = []
    for _ in range(400):
        captured = await bench.scan("REG_ACCESS", 0)
        status = (captured >> 32) & 3
        if status != BUSY:
            seen.append(status)
            break
    assert seen, "bridge stays busy after reset"
    assert seen[0] in (READY, ERROR, ABORTED)
    bench.dut._log.info(f"status after reset: {('READY', 'BUSY', 'ERROR', 'ABORTED')[seen[0]]}")
    await bench.read(ID, ID_VALUE)
    return seen[0]


@cocotb.test()
async def test_rst_cut_tck_running(dut):
    bench = await setup(dut)
    hold = max(20 * bench.clk_ps // 1000, 3 * bench.tck_ns)
    for _ in range(4):
        await cut_by_rst(bench, park_tck=False, hold_ns=hold)
        assert await finish_after_reset(bench) in (READY, ABORTED)
        await bench.read(RUN_CFG, 0)


@cocotb.test()
async def test_rst_cut_tck_parked(dut):
    bench = await setup(dut)
    hold = max(20 * bench.clk_ps // 1000, 3 * bench.tck_ns)
    for _ in range(4):
        await cut_by_rst(bench, park_tck=True, hold_ns=hold)
        await Timer(hold, unit="ns")
        assert await finish_after_reset(bench) in (READY, ABORTED)
        await bench.read(RUN_CFG, 0)


@cocotb.test()
async def test_log_cut_by_rst(dut):
    bench = await setup(dut)
    rng = random.Random(12)
    await bench.push_log(1, random_log(rng, 77))
    for ctrl in (1, 2, 1, 2):
        # the scan that changes the controller queues a fetch, and tck stops before it completes
        await log_scan(bench, ctrl, False)
        dut.rst_n.value = 0
        await bench.clk_cycles(6)
        dut.rst_n.value = 1
        for _ in range(400):
            status, _, _ = await log_scan(bench, ctrl, False)
            if status != BUSY:
                break
        assert status == ABORTED, f"log status {status} after a fetch cut by rst_n"

    # the next selection completes
    await log_scan(bench, 1, False)
    for _ in range(400):
        status, _, _ = await log_scan(bench, 1, False)
        if status != BUSY:
            break
    assert status == READY


@cocotb.test()
async def test_trst_cut(dut):
    bench = await setup(dut)
    for delay in range(0, 8):
        await bench.write(RUN_CFG, 0x11)
        await bench.reg_go(True, RUN_CFG, 0x42)
        await bench.run_tck_idle(delay)
        await bench.jtag.set_reset(2)
        status = await finish_after_reset(bench)
        assert status == READY
        assert await bench.read(RUN_CFG) in (0x11, 0x42)


@cocotb.test()
async def test_tlr_cut(dut):
    bench = await setup(dut)
    for delay in range(0, 8):
        await bench.write(RUN_CFG, 0x11)
        await bench.reg_go(True, RUN_CFG, 0x42)
        await bench.run_tck_idle(delay)
        await bench.jtag.reset_fsm(5)
        status = await finish_after_reset(bench)
        assert status == READY
        assert await bench.read(RUN_CFG) in (0x11, 0x42)


@cocotb.test()
async def test_access_after_reset(dut):
    bench = await setup(dut)
    # trst_n: the scan starts on the first tck after the release
    for _ in range(3):
        await bench.jtag.set_reset(2)
        await bench.write(RUN_CFG, 0x26)
        await bench.read(RUN_CFG, 0x26)

    # rst_n: the GO update lands around the release of the reset
    sync_ns = 3 * bench.clk_ps // 1000 + 1
    for offset in range(-3, 4):
        await bench.write(LOG_SEL, 1)
        dut.rst_n.value = 0
        await Timer(5 * bench.tck_ns + sync_ns, unit="ns")

        async def release():
            await Timer(max(1, (62 + offset) * bench.tck_ns - sync_ns), unit="ns")
            dut.rst_n.value = 1

        task = cocotb.start_soon(release())
        await bench.reg_go(True, LOG_SEL, 3)
        await task
        status = await finish_after_reset(bench)
        value = await bench.read(LOG_SEL)
        # a GO that meets the BUSY of the reset is dropped
        assert value in (0, 3) if status == READY else value == 0, f"{status} {value}"


@cocotb.test()
async def test_aborted(dut):
    bench = await setup(dut)
    bridge = dut.u_access.u_bridge
    for _ in range(3):
        # GO once the status is not BUSY, then tck stops with the request high; the system
        # side performs it and raises the acknowledge, which the tck side cannot see yet
        await bench.reg_poll()
        assert await bench.reg_go(True, LOG_SEL, 5) != BUSY
        await bench.run_tck_until(
            lambda: int(bridge.tck_sys_req_q.value) == 1 and int(bridge.tck_owner_q.value) == 1)
        await bench.clk_cycles(20)
        assert int(bridge.tck_sys_req_q.value) == 1
        assert int(bridge.sys_tck_ack_q.value) == 1
        dut.rst_n.value = 0
        await bench.clk_cycles(4)
        dut.rst_n.value = 1
        await bench.clk_cycles(20)
        # the request still high after the reset is acknowledged ABORTED, not performed, and
        # the capture shows that answer
        assert int(bridge.sys_tck_ack_q.value) == 1
        assert int(bridge.sys_tck_abort_q.value) == 1
        status = await finish_after_reset(bench)
        assert status == ABORTED
        await bench.read(LOG_SEL, 0)


@cocotb.test()
async def test_go_captured_busy(dut):
    """A GO whose scan captured BUSY is dropped, even when the status is no longer BUSY at
    its Update-DR, so that a host following the polling rule performs the access once."""
    bench = await setup(dut)
    for first, second in ((0x1111, 0x2222), (0x3333, 0x4444), (0x5555, 0x6666)):
        await bench.write(BUDGET, 0)
        assert await bench.reg_go(True, BUDGET, first) != BUSY
        captured = await bench.reg_go(True, BUDGET, second)
        assert captured == BUSY, f"second GO captured status {captured}"
        status, _ = await bench.reg_poll()
        assert status == READY
        await bench.read(BUDGET, first)

    # after trst_n the status reads BUSY until the bridge has completed a transfer
    for value in (0x0A0A, 0x0B0B):
        await bench.write(BUDGET, 0)
        await bench.jtag.set_reset(2)
        captured = await bench.reg_go(True, BUDGET, value)
        assert captured == BUSY, f"GO after trst_n captured status {captured}"
        status, _ = await bench.reg_poll()
        assert status == READY
        await bench.read(BUDGET, 0)


@cocotb.test()
async def test_log_ecc_fields(dut):
    """Class and info in LOG_HEAD0[19:18] and [20], the syndrome in LOG_HEAD7[24:16], and
    all three on the LOG TDR between the concurrent bit and the macro index."""
    bench = await setup(dut)
    zero = {name: 0 for name, _ in LOG_FIELDS}
    entry = dict(zero, macro=9, syndrome=0x1A5, ecc_class=1, info=1, fail_bits=0xBEEF << 128)
    await bench.push_log(4, entry)
    await bench.write(LOG_SEL, 4)
    await bench.read(LOG_HEAD0, 1 | 9 << 1 | 1 << 18 | 1 << 20)
    await bench.read(LOG_HEAD0 + 28, 0xBEEF | 0x1A5 << 16)
    await log_scan(bench, 4, False)
    for _ in range(400):
        status, valid, captured = await log_scan(bench, 4, True)
        if status == READY and valid:
            break
    assert captured << 3 == (9 << 240) | (1 << 239) | (1 << 237) | (0x1A5 << 228) | (0xBEEF << 131)
