import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge, Timer  # noqa: E402

from env import RegStatus  # noqa: E402
from env.apb import ApbPins, ApbTrace  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.resets import ALL_CTRL, check_cut_register_write, cut_register_write, set_func_rst  # noqa: E402
from env.safety import (  # noqa: E402
    ERR_BAD_VALUE,
    ERR_FUSE_BUSY,
    ERR_LOG_EMPTY,
    ERR_PROG_LOCKED,
    ERR_READ_ONLY,
    ERR_RUN_ACTIVE,
    ERR_UNMAPPED,
    REG,
    SafetyBench,
)
from env.predict import model_faults  # noqa: E402
from model import MacroSetup, RunSettings  # noqa: E402
from model.powerup import run_powerup  # noqa: E402

TABLE = "safety"
REG_ID_VALUE = 0x474D4231
# VERSION at its address in the specification, so that a map that moves it is caught
REG_VERSION = 0x008
VERSION_VALUE = 0x0001_0001
FUSE_MARKER = 0x474D4655
MARCH_CM = [0x00000222, 0x00000C40, 0x00000940, 0x00000C41, 0x00000941, 0x00000022]

# controller 0 holds the power-up macro s0; it stays in functional reset unless a test
# releases it, so that no power-up run starts behind the register tests
HELD = 0x01
RELEASED = ALL_CTRL & ~HELD
RUN_MACRO = 3
# a built controller with neither the held power-up macro nor RUN_MACRO, free for program writes
SPARE_CTRL = 2

WRITE_ONLY = ("RUN_CTRL", "LOG_POP", "FUSE_CMD", "SAFETY_CLEAR")
READ_ONLY = (
    ["ID", "CONFIG", "RUN_STATUS", "RUN_CYCLES", "LOG_STATUS", "REPAIR_STATUS", "REPAIR_ROWS", "REPAIR_COLS",
     "FUSE_STATUS", "FUSE_COUNT", "SAFETY_STATUS", "FAULT_INFO", "FAULT_WHERE", "ONLINE_COUNT", "ONLINE_STATUS"]
    + [f"MACRO_DONE{i}" for i in range(4)]
    + [f"MACRO_FAIL{i}" for i in range(4)]
    + [f"UNREPAIRABLE{i}" for i in range(4)]
    + [f"LOG_HEAD{i}" for i in range(8)]
)
UNMAPPED = (0x001, 0x002, 0x003, 0x00C, 0x03C, 0x06A, 0x068, 0x06C, 0x07C, 0x0BF, 0x0EC, 0x0F0, 0x0FC,
            0x114, 0x118, 0x11C, 0x14A, 0x14C, 0x150, 0x400, 0x800, 0xFFC)


def address(name):
    """Register address by name, indexed names included (RUN_SEL2, LOG_HEAD7, ...)."""
    if name in REG:
        return REG[name]
    for base in ("RUN_SEL", "MACRO_DONE", "MACRO_FAIL", "LOG_HEAD", "CTRL_STATUS", "UNREPAIRABLE", "ONLINE_MACRO"):
        if name.startswith(base) and name[len(base):].isdigit():
            return REG[base + "0"] + 4 * int(name[len(base):])
    raise KeyError(name)


def read_only(bench):
    """READ_ONLY and the CTRL_STATUS registers of the built controllers."""
    return list(READ_ONLY) + [f"CTRL_STATUS{i}" for i in range(bench.num_ctrls)]


def legal_select(bench, name, value):
    """value with the CTRL field of a select register set to a built controller."""
    shift = 4 if name == "PROG_SEL" else 0
    ctrl = bench.rng.randrange(bench.num_ctrls)
    return value & ~(0x7 << shift) | (ctrl << shift)


SELECTS = ("PROG_SEL", "LOG_SEL", "FAULT_SEL", "ONLINE_SEL")


def present_bits(bench, word_index):
    count = len(bench.table)
    return ((1 << count) - 1) >> (32 * word_index) & 0xFFFF_FFFF


def reset_values(bench):
    values = {
        "ID": REG_ID_VALUE,
        "CONFIG": len(bench.table) | (bench.num_ctrls << 8) | (1 << 12) | (bench.log_depth << 16) | (bench.link_stages << 24),
        "RUN_CFG": 0,
        "RUN_RANGE": 0x3FFF0000,
        "BUDGET": bench.table.data["budget"],
        "RUN_STATUS": 0,
        "RUN_CYCLES": 0,
        "ERR": 0,
        "PROG_SEL": 0,
        "PROG_DATA": MARCH_CM[0],
        "LOG_SEL": 0,
        "LOG_STATUS": 0,
        "REPAIR_SEL": 0,
        "REPAIR_ROWS": 0,
        "REPAIR_COLS": 0,
        "SAFETY_STATUS": 0,
        "FAULT_SEL": 0,
        "FAULT_INFO": 0,
        "FAULT_WHERE": 0,
        "ONLINE_CTRL": 0,
        "ONLINE_WORDS": 16,
        "ONLINE_INTERVAL": 4096,
        "ONLINE_TIMEOUT": 256,
        "ONLINE_SEL": 0,
        "ONLINE_COUNT": 0,
        "ONLINE_STATUS": 0,
    }
    for name in WRITE_ONLY:
        values[name] = 0
    for index in range(4):
        for base in ("RUN_SEL", "MACRO_DONE", "MACRO_FAIL", "UNREPAIRABLE", "ONLINE_MACRO"):
            values[f"{base}{index}"] = 0
    for index in range(8):
        values[f"LOG_HEAD{index}"] = 0
    for index in range(bench.num_ctrls):
        values[f"CTRL_STATUS{index}"] = 0
    return values


async def bring_up(dut, release=RELEASED, **kwargs):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=kwargs.pop("watchdog_cycles", 600_000), **kwargs)
    await bench.start(release=release)
    return bench


async def check_reset_values(bench, when):
    for name, value in reset_values(bench).items():
        data, error = await bench.apb.read(address(name))
        bench.scoreboard.check_equal(f"PSLVERR reading {name} {when}", int(error), 0)
        bench.scoreboard.check_equal(f"{name} {when}", data, value)


