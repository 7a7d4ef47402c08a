import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import _bit  # noqa: E402
from env.program import MARCH_SS, element, program  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "safety"
SAFETY_TOP = "gmb_tb_safety"
ALGO_PROG = 2
ELEM_COUNT_INDEX = 8
ROW_LAST = 7

# every read of element 0 fails into the log, element 1 fails once per stuck cell
FILL = program("up(r0) up(w0,r0)")
LONG = MARCH_SS + [element("pause", 1000)]

# single-port macros of column mux 8: s3 on controller 1, s5 on controller 2
MUX8 = (3, 5)

IDLE_CLK = 200
SETTLE_CLK = 24
# clk cycles from the pop that makes room to the fall of STOPPED, and from there to the
# APB read that shows it
STOPPED_FALL_MAX = 8
APB_READ_DELAY = 3
FALL_READS = 16


def safety_build():
    return os.environ.get("COCOTB_TOPLEVEL") == SAFETY_TOP


async def bring_up_safety(dut):
    if not safety_build():
        pytest.skip("a test of the safety build, this suite runs the production build")
    bench = SafetyBench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    assert bench.log_depth == 64, f"LOG_DEPTH {bench.log_depth}: the case fills a log of 64 entries"
    return bench


async def bring_up_prod(dut):
    if safety_build():
        pytest.skip("a test of the production build, this suite runs the safety build")
    bench = Bench(dut, TABLE, watchdog_cycles=4_000_000)
    await bench.start()
    assert bench.log_depth == 64, f"LOG_DEPTH {bench.log_depth}: the case fills a log of 64 entries"
    return bench


def run_status(active, stopped, done, passed, busy, aborted=False):
    return int(active) | (int(stopped) << 1) | (int(aborted) << 2) | (done << 8) | (passed << 16) | (busy << 24)


def log_status(level, depth):
    return level | (int(level == depth) << 8)


class FillCase:
    """One macro's rows 0 to 7 all ones, k stuck-at-1 cells at the first positions of the
    range and the loaded program up(r0) up(w0,r0): the 64 reads of element 0 fill the log,
    and the first k reads of element 1 fail behind it."""

    def __init__(self, bench, macro, k, others=(), programs=None):
        self.bench = bench
        self.macro = macro
        self.k = k
        self.ctrl = bench.table[macro]["ctrl"]
        entry = bench.table[macro]
        order = bench.addresses(macro, 0, ROW_LAST)
        self.faults = {macro: [Fault(FaultKind.STUCK, order[p], bench.rng.randrange(entry["width"]), value=1)
                               for p in range(k)]}
        ones = (1 << entry["width"]) - 1
        words = [None] * entry["depth"]
        for address in order:
            words[address] = ones
        self.initial = {macro: words}
        self.programs = dict(programs or {})
        self.programs[self.ctrl] = FILL
        self.settings = RunSettings(algo=ALGO_PROG, bg=0, row_first=0, row_last=ROW_LAST, budget=0,
                                    select=frozenset({macro, *others}), programs=self.programs)
        self.result = bench.predict(self.settings, self.faults, self.initial)
        self.log = self.result.logs[self.ctrl]
        depth = bench.log_depth
        assert len(order) == depth, f"macro {macro}: {len(order)} words in rows 0 to {ROW_LAST}"
        assert len(self.log) == depth + k, f"model: {len(self.log)} entries on controller {self.ctrl}"
        assert all(e.elem == 0 for e in self.log[:depth]), "model: the log does not fill with element 0"
        assert all((e.elem, e.op) == (1, 1) for e in self.log[depth:]), "model: the waiting entries"
        bench.log.info("macro %d, k %d: %d entries and %d run cycles predicted", macro, k, len(self.log),
                       self.result.run_cycles)

    def busy_mask(self):
        return 1 << self.ctrl


