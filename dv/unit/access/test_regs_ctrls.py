import cocotb
from cocotb.triggers import ClockCycles

from test_regs import check_version, setup

NUM_CTRLS = 3
CONFIG, ERR = 0x004, 0x038
PROG_SEL, LOG_SEL, FAULT_SEL, ONLINE_SEL = 0x060, 0x070, 0x108, 0x140
ONLINE_CTRL = 0x120
CTRL_STATUS0 = 0x0A0
ERR_UNMAPPED = 1 << 0
ERR_BAD_VALUE = 1 << 5

# register, shift of its CTRL field, other bits kept by a legal write
SELECTS = ((PROG_SEL, 4, 0x5), (LOG_SEL, 0, 0), (FAULT_SEL, 0, 0), (ONLINE_SEL, 0, 0))


async def access(dut, host, write, address, data=0):
    count = len(host.responses)
    host.queues[0].append((write, address, data))
    while len(host.responses) == count:
        await ClockCycles(dut.clk, 1)
    _, _, error, rdata = host.responses[-1]
    return error, rdata


async def take_err(dut, host):
    _, value = await access(dut, host, False, ERR)
    await access(dut, host, True, ERR, 0xFF)
    return value


@cocotb.test()
async def test_config_reports_controllers(dut):
    host = await setup(dut)
    error, value = await access(dut, host, False, CONFIG)
    assert error == 0
    assert (value >> 8) & 0xF == NUM_CTRLS


@cocotb.test()
async def test_select_of_absent_controller(dut):
    """A select write naming a controller at or above NUM_CTRLS fails with BAD_VALUE and
    keeps the old value; one naming a built controller is taken."""
    host = await setup(dut)
    for address, shift, rest in SELECTS:
        last = rest | (NUM_CTRLS - 1) << shift
        assert await access(dut, host, True, address, last) == (0, 0)
        assert await access(dut, host, False, address) == (0, last)
        for ctrl in range(NUM_CTRLS, 8):
            error, _ = await access(dut, host, True, address, ctrl << shift)
            assert error == 1, f"0x{address:03x} write of controller {ctrl}"
            assert await take_err(dut, host) == ERR_BAD_VALUE
            assert await access(dut, host, False, address) == (0, last)
        assert await access(dut, host, True, address, 0) == (0, 0)


@cocotb.test()
async def test_absent_ctrl_status_unmapped(dut):
    host = await setup(dut)
    for ctrl in range(8):
        error, value = await access(dut, host, False, CTRL_STATUS0 + 4 * ctrl)
        absent = ctrl >= NUM_CTRLS
        assert (error, value) == (int(absent), 0), f"CTRL_STATUS{ctrl}"
        assert await take_err(dut, host) == (ERR_UNMAPPED if absent else 0)


@cocotb.test()
async def test_online_ctrl_absent_bits(dut):
    host = await setup(dut)
    assert await access(dut, host, True, ONLINE_CTRL, 0xFF) == (0, 0)
    assert await access(dut, host, False, ONLINE_CTRL) == (0, (1 << NUM_CTRLS) - 1)
    await access(dut, host, True, ONLINE_CTRL, 0)


@cocotb.test()
async def test_version_safety_build(dut):
    host = await setup(dut)
    await check_version(dut, host)