@cocotb.test()
async def register_reset_values(dut):
    """Every register reads its reset value over APB after power-on and again after rst_n
    alone; the TAP reads the same values."""
    bench = await bring_up(dut)
    await check_reset_values(bench, "after power-on")
    for name in ("ID", "CONFIG", "ONLINE_WORDS", "ONLINE_INTERVAL", "ONLINE_TIMEOUT", "RUN_RANGE"):
        bench.scoreboard.check_equal(f"{name} through the TAP", await bench.reg.read(address(name)),
                                     reset_values(bench)[name])

    # change what can be changed, then rst_n alone puts it back
    await bench.write(address("RUN_CFG"), 5)
    await bench.write(address("BUDGET"), 77)
    await bench.write(address("ONLINE_WORDS"), 3)
    await bench.write(address("ONLINE_INTERVAL"), 99)
    await bench.write(address("FAULT_SEL"), SPARE_CTRL)
    await bench.write(address("PROG_SEL"), 0x5 | (SPARE_CTRL << 4))
    await bench.apb.write(0x00C, 1)
    await bench.resets.pulse_rst()
    await bench.clk_cycles(8)
    bench.forget_settings()
    await check_reset_values(bench, "after rst_n")
    bench.finish()


@cocotb.test()
async def read_write_registers(dut):
    """Read-write registers keep what is written in their fields and read 0 in reserved
    bits; bits of absent macros read 0."""
    bench = await bring_up(dut)
    fields = {
        "RUN_RANGE": 0x3FFF3FFF,
        "BUDGET": 0xFFFF,
        "PROG_SEL": 0x7F,
        "LOG_SEL": 0x7,
        "REPAIR_SEL": 0x7F,
        "FAULT_SEL": 0x7,
        "ONLINE_INTERVAL": 0xFFFFFF,
        "ONLINE_TIMEOUT": 0xFFFF,
        "ONLINE_SEL": 0x7,
        "ONLINE_CTRL": bench.all_ctrls,
    }
    for index in range(4):
        fields[f"RUN_SEL{index}"] = present_bits(bench, index)
        fields[f"ONLINE_MACRO{index}"] = present_bits(bench, index)
    for name, mask in fields.items():
        for value in (0xFFFF_FFFF, 0, bench.rng.getrandbits(32), 0xA5A5_5A5A):
            if name in SELECTS:
                value = legal_select(bench, name, value)
            await bench.write(address(name), value)
            bench.scoreboard.check_equal(f"{name} after writing {value:#010x}", await bench.read(address(name)),
                                         value & mask)
    await bench.write(address("ONLINE_CTRL"), 0)

    # RUN_CFG: every legal ALGO and BG, reserved bits above bit 16 (16:15 are ECC)
    for algo in range(3):
        for bg in range(6):
            value = algo | (bg << 2) | (bench.rng.getrandbits(8) << 5) | (bench.rng.getrandbits(2) << 13)
            await bench.write(address("RUN_CFG"), value | 0xFFFE_0000)
            bench.scoreboard.check_equal(f"RUN_CFG {value:#x}", await bench.read(address("RUN_CFG")), value)

    # ONLINE_WORDS over its legal range
    for words in (1, 2, 16, 63, 64):
        await bench.write(address("ONLINE_WORDS"), words)
        bench.scoreboard.check_equal(f"ONLINE_WORDS {words}", await bench.read(address("ONLINE_WORDS")), words)

    # the program store of an idle controller through PROG_SEL and PROG_DATA
    words = [bench.rng.getrandbits(24) << 8 | (2 << 5) | bench.rng.choice((0, 1, 2)) for _ in range(8)]
    for index, word in enumerate(words):
        await bench.write(address("PROG_SEL"), index | (SPARE_CTRL << 4))
        await bench.write(address("PROG_DATA"), word)
    for index, word in enumerate(words):
        await bench.write(address("PROG_SEL"), index | (SPARE_CTRL << 4))
        bench.scoreboard.check_equal(f"store {SPARE_CTRL} element {index}", await bench.read(address("PROG_DATA")), word)
    await bench.write(address("PROG_SEL"), 8 | (SPARE_CTRL << 4))
    await bench.write(address("PROG_DATA"), 0xFFFF_FFF3)
    bench.scoreboard.check_equal(f"store {SPARE_CTRL} element count", await bench.read(address("PROG_DATA")) & 0xF, 3)

    # ERR is write one to clear
    await bench.apb.read(0x00C)
    await bench.apb.write(address("ID"), 0)
    bench.scoreboard.check_equal("ERR with two errors", await bench.read(address("ERR")), ERR_UNMAPPED | ERR_READ_ONLY)
    await bench.write(address("ERR"), ERR_READ_ONLY)
    bench.scoreboard.check_equal("ERR after clearing one bit", await bench.read(address("ERR")), ERR_UNMAPPED)
    await bench.write(address("ERR"), 0)
    bench.scoreboard.check_equal("ERR after writing 0", await bench.read(address("ERR")), ERR_UNMAPPED)
    await bench.write(address("ERR"), 0xFFFF_FFFF)
    bench.scoreboard.check_equal("ERR after clearing", await bench.read(address("ERR")), 0)
    bench.finish()


@cocotb.test()
async def read_only_and_write_only(dut):
    """A write to a read-only register fails with READ_ONLY and changes nothing; a read of a
    write-only register returns 0 without an error."""
    bench = await bring_up(dut)
    for name in read_only(bench):
        before = await bench.read(address(name))
        await bench.expect_error(ERR_READ_ONLY, address(name), write=True, data=0x5A5A_5A5A)
        bench.scoreboard.check_equal(f"{name} after a refused write", await bench.read(address(name)), before)
    for name in WRITE_ONLY:
        data, error = await bench.apb.read(address(name))
        bench.scoreboard.check_equal(f"PSLVERR reading {name}", int(error), 0)
        bench.scoreboard.check_equal(f"read of {name}", data, 0)
    bench.scoreboard.check_equal("ERR after the reads", await bench.read(address("ERR")), 0)
    bench.finish()