async def lane_end(bench, macro, limit):
    """Waits for the macro to enter test mode and for its lane to finish, both seen on
    func_stall; returns the clk cycle of the fall, or None when the lane has not finished
    within limit clk cycles."""
    dut = bench.dut
    waited = 0
    seen_high = False
    while waited < limit:
        await FallingEdge(dut.clk)
        waited += 1
        stall = _bit(dut.func_stall.value, macro)
        if stall == 1:
            seen_high = True
        elif seen_high and stall == 0:
            return bench.cycle()
    return None


async def start_and_wait(bench, case, start, limit):
    """Starts the run and waits for the lane of the case to finish, then lets the entries
    settle behind the full log."""
    watch = cocotb.start_soon(lane_end(bench, case.macro, limit=limit))
    begin = bench.cycle()
    await start()
    end = await watch
    if end is None:
        bench.log.info("k %d: macro %d still in test mode %d clk after START", case.k, case.macro,
                       bench.cycle() - begin)
    else:
        bench.log.info("k %d: lane of macro %d finished %d clk after START", case.k, case.macro, end - begin)
        await bench.clk_cycles(IDLE_CLK)


def check_stopped_fall(bench, reads, what):
    """reads holds (clk cycles after the access, RUN_STATUS) of back-to-back reads."""
    shown = ", ".join(f"+{d}: {data:#010x}" if data is not None else f"+{d}: X" for d, data in reads)
    bench.log.info("%s: RUN_STATUS %s", what, shown)
    cleared = [delay for delay, data in reads if data is not None and not (data >> 1) & 1]
    if not cleared:
        bench.scoreboard.error(f"{what}: RUN_STATUS.STOPPED still 1 {reads[-1][0]} clk later")
        return
    first = cleared[0]
    bench.log.info("%s: STOPPED seen low %d clk later", what, first)
    if first > STOPPED_FALL_MAX + APB_READ_DELAY:
        bench.scoreboard.error(f"{what}: RUN_STATUS.STOPPED seen low {first} clk later, "
                               f"later than {STOPPED_FALL_MAX} + {APB_READ_DELAY}")
    late = [(delay, data) for delay, data in reads if delay >= first and (data is None or (data >> 1) & 1)]
    if late:
        bench.scoreboard.error(f"{what}: RUN_STATUS.STOPPED back to 1 after its fall: {late}")


def stall(bench, macro):
    return _bit(bench.dut.func_stall.value, macro)


def ctrl_done_pin(bench, ctrl):
    value = bench.dut.ctrl_done.value
    return (int(value) >> ctrl) & 1 if value.is_resolvable else None


# safety build over APB

async def load_program_apb(bench, ctrl, words):
    for index, word in enumerate(words):
        await bench.write(REG["PROG_SEL"], index | (ctrl << 4))
        await bench.write(REG["PROG_DATA"], word)
    await bench.write(REG["PROG_SEL"], ELEM_COUNT_INDEX | (ctrl << 4))
    await bench.write(REG["PROG_DATA"], len(words))


async def prepare_apb(bench, case):
    for ctrl, words in sorted(case.programs.items()):
        await load_program_apb(bench, ctrl, words)
    await bench.set_faults(case.faults)
    for macro in sorted(case.settings.select):
        await bench.faults.fill_seeded(macro, bench.fill_seed(macro))
    for macro, words in case.initial.items():
        for address, word in enumerate(words):
            if word is not None:
                await bench.faults.poke(macro, address, word)
    await bench.configure_apb(case.settings)


