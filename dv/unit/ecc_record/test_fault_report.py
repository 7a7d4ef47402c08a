import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CAUSE_POWERUP, CAUSE_ONLINE, CAUSE_ECC = 1, 2, 3


def unpack(value):
    """gmb_fault_rec_t: where, elem, macro, cause, valid from the lowest bit."""
    return {"where": value & 0x7FFF, "elem": value >> 15 & 0x7, "macro": value >> 18 & 0x7F,
            "cause": value >> 25 & 0x3, "valid": value >> 27 & 1}


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 2352, unit="ps").start())
    for name in ("powerup_run", "log_write", "log_macro", "log_elem", "log_addr", "online_valid",
                 "online_macro", "online_elem", "online_where", "record_valid", "record_macro",
                 "record_addr", "clear", "sel"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(5000, unit="ps")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def idle(dut):
    dut.log_write.value = 0
    dut.online_valid.value = 0
    dut.record_valid.value = 0
    dut.clear.value = 0


async def one_cycle(dut):
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    idle(dut)


async def read(dut, ctrl):
    dut.sel.value = ctrl
    await Timer(1, unit="ps")
    return unpack(int(dut.rec.value))


def drive_powerup(dut, ctrl, macro, elem, addr):
    dut.powerup_run.value = 1
    dut.log_write.value = 1 << ctrl
    dut.log_macro.value = macro << (7 * ctrl)
    dut.log_elem.value = elem << (3 * ctrl)
    dut.log_addr.value = addr << (14 * ctrl)


def drive_online(dut, ctrl, macro, elem, where):
    dut.online_valid.value = 1 << ctrl
    dut.online_macro.value = macro << (7 * ctrl)
    dut.online_elem.value = elem << (3 * ctrl)
    dut.online_where.value = where << (15 * ctrl)


def drive_record(dut, ctrl, macro, addr):
    dut.record_valid.value = 1 << ctrl
    dut.record_macro.value = macro << (7 * ctrl)
    dut.record_addr.value = addr << (14 * ctrl)


@cocotb.test()
async def test_ecc_fault(dut):
    """An uncorrectable read is cause 3 with its macro, element 0 and its address as WHERE,
    and raises safety_error of its controller in the next cycle."""
    await setup(dut)
    drive_record(dut, 1, 0x45, 0x3ABC)
    await one_cycle(dut)
    assert int(dut.safety_error.value) == 0b10
    assert await read(dut, 1) == {"valid": 1, "cause": CAUSE_ECC, "macro": 0x45, "elem": 0,
                                  "where": 0x3ABC}
    assert (await read(dut, 0))["valid"] == 0
    # the first fault stays until a clear
    drive_record(dut, 1, 0x12, 0x0001)
    await one_cycle(dut)
    assert (await read(dut, 1))["macro"] == 0x45
    dut.clear.value = 0b10
    await one_cycle(dut)
    assert int(dut.safety_error.value) == 0


@cocotb.test()
async def test_cause_order_in_one_cycle(dut):
    """Faults of every cause in one cycle: power-up first, then online, then ECC."""
    await setup(dut)
    drive_powerup(dut, 0, 3, 4, 0x100)
    drive_online(dut, 0, 5, 2, 0x200)
    drive_record(dut, 0, 7, 0x300)
    await one_cycle(dut)
    assert await read(dut, 0) == {"valid": 1, "cause": CAUSE_POWERUP, "macro": 3, "elem": 4,
                                  "where": 0x100}
    dut.clear.value = 0b01
    await one_cycle(dut)
    dut.powerup_run.value = 0
    drive_online(dut, 0, 5, 2, 0x200)
    drive_record(dut, 0, 7, 0x300)
    await one_cycle(dut)
    assert await read(dut, 0) == {"valid": 1, "cause": CAUSE_ONLINE, "macro": 5, "elem": 2,
                                  "where": 0x200}


@cocotb.test()
async def test_clear_with_new_ecc_fault(dut):
    """A clear in the cycle of a new ECC fault leaves the new fault recorded."""
    await setup(dut)
    drive_record(dut, 0, 9, 0x11)
    await one_cycle(dut)
    drive_record(dut, 0, 10, 0x22)
    dut.clear.value = 0b01
    await one_cycle(dut)
    assert await read(dut, 0) == {"valid": 1, "cause": CAUSE_ECC, "macro": 10, "elem": 0,
                                  "where": 0x22}
    assert int(dut.safety_error.value) == 0b01
