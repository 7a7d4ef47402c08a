import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.handle import Immediate  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402

from env import Bench, Fault, FaultKind, Reg, RegStatus  # noqa: E402
from env.clocks import CLK_PERIOD_PS, TCK_PERIOD_PS, restart_clock, stop_clock  # noqa: E402
from env.jtag import JtagBench  # noqa: E402
from env.log import LOG_TDR_LEN  # noqa: E402
from env.regs import IR_LOG, IR_REG_ACCESS, REG_ACCESS_LEN  # noqa: E402
from model import RunSettings  # noqa: E402
from model.log import LogEntry  # noqa: E402

TABLE = "small"
TCK = TCK_PERIOD_PS
CLK = CLK_PERIOD_PS

LOG_MACRO = 1
LOG_CTRL = 0
CUT_POP = 1
RANGE_VALUE = 0x2A5C1B3D & 0x3FFF3FFF
RANGE_RESET = 0x3FFF0000
IR_CAPTURE = 0b0001

# Longest BUSY after a reset ends, in tck cycles. The tck side's reset synchronizer (3), the
# return of a handshake level that the reset cut (3) and one transfer through both two-stage
# level synchronizers (4) take 10, the clk side's release, its two cycles for the request
# synchronizer and the response with its snapshot about 20 clk (3 tck), and the copy of the
# response and its decode one edge later 2 more, so 15, rounded up.
BUSY_AFTER_RESET = 16

RST_HOLD_PS = 4 * CLK + 700
TRST_HOLD_PS = 2 * TCK + 1100


def now():
    return int(get_sim_time("ps"))


@dataclass
class Capture:
    status: RegStatus
    data: int
    valid: int
    at: int


async def bring_up(dut):
    dut.jtag_mode.set(Immediate(0))
    bench = Bench(dut, TABLE, watchdog_cycles=8_000_000)
    await bench.start()
    return bench


async def restart_access_path(bench):
    """rst_n and trst_n with tck stopped, released at one phase of clk, so that every replay
    runs the same transfers at the same times."""
    dut = bench.dut
    await FallingEdge(dut.tck)
    stop_clock(dut, "tck")
    dut.rst_n.value = 0
    dut.trst_n.value = 0
    await ClockCycles(dut.clk, 6)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.trst_n.value = 1
    await ClockCycles(dut.clk, 24)
    await Timer(400, unit="ps")
    restart_clock(dut, "tck")
    bench.tap.forget_ir()
    bench.forget_settings()
    return now()


# scans that also give the time of their capture edge
async def reg_scan(bench, address=0, write=False, data=0, go=False):
    captured = await bench.tap.shift_dr(REG_ACCESS_LEN, Reg.word(address, write, data, go), ir=IR_REG_ACCESS)
    end = now()
    status = RegStatus((captured >> 32) & 3)
    return Capture(status, captured & 0xFFFFFFFF, 0, end - (REG_ACCESS_LEN + 2) * TCK), end


async def log_scan(bench, pop=False):
    def hook(index, captured):
        if index == 3:
            return int(pop and (captured >> 2) & 1 == 1 and captured & 3 != RegStatus.BUSY)
        return None

    captured = await bench.tap.shift_dr(LOG_TDR_LEN, LOG_CTRL, hook=hook, ir=IR_LOG)
    end = now()
    status = RegStatus(captured & 3)
    return Capture(status, captured >> 3, (captured >> 2) & 1, end - (LOG_TDR_LEN + 2) * TCK), end


async def reg_capture(bench):
    return (await reg_scan(bench))[0]


async def log_capture(bench):
    return (await log_scan(bench))[0]


async def wait_until(time_ps):
    if time_ps > now():
        await Timer(time_ps - now(), unit="ps")


async def poll_after_reset(bench, capture, released, what, wait_out=False, limit=6):
    """Polls from the end of a reset with the given capture; a BUSY capture later than
    BUSY_AFTER_RESET tck cycles after the end is an error. With wait_out the first capture
    comes just past that bound."""
    if wait_out:
        await bench.tap.idle(BUSY_AFTER_RESET - 2)
    for _ in range(limit):
        seen = await capture(bench)
        if seen.status != RegStatus.BUSY:
            return seen
        late = seen.at - released
        if late > BUSY_AFTER_RESET * TCK:
            bench.scoreboard.error(f"{what}: BUSY captured {late / TCK:.2f} tck cycles after the reset ended")
            return seen
    bench.scoreboard.error(f"{what}: BUSY in {limit} polls after the reset")
    return seen