async def check_waiting_apb(bench, case, busy, level, what):
    """RUN_STATUS, LOG_STATUS and CTRL_STATUS while entries of the case wait for the full log."""
    mask = bench.all_ctrls
    done = mask & ~busy
    status = await bench.read(REG["RUN_STATUS"])
    bench.scoreboard.check_equal(f"RUN_STATUS {what}", status, run_status(1, 1, done, done, busy))
    await bench.write(REG["LOG_SEL"], case.ctrl)
    bench.scoreboard.check_equal(f"LOG_STATUS {what}", await bench.read(REG["LOG_STATUS"]),
                                 log_status(level, bench.log_depth))
    bench.scoreboard.check_equal(f"CTRL_STATUS{case.ctrl} {what}",
                                 await bench.read(REG["CTRL_STATUS0"] + 4 * case.ctrl), 1 | (level << 8))
    bench.scoreboard.check_equal(f"ctrl_done[{case.ctrl}] {what}", ctrl_done_pin(bench, case.ctrl), 0)
    return status


async def pop_waiting_apb(bench, case, busy_after):
    """Pops the k entries that made room for the waiting ones, checking STOPPED after each,
    and times the fall of STOPPED after the last; returns the popped entries."""
    popped = []
    depth = bench.log_depth
    mask = bench.all_ctrls
    for index in range(1, case.k + 1):
        popped += await bench.drain_apb(case.ctrl, limit=1)
        pop = bench.apb.last.cycle
        if index < case.k:
            await bench.clk_cycles(SETTLE_CLK)
            await check_waiting_apb(bench, case, case.busy_mask() | busy_after, depth,
                                    f"after pop {index} of {case.k}")
            continue

        # back-to-back reads from the last pop on
        await bench.apb.burst([(False, REG["RUN_STATUS"], 0, 0xF, 0)] * FALL_READS)
        reads = [(r.cycle - pop, r.data) for r in bench.apb.history[-FALL_READS:]]
        check_stopped_fall(bench, reads, f"k {case.k}, after the last pop")
        await bench.clk_cycles(SETTLE_CLK)
        done = mask & ~busy_after
        passed = done & ~case.busy_mask()
        status = await bench.read(REG["RUN_STATUS"])
        bench.scoreboard.check_equal(f"k {case.k}: RUN_STATUS once the waiting entries are in the log", status,
                                     run_status(busy_after != 0, 0, done, passed, busy_after))
        bench.scoreboard.check_equal(f"k {case.k}: LOG_STATUS once the waiting entries are in the log",
                                     await bench.read(REG["LOG_STATUS"]), log_status(depth, depth))
        bench.scoreboard.check_equal(f"k {case.k}: ctrl_done[{case.ctrl}] once every entry is in the log",
                                     ctrl_done_pin(bench, case.ctrl), 1)
    return popped


async def finish_apb(bench, case, popped):
    """Drains what is left, compares the whole run with the model and checks the result."""
    await bench.wait_done(max_cycles=200_000)
    ctrls = sorted({bench.table[m]["ctrl"] for m in case.settings.select})
    seen = await bench.read_results(ctrls, method="apb")
    seen["logs"][case.ctrl] = popped + seen["logs"][case.ctrl]
    bench.scoreboard.compare_result(case.result, seen)
    bench.check_status(seen, case.result)
    bench.scoreboard.check_equal(f"k {case.k}: ctrl_pass[{case.ctrl}]", (seen["ctrl_pass"] >> case.ctrl) & 1, 0)


@cocotb.test()
async def full_log_with_waiting_entries(dut):
    """Safety build over APB: a log of 64 entries fills with element 0 and k = 1 to 6 entries
    of element 1 wait for it after the lane has finished. STOPPED reads 1 until the k-th pop,
    falls within a few cycles of it, and the drained log is the model's."""
    bench = await bring_up_safety(dut)
    depth = bench.log_depth
    for k in range(1, 7):
        macro = MUX8[k % 2]
        case = FillCase(bench, macro, k)
        await prepare_apb(bench, case)
        await start_and_wait(bench, case, lambda: bench.write(REG["RUN_CTRL"], 1),
                             limit=20 * case.result.run_cycles + 4000)

        await check_waiting_apb(bench, case, case.busy_mask(), depth, f"k {k}: with the entries waiting")
        cycles = await bench.read(REG["RUN_CYCLES"])
        bench.log.info("k %d: RUN_CYCLES %d while the entries wait, model %d", k, cycles, case.result.run_cycles)
        if cycles > case.result.run_cycles:
            bench.scoreboard.error(f"k {k}: RUN_CYCLES {cycles} beyond the model's {case.result.run_cycles}")

        popped = await pop_waiting_apb(bench, case, 0)
        await finish_apb(bench, case, popped)
    bench.finish()


