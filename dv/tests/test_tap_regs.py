import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench, Reg, RegStatus  # noqa: E402
from env.regs import IR_BYPASS, IR_IDCODE  # noqa: E402

TABLE = "small"
IDCODE = 0x1B150001
REG_ID_VALUE = 0x474D4231

ERR_UNMAPPED = 1 << 0
ERR_READ_ONLY = 1 << 1
ERR_PROG_LOCKED = 1 << 2
ERR_RUN_ACTIVE = 1 << 3
ERR_LOG_EMPTY = 1 << 4
ERR_BAD_VALUE = 1 << 5

MARCH_CM = [0x00000222, 0x00000C40, 0x00000940, 0x00000C41, 0x00000941, 0x00000022]


async def bring_up(dut, **kwargs):
    bench = Bench(dut, TABLE, watchdog_cycles=kwargs.pop("watchdog_cycles", 2_000_000), **kwargs)
    await bench.start()
    return bench


async def expect_error(bench, bit, address, write=False, data=0):
    status, _ = await bench.reg.access(address, write, data)
    bench.scoreboard.check_equal(f"status of {'write' if write else 'read'} 0x{address:03x}", status, RegStatus.ERROR)
    err = await bench.reg.read(Reg.ERR)
    bench.scoreboard.check_equal(f"ERR after access to 0x{address:03x}", err, bit)
    await bench.reg.write(Reg.ERR, err)
    bench.scoreboard.check_equal("ERR after clear", await bench.reg.read(Reg.ERR), 0)


@cocotb.test()
async def idcode_and_ir_capture(dut):
    bench = await bring_up(dut)
    captured = await bench.tap.shift_ir(IR_IDCODE)
    bench.scoreboard.check_equal("IR capture", captured, 0b0001)
    idcode = await bench.tap.shift_dr(32, 0)
    bench.scoreboard.check_equal("IDCODE", idcode, IDCODE)

    # Test-Logic-Reset through tms selects IDCODE again
    await bench.tap.shift_ir(IR_BYPASS)
    await bench.tap.reset()
    bench.scoreboard.check_equal("IDCODE after tms reset", await bench.tap.shift_dr(32, 0), IDCODE)

    # and so does trst_n
    await bench.tap.shift_ir(IR_BYPASS)
    await bench.resets.pulse_trst()
    await bench.tap.idle(2)
    bench.tap.forget_ir()
    bench.scoreboard.check_equal("IDCODE after trst_n", await bench.tap.shift_dr(32, 0), IDCODE)
    bench.finish()


@cocotb.test()
async def bypass(dut):
    bench = await bring_up(dut, tap_pause_rate=0.2, tck_period_ps=100000)
    pattern = 0b1011_0010_1110_0101
    for code in (0xF, 0x0, 0x5, 0x7, 0x9, 0xE):
        await bench.tap.shift_ir(code)
        # 16 bits through the one-bit register come out one place later, behind the captured 0
        out = await bench.tap.shift_dr(17, pattern)
        bench.scoreboard.check_equal(f"BYPASS (IR {code:#x})", out, (pattern << 1) & 0x1FFFF)
    bench.finish()


@cocotb.test()
async def register_reset_values(dut):
    bench = await bring_up(dut)
    expected = {
        Reg.ID: REG_ID_VALUE,
        Reg.CONFIG: len(bench.table) | (8 << 8) | (bench.log_depth << 16) | (bench.link_stages << 24),
        Reg.RUN_CTRL: 0,
        Reg.RUN_CFG: 0,
        Reg.RUN_RANGE: 0x3FFF0000,
        Reg.BUDGET: 0xFFFF,
        Reg.RUN_STATUS: 0,
        Reg.RUN_CYCLES: 0,
        Reg.ERR: 0,
        Reg.PROG_SEL: 0,
        Reg.LOG_SEL: 0,
        Reg.LOG_STATUS: 0,
        Reg.LOG_POP: 0,
    }
    for index in range(4):
        expected[Reg.RUN_SEL0 + 4 * index] = 0
        expected[Reg.MACRO_DONE0 + 4 * index] = 0
        expected[Reg.MACRO_FAIL0 + 4 * index] = 0
    for index in range(8):
        expected[Reg.LOG_HEAD0 + 4 * index] = 0
        expected[Reg.CTRL_STATUS0 + 4 * index] = 0
    for address, value in sorted(expected.items()):
        bench.scoreboard.check_equal(f"reset value of 0x{address:03x}", await bench.reg.read(address), value)

    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal("STATUS TDR after reset", snapshot.word, 1 << 31)
    bench.scoreboard.check_equal("ctrl_done after reset", int(dut.ctrl_done.value), 0)
    bench.scoreboard.check_equal("ctrl_pass after reset", int(dut.ctrl_pass.value), 0)
    bench.finish()


