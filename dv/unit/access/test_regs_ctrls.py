import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from test_regs import check_version, setup

NUM_CTRLS = 3
CONFIG, ERR = 0x004, 0x038
PROG_SEL, LOG_SEL, FAULT_SEL, ONLINE_SEL = 0x060, 0x070, 0x108, 0x140
ONLINE_CTRL = 0x120
CTRL_STATUS0 = 0x0A0
RUN_CFG, REPAIR_STATUS = 0x014, 0x0C4
ECC_SEL, ECC_CLEAR, ECC_COUNT, ECC_EVENT, ECC_ADDR = 0x180, 0x184, 0x188, 0x18C, 0x190
ERR_UNMAPPED = 1 << 0
ERR_READ_ONLY = 1 << 1
ERR_BAD_VALUE = 1 << 5

# register, shift of its CTRL field, other bits kept by a legal write
SELECTS = ((PROG_SEL, 4, 0x5), (LOG_SEL, 0, 0), (FAULT_SEL, 0, 0), (ONLINE_SEL, 0, 0),
           (ECC_SEL, 0, 0))

# gmb_ecc_record_t from its lowest bit
RECORD_FIELDS = (("syndrome", 9), ("addr", 14), ("macro", 7), ("ecc_class", 2), ("overflow", 1),
                 ("valid", 1), ("uncorrectable", 16), ("corrected", 16))
# gmb_bira_t.not_analysed in gmb_repair_view_t
NOT_ANALYSED_BIT = 53


def pack_record(**fields):
    value, shift = 0, 0
    for name, width in RECORD_FIELDS:
        value |= fields.get(name, 0) << shift
        shift += width
    return value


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


@cocotb.test()
async def test_ecc_record_registers(dut):
    """ECC_SEL drives the hub's selection, the record reads back in ECC_COUNT, ECC_EVENT
    and ECC_ADDR, which refuse writes, and ECC_CLEAR reads 0."""
    host = await setup(dut)
    dut.ecc_record.value = pack_record(corrected=0xFFFF, uncorrectable=0x1234, valid=1,
                                       overflow=1, ecc_class=2, macro=0x5A, addr=0x2ACE,
                                       syndrome=0x1B3)
    assert await access(dut, host, True, ECC_SEL, 2) == (0, 0)
    await ClockCycles(dut.clk, 1)
    assert int(dut.ecc_sel.value) == 2
    assert await access(dut, host, False, ECC_COUNT) == (0, 0x1234FFFF)
    assert await access(dut, host, False, ECC_EVENT) == (0, 0x01B305AB)
    assert await access(dut, host, False, ECC_ADDR) == (0, 0x2ACE)
    assert await access(dut, host, False, ECC_CLEAR) == (0, 0)
    assert await take_err(dut, host) == 0
    for address in (ECC_COUNT, ECC_EVENT, ECC_ADDR):
        error, _ = await access(dut, host, True, address, 0)
        assert error == 1, f"0x{address:03x} write"
        assert await take_err(dut, host) == ERR_READ_ONLY
    dut.ecc_record.value = pack_record(valid=1, ecc_class=1, macro=3, addr=7, syndrome=0x0E,
                                       corrected=1)
    assert await access(dut, host, False, ECC_EVENT) == (0, 0x000E0035)
    await access(dut, host, True, ECC_SEL, 0)


@cocotb.test()
async def test_ecc_clear_absent_bits(dut):
    """A write of ECC_CLEAR pulses the bits of built controllers for one cycle; bits of
    absent controllers are ignored."""
    host = await setup(dut)
    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            value = int(dut.ecc_clear.value)
            if value:
                pulses.append(value)

    cocotb.start_soon(watch())
    assert await access(dut, host, True, ECC_CLEAR, 0xFF) == (0, 0)
    await ClockCycles(dut.clk, 4)
    assert pulses == [(1 << NUM_CTRLS) - 1]
    assert await access(dut, host, True, ECC_CLEAR, 0xF8) == (0, 0)
    assert await access(dut, host, True, ECC_CLEAR, 0x02) == (0, 0)
    await ClockCycles(dut.clk, 4)
    assert pulses == [(1 << NUM_CTRLS) - 1, 0x02]
    assert await take_err(dut, host) == 0


@cocotb.test()
async def test_run_cfg_ecc(dut):
    """RUN_CFG.ECC in bits 16:15 reads back and reaches the run settings."""
    host = await setup(dut)
    for mode in (3, 1, 2, 0):
        value = mode << 15 | 0x4
        assert await access(dut, host, True, RUN_CFG, value) == (0, 0)
        assert await access(dut, host, False, RUN_CFG) == (0, value)
        assert int(dut.run_ecc.value) == mode


@cocotb.test()
async def test_repair_status_not_analysed(dut):
    """REPAIR_STATUS bit 11 is the analyzer's not-analysed flag of the selected macro."""
    host = await setup(dut)
    dut.repair_view.value = 1 << NOT_ANALYSED_BIT | 1 << (NOT_ANALYSED_BIT + 1)
    await ClockCycles(dut.clk, 2)
    assert await access(dut, host, False, REPAIR_STATUS) == (0, 1 << 11 | 1)
    dut.repair_view.value = 1 << (NOT_ANALYSED_BIT + 1)
    await ClockCycles(dut.clk, 2)
    assert await access(dut, host, False, REPAIR_STATUS) == (0, 1)