@cocotb.test()
async def full_log_while_another_controller_runs(dut):
    """Safety build over APB: the log of controller 1 fills with four entries waiting while
    macro 5 of controller 2 still runs March SS without fails. STOPPED reads 1 with the run
    clock running, falls at the fourth pop while macro 5 still runs, and the run ends with
    the model's logs and RUN_CYCLES."""
    bench = await bring_up_safety(dut)
    depth = bench.log_depth
    waiting, running = MUX8
    other = bench.table[running]["ctrl"]
    case = FillCase(bench, waiting, 4, others=(running,), programs={other: LONG})
    lanes = case.result.lanes
    assert lanes[running].finish > lanes[waiting].weight_return + 1500, "model: macro 5 ends too soon"
    assert not case.result.logs[other], "model: macro 5 fails"

    await prepare_apb(bench, case)
    await start_and_wait(bench, case, lambda: bench.write(REG["RUN_CTRL"], 1),
                         limit=20 * lanes[waiting].weight_return + 4000)
    bench.scoreboard.check_equal(f"func_stall of macro {running} with the entries waiting", stall(bench, running), 1)

    busy = case.busy_mask() | (1 << other)
    await check_waiting_apb(bench, case, busy, depth, "with 4 entries waiting and macro 5 running")
    first = await bench.read(REG["RUN_CYCLES"])
    await bench.clk_cycles(100)
    await check_waiting_apb(bench, case, busy, depth, "100 clk later")
    second = await bench.read(REG["RUN_CYCLES"])
    bench.log.info("RUN_CYCLES %d, then %d, while the entries wait", first, second)
    if not first < second <= case.result.run_cycles:
        bench.scoreboard.error(f"RUN_CYCLES {first}, then {second}, while macro {running} runs "
                               f"(the run ends at {case.result.run_cycles})")

    popped = await pop_waiting_apb(bench, case, 1 << other)
    bench.scoreboard.check_equal(f"func_stall of macro {running} once the entries are in the log",
                                 stall(bench, running), 1)
    await finish_apb(bench, case, popped)
    bench.finish()