@cocotb.test()
async def program_store_reset_contents(dut):
    """Every store holds March C- after reset and reads back through PROG_SEL and PROG_DATA."""
    bench = await bring_up(dut)
    for ctrl in range(8):
        for index in range(9):
            await bench.reg.write(Reg.PROG_SEL, index | (ctrl << 4))
            word = await bench.reg.read(Reg.PROG_DATA)
            if index == 8:
                bench.scoreboard.check_equal(f"store {ctrl} element count", word & 0xF, len(MARCH_CM))
            elif index < len(MARCH_CM):
                bench.scoreboard.check_equal(f"store {ctrl} element {index}", word, MARCH_CM[index])
    bench.finish()


@cocotb.test()
async def read_write_registers(dut):
    bench = await bring_up(dut)
    values = {
        Reg.RUN_RANGE: 0x12340567 & 0x3FFF3FFF,
        Reg.BUDGET: 0xA5C3,
        Reg.RUN_SEL0: 0xFFFFFFFF,
        Reg.RUN_SEL0 + 4: 0xFFFFFFFF,
        Reg.RUN_SEL0 + 8: 0xFFFFFFFF,
        Reg.RUN_SEL0 + 12: 0xFFFFFFFF,
        Reg.LOG_SEL: 5,
    }
    values[Reg.RUN_CFG] = 2 | (3 << 2) | (0x5A << 5) | (1 << 13) | (1 << 14)
    present = (1 << len(bench.table)) - 1
    for index in range(4):
        address = Reg.RUN_SEL0 + 4 * index
        values[address] &= (present >> (32 * index)) & 0xFFFFFFFF
    for address, value in values.items():
        await bench.reg.write(address, 0xFFFFFFFF if address in range(Reg.RUN_SEL0, Reg.RUN_SEL0 + 16) else value)
        bench.scoreboard.check_equal(f"read back 0x{address:03x}", await bench.reg.read(address), value)

    # reserved bits read 0
    await bench.reg.write(Reg.RUN_RANGE, 0xFFFFFFFF)
    bench.scoreboard.check_equal("RUN_RANGE reserved bits", await bench.reg.read(Reg.RUN_RANGE), 0x3FFF3FFF)
    await bench.reg.write(Reg.BUDGET, 0xFFFFFFFF)
    bench.scoreboard.check_equal("BUDGET reserved bits", await bench.reg.read(Reg.BUDGET), 0xFFFF)
    await bench.reg.write(Reg.LOG_SEL, 0xFFFFFFFF)
    bench.scoreboard.check_equal("LOG_SEL reserved bits", await bench.reg.read(Reg.LOG_SEL), 7)
    await bench.reg.write(Reg.PROG_SEL, 0x7F)
    bench.scoreboard.check_equal("PROG_SEL", await bench.reg.read(Reg.PROG_SEL), 0x78 | 0x7)
    bench.finish()