@cocotb.test()
async def version_register(dut):
    """VERSION reads release 1.1 over APB and through the TAP. A write fails with PSLVERR and
    READ_ONLY from either port, with any PSTRB, and changes nothing. A read issued in rst_n, one
    whose setup phase is the first cycle after rst_n and the first TAP reads after rst_n and
    trst_n return it."""
    bench = await bring_up(dut)
    data, error = await bench.apb.read(REG_VERSION)
    bench.scoreboard.check_equal("VERSION over APB", (data, int(error)), (VERSION_VALUE, 0))
    bench.scoreboard.check_equal("VERSION through the TAP", await bench.reg.read(REG_VERSION), VERSION_VALUE)

    await bench.write(address("BUDGET"), 0x1234)
    others = ("ID", "CONFIG", "BUDGET", "ONLINE_WORDS", "RUN_STATUS")
    before = {name: await bench.read(address(name)) for name in others}
    for value, strb in ((0xFFFF_FFFF, 0xF), (0, 0xF), (0x0002_0001, 0x3)):
        await bench.expect_error(ERR_READ_ONLY, REG_VERSION, write=True, data=value, strb=strb,
                                 what=f"write of {value:#010x} to VERSION with PSTRB {strb:#x}")
        bench.scoreboard.check_equal(f"VERSION after a write of {value:#010x}", await bench.read(REG_VERSION),
                                     VERSION_VALUE)
    status, _ = await bench.reg.access(REG_VERSION, True, 0xFFFF_FFFF)
    bench.scoreboard.check_equal("status of a TAP write to VERSION", status, RegStatus.ERROR)
    bench.scoreboard.check_equal("ERR after the TAP write to VERSION", await bench.read(address("ERR")), ERR_READ_ONLY)
    await bench.write(address("ERR"), 0xFFFF_FFFF)
    bench.scoreboard.check_equal("VERSION after the TAP write", await bench.read(REG_VERSION), VERSION_VALUE)
    for name, value in before.items():
        bench.scoreboard.check_equal(f"{name} after the VERSION writes", await bench.read(address(name)), value)

    # a read issued in rst_n waits and is performed after it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.clk_cycles(3)
    read = cocotb.start_soon(bench.apb.read(REG_VERSION))
    await bench.clk_cycles(8)
    await Timer(700, unit="ps")
    dut.rst_n.value = 1
    data, error = await read
    bench.scoreboard.check_equal("VERSION read issued in rst_n", (data, int(error)), (VERSION_VALUE, 0))

    # setup phase in the first cycle after rst_n ends
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.clk_cycles(4)
    await FallingEdge(dut.clk)
    bench.apb.queue(False, REG_VERSION)
    dut.rst_n.value = 1
    bench.scoreboard.check_equal("VERSION read right after rst_n", await bench.apb.wait_all(), [(VERSION_VALUE, False)])
    bench.forget_settings()
    bench.scoreboard.check_equal("BUDGET after rst_n", await bench.read(address("BUDGET")),
                                 reset_values(bench)["BUDGET"])

    # the TAP path: the first read taken after rst_n and after trst_n
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    read = cocotb.start_soon(bench.reg.read(REG_VERSION))
    await bench.clk_cycles(4)
    dut.rst_n.value = 1
    bench.scoreboard.check_equal("first TAP read of VERSION after rst_n", await read, VERSION_VALUE)
    await bench.resets.pulse_trst()
    bench.tap.forget_ir()
    bench.scoreboard.check_equal("first TAP read of VERSION after trst_n", await bench.reg.read(REG_VERSION),
                                 VERSION_VALUE)
    bench.finish()


@cocotb.test()
async def error_responses(dut):
    """Every error case gives PSLVERR with PREADY, PRDATA 0, exactly its ERR bit, and no
    change; the checks come in the order of the register block."""
    bench = await bring_up(dut)
    for where in UNMAPPED:
        await bench.expect_error(ERR_UNMAPPED, where)
        await bench.expect_error(ERR_UNMAPPED, where, write=True, data=0xFFFF_FFFF)
        await bench.expect_error(ERR_UNMAPPED, where, write=True, data=1, strb=0x3, what=f"partial write 0x{where:03x}")

    # a partial write: address checks first, then BAD_VALUE, and nothing changes
    await bench.expect_error(ERR_READ_ONLY, address("ID"), write=True, data=1, strb=0x1, what="partial write of ID")
    await bench.write(address("BUDGET"), 0x1234)
    for strb in range(15):
        await bench.expect_error(ERR_BAD_VALUE, address("BUDGET"), write=True, data=0xBEEF, strb=strb,
                                 what=f"write of BUDGET with PSTRB {strb:#x}")
    bench.scoreboard.check_equal("BUDGET after partial writes", await bench.read(address("BUDGET")), 0x1234)
    await bench.expect_error(ERR_BAD_VALUE, address("RUN_CTRL"), write=True, data=1, strb=0x1,
                             what="partial write of START")
    bench.scoreboard.check_equal("RUN_STATUS after a partial START", await bench.read(address("RUN_STATUS")), 0)

    # bad values
    await bench.write(address("RUN_CFG"), 1 | (2 << 2))
    for value in (6 << 2, 7 << 2, 3 | (7 << 2)):
        await bench.expect_error(ERR_BAD_VALUE, address("RUN_CFG"), write=True, data=value)
    bench.scoreboard.check_equal("RUN_CFG after BAD_VALUE", await bench.read(address("RUN_CFG")), 1 | (2 << 2))
    # ALGO 3, the two-port March C-, is a valid setting
    await bench.write(address("RUN_CFG"), 3)
    bench.scoreboard.check_equal("RUN_CFG with ALGO 3", await bench.read(address("RUN_CFG")), 3)
    await bench.write(address("RUN_CFG"), 1 | (2 << 2))
    await bench.write(address("ONLINE_WORDS"), 9)
    for value in (0, 65, 127, 0x80):
        await bench.expect_error(ERR_BAD_VALUE, address("ONLINE_WORDS"), write=True, data=value)
    bench.scoreboard.check_equal("ONLINE_WORDS after BAD_VALUE", await bench.read(address("ONLINE_WORDS")), 9)
    for value in (0, 5, 6, 7):
        await bench.expect_error(ERR_BAD_VALUE, address("FUSE_CMD"), write=True, data=value)
    await bench.write(address("PROG_SEL"), 2 | (SPARE_CTRL << 4))
    for word in (0x00000000, 0x000000E0, 0x00000CE0, 0x000000E1):
        await bench.expect_error(ERR_BAD_VALUE, address("PROG_DATA"), write=True, data=word)
    bench.scoreboard.check_equal(f"store {SPARE_CTRL} element 2", await bench.read(address("PROG_DATA")), MARCH_CM[2])
    await bench.write(address("PROG_SEL"), 8 | (SPARE_CTRL << 4))
    for count in (0, 9, 15):
        await bench.expect_error(ERR_BAD_VALUE, address("PROG_DATA"), write=True, data=count)
    bench.scoreboard.check_equal(f"store {SPARE_CTRL} count", await bench.read(address("PROG_DATA")) & 0xF, 6)
    await bench.write(address("PROG_SEL"), 11 | (SPARE_CTRL << 4))
    await bench.expect_error(ERR_BAD_VALUE, address("PROG_DATA"), write=True, data=MARCH_CM[0])
    bench.scoreboard.check_equal("PROG_DATA at index 11", await bench.read(address("PROG_DATA")), 0)
    await bench.write(address("RUN_SEL0"), 1 << RUN_MACRO)
    await bench.write(address("RUN_RANGE"), 5 | (4 << 16))
    await bench.expect_error(ERR_BAD_VALUE, address("RUN_CTRL"), write=True, data=1, what="START with ROW_FIRST > ROW_LAST")
    bench.scoreboard.check_equal("RUN_STATUS after refused START", await bench.read(address("RUN_STATUS")), 0)
    await bench.write(address("RUN_RANGE"), 0x3FFF0000)

    # empty log
    await bench.write(address("LOG_SEL"), 1)
    await bench.expect_error(ERR_LOG_EMPTY, address("LOG_POP"), write=True, data=0)

    # a run keeps START, FUSE_CMD and the program store of its controller locked
    ctrl = bench.table[RUN_MACRO]["ctrl"]
    await bench.write(address("RUN_CFG"), 0 | (4 << 2) | (8 << 5))
    await bench.write(address("RUN_CTRL"), 1)
    await bench.expect_error(ERR_RUN_ACTIVE, address("RUN_CTRL"), write=True, data=1, what="START during a run")
    await bench.expect_error(ERR_RUN_ACTIVE, address("FUSE_CMD"), write=True, data=1, what="FUSE_CMD during a run")
    await bench.expect_error(ERR_RUN_ACTIVE, address("FUSE_CMD"), write=True, data=6,
                             what="bad FUSE_CMD during a run")
    await bench.expect_error(ERR_BAD_VALUE, address("RUN_CTRL"), write=True, data=1, strb=0x7,
                             what="partial START during a run")
    await bench.write(address("PROG_SEL"), 1 | (ctrl << 4))
    await bench.expect_error(ERR_PROG_LOCKED, address("PROG_DATA"), write=True, data=0x00000940,
                             what="program write to a busy controller")
    bench.scoreboard.check_equal("store of the busy controller", await bench.read(address("PROG_DATA")), MARCH_CM[1])
    await bench.write(address("RUN_CTRL"), 2)
    await bench.wait_done(max_cycles=20_000)
    await bench.clk_cycles(20)

    # the fuse controller busy with a load refuses START and FUSE_CMD; with the marker in the
    # image the load reads the records and shifts the chain, so it lasts well past the burst
    await bench.fuse.write(0, FUSE_MARKER)
    await bench.write(address("RUN_CFG"), 0)
    results = await bench.apb.burst([(True, address("FUSE_CMD"), 1, 0xF, 0), (True, address("RUN_CTRL"), 1, 0xF, 0),
                                     (True, address("FUSE_CMD"), 1, 0xF, 0), (True, address("FUSE_CMD"), 9, 0xF, 0)])
    bench.scoreboard.check_equal("LOAD accepted", results[0][1], False)
    bench.scoreboard.check_equal("START while the fuse controller loads", results[1][1], True)
    bench.scoreboard.check_equal("FUSE_CMD while the fuse controller loads", results[2][1], True)
    bench.scoreboard.check_equal("bad FUSE_CMD while the fuse controller loads", results[3][1], True)
    bench.scoreboard.check_equal("ERR after the refused commands", await bench.read(address("ERR")), ERR_FUSE_BUSY)
    await bench.write(address("ERR"), 0xFF)
    while (await bench.read(address("FUSE_STATUS"))) & 1:
        await bench.clk_cycles(16)
    await bench.fuse.clear()
    bench.finish()