async def first_ready_capture(bench, prepare, capture, what, limit=40):
    """Time from Update-DR to the first capture edge that reads a status other than BUSY for
    the access that prepare() queues, from replays whose capture comes m tck cycles after
    Update-DR."""
    low, high = 0, limit
    starts = set()
    while low < high:
        middle = (low + high) // 2
        update, start = await prepare()
        starts.add(update - start)
        if middle:
            await bench.tap.idle(middle)
        seen = await capture(bench)
        if seen.at != update + (middle + 3) * TCK:
            raise RuntimeError(f"{what}: capture at {seen.at - update} ps after Update-DR, not {middle + 3} tck")
        if seen.status == RegStatus.BUSY:
            low = middle + 1
        else:
            high = middle
    if len(starts) != 1:
        raise RuntimeError(f"{what}: replays put Update-DR at {sorted(starts)} ps after the restart")
    if low in (0, limit):
        raise RuntimeError(f"{what}: no capture without BUSY within {limit} tck cycles of Update-DR")
    bench.log.info("%s: first capture without BUSY %d tck cycles after Update-DR", what, low + 3)
    return (low + 3) * TCK


def rst_n_offsets(edge):
    """Offsets from the copy edge: eighths of a tck period from three periods before to one
    after, every rising edge of tck among them, whole clk periods, and 1 ps either side."""
    offsets = {eighth * TCK // 8 for eighth in range(-24, 9)}
    offsets |= {cycles * CLK for cycles in range(-10, 5)}
    offsets |= {-1, 1}
    return sorted(offset for offset in offsets if offset > -edge)


async def pulse_rst_n(bench, at):
    dut = bench.dut
    await wait_until(at)
    dut.rst_n.value = 0
    await Timer(RST_HOLD_PS, unit="ps")
    dut.rst_n.value = 1
    bench.forget_settings()
    return now()


async def pulse_trst_n(bench, at):
    dut = bench.dut
    await wait_until(at)
    dut.trst_n.value = 0
    await Timer(TRST_HOLD_PS, unit="ps")
    dut.trst_n.value = 1
    bench.tap.forget_ir()
    return now()


def check_outcome(bench, what, offset, seen, good, zero):
    """Before the copy edge only ABORTED with zeros, after it only the old response, and on
    the edge itself or where the edge is not yet known either, never a mixture."""
    old = seen.status == RegStatus.READY and good(seen)
    aborted = seen.status == RegStatus.ABORTED and zero(seen)
    if offset < 0:
        ok = aborted
    elif offset > 0:
        ok = old
    else:
        ok = old or aborted
    if not ok:
        bench.scoreboard.error(f"{what}: {seen.status.name} with {seen.data:#x} (VALID {seen.valid})")
    return "old" if old else "aborted" if aborted else "wrong"


def read_value(seen):
    return seen.data == RANGE_VALUE


def read_zero(seen):
    return seen.data == 0


def log_empty(seen):
    return seen.valid == 0 and seen.data == 0


def log_faults(bench):
    addresses = bench.addresses(LOG_MACRO)
    return {
        LOG_MACRO: [
            Fault(FaultKind.STUCK, addresses[5], 2, value=1),
            Fault(FaultKind.STUCK, addresses[40], 6, value=0),
        ]
    }


class LogRun:
    """A run of March C- on one macro with two stuck cells, repeated from the same state
    after restart_access_path, and the host's pops up to and including pop CUT_POP."""

    def __init__(self, bench):
        self.bench = bench
        self.settings = RunSettings(algo=0, bg=0, select=frozenset({LOG_MACRO}))
        self.faults = log_faults(bench)
        self.result = bench.predict(self.settings, self.faults)
        self.log = [LogEntry.coerce(entry) for entry in self.result.logs[LOG_CTRL]]
        self.done_mark = 0
        if len(self.log) < CUT_POP + 3:
            raise RuntimeError(f"{len(self.log)} log entries predicted, too few to cut pop {CUT_POP}")

    async def setup(self):
        await self.bench.set_faults(self.faults)

    async def start(self):
        bench = self.bench
        await bench.faults.fill_seeded(LOG_MACRO, bench.fill_seed(LOG_MACRO))
        start = await restart_access_path(bench)
        await bench.reg.write(Reg.RUN_SEL0, 1 << LOG_MACRO)
        await bench.reg.write(Reg.RUN_CTRL, 1)
        await bench.wait_done()
        self.done_mark = len(bench.done_events)
        return start

    async def prepare(self):
        """Returns Update-DR of the cut pop and the restart time."""
        bench = self.bench
        start = await self.start()
        for index in range(CUT_POP + 1):
            seen, update = await log_scan(bench, pop=True)
            entry = LogEntry.unpack(seen.data)
            if seen.status != RegStatus.READY or not seen.valid or entry != self.log[index]:
                raise RuntimeError(
                    f"pop {index} before the cut: {seen.status.name}, VALID {seen.valid}, {entry}, "
                    f"expected {self.log[index]}"
                )
            if index < CUT_POP:
                await bench.tap.idle(20)
        return update, start

    def check_no_second_run(self, what):
        bench = self.bench
        later = bench.done_events[self.done_mark:]
        if later:
            bench.scoreboard.error(f"{what}: ctrl_done changed after the run: {later}")

    async def check_results(self, what):
        bench = self.bench
        status = await bench.reg.read(Reg.RUN_STATUS)
        expected = (self.result.ctrl_done_bits() << 8) | (self.result.ctrl_pass_bits() << 16)
        bench.scoreboard.check_equal(f"{what}: RUN_STATUS", status, expected)
        bench.scoreboard.check_equal(f"{what}: RUN_CYCLES", await bench.reg.read(Reg.RUN_CYCLES),
                                     self.result.run_cycles)
        bench.scoreboard.check_equal(f"{what}: ERR", await bench.reg.read(Reg.ERR), 0)
        self.check_no_second_run(what)


# rst_n alone at the tck edge that copies the response

async def sweep_rst_n(bench, what, prepare, capture, good, zero, after):
    """Finds the copy edge from replays with rst_n half a tck period after each edge up to
    the first capture without BUSY, then places rst_n at rst_n_offsets() of that edge."""
    ready = await first_ready_capture(bench, prepare, capture, what)
    trials = []

    async def trial(at, offset):
        label = f"{what} with rst_n {at} ps after Update-DR ({offset:+d} ps from the copy edge)"
        update, _ = await prepare()
        released = await pulse_rst_n(bench, update + at)
        seen = await poll_after_reset(bench, capture, released, label, wait_out=len(trials) % 2 == 1)
        kind = check_outcome(bench, label, offset, seen, good, zero)
        trials.append(at)
        await after(label)
        return kind

    low, high = 0, ready // TCK
    while low < high:
        middle = (low + high) // 2
        if await trial(middle * TCK + TCK // 2, 0) == "old":
            high = middle
        else:
            low = middle + 1
    edge = low * TCK
    bench.log.info("%s: response copied %d tck cycles after Update-DR", what, low)
    if edge != ready - 2 * TCK:
        bench.scoreboard.error(f"{what}: response copied {(ready - edge) // TCK} tck cycles before the first "
                               "capture without BUSY, not 2")

    outcomes = {}
    for offset in rst_n_offsets(edge):
        outcomes[offset] = await trial(edge + offset, offset)
    bench.log.info("%s: outcomes by offset from the copy edge: %s", what, outcomes)
    for kind in ("old", "aborted"):
        if kind not in outcomes.values():
            bench.scoreboard.error(f"{what}: no trial ended {kind}")
    bench.log.info("%s: %d trials", what, len(trials))


async def prepare_register_read(bench):
    start = await restart_access_path(bench)
    await bench.reg.write(Reg.RUN_RANGE, RANGE_VALUE)
    seen, update = await reg_scan(bench, Reg.RUN_RANGE, go=True)
    if seen.status == RegStatus.BUSY:
        raise RuntimeError("GO scan of the read captured BUSY")
    return update, start


@cocotb.test()
async def rst_n_at_register_read_completion(dut):
    """rst_n alone around the tck edge at which the tck side copies the response of a
    REG_ACCESS read of RUN_RANGE, placed from replays of the same access: the read ends
    ABORTED with data 0 when the reset comes before that edge and READY with the value read
    after it, a polling host reads BUSY for at most BUSY_AFTER_RESET tck cycles after the
    reset, and the next read returns the reset value."""
    bench = await bring_up(dut)

    async def next_read(what):
        status, data = await bench.reg.access(Reg.RUN_RANGE)
        bench.scoreboard.check_equal(f"{what}: next read status", status, RegStatus.READY)
        bench.scoreboard.check_equal(f"{what}: next read data", data, RANGE_RESET)

    await sweep_rst_n(bench, "register read", lambda: prepare_register_read(bench), reg_capture, read_value,
                      read_zero, next_read)
    bench.finish()


@cocotb.test()
async def rst_n_at_log_pop_completion(dut):
    """rst_n alone around the tck edge at which the tck side copies the response of a LOG
    pop, after a run whose log the model gives and whose first entries were popped and
    compared: the pop ends ABORTED before that edge and READY after it, with VALID 0 and a
    zero entry once the reset has cleared the log, BUSY for at most BUSY_AFTER_RESET tck
    cycles, and the next accesses read the cleared log and run status."""
    bench = await bring_up(dut)
    run = LogRun(bench)
    await run.setup()

    async def cleared(what):
        bench.scoreboard.check_equal(f"{what}: LOG_STATUS", await bench.reg.read(Reg.LOG_STATUS), 0)
        bench.scoreboard.check_equal(f"{what}: RUN_STATUS", await bench.reg.read(Reg.RUN_STATUS), 0)

    await sweep_rst_n(bench, "log pop", run.prepare, log_capture, log_empty, log_empty, cleared)

    # the path after the last reset: a whole run drained against the model
    await bench.run_and_check(run.settings, run.faults)
    bench.finish()


# trst_n alone while the clk side takes a request

def clk_edges_between(first, last, phase):
    """Rising edges of clk in (first, last), as offsets, given the offset of one of them."""
    edge = phase + ((first - phase) // CLK + 1) * CLK
    edges = []
    while edge < last:
        edges.append(edge)
        edge += CLK
    return edges


async def sweep_take(bench, what, trial, window, clk_phase):
    """trst_n from Update-DR to the first capture without BUSY in quarters of a tck period,
    then around the first offset at which the request was performed: every rising
    edge of clk, 1 ps either side of it, and steps of 500 ps."""
    outcomes = {}
    for offset in range(0, window + 1, TCK // 4):
        outcomes[offset] = await trial(offset)
    performed = [offset for offset, done in sorted(outcomes.items()) if done]
    dropped = [offset for offset, done in sorted(outcomes.items()) if not done]
    if not performed or not dropped:
        bench.scoreboard.error(f"{what}: the sweep saw the request {'performed' if performed else 'dropped'} only")
        return outcomes
    last = performed[0]
    first = max(offset for offset in dropped if offset < last) if any(o < last for o in dropped) else 0
    fine = set(range(first + 500, last, 500))
    for edge in clk_edges_between(first, last, clk_phase):
        fine |= {edge - 1, edge, edge + 1}
    for offset in sorted(fine - set(outcomes)):
        if first < offset < last:
            outcomes[offset] = await trial(offset)
    later_drops = [offset for offset, done in outcomes.items() if not done and offset > last]
    bench.log.info(
        "%s: performed from %d ps after Update-DR, dropped up to %d ps, %d trials, %d drops after the first "
        "performed one", what, min(o for o, d in outcomes.items() if d), max(o for o, d in outcomes.items() if not d),
        len(outcomes), len(later_drops),
    )
    return outcomes


async def clk_phase_after(bench, update):
    await RisingEdge(bench.dut.clk)
    return (now() - update) % CLK


@cocotb.test()
async def trst_n_at_log_pop_take(dut):
    """trst_n alone at offsets from Update-DR of a LOG pop to past its completion, with the
    START write of the run that filled the log as the last register access, swept finely around
    the moment the clk side takes the pop: the pop is performed once or not at all (the next
    head and LOG_STATUS.LEVEL against the model's log), no second run starts (ctrl_done,
    RUN_STATUS, RUN_CYCLES and ERR), the status reads BUSY for at most BUSY_AFTER_RESET tck cycles
    after trst_n and then READY, and the rest of the log drains."""
    bench = await bring_up(dut)
    run = LogRun(bench)
    await run.setup()
    ready = await first_ready_capture(bench, run.prepare, log_capture, "log pop")
    update, _ = await run.prepare()
    clk_phase = await clk_phase_after(bench, update)
    trials = []

    async def trial(offset):
        what = f"pop with trst_n {offset} ps after Update-DR"
        trials.append(offset)
        update, _ = await run.prepare()
        released = await pulse_trst_n(bench, update + offset)
        seen = await poll_after_reset(bench, log_capture, released, what, wait_out=len(trials) % 2 == 0)
        bench.scoreboard.check_equal(f"{what}: status", seen.status, RegStatus.READY)
        level = await bench.reg.read(Reg.LOG_STATUS) & 0xFF
        remaining = len(run.log) - CUT_POP
        performed = level == remaining - 1
        if level not in (remaining, remaining - 1):
            bench.scoreboard.error(f"{what}: LEVEL {level}, expected {remaining} or {remaining - 1}")
        head = run.log[len(run.log) - level] if level else None
        seen_head = LogEntry.unpack(seen.data) if seen.valid else None
        if seen_head != head:
            bench.scoreboard.error(f"{what}: head {seen_head}, expected {head} at LEVEL {level}")
        await run.check_results(what)
        return performed

    await sweep_take(bench, "pop cut by trst_n", trial, ready, clk_phase)

    # the rest of the log after the last cut
    update, _ = await run.prepare()
    await pulse_trst_n(bench, update + ready // 2)
    drained = await bench.drain.drain_tdr(LOG_CTRL)
    expected = run.log[CUT_POP:]
    if drained and drained[0] != expected[0]:
        expected = expected[1:]
    bench.scoreboard.compare_log(LOG_CTRL, drained, expected)
    run.check_no_second_run("drain after trst_n")
    bench.finish()


@cocotb.test()
async def trst_n_at_start_write_take(dut):
    """trst_n alone at offsets from Update-DR of a START write to past its completion, swept
    finely around the moment the clk side takes it: the run starts once, with ctrl_done at the
    cycle of an uncut START, or not at all, never a second time (ERR.RUN_ACTIVE stays 0 and
    ctrl_done never falls), RUN_SEL0 keeps its value, and a START written afterwards runs."""
    bench = await bring_up(dut)
    run = LogRun(bench)
    await run.setup()

    async def prepare_start():
        await bench.faults.fill_seeded(LOG_MACRO, bench.fill_seed(LOG_MACRO))
        start = await restart_access_path(bench)
        await bench.reg.write(Reg.RUN_SEL0, 1 << LOG_MACRO)
        run.done_mark = len(bench.done_events)
        seen, update = await reg_scan(bench, Reg.RUN_CTRL, True, 1, go=True)
        if seen.status == RegStatus.BUSY:
            raise RuntimeError("GO scan of START captured BUSY")
        return update, start

    ready = await first_ready_capture(bench, prepare_start, reg_capture, "START write")
    update, _ = await prepare_start()
    clk_phase = await clk_phase_after(bench, update)
    await bench.wait_done()
    done_cycle = bench.done_events[-1][0] - update // CLK
    bench.log.info("uncut START: ctrl_done %d clk cycles after Update-DR", done_cycle)
    trials = []

    async def trial(offset):
        what = f"START with trst_n {offset} ps after Update-DR"
        trials.append(offset)
        update, _ = await prepare_start()
        released = await pulse_trst_n(bench, update + offset)
        seen = await poll_after_reset(bench, reg_capture, released, what, wait_out=len(trials) % 2 == 0)
        bench.scoreboard.check_equal(f"{what}: status", seen.status, RegStatus.READY)
        await bench.clk_cycles(1500)
        events = bench.done_events[run.done_mark:]
        performed = bool(events)
        if performed:
            values = [value for _, value in events]
            if any(value is None or (earlier & ~value) for earlier, value in zip([0] + values, values)):
                bench.scoreboard.error(f"{what}: ctrl_done fell during the run: {events}")
            bench.scoreboard.check_equal(f"{what}: ctrl_done cycle", events[-1][0] - update // CLK, done_cycle)
            bench.scoreboard.check_equal(f"{what}: ctrl_done", values[-1], run.result.ctrl_done_bits())
            expected_status = (run.result.ctrl_done_bits() << 8) | (run.result.ctrl_pass_bits() << 16)
            expected_cycles = run.result.run_cycles
        else:
            expected_status = 0
            expected_cycles = 0
        bench.scoreboard.check_equal(f"{what}: RUN_STATUS", await bench.reg.read(Reg.RUN_STATUS), expected_status)
        bench.scoreboard.check_equal(f"{what}: RUN_CYCLES", await bench.reg.read(Reg.RUN_CYCLES), expected_cycles)
        err = await bench.reg.read(Reg.ERR)
        bench.scoreboard.check_equal(f"{what}: ERR", err, 0)
        bench.scoreboard.check_equal(f"{what}: RUN_SEL0", await bench.reg.read(Reg.RUN_SEL0), 1 << LOG_MACRO)
        if len(bench.done_events) != run.done_mark + len(events):
            bench.scoreboard.error(f"{what}: ctrl_done changed again: {bench.done_events[run.done_mark:]}")
        return performed

    await sweep_take(bench, "START cut by trst_n", trial, ready, clk_phase)

    # a START after the last cut runs to the model's result
    mark = len(bench.done_events)
    await bench.reg.write(Reg.RUN_CTRL, 1)
    await bench.clk_cycles(3000)
    values = [value for _, value in bench.done_events[mark:]]
    if not values or values[0] & 1 or values[-1] != run.result.ctrl_done_bits():
        bench.scoreboard.error(f"START after the sweep: ctrl_done {values}")
    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal("START after the sweep: RUN_STATUS", status,
                                 (run.result.ctrl_done_bits() << 8) | (run.result.ctrl_pass_bits() << 16))
    bench.scoreboard.check_equal("START after the sweep: RUN_CYCLES", await bench.reg.read(Reg.RUN_CYCLES),
                                 run.result.run_cycles)
    bench.finish()


# an access in the first tck cycles after each reset

async def access_by_polling(bench, what, address, value, released, limit=8):
    """A write as Polling gives it, GO repeated while the capture of its scan is BUSY, then
    the value read back. Returns how many GO scans captured BUSY. Only the first capture is
    held to BUSY_AFTER_RESET, because a later BUSY can belong to the access itself."""
    busy = 0
    for _ in range(limit):
        seen, _ = await reg_scan(bench, address, True, value, go=True)
        if seen.status != RegStatus.BUSY:
            break
        if not busy and seen.at - released > BUSY_AFTER_RESET * TCK:
            bench.scoreboard.error(f"{what}: GO scan captured BUSY {(seen.at - released) / TCK:.2f} tck cycles "
                                   "after the reset ended")
        busy += 1
        await bench.reg.poll()
    else:
        bench.scoreboard.error(f"{what}: every GO scan captured BUSY")
        return busy
    await bench.tap.idle(bench.reg.settle)
    status, _ = await bench.reg.poll()
    bench.scoreboard.check_equal(f"{what}: status", status, RegStatus.READY)
    bench.scoreboard.check_equal(f"{what}: read back", await bench.reg.read(address), value)
    return busy


@cocotb.test()
async def access_right_after_rst_n(dut):
    """rst_n alone, released at four phases of tck, then a BUDGET write whose GO scan captures
    0 to 15 tck cycles after the release: every write is performed as Polling describes and
    the bridge reads BUSY for at most BUSY_AFTER_RESET tck cycles."""
    bench = await bring_up(dut)
    busy_total = 0
    for delay in range(16):
        for quarter in range(4):
            what = f"write {delay} tck cycles after rst_n, released {quarter}/4 tck after a rising edge"
            await RisingEdge(dut.tck)
            await Timer(quarter * TCK // 4 + 1, unit="ps")
            dut.rst_n.value = 0
            await Timer(RST_HOLD_PS, unit="ps")
            dut.rst_n.value = 1
            released = now()
            bench.forget_settings()
            if delay:
                await bench.tap.idle(delay)
            value = 0x1000 + 4 * delay + quarter
            busy_total += await access_by_polling(bench, what, Reg.BUDGET, value, released)
    bench.log.info("%d GO scans captured BUSY", busy_total)
    if not busy_total:
        bench.scoreboard.error("no GO scan met the BUSY after rst_n")
    bench.finish()


@cocotb.test()
async def access_right_after_trst_n(dut):
    """trst_n alone with tms high, released at four phases of tck, then 2 to 5 more falling
    edges of tck with tms high, the IR scan of REG_ACCESS and a BUDGET write at once: the IR
    capture reads 0b0001, every write is performed and the bridge reads BUSY for at most
    BUSY_AFTER_RESET tck cycles."""
    bench = await bring_up(dut)
    for high in range(2, 6):
        for quarter in range(4):
            what = f"write after trst_n with {high} tck cycles of tms high, released {quarter}/4 tck after an edge"
            await RisingEdge(dut.tck)
            await Timer(quarter * TCK // 4 + 1, unit="ps")
            bench.tap._drive(1)
            dut.trst_n.value = 0
            await Timer(TRST_HOLD_PS, unit="ps")
            dut.trst_n.value = 1
            released = now()
            bench.tap.forget_ir()
            bench.tap.in_reset = False
            for _ in range(high):
                await bench.tap._step(1)
            await bench.tap._step(0)
            bench.scoreboard.check_equal(f"{what}: IR capture", await bench.tap.shift_ir(IR_REG_ACCESS), IR_CAPTURE)
            value = 0x2000 + 4 * high + quarter
            await access_by_polling(bench, what, Reg.BUDGET, value, released)
    bench.finish()


@cocotb.test()
async def access_right_after_test_logic_reset(dut):
    """Test-Logic-Reset by tms 0 to 8 tck cycles after Update-DR of a BUDGET write, then the IR
    scan of REG_ACCESS and the next write at once: the cut write is performed in the system
    domain, the next one is performed as Polling describes, and the bridge reads BUSY for at
    most BUSY_AFTER_RESET tck cycles after Test-Logic-Reset."""
    bench = await bring_up(dut)
    for delay in range(9):
        what = f"write after Test-Logic-Reset {delay} tck cycles after Update-DR"
        first = 0x3000 + delay
        seen, _ = await reg_scan(bench, Reg.BUDGET, True, first, go=True)
        if seen.status == RegStatus.BUSY:
            raise RuntimeError(f"{what}: GO scan captured BUSY")
        if delay:
            await bench.tap.idle(delay)
        await bench.tap.reset()
        released = now()
        bench.scoreboard.check_equal(f"{what}: IR capture", await bench.tap.shift_ir(IR_REG_ACCESS), IR_CAPTURE)
        await poll_after_reset(bench, reg_capture, released, what)
        bench.scoreboard.check_equal(f"{what}: cut write", await bench.reg.read(Reg.BUDGET), first)
        await access_by_polling(bench, what, Reg.BUDGET, 0x3800 + delay, released)
    bench.finish()


@cocotb.test()
async def rst_n_after_a_read_through_cocotbext_jtag(dut):
    """Through cocotbext-jtag, whose tck runs only in its scans: rst_n in eighths of a clk
    period over the first two clk cycles after the GO scan of a RUN_RANGE read, then at whole
    cycles to 12, with tck stopped. The read ends READY with the value or ABORTED with 0, at
    most the first polling scan captures BUSY, and the next read returns the reset value."""
    bench = JtagBench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    outcomes = []
    delays = [eighth * CLK // 8 + 1 for eighth in range(16)] + [cycles * CLK + 700 for cycles in range(2, 13)]
    for delay in delays:
        what = f"read with rst_n {delay} ps after its GO scan"
        await bench.reg.write(Reg.RUN_RANGE, RANGE_VALUE)
        status, _ = await bench.reg.scan(Reg.RUN_RANGE, go=True)
        if status == RegStatus.BUSY:
            raise RuntimeError(f"{what}: GO scan captured BUSY")
        await Timer(delay, unit="ps")
        await pulse_rst_n(bench, now())
        busy = 0
        while True:
            status, data = await bench.reg.scan()
            if status != RegStatus.BUSY:
                break
            busy += 1
            if busy > 1:
                bench.scoreboard.error(f"{what}: {busy} polling scans captured BUSY")
                break
        seen = Capture(status, data, 0, 0)
        outcomes.append(check_outcome(bench, what, 0, seen, read_value, read_zero))
        bench.scoreboard.check_equal(f"{what}: next read", await bench.reg.read(Reg.RUN_RANGE), RANGE_RESET)
    bench.log.info("outcomes by delay: %s", dict(zip(delays, outcomes)))
    bench.finish()