@cocotb.test()
async def error_responses(dut):
    bench = await bring_up(dut)

    # unmapped addresses, read and write
    for address in (0x008, 0x00C, 0x03C, 0x068, 0x06C, 0x07C, 0x0EC, 0x0F0, 0x100, 0x14C, 0x800, 0xFFC):
        await expect_error(bench, ERR_UNMAPPED, address)
        await expect_error(bench, ERR_UNMAPPED, address, write=True, data=0xFFFFFFFF)

    # writes to read-only registers leave them unchanged
    for address in (Reg.ID, Reg.CONFIG, Reg.RUN_STATUS, Reg.RUN_CYCLES, Reg.MACRO_DONE0, Reg.MACRO_FAIL0 + 12,
                    Reg.LOG_STATUS, Reg.LOG_HEAD0, Reg.LOG_HEAD0 + 28, Reg.CTRL_STATUS0 + 4):
        before = await bench.reg.read(address)
        await expect_error(bench, ERR_READ_ONLY, address, write=True, data=0x5A5A5A5A)
        bench.scoreboard.check_equal(f"0x{address:03x} after refused write", await bench.reg.read(address), before)

    # bad RUN_CFG values leave RUN_CFG unchanged
    await bench.reg.write(Reg.RUN_CFG, 1 | (2 << 2))
    for value in (3, 6 << 2, 7 << 2, 3 | (7 << 2)):
        await expect_error(bench, ERR_BAD_VALUE, Reg.RUN_CFG, write=True, data=value)
        bench.scoreboard.check_equal("RUN_CFG after BAD_VALUE", await bench.reg.read(Reg.RUN_CFG), 1 | (2 << 2))

    # bad program words leave the store unchanged
    await bench.reg.write(Reg.PROG_SEL, 2 | (3 << 4))
    for word in (0x00000000, 0x0000000D | 0, 0x000000E0, 0x00000C01 & ~0xE0 | 0xE0):
        await expect_error(bench, ERR_BAD_VALUE, Reg.PROG_DATA, write=True, data=word)
    bench.scoreboard.check_equal("store 3 element 2", await bench.reg.read(Reg.PROG_DATA), MARCH_CM[2])
    # a pause element ignores op_count
    await bench.reg.write(Reg.PROG_DATA, 0x00010003)
    bench.scoreboard.check_equal("pause element", await bench.reg.read(Reg.PROG_DATA), 0x00010003)
    await bench.reg.write(Reg.PROG_DATA, MARCH_CM[2])

    await bench.reg.write(Reg.PROG_SEL, 8 | (3 << 4))
    for count in (0, 9, 15):
        await expect_error(bench, ERR_BAD_VALUE, Reg.PROG_DATA, write=True, data=count)
    bench.scoreboard.check_equal("store 3 count", (await bench.reg.read(Reg.PROG_DATA)) & 0xF, 6)

    # START with ROW_FIRST above ROW_LAST
    await bench.reg.write(Reg.RUN_SEL0, 1)
    await bench.reg.write(Reg.RUN_RANGE, 5 | (4 << 16))
    await expect_error(bench, ERR_BAD_VALUE, Reg.RUN_CTRL, write=True, data=1)
    bench.scoreboard.check_equal("RUN_STATUS after refused START", await bench.reg.read(Reg.RUN_STATUS), 0)
    bench.scoreboard.check_equal("func_stall after refused START", int(dut.func_stall.value), 0)

    # pop of an empty log
    for ctrl in (0, 1, 7):
        await bench.reg.write(Reg.LOG_SEL, ctrl)
        await expect_error(bench, ERR_LOG_EMPTY, Reg.LOG_POP, write=True, data=0)

    # ABORT without a run is no error
    await bench.reg.write(Reg.RUN_CTRL, 2)
    bench.scoreboard.check_equal("ERR after idle ABORT", await bench.reg.read(Reg.ERR), 0)
    bench.scoreboard.check_equal("RUN_STATUS after idle ABORT", await bench.reg.read(Reg.RUN_STATUS), 0)

    # ERR bits gather and clear one by one
    await bench.reg.access(0x008)
    await bench.reg.access(Reg.ID, True, 0)
    bench.scoreboard.check_equal("ERR gathered", await bench.reg.read(Reg.ERR), ERR_UNMAPPED | ERR_READ_ONLY)
    await bench.reg.write(Reg.ERR, ERR_READ_ONLY)
    bench.scoreboard.check_equal("ERR after one clear", await bench.reg.read(Reg.ERR), ERR_UNMAPPED)
    await bench.reg.write(Reg.ERR, 0xFFFFFFFF)
    bench.scoreboard.check_equal("ERR cleared", await bench.reg.read(Reg.ERR), 0)
    bench.finish()


@cocotb.test()
async def empty_run(dut):
    """A run that selects no macro: every ctrl_done rises at once and RUN_CYCLES stays 0."""
    bench = await bring_up(dut)
    from model import RunSettings

    settings = RunSettings()
    result = bench.predict(settings)
    await bench.configure(settings)
    start = await bench.start_run()
    done = await bench.wait_done(max_cycles=2000)
    seen = await bench.read_results()
    seen["logs"] = {}
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.log.info("empty run: ctrl_done seen %d clk after the START write returned", done - start)
    bench.finish()