@cocotb.test()
async def back_to_back_and_wait_states(dut):
    """Random transfers with no idle cycle between them, then with random gaps, random
    PPROT and accesses that hold off the next one (program writes, pops of an empty log);
    every read returns the last value written."""
    bench = await bring_up(dut)
    rng = bench.rng
    registers = {"RUN_RANGE": 0x3FFF3FFF, "BUDGET": 0xFFFF, "ONLINE_INTERVAL": 0xFFFFFF, "ONLINE_TIMEOUT": 0xFFFF,
                 "FAULT_SEL": 7, "LOG_SEL": 7, "ONLINE_SEL": 7, "RUN_SEL1": 0, "REPAIR_SEL": 0x7F}
    shadow = {name: await bench.read(address(name)) for name in registers}
    latencies = {}
    for round_index in range(24):
        transfers = []
        expected = []
        for _ in range(rng.randint(2, 12)):
            name = rng.choice(sorted(registers))
            prot = rng.randrange(8)
            kind = rng.random()
            if kind < 0.4:
                value = rng.getrandbits(32)
                if name in SELECTS:
                    value = legal_select(bench, name, value)
                transfers.append((True, address(name), value, 0xF, prot))
                shadow[name] = value & registers[name]
                expected.append((f"write {name}", False, None))
            elif kind < 0.85:
                transfers.append((False, address(name), 0, 0xF, prot))
                expected.append((f"read {name}", False, shadow[name]))
            elif kind < 0.93:
                transfers.append((True, address("LOG_POP"), 0, 0xF, prot))
                expected.append(("pop of an empty log", True, None))
            else:
                transfers.append((True, address("PROG_DATA"), MARCH_CM[0], 0xF, prot))
                expected.append(("program write", False, None))
        if round_index % 2:
            await bench.clk_cycles(rng.randint(0, 5))
            results = await bench.apb.burst(transfers)
        else:
            results = []
            for transfer in transfers:
                for _ in range(rng.randint(0, 3)):
                    await RisingEdge(dut.clk)
                start = bench.cycle()
                results += await bench.apb.burst([transfer])
                latency = bench.apb.last.cycle - start
                latencies[latency] = latencies.get(latency, 0) + 1
        for (what, error, value), (data, seen_error) in zip(expected, results):
            bench.scoreboard.check_equal(f"round {round_index} {what}: PSLVERR", seen_error, error)
            if value is not None:
                bench.scoreboard.check_equal(f"round {round_index} {what}", data, value)
        await bench.write(address("ERR"), 0xFF)
    bench.log.info("clk cycles from the setup phase to the completion: %s", dict(sorted(latencies.items())))
    bench.finish()


@cocotb.test()
async def strobes_and_protection(dut):
    """Reads ignore PSTRB, partial writes are refused, and every PPROT value reaches every
    register."""
    bench = await bring_up(dut)
    await bench.write(address("ONLINE_INTERVAL"), 0x123456)
    for strb in range(16):
        dut.PSTRB.value = strb
        await bench.apb.wait_all()
        bench.apb.queue(False, address("ONLINE_INTERVAL"))
        ((data, error),) = await bench.apb.wait_all()
        bench.scoreboard.check_equal(f"read with PSTRB {strb:#x}", (data, error), (0x123456, False))
    for prot in range(8):
        value = bench.rng.getrandbits(16)
        _, error = await bench.apb.write(address("BUDGET"), value, prot=prot)
        bench.scoreboard.check_equal(f"write with PPROT {prot}", error, False)
        data, error = await bench.apb.read(address("BUDGET"), prot=prot)
        bench.scoreboard.check_equal(f"read with PPROT {prot}", (data, error), (value, False))
        data, error = await bench.apb.read(address("SAFETY_STATUS"), prot=prot)
        bench.scoreboard.check_equal(f"SAFETY_STATUS with PPROT {prot}", error, False)
        data, error = await bench.apb.write(address("ID"), 0, prot=prot)
        bench.scoreboard.check_equal(f"refused write with PPROT {prot}", error, True)
    await bench.write(address("ERR"), 0xFF)
    bench.finish()


