import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, ReadOnly

RUN_CTRL, RUN_CFG, LOG_SEL, ERR = 0x010, 0x014, 0x070, 0x038
VERSION = 0x008
VERSION_VALUE = 0x00010001
ERR_READ_ONLY = 1 << 1


class Host:
    """Drives the two requester ports one request per clock and records the responses."""

    def __init__(self, dut):
        self.dut = dut
        self.queues = ([], [])
        self.accepted = []
        self.responses = []

    async def drive(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            valid = 0
            write = 0
            addr = [0, 0]
            wdata = [0, 0]
            for host in (0, 1):
                if self.queues[host]:
                    is_write, address, data = self.queues[host][0]
                    valid |= 1 << host
                    write |= int(is_write) << host
                    addr[host] = address
                    wdata[host] = data
            dut.valid.value = valid
            dut.write.value = write
            dut.addr.value = addr[0] | addr[1] << 12
            dut.wdata.value = wdata[0] | wdata[1] << 32
            await RisingEdge(dut.clk)
            ready = int(dut.ready.value)
            rsp_valid = int(dut.rsp_valid.value)
            cycle = self.cycle
            for host in (0, 1):
                if rsp_valid >> host & 1:
                    self.responses.append(
                        (cycle, host, int(dut.rsp_error.value), int(dut.rsp_rdata.value)))
            for host in (0, 1):
                if valid >> host & 1 and ready >> host & 1:
                    self.accepted.append((cycle, host, self.queues[host].pop(0)))
            self.cycle += 1

    async def start(self):
        self.cycle = 0
        cocotb.start_soon(self.drive())


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 2352, unit="ps").start())
    dut.rst_n.value = 0
    dut.valid.value = 0
    dut.active.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    host = Host(dut)
    await host.start()
    return host


@cocotb.test()
async def test_two_requesters(dut):
    host = await setup(dut)
    # both in the same cycle: requester 0 first, requester 1 in the next cycle
    host.queues[0].append((True, LOG_SEL, 3))
    host.queues[1].append((False, LOG_SEL, 0))
    await ClockCycles(dut.clk, 8)
    (c0, h0, _), (c1, h1, _) = host.accepted
    assert (h0, h1) == (0, 1) and c1 == c0 + 1
    (r0, rh0, e0, d0), (r1, rh1, e1, d1) = host.responses
    assert (rh0, e0, d0) == (0, 0, 0)
    assert (rh1, e1, d1) == (1, 0, 3)
    assert r0 == c0 + 2 and r1 == c1 + 2


@cocotb.test()
async def test_one_access_per_cycle(dut):
    host = await setup(dut)
    for value in range(6):
        host.queues[0].append((True, RUN_CFG, value))
        host.queues[1].append((False, RUN_CFG, 0))
    await ClockCycles(dut.clk, 20)
    cycles = [cycle for cycle, _, _ in host.accepted]
    assert cycles == list(range(cycles[0], cycles[0] + 12))
    reads = [data for _, h, _, data in host.responses if h == 1]
    # host 0 goes first until its queue is empty, then host 1 reads the last value
    assert reads == [5] * 6
    assert len(host.responses) == 12


@cocotb.test()
async def test_side_effect_once(dut):
    host = await setup(dut)
    starts = 0

    async def count():
        nonlocal starts
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            starts += int(dut.start.value)

    cocotb.start_soon(count())
    host.queues[0].append((True, RUN_CTRL, 1))
    host.queues[1].append((True, RUN_CTRL, 1))
    host.queues[1].append((False, ERR, 0))
    await ClockCycles(dut.clk, 12)
    assert starts == 1
    cycles = [cycle for cycle, _, _ in host.accepted]
    assert cycles[1] == cycles[0] + 3, cycles
    errors = [(h, e) for _, h, e, _ in host.responses]
    assert errors == [(0, 0), (1, 1), (1, 0)]
    assert host.responses[2][3] == 0x8


async def one_access(dut, host, write, address, data=0):
    """Error and read data of one access from requester 0, and its accept and response cycles."""
    count = len(host.responses)
    host.queues[0].append((write, address, data))
    while len(host.responses) == count:
        await ClockCycles(dut.clk, 1)
    accepted, _, _ = host.accepted[-1]
    answered, _, error, rdata = host.responses[-1]
    assert answered == accepted + 2
    return error, rdata


async def check_version(dut, host):
    """VERSION reads 1.1, and a write fails with READ_ONLY alone and changes nothing."""
    assert await one_access(dut, host, True, RUN_CFG, 5) == (0, 0)
    assert await one_access(dut, host, False, VERSION) == (0, VERSION_VALUE)
    assert await one_access(dut, host, False, ERR) == (0, 0)
    for value in (0, 0xFFFFFFFF, 0x00020001):
        assert await one_access(dut, host, True, VERSION, value) == (1, 0)
        assert await one_access(dut, host, False, ERR) == (0, ERR_READ_ONLY)
        assert await one_access(dut, host, True, ERR, 0xFF) == (0, 0)
        assert await one_access(dut, host, False, VERSION) == (0, VERSION_VALUE)
        assert await one_access(dut, host, False, RUN_CFG) == (0, 5)


@cocotb.test()
async def test_version(dut):
    host = await setup(dut)
    await check_version(dut, host)