@cocotb.test()
async def abort_with_entries_waiting(dut):
    """Safety build over APB: ABORT while fail entries wait for the full log, for k = 1 and
    k = 6 with no pop and for k = 4 after two pops. STOPPED reads 0 in every read after the
    ABORT, ACTIVE stays 1 for 2L + 5 cycles, the waiting entries are dropped and the log
    keeps the entries it held."""
    bench = await bring_up_safety(dut)
    depth = bench.log_depth
    mask = bench.all_ctrls
    active_hold = 2 * bench.link_stages + 5
    for k, pops in ((1, 0), (6, 0), (4, 2)):
        macro = MUX8[k % 2]
        case = FillCase(bench, macro, k)
        what = f"k {k}, ABORT after {pops} pops"
        await prepare_apb(bench, case)
        await start_and_wait(bench, case, lambda: bench.write(REG["RUN_CTRL"], 1),
                             limit=20 * case.result.run_cycles + 4000)
        await check_waiting_apb(bench, case, case.busy_mask(), depth, f"{what}: with the entries waiting")

        popped = []
        for index in range(1, pops + 1):
            popped += await bench.drain_apb(case.ctrl, limit=1)
            await bench.clk_cycles(SETTLE_CLK)
            await check_waiting_apb(bench, case, case.busy_mask(), depth, f"{what}: after pop {index}")

        # abort, then back-to-back reads
        await bench.apb.burst([(True, REG["RUN_CTRL"], 2, 0xF, 0)]
                              + [(False, REG["RUN_STATUS"], 0, 0xF, 0)] * FALL_READS)
        history = bench.apb.history[-(FALL_READS + 1):]
        reads = [(r.cycle - history[0].cycle, r.data) for r in history[1:]]
        shown = ", ".join(f"+{d}: {data:#010x}" if data is not None else f"+{d}: X" for d, data in reads)
        bench.log.info("%s: RUN_STATUS %s", what, shown)
        # the first read is executed after the cycle in which the ABORT is taken
        stopped = [(delay, data) for delay, data in reads if data is None or (data >> 1) & 1]
        if stopped:
            bench.scoreboard.error(f"{what}: RUN_STATUS.STOPPED 1 after the ABORT was taken: {stopped}")
        early = [(delay, data) for delay, data in reads if delay <= active_hold and (data is None or not data & 1)]
        if early:
            bench.scoreboard.error(f"{what}: RUN_STATUS.ACTIVE low within {active_hold} clk of the ABORT: {early}")

        await bench.clk_cycles(SETTLE_CLK)
        status = await bench.read(REG["RUN_STATUS"])
        bench.scoreboard.check_equal(f"{what}: RUN_STATUS once the run has ended", status,
                                     run_status(0, 0, mask, mask & ~case.busy_mask(), 0, aborted=True))
        bench.scoreboard.check_equal(f"{what}: ctrl_done[{case.ctrl}]", ctrl_done_pin(bench, case.ctrl), 1)
        await bench.write(REG["LOG_SEL"], case.ctrl)
        bench.scoreboard.check_equal(f"{what}: LOG_STATUS once the run has ended", await bench.read(REG["LOG_STATUS"]),
                                     log_status(depth, depth))
        fail_word = await bench.read(REG["MACRO_FAIL0"] + 4 * (macro // 32))
        bench.scoreboard.check_equal(f"{what}: MACRO_FAIL of macro {macro}", (fail_word >> (macro % 32)) & 1, 1)

        # the log holds what entered before the ABORT, and nothing follows
        drained = await bench.drain_apb(case.ctrl)
        bench.scoreboard.compare_log(case.ctrl, popped + drained, case.log[:depth + pops])
        await bench.clk_cycles(SETTLE_CLK)
        bench.scoreboard.check_equal(f"{what}: LOG_STATUS after the drain", await bench.read(REG["LOG_STATUS"]),
                                     log_status(0, depth))
        bench.scoreboard.check_equal(f"{what}: RUN_STATUS after the drain", await bench.read(REG["RUN_STATUS"]),
                                     run_status(0, 0, mask, mask & ~case.busy_mask(), 0, aborted=True))
    bench.finish()


# production build through the TAP

async def check_waiting_tap(bench, case, stopped, level, what):
    mask = bench.all_ctrls
    busy = case.busy_mask() if stopped else 0
    done = mask & ~busy
    passed = done if stopped else done & ~case.busy_mask()
    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal(f"RUN_STATUS {what}", status, run_status(stopped, stopped, done, passed, busy))
    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal(f"STATUS TDR {what}",
                                 (snapshot.valid, snapshot.active, snapshot.stopped, snapshot.aborted,
                                  snapshot.ctrl_done, snapshot.ctrl_pass, snapshot.ctrl_busy),
                                 (1, int(stopped), int(stopped), 0, done, passed, busy))
    await bench.reg.write(Reg.LOG_SEL, case.ctrl)
    bench.scoreboard.check_equal(f"LOG_STATUS {what}", await bench.reg.read(Reg.LOG_STATUS),
                                 log_status(level, bench.log_depth))
    bench.scoreboard.check_equal(f"ctrl_done[{case.ctrl}] {what}", ctrl_done_pin(bench, case.ctrl),
                                 int(not stopped))


@cocotb.test()
async def full_log_with_waiting_entries_tap(dut):
    """Production build through the TAP: the case of the safety build for k = 2 on macro 3 and
    k = 5 on macro 5, with RUN_STATUS read through REG_ACCESS, STOPPED in the STATUS TDR and
    every pop through the LOG TDR."""
    bench = await bring_up_prod(dut)
    depth = bench.log_depth
    for macro, k in ((MUX8[0], 2), (MUX8[1], 5)):
        case = FillCase(bench, macro, k)
        await bench.load_program(case.ctrl, FILL)
        await bench.prepare(case.settings, case.faults, case.initial)
        await start_and_wait(bench, case, bench.start_run, limit=20 * case.result.run_cycles + 6000)

        await check_waiting_tap(bench, case, True, depth, f"k {k}: with the entries waiting")
        popped = []
        for index in range(1, k + 1):
            popped += await bench.drain.drain_tdr(case.ctrl, limit=1)
            await check_waiting_tap(bench, case, index < k, depth, f"k {k}: after pop {index} of {k}")

        await bench.wait_done(max_cycles=200_000)
        popped += await bench.drain.drain_tdr(case.ctrl)
        seen = await bench.read_results()
        seen["logs"] = {case.ctrl: popped}
        bench.scoreboard.compare_result(case.result, seen)
        bench.check_status(seen, case.result)
    bench.finish()


@cocotb.test()
async def abort_with_entries_waiting_tap(dut):
    """Production build through the TAP: ABORT on macro 5 with k = 3 after one pop, so two
    entries wait. The first RUN_STATUS read after it shows STOPPED low and ABORTED high, the
    STATUS TDR agrees once the run has ended, and the log keeps the 64 entries it held."""
    bench = await bring_up_prod(dut)
    depth = bench.log_depth
    mask = bench.all_ctrls
    macro, k, pops = MUX8[1], 3, 1
    case = FillCase(bench, macro, k)
    await bench.load_program(case.ctrl, FILL)
    await bench.prepare(case.settings, case.faults, case.initial)
    await start_and_wait(bench, case, bench.start_run, limit=20 * case.result.run_cycles + 6000)
    await check_waiting_tap(bench, case, True, depth, "with the entries waiting")
    popped = await bench.drain.drain_tdr(case.ctrl, limit=pops)
    await check_waiting_tap(bench, case, True, depth, "after the pop")

    await bench.reg.write(Reg.RUN_CTRL, 2)
    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal("RUN_STATUS.STOPPED first read after the ABORT", (status >> 1) & 1, 0)
    bench.scoreboard.check_equal("RUN_STATUS.ABORTED first read after the ABORT", (status >> 2) & 1, 1)
    await bench.wait_done(max_cycles=5000)
    await bench.clk_cycles(SETTLE_CLK)

    passed = mask & ~case.busy_mask()
    bench.scoreboard.check_equal("RUN_STATUS once the run has ended", await bench.reg.read(Reg.RUN_STATUS),
                                 run_status(0, 0, mask, passed, 0, aborted=True))
    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal("STATUS TDR once the run has ended",
                                 (snapshot.valid, snapshot.active, snapshot.stopped, snapshot.aborted,
                                  snapshot.ctrl_done, snapshot.ctrl_pass, snapshot.ctrl_busy),
                                 (1, 0, 0, 1, mask, passed, 0))
    await bench.reg.write(Reg.LOG_SEL, case.ctrl)
    bench.scoreboard.check_equal("LOG_STATUS once the run has ended", await bench.reg.read(Reg.LOG_STATUS),
                                 log_status(depth, depth))

    popped += await bench.drain.drain_tdr(case.ctrl)
    bench.scoreboard.compare_log(case.ctrl, popped, case.log[:depth + pops])
    bench.scoreboard.check_equal("LOG_STATUS after the drain", await bench.reg.read(Reg.LOG_STATUS),
                                 log_status(0, depth))
    bench.finish()