@cocotb.test()
async def tap_and_apb_together(dut):
    """The TAP hammers its registers while APB hammers others, both at full rate, so that
    requests meet in one cycle many times; each side reads exactly what it wrote and every
    response is its own. With a program write from both sides, the store ends with the
    value of whichever was performed last, and neither response is lost."""
    bench = await bring_up(dut, tck_period_ps=300)
    rng = bench.rng
    stop = False
    tap_errors = []

    async def tap_side():
        count = 0
        while not stop:
            value = rng.getrandbits(32) & 0x3FFF3FFF
            await bench.reg.write(address("RUN_RANGE"), value)
            seen = await bench.reg.read(address("RUN_RANGE"))
            if seen != value:
                tap_errors.append((value, seen))
            count += 1
        return count

    task = cocotb.start_soon(tap_side())
    apb_count = 0
    for _ in range(300):
        value = rng.getrandbits(24)
        results = await bench.apb.burst([(True, address("ONLINE_INTERVAL"), value, 0xF, 0),
                                         (False, address("ONLINE_INTERVAL"), 0, 0xF, 0),
                                         (False, address("ID"), 0, 0xF, 0)])
        bench.scoreboard.check_equal("APB responses beside the TAP", results,
                                     [(0, False), (value, False), (REG_ID_VALUE, False)])
        apb_count += 1
    stop = True
    tap_count = await task
    bench.scoreboard.check_equal("TAP read-backs beside APB", tap_errors, [])
    bench.log.info("%d TAP write-read pairs beside %d APB bursts", tap_count, apb_count)

    # the same register from both sides, the APB write swept over the TAP write
    orders = {}
    await bench.write(address("PROG_SEL"), 0 | (SPARE_CTRL << 4))
    for offset in range(40):
        await bench.write(address("PROG_DATA"), MARCH_CM[0])
        tap_value, apb_value = 0x00011C40, 0x00022940
        tap_task = cocotb.start_soon(bench.reg.write(address("PROG_DATA"), tap_value))
        await bench.clk_cycles(offset)
        _, error = await bench.apb.write(address("PROG_DATA"), apb_value)
        await tap_task
        bench.scoreboard.check_equal(f"APB program write at offset {offset}", error, False)
        bench.scoreboard.check_equal(f"TAP status at offset {offset}", bench.reg.last_status, RegStatus.READY)
        final = await bench.read(address("PROG_DATA"))
        if final not in (tap_value, apb_value):
            bench.scoreboard.error(f"offset {offset}: store holds {final:#x}")
        orders[offset] = "tap last" if final == tap_value else "apb last"
    bench.log.info("order by offset: %s", orders)
    bench.finish()


@cocotb.test()
async def access_around_reset(dut):
    """PREADY stays low while rst_n is asserted and a transfer started in reset is performed
    after it; a transfer whose setup phase is the first cycle after rst_n ends is performed
    too, as is one in progress when rst_n is asserted."""
    bench = await bring_up(dut)
    ready_in_reset = []

    async def watch_ready():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.rst_n.value) == 0 and str(dut.PREADY.value) == "1":
                ready_in_reset.append(bench.cycle())

    watcher = cocotb.start_soon(watch_ready())

    # a write issued in reset waits and is performed after it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.clk_cycles(3)
    write = cocotb.start_soon(bench.apb.write(address("ONLINE_TIMEOUT"), 0x4321))
    await bench.clk_cycles(20)
    bench.scoreboard.check_equal("transfer done while rst_n is asserted", write.done(), False)
    await Timer(700, unit="ps")
    dut.rst_n.value = 1
    _, error = await write
    bench.scoreboard.check_equal("PSLVERR of the write issued in reset", error, False)
    bench.scoreboard.check_equal("ONLINE_TIMEOUT after the write issued in reset",
                                 await bench.read(address("ONLINE_TIMEOUT")), 0x4321)

    # setup phase in the first cycle after rst_n ends
    for hold in (2, 5):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await bench.clk_cycles(hold)
        await FallingEdge(dut.clk)
        bench.apb.queue(True, address("ONLINE_INTERVAL"), 0x777 + hold)
        bench.apb.queue(False, address("ONLINE_INTERVAL"))
        dut.rst_n.value = 1
        results = await bench.apb.wait_all()
        bench.scoreboard.check_equal(f"accesses right after rst_n ({hold} cycles)", results,
                                     [(0, False), (0x777 + hold, False)])

    # rst_n in the access phase of a write
    for offset in (0, 1):
        bench.apb.queue(True, address("BUDGET"), 0x3300 + offset)
        await RisingEdge(dut.clk)
        for _ in range(offset + 1):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        reset_at = bench.cycle()
        await bench.clk_cycles(4)
        await Timer(500, unit="ps")
        dut.rst_n.value = 1
        ((_, error),) = await bench.apb.wait_all()
        bench.scoreboard.check_equal(f"PSLVERR of the write in progress at rst_n ({offset})", error, False)
        # a write that completed before the reset is undone by it, one that waited is performed after it
        expected = 0xFFFF if bench.apb.last.cycle < reset_at else 0x3300 + offset
        bench.scoreboard.check_equal(f"BUDGET after the write in progress at rst_n ({offset})",
                                     await bench.read(address("BUDGET")), expected)
    watcher.cancel()
    bench.scoreboard.check_equal("clk cycles with PREADY high in rst_n", ready_in_reset, [])
    bench.forget_settings()
    bench.finish()


@cocotb.test()
async def tap_request_across_rst_n(dut):
    """rst_n asserted 1 to 31 clk cycles after the tck side raised the request of a TAP
    register write, with an APB write in its setup phase at the assertion: every TAP write
    whose request was still high ends ABORTED at the REG_ACCESS capture and is not performed
    after the reset, the APB write waits and is performed after it, and the next TAP access
    completes."""
    bench = await bring_up(dut)
    budget_reset = reset_values(bench)["BUDGET"]
    cut = 0
    points = [(offset, False) for offset in range(0, 31, 2)] + [(offset, True) for offset in (0, 5)]
    for offset, park in points:
        value = 0x4000 + (offset << 1) + int(park)
        timeout = 0x100 + offset

        def apb_write(timeout=timeout):
            bench.apb.queue(True, address("ONLINE_TIMEOUT"), timeout)

        in_flight, status = await cut_register_write(bench, address("BUDGET"), value, offset, park_tck=park,
                                                     before_reset=apb_write)
        ((_, error),) = await bench.apb.wait_all()
        bench.forget_settings()
        parked = " with tck parked" if park else ""
        what = f"TAP write of {value:#x}, rst_n {offset + 1} clk cycles after its request{parked}"
        cut += await check_cut_register_write(bench, what, in_flight, status, address("BUDGET"), budget_reset)
        bench.scoreboard.check_equal(f"{what}: PSLVERR of the APB write across rst_n", error, False)
        bench.scoreboard.check_equal(f"{what}: ONLINE_TIMEOUT", await bench.read(address("ONLINE_TIMEOUT")), timeout)
    if cut < 6:
        bench.scoreboard.error(f"only {cut} requests were high at rst_n")
    bench.finish()


@cocotb.test()
async def start_right_after_abort(dut):
    """START through APB right after ABORT, back to back: refused with RUN_ACTIVE while
    RUN_STATUS.ACTIVE is held for 2L + 5 cycles, then accepted, and the new run gives the
    model's log and RUN_CYCLES."""
    bench = await bring_up(dut)
    macro = RUN_MACRO
    ctrl = bench.table[macro]["ctrl"]
    order = bench.addresses(macro)
    faults = {macro: [Fault(FaultKind.STUCK, order[p], 1, value=1) for p in range(6)]}
    settings = RunSettings(algo=0, bg=0, select=frozenset({macro}))
    prediction = bench.predict(settings, faults)
    hold = 2 * bench.link_stages + 5
    for delay in (60, 300, 700, 1100):
        await bench.prepare(settings, faults)
        await bench.write(address("RUN_CTRL"), 1)
        await bench.clk_cycles(delay)
        transfers = [(True, address("RUN_CTRL"), 2, 0xF, 0)]
        for _ in range(hold + 6):
            transfers += [(False, address("RUN_STATUS"), 0, 0xF, 0), (True, address("RUN_CTRL"), 1, 0xF, 0)]
        abort_at = bench.cycle()
        results = await bench.apb.burst(transfers)
        results_cycles = [response.cycle for response in bench.apb.history[-len(results):]]
        # ACTIVE may fall between a RUN_STATUS read and the START that follows it, so the read
        # ahead of the accepted START may still show ACTIVE = 1; the hold is checked in cycles
        abort_cycle = results_cycles[0]
        accepted = None
        for index in range(1, len(results), 2):
            status, _ = results[index]
            _, refused = results[index + 1]
            if not refused:
                accepted = index
                start_after = results_cycles[index + 1] - abort_cycle
                bench.scoreboard.check_equal(f"accepted START at least the hold after ABORT (ABORT at {delay}, "
                                             f"{start_after} clk)", start_after >= hold, True)
                break
            bench.scoreboard.check_equal(f"ACTIVE before a refused START (ABORT at {delay})", status & 1, 1)
            refused_after = results_cycles[index + 1] - abort_cycle
            bench.scoreboard.check_equal(f"refused START inside the hold (ABORT at {delay}, {refused_after} clk)",
                                         refused_after <= hold, True)
        if accepted is None:
            bench.scoreboard.error(f"ABORT at {delay}: no START accepted in {len(results)} transfers")
            await bench.write(address("RUN_CTRL"), 1)
        else:
            bench.scoreboard.check_equal(f"START refused right after ABORT at {delay}", accepted > 1, True)
        bench.scoreboard.check_equal(f"ERR after the refused STARTs (ABORT at {delay})",
                                     await bench.read(address("ERR")), ERR_RUN_ACTIVE)
        await bench.write(address("ERR"), 0xFF)
        await bench.clk_cycles(16)
        if accepted is not None:
            bench.log.info("ABORT %d clk after START: %d STARTs refused, the next accepted %d clk after the burst "
                           "began", delay, (accepted - 1) // 2, results_cycles[accepted + 1] - abort_at)
        await bench.wait_done(max_cycles=100_000)
        seen = await bench.read_results([ctrl], method="apb")
        # entries of the aborted run that reached the log before the ABORT stay ahead of the new ones
        expected = prediction.logs[ctrl]
        seen["logs"][ctrl] = seen["logs"][ctrl][max(0, len(seen["logs"][ctrl]) - len(expected)):]
        bench.scoreboard.compare_result(prediction, seen)
        bench.check_status(seen, prediction)
    bench.finish()


@cocotb.test()
async def fault_report_and_clear(dut):
    """A fault found by the power-up run of controller 0 raises safety_error[0] only and
    records cause 1, its macro, element and logical address; SAFETY_CLEAR of another
    controller changes nothing, of controller 0 clears it; rst_n clears it too."""
    bench = await bring_up(dut)
    macro = 0
    order = bench.addresses(macro)
    faults = {macro: [Fault(FaultKind.STUCK, order[37], 3, value=1), Fault(FaultKind.STUCK, order[50], 0, value=1)]}
    await bench.set_faults(faults)
    setups = {macro: MacroSetup(faults=model_faults(faults[macro]))}
    prediction = run_powerup(bench.mtable, {0}, bench.table.data["budget"], bench.link_stages, setups)
    record = prediction.fault_records()[0]
    bench.scoreboard.check_equal("safety_error before the power-up run", int(dut.safety_error.value), 0)
    set_func_rst(dut, ALL_CTRL)
    status = await bench.wait_powerup([0], restart=True)
    bench.scoreboard.check_equal("SAFETY_STATUS after a failing power-up run", status.word,
                                 prediction.safety_error_bits() | (prediction.done_bits() << 8)
                                 | (prediction.pass_bits() << 16))
    bench.scoreboard.check_equal("safety_error", int(dut.safety_error.value), 0x01)
    for ctrl in range(bench.num_ctrls):
        info, where = await bench.fault_record(ctrl)
        if ctrl == 0:
            bench.scoreboard.check_equal("FAULT_INFO of controller 0", info, record.info_word())
            bench.scoreboard.check_equal("FAULT_WHERE of controller 0", where, record.where)
        else:
            bench.scoreboard.check_equal(f"fault record of controller {ctrl}", (info, where), (0, 0))
    tap_status = await bench.reg.read(address("SAFETY_STATUS"))
    bench.scoreboard.check_equal("SAFETY_STATUS through the TAP", tap_status, status.word)
    seen = await bench.read_results([0], method="apb")
    bench.scoreboard.compare_result(prediction.run, seen)

    await bench.write(address("SAFETY_CLEAR"), 0xFE)
    bench.scoreboard.check_equal("safety_error after clearing others", int(dut.safety_error.value), 0x01)
    info, _ = await bench.fault_record(0)
    bench.scoreboard.check_equal("FAULT_INFO after clearing others", info, record.info_word())
    await bench.write(address("SAFETY_CLEAR"), 0x01)
    await bench.clk_cycles(2)
    bench.scoreboard.check_equal("safety_error after SAFETY_CLEAR", int(dut.safety_error.value), 0)
    bench.scoreboard.check_equal("fault record after SAFETY_CLEAR", await bench.fault_record(0), (0, 0))
    bench.scoreboard.check_equal("SAFETY_ERROR after SAFETY_CLEAR", (await bench.safety_status()).safety_error, 0)

    # a second power-up run raises it again, and rst_n clears it
    await bench.resets.pulse_func(0x01)
    await bench.wait_powerup([0], restart=True)
    bench.scoreboard.check_equal("safety_error after the second run", int(dut.safety_error.value), 0x01)
    await bench.resets.pulse_rst()
    await bench.clk_cycles(4)
    bench.scoreboard.check_equal("safety_error after rst_n", int(dut.safety_error.value), 0)
    bench.scoreboard.check_equal("fault record after rst_n", await bench.fault_record(0), (0, 0))
    bench.forget_settings()
    await bench.set_faults({})
    bench.finish()


# a transfer that meets no other access has PREADY in its second access cycle
ACCESS_CYCLES = 2


def check_trace(bench, transfers, expected, what, back_to_back=True):
    """Compares traced transfers with (label, error, read data or None, exact timing) and
    checks that each followed the previous with no idle cycle."""
    bench.scoreboard.check_equal(f"{what}: transfers completed", len(transfers), len(expected))
    for index, (transfer, (label, error, data, exact)) in enumerate(zip(transfers, expected)):
        where = f"{what}: {label} ({index})"
        bench.scoreboard.check_equal(f"{where}: PSLVERR", transfer.error, error)
        if not transfer.write:
            bench.scoreboard.check_equal(f"{where}: PRDATA", transfer.data, 0 if error else data)
        cycles = transfer.ready - transfer.setup
        if exact:
            bench.scoreboard.check_equal(f"{where}: access cycles", cycles, ACCESS_CYCLES)
        elif cycles < ACCESS_CYCLES:
            bench.scoreboard.error(f"{where}: PREADY after {cycles} access cycles")
        if back_to_back and index:
            bench.scoreboard.check_equal(f"{where}: idle cycles before", transfer.idle_before, 0)


@cocotb.test()
async def back_to_back_alternating(dut):
    """Back-to-back transfers with no idle cycle, errors among them, and reads and writes
    alternating on one register: every transfer takes three cycles and returns its own
    PSLVERR and PRDATA, and every read sees the write just before it."""
    bench = await bring_up(dut)
    rng = bench.rng
    trace = ApbTrace(dut)
    await bench.write(address("BUDGET"), 0x1234)
    trace.take()

    # errors between good transfers
    interval = rng.getrandbits(24)
    burst = [
        ((True, address("BUDGET"), 0x0BAD, 0xF, 0), ("write BUDGET", False, None, True)),
        ((False, address("BUDGET"), 0, 0xF, 0), ("read BUDGET", False, 0x0BAD, True)),
        ((False, 0x00C, 0, 0xF, 0), ("read of an unmapped address", True, None, True)),
        ((False, address("ID"), 0, 0xF, 0), ("read ID", False, REG_ID_VALUE, True)),
        ((True, address("ID"), 1, 0xF, 0), ("write ID", True, None, True)),
        ((False, address("ERR"), 0, 0xF, 0), ("read ERR", False, ERR_UNMAPPED | ERR_READ_ONLY, True)),
        ((True, address("BUDGET"), 0x5555, 0x3, 0), ("partial write BUDGET", True, None, True)),
        ((False, address("BUDGET"), 0, 0xF, 0), ("read BUDGET", False, 0x0BAD, True)),
        ((True, address("ERR"), 0xFF, 0xF, 0), ("clear ERR", False, None, True)),
        ((False, address("ERR"), 0, 0xF, 0), ("read ERR", False, 0, True)),
        ((True, address("ONLINE_WORDS"), 0, 0xF, 0), ("write ONLINE_WORDS 0", True, None, True)),
        ((True, address("ONLINE_INTERVAL"), interval, 0xF, 0), ("write ONLINE_INTERVAL", False, None, True)),
        ((False, address("ONLINE_WORDS"), 0, 0xF, 0), ("read ONLINE_WORDS", False, 16, True)),
        ((False, address("ONLINE_INTERVAL"), 0, 0xF, 0), ("read ONLINE_INTERVAL", False, interval, True)),
        ((False, address("ERR"), 0, 0xF, 0), ("read ERR", False, ERR_BAD_VALUE, True)),
        ((True, address("ERR"), 0xFF, 0xF, 0), ("clear ERR", False, None, True)),
    ]
    results = await bench.apb.burst([transfer for transfer, _ in burst])
    check_trace(bench, trace.take(), [check for _, check in burst], "burst with errors")
    bench.scoreboard.check_equal("host's view of the burst with errors", [error for _, error in results],
                                 [check[1] for _, check in burst])

    # reads and writes alternating on one register, each way round
    await bench.write(address("PROG_SEL"), 0 | (SPARE_CTRL << 4))
    registers = {"RUN_RANGE": 0x3FFF3FFF, "BUDGET": 0xFFFF, "ONLINE_INTERVAL": 0xFFFFFF, "ONLINE_TIMEOUT": 0xFFFF,
                 "RUN_SEL0": present_bits(bench, 0), "REPAIR_SEL": 0x7F, "LOG_SEL": 0x7, "PROG_DATA": None}
    for name, mask in registers.items():
        current = await bench.read(address(name))
        trace.take()
        for read_first in (False, True):
            transfers = []
            expected = []
            for _ in range(8):
                if name == "PROG_DATA":
                    value = rng.getrandbits(24) << 8 | (rng.randint(1, 6) << 5) | rng.choice((0, 1, 2))
                else:
                    value = rng.getrandbits(32)
                if name in SELECTS:
                    value = legal_select(bench, name, value)
                read = (False, address(name), 0, 0xF, 0)
                write = (True, address(name), value, 0xF, 0)
                if read_first:
                    transfers += [read, write]
                    expected += [(f"read {name}", False, current), (f"write {name}", False, None)]
                    current = value if mask is None else value & mask
                else:
                    current = value if mask is None else value & mask
                    transfers += [write, read]
                    expected += [(f"write {name}", False, None), (f"read {name}", False, current)]
            # the two cycles that a program write holds off the next access end before the next setup phase
            expected = [check + (True,) for check in expected]
            await bench.apb.burst(transfers)
            what = f"{name} {'read then write' if read_first else 'write then read'}"
            check_trace(bench, trace.take(), expected, what)
    trace.stop()
    bench.scoreboard.check_equal("ERR after the alternating transfers", await bench.read(address("ERR")), 0)
    bench.finish()


@cocotb.test()
async def setup_phase_at_rst_n_release(dut):
    """Transfers whose setup phase is placed from two cycles before to three cycles after
    the end of rst_n, back to back: PREADY stays low in reset, and each transfer is
    performed once after it with its own PSLVERR and PRDATA."""
    bench = await bring_up(dut)
    trace = ApbTrace(dut)
    pins = ApbPins(dut)
    lead = 4

    async def release(edges):
        for _ in range(edges):
            await RisingEdge(dut.clk)
        await Timer(700, unit="ps")
        dut.rst_n.value = 1
        # count the release at the falling edge, where the trace counts the setup phase: clk
        # restarts with every test, so a count taken after the rising edge can fall in either
        # cycle of the count
        await FallingEdge(dut.clk)
        return bench.cycle()

    for offset in (-2, -1, 0, 1, 2, 3):
        await bench.write(address("ONLINE_WORDS"), 5)
        await bench.write(address("BUDGET"), 0x77)
        value = 0x100 + offset + 2
        transfers = [(False, address("ONLINE_WORDS"), 0, 0xF, 0), (True, address("BUDGET"), value, 0xF, 0),
                     (False, address("BUDGET"), 0, 0xF, 0), (False, address("ID"), 0, 0xF, 0)]
        expected = [("read ONLINE_WORDS", False, 16), ("write BUDGET", False, None), ("read BUDGET", False, value),
                    ("read ID", False, REG_ID_VALUE)]
        trace.take()

        # rst_n falls after a rising edge and rises lead edges later, the setup phase starts
        # offset edges from there
        await RisingEdge(dut.clk)
        await Timer(700, unit="ps")
        dut.rst_n.value = 0
        task = cocotb.start_soon(release(lead))
        for _ in range(lead + offset):
            await RisingEdge(dut.clk)
        await Timer(700, unit="ps")
        for transfer in transfers:
            pins.setup(*transfer)
            await pins.complete()
        pins.idle()
        released = await task
        bench.forget_settings()

        what = f"setup phase {offset} cycles from the end of rst_n"
        seen = trace.take()
        check_trace(bench, seen, [check + (False,) for check in expected], what)
        if seen:
            bench.scoreboard.check_equal(f"{what}: setup phase cycle", seen[0].setup - released, offset)
            if seen[0].ready <= released:
                bench.scoreboard.error(f"{what}: PREADY at clk {seen[0].ready}, rst_n ended at clk {released}")
            bench.log.info("%s: access cycles %s", what, [t.ready - t.setup for t in seen])
    bench.scoreboard.check_equal("clk cycles with PREADY high in rst_n", trace.ready_in_reset, [])
    trace.stop()
    bench.finish()


@cocotb.test()
async def wait_states_held(dut):
    """The master holds PENABLE through the wait states that rst_n in the access phase and
    program writes through the TAP cause: each transfer ends with one PREADY and its own
    PSLVERR and PRDATA, a transfer cut by rst_n is performed after it."""
    bench = await bring_up(dut, tck_period_ps=300)
    trace = ApbTrace(dut)
    pins = ApbPins(dut)

    # rst_n asserted in the first access cycle, a read and a write for each length
    for hold in (2, 7):
        for write in (False, True):
            await bench.write(address("ONLINE_WORDS"), 5)
            await bench.write(address("BUDGET"), 0x77)
            trace.take()
            await RisingEdge(dut.clk)
            if write:
                pins.setup(True, address("BUDGET"), 0x4242 + hold)
            else:
                pins.setup(False, address("ONLINE_WORDS"))
            task = cocotb.start_soon(pins.complete())
            await RisingEdge(dut.clk)
            await Timer(700, unit="ps")
            dut.rst_n.value = 0
            asserted = bench.cycle()
            for _ in range(hold):
                await RisingEdge(dut.clk)
            await Timer(700, unit="ps")
            dut.rst_n.value = 1
            await task
            pins.idle()
            bench.forget_settings()
            what = f"{'write' if write else 'read'} cut by rst_n for {hold} cycles"
            seen = trace.take()
            check_trace(bench, seen, [(what, False, 16, False)], what)
            if seen:
                if seen[0].wait_states < hold:
                    bench.scoreboard.error(f"{what}: {seen[0].wait_states} wait states")
                bench.log.info("%s: %d wait states, PREADY %d clk after the assertion", what, seen[0].wait_states,
                               seen[0].ready - asserted)
            if write:
                bench.scoreboard.check_equal(f"BUDGET after the {what}", await bench.read(address("BUDGET")),
                                             0x4242 + hold)

    # program writes through the TAP hold off the register block between APB reads
    interval = bench.rng.getrandbits(24)
    await bench.write(address("ONLINE_INTERVAL"), interval)
    await bench.write(address("PROG_SEL"), 0 | (SPARE_CTRL << 4))
    stop = False

    async def tap_side():
        count = 0
        while not stop:
            await bench.reg.write(address("PROG_DATA"), MARCH_CM[count % 2])
            count += 1
        return count

    trace.take()
    tap = cocotb.start_soon(tap_side())
    reads = [(False, address("ONLINE_INTERVAL"), 0, 0xF, 0)] * 12
    held = 0
    for round_index in range(40):
        results = await bench.apb.burst(reads)
        seen = trace.take()
        check_trace(bench, seen, [("read ONLINE_INTERVAL", False, interval, False)] * len(reads),
                    f"reads beside TAP program writes, round {round_index}")
        bench.scoreboard.check_equal(f"host's view, round {round_index}", results, [(interval, False)] * len(reads))
        held += sum(1 for transfer in seen if transfer.wait_states > ACCESS_CYCLES - 1)
    stop = True
    count = await tap
    bench.log.info("%d TAP program writes, %d of %d APB reads held past one wait state", count, held,
                   40 * len(reads))
    if not held:
        bench.scoreboard.error("no APB transfer was held by a TAP program write")
    bench.scoreboard.check_equal("clk cycles with PREADY high in rst_n", trace.ready_in_reset, [])
    trace.stop()
    bench.finish()
