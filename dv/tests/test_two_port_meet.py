import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from env.apb import ApbTrace  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import _bit  # noqa: E402
from env.program import MARCH_CM, program  # noqa: E402
from env.regs import RegStatus  # noqa: E402
from env.resets import ALL_CTRL, set_func_rst  # noqa: E402
from env.safety import ERR_PROG_LOCKED, ERR_RUN_ACTIVE, REG, SafetyBench  # noqa: E402
from model import RunSettings  # noqa: E402
from model.powerup import run_powerup  # noqa: E402

TABLE = "tpsafety"
TWO_PORT = (1, 2, 3)
POWERUP_MACRO = 0
POWERUP_CTRL = 0
ELEM_COUNT_INDEX = 8
# a run of the two-port March C- over t1 and t2 on controller 1 and t3 on controller 2
# whose budget of 8 lets no two of them run side by side at their concurrent weights
RUN_SELECT = frozenset({1, 2, 3})
RUN_BUDGET = 8
# one program without concurrent reads and one whose only concurrent read sits in element 1
PLAIN_ELEM_1 = program("up(r0,w1)")[0]
CREAD_PROGRAM = program("either(w0) up(r0,w1:r0) either(r1)")
# offsets of the START's accept after the APB accept that the sweep aims at, in clk cycles;
# the TAP START lands within about 40 cycles either way of its aim, so the sweep is long
WANTED_OFFSETS = tuple(range(6, -7, -1)) * 6


async def bring_up(dut, **kwargs):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=kwargs.pop("watchdog_cycles", 2_000_000), **kwargs)
    await bench.start(release=ALL_CTRL)
    for macro in TWO_PORT + (POWERUP_MACRO,):
        assert bench.table[macro].get("ports", 1) == 2, f"macro {macro} of table {TABLE} is not two-port"
    assert bench.table[POWERUP_MACRO].get("powerup", 1), f"macro {POWERUP_MACRO} is not flagged powerup"
    return bench


def ctrls_of(bench, settings):
    return sorted({bench.table[m]["ctrl"] for m in settings.select})


def check_weights(bench, result, what):
    """The model's charged weights, so that a run is known to depend on them."""
    settings = result.settings
    for macro in sorted(settings.select):
        entry = bench.table[macro]
        charged = entry["weight_concurrent"] if settings.concurrent(entry["ctrl"]) else entry["weight"]
        expected = min(charged, settings.budget) if settings.budget else 0
        bench.scoreboard.check_equal(f"{what}: model's effective weight of macro {macro}",
                                     result.lanes[macro].effective_weight, expected)


def differ(first, second):
    return first.run_cycles != second.run_cycles or first.entries() != second.entries()


async def fill(bench, settings, faults):
    """Fault tables and seeded contents of the selected macros, no register write."""
    await bench.set_faults(faults)
    for macro in sorted(settings.select):
        await bench.faults.fill_seeded(macro, bench.fill_seed(macro))


async def apb_start(bench):
    """START over APB, returning once ctrl_done has been cleared."""
    _, error = await bench.apb.write(REG["RUN_CTRL"], 1)
    await bench.clk_cycles(8)
    return not error


async def store_program(bench, ctrl, words):
    for index, word in enumerate(words):
        await bench.write(REG["PROG_SEL"], index | (ctrl << 4))
        await bench.write(REG["PROG_DATA"], word)
    await bench.write(REG["PROG_SEL"], ELEM_COUNT_INDEX | (ctrl << 4))
    await bench.write(REG["PROG_DATA"], len(words))


async def read_store(bench, ctrl, index):
    await bench.write(REG["PROG_SEL"], index | (ctrl << 4))
    return await bench.read(REG["PROG_DATA"])


async def wait_all_done(bench, limit=200_000):
    try:
        await bench.wait_done(max_cycles=limit)
    except TimeoutError as error:
        bench.scoreboard.error(str(error))


async def check_run(bench, result, what):
    seen = await bench.read_results(ctrls_of(bench, result.settings))
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.log.info("%s: %d log entries, RUN_CYCLES %d (model %d)", what,
                   sum(len(v) for v in seen["logs"].values()), seen["run_cycles"], result.run_cycles)
    return seen


def stuck_faults(bench):
    """A stuck cell on t1 and on t3, each inside the first rows, so that operation and
    concurrent reads both log them."""
    faults = {}
    for macro in (1, 3):
        order = bench.addresses(macro, 0, 1)
        faults[macro] = [Fault(FaultKind.STUCK, order[1], 2, value=1)]
    return faults


@cocotb.test()
async def settings_and_program_written_during_a_run(dut):
    """RUN_CFG (ALGO, BG, EITHER_DOWN) and BUDGET written over APB during a two-port March
    C- run leave that run as the model predicts, charged weights included, and the next run
    takes them. PROG_DATA writes to both busy controllers, element and count, are refused
    with PROG_LOCKED and leave the store, while the idle controller's store takes one."""
    bench = await bring_up(dut)
    faults = stuck_faults(bench)
    first = RunSettings(algo=3, bg=0, budget=RUN_BUDGET, select=RUN_SELECT)
    second = RunSettings(algo=0, bg=2, either_down=True, budget=3, select=RUN_SELECT)
    first_result = bench.predict(first, faults)
    second_result = bench.predict(second, faults)
    check_weights(bench, first_result, "ALGO 3 run")
    check_weights(bench, second_result, "ALGO 0 run")
    if not differ(first_result, second_result):
        bench.scoreboard.error("the two runs give the same log and run cycles, so the test shows nothing")

    await bench.prepare_apb(first, faults)
    if not await apb_start(bench):
        bench.scoreboard.error("START refused")
    await bench.clk_cycles(12)

    # run settings
    await bench.write(REG["RUN_CFG"], second.run_cfg())
    await bench.write(REG["BUDGET"], second.budget)
    bench.scoreboard.check_equal("RUN_CFG read back during the run", await bench.read(REG["RUN_CFG"]),
                                 second.run_cfg())
    bench.scoreboard.check_equal("BUDGET read back during the run", await bench.read(REG["BUDGET"]), second.budget)
    status = await bench.read(REG["RUN_STATUS"])
    bench.scoreboard.check_equal("RUN_STATUS.ACTIVE after the settings writes", status & 1, 1)
    bench.scoreboard.check_equal("RUN_STATUS.CTRL_BUSY after the settings writes", status >> 24, 0x06)

    # program writes to the busy controllers
    for ctrl in ctrls_of(bench, first):
        for index, word in ((1, PLAIN_ELEM_1), (ELEM_COUNT_INDEX, 3)):
            await bench.write(REG["PROG_SEL"], index | (ctrl << 4))
            await bench.expect_error(ERR_PROG_LOCKED, REG["PROG_DATA"], write=True, data=word,
                                     what=f"PROG_DATA {index} of busy controller {ctrl}")
            expected = MARCH_CM[index] if index < ELEM_COUNT_INDEX else len(MARCH_CM)
            bench.scoreboard.check_equal(f"store {ctrl} word {index} after the refused write",
                                         await bench.read(REG["PROG_DATA"]), expected)

    # the idle controller's store takes a write
    idle = POWERUP_CTRL
    await bench.write(REG["PROG_SEL"], 1 | (idle << 4))
    await bench.write(REG["PROG_DATA"], PLAIN_ELEM_1 | 0x0080_0000)
    bench.scoreboard.check_equal(f"store {idle} word 1 written during the run", await bench.read(REG["PROG_DATA"]),
                                 PLAIN_ELEM_1 | 0x0080_0000)
    await bench.write(REG["PROG_DATA"], MARCH_CM[1])
    status = await bench.read(REG["RUN_STATUS"])
    if not status & 1:
        bench.scoreboard.error("the run ended before the last write, so the writes did not meet it")
    bench.log.info("writes done %d clk into the run", bench.cycle())

    await wait_all_done(bench)
    await check_run(bench, first_result, "ALGO 3 run with writes during it")

    # the next run takes the written settings as they stand
    await fill(bench, second, faults)
    if not await apb_start(bench):
        bench.scoreboard.error("second START refused")
    await wait_all_done(bench)
    await check_run(bench, second_result, "next run with the settings written during the last")
    bench.finish()


@cocotb.test()
async def program_write_during_a_loaded_run(dut):
    """A loaded program whose only concurrent read is in element 1 runs on both controllers
    at the concurrent weights. Writes that would remove that read during the run are refused
    with PROG_LOCKED, so the run keeps the weights of the store as it stood at START, and
    once it is done the same write is taken and the next run is charged the plain weights."""
    bench = await bring_up(dut)
    faults = stuck_faults(bench)
    plain = list(CREAD_PROGRAM)
    plain[1] = PLAIN_ELEM_1
    settings = RunSettings(algo=2, budget=RUN_BUDGET, select=RUN_SELECT,
                           programs={1: CREAD_PROGRAM, 2: CREAD_PROGRAM})
    after = RunSettings(algo=2, budget=RUN_BUDGET, select=RUN_SELECT, programs={1: plain, 2: plain})
    result = bench.predict(settings, faults)
    after_result = bench.predict(after, faults)
    check_weights(bench, result, "loaded program with a concurrent read")
    check_weights(bench, after_result, "loaded program without")
    if not differ(result, after_result):
        bench.scoreboard.error("the two runs give the same log and run cycles, so the test shows nothing")

    for ctrl in (1, 2):
        await store_program(bench, ctrl, CREAD_PROGRAM)
    await bench.prepare_apb(settings, faults)
    if not await apb_start(bench):
        bench.scoreboard.error("START refused")
    await bench.clk_cycles(8)
    for ctrl in (1, 2):
        await bench.write(REG["PROG_SEL"], 1 | (ctrl << 4))
        await bench.expect_error(ERR_PROG_LOCKED, REG["PROG_DATA"], write=True, data=PLAIN_ELEM_1,
                                 what=f"PROG_DATA 1 of busy controller {ctrl}")
    status = await bench.read(REG["RUN_STATUS"])
    if not status & 1:
        bench.scoreboard.error("the run ended before the program writes")
    await wait_all_done(bench)
    await check_run(bench, result, "loaded run with program writes during it")
    for ctrl in (1, 2):
        bench.scoreboard.check_equal(f"store {ctrl} word 1 after the run", await read_store(bench, ctrl, 1),
                                     CREAD_PROGRAM[1])

    for ctrl in (1, 2):
        await bench.write(REG["PROG_SEL"], 1 | (ctrl << 4))
        await bench.write(REG["PROG_DATA"], PLAIN_ELEM_1)
    await fill(bench, after, faults)
    if not await apb_start(bench):
        bench.scoreboard.error("second START refused")
    await wait_all_done(bench)
    await check_run(bench, after_result, "loaded run after the program write")
    for ctrl in (1, 2):
        await store_program(bench, ctrl, MARCH_CM)
    bench.finish()


class PinWatch:
    """Per clk cycle from its start: ctrl_done, func_stall, any access on either port and
    win_req of one macro, and the first access from the cycle set in armed."""

    def __init__(self, bench, macro):
        self.bench = bench
        self.dut = bench.dut
        self.macro = macro
        self.samples = []
        self.armed = None
        self.first_access = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle()
            done = dut.ctrl_done.value
            access = _bit(dut.mem_ce.value, self.macro) == 1 or _bit(dut.mem_re.value, self.macro) == 1
            self.samples.append((cycle, int(done) if done.is_resolvable else None,
                                 _bit(dut.func_stall.value, self.macro), access, _bit(dut.win_req.value, self.macro)))
            if access and self.first_access is None and self.armed is not None and cycle >= self.armed:
                self.first_access = cycle

    def stop(self):
        self.task.cancel()

    def first(self, condition, after=0):
        for sample in self.samples:
            if sample[0] >= after and condition(sample):
                return sample[0]
        return None


async def powerup_behind_run(bench, hold_until_end):
    """Pulses func_rst_n of the power-up controller during an ALGO 3 run, or holds it until
    the run is over, then STARTs over APB back to back until the power-up run is done. Every
    START must be refused with RUN_ACTIVE, and the power-up macro must see no test access
    before every controller of the software run is done."""
    dut = bench.dut
    faults = stuck_faults(bench)
    settings = RunSettings(algo=3, budget=RUN_BUDGET, select=RUN_SELECT)
    result = bench.predict(settings, faults)
    powerup = run_powerup(bench.mtable, {POWERUP_CTRL}, bench.table.data.get("budget", 0xFFFF), bench.link_stages)
    software = sum(1 << c for c in ctrls_of(bench, settings))
    what = "func_rst_n held to the end" if hold_until_end else "func_rst_n pulsed"

    await bench.prepare_apb(settings, faults)
    await bench.write(REG["ERR"], 0xFFFF_FFFF)
    watch = PinWatch(bench, POWERUP_MACRO)
    if not await apb_start(bench):
        bench.scoreboard.error(f"{what}: START refused")
    start = bench.cycle()
    await bench.clk_cycles(200)
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    set_func_rst(dut, ALL_CTRL & ~(1 << POWERUP_CTRL))
    asserted = bench.cycle()
    watch.armed = asserted
    released = None
    if not hold_until_end:
        await bench.clk_cycles(4)
        set_func_rst(dut, ALL_CTRL)
        released = bench.cycle()

    # during the run: the due controller waits and the run goes on alone
    await bench.clk_cycles(20)
    status = await bench.read(REG["RUN_STATUS"])
    safety = await bench.safety_status()
    bench.scoreboard.check_equal(f"{what}: RUN_STATUS.ACTIVE after func_rst_n", status & 1, 1)
    bench.scoreboard.check_equal(f"{what}: POWERUP_ACTIVE during the software run", safety.powerup_active, 0)
    bench.scoreboard.check_equal(f"{what}: func_stall of the power-up macro", bench.stall(POWERUP_MACRO), 1)

    if hold_until_end:
        while (int(dut.ctrl_done.value) & software) != software:
            await bench.clk_cycles(16)
            if bench.cycle() - start > 100_000:
                bench.scoreboard.error(f"{what}: software run not done")
                break
        await bench.clk_cycles(40)
        await FallingEdge(dut.clk)
        await Timer(700, unit="ps")
        set_func_rst(dut, ALL_CTRL)
        released = bench.cycle()
        # two cycles of the reset synchronizer and some margin before the first START
        await bench.clk_cycles(6)

    starts = []
    for _ in range(20_000):
        _, error = await bench.apb.write(REG["RUN_CTRL"], 1)
        starts.append((bench.cycle(), error))
        if not error:
            break
        # once the power-up run is under way a START is refused for the active run, and
        # its end would race the next START
        if watch.first_access is not None and bench.cycle() > watch.first_access + 16:
            break
    accepted = [cycle for cycle, error in starts if not error]
    if accepted:
        bench.scoreboard.error(f"{what}: START accepted at clk {accepted[0]} before the power-up run was done")
    bench.scoreboard.check_equal(f"{what}: ERR after the refused STARTs", await bench.read(REG["ERR"]),
                                 ERR_RUN_ACTIVE)
    await bench.write(REG["ERR"], 0xFFFF_FFFF)
    safety = await bench.wait_powerup([POWERUP_CTRL], max_cycles=50_000)
    watch.stop()

    software_done = watch.first(lambda s: s[1] is not None and (s[1] & software) == software, after=start + 5)
    first_access = watch.first_access
    if software_done is None or first_access is None:
        bench.scoreboard.error(f"{what}: software run end {software_done}, first power-up access {first_access}")
    elif first_access <= software_done:
        bench.scoreboard.error(f"{what}: power-up macro accessed at clk {first_access}, software run done at "
                               f"clk {software_done}")
    waiting = [cycle for cycle, error in starts
               if software_done is not None and error and cycle > software_done
               and (first_access is None or cycle < first_access)]
    bench.log.info("%s: func_rst_n at clk %d, released at clk %d, software run done at clk %s, first power-up "
                   "access at clk %s, %d STARTs refused, %d of them between the two", what, asserted, released,
                   software_done, first_access, len(starts), len(waiting))
    if hold_until_end and not waiting:
        bench.scoreboard.error(f"{what}: no START reached the design while the power-up run was waiting")

    # the software run's logs, whose stamps follow its schedule, and the power-up run
    seen = {ctrl: await bench.drain_apb(ctrl) for ctrl in ctrls_of(bench, settings)}
    for ctrl, entries in seen.items():
        bench.scoreboard.compare_log(ctrl, entries, result.logs[ctrl])
    bench.scoreboard.check_equal(f"{what}: POWERUP_DONE", safety.powerup_done & 1, 1)
    bench.scoreboard.check_equal(f"{what}: POWERUP_PASS", safety.powerup_pass & 1, 1)
    bench.scoreboard.check_equal(f"{what}: RUN_CYCLES of the power-up run", await bench.read(REG["RUN_CYCLES"]),
                                 powerup.run_cycles)
    bench.scoreboard.check_equal(f"{what}: MACRO_DONE0 of the power-up run", await bench.read(REG["MACRO_DONE0"]),
                                 1 << POWERUP_MACRO)
    bench.scoreboard.check_equal(f"{what}: power-up log", await bench.drain_apb(POWERUP_CTRL), [])


@cocotb.test()
async def powerup_due_during_a_two_port_run(dut):
    """func_rst_n of the power-up controller pulsed during an ALGO 3 run, and held until
    the run is over: the power-up run starts only after every controller of the software run
    is done, the software run's log is the model's, every START until the power-up run is
    done is refused with RUN_ACTIVE, and the power-up run gives the model's run cycles."""
    bench = await bring_up(dut)
    await powerup_behind_run(bench, hold_until_end=False)
    await powerup_behind_run(bench, hold_until_end=True)
    bench.finish()


class MeetCase:
    """One APB write that meets a TAP START: the registers written before the series, the
    write itself and the settings of the run without and with it."""

    def __init__(self, name, old, new, address, data, select_word=None, programs=None):
        self.name = name
        self.old = old
        self.new = new
        self.address = address
        self.data = data
        self.select_word = select_word
        self.programs = programs


async def done_fall(bench, since):
    await bench.clk_cycles(8)
    for cycle, value in bench.done_events:
        if cycle >= since and value is not None and value != bench.all_ctrls:
            return cycle
    return None


def done_rise(bench, since):
    """The first clk cycle from since with every ctrl_done high."""
    for cycle, value in bench.done_events:
        if cycle >= since and value == bench.all_ctrls:
            return cycle
    return None


async def restore(bench, case):
    await bench.write(REG["RUN_CFG"], case.old.run_cfg())
    await bench.write(REG["BUDGET"], case.old.budget)
    if case.select_word is not None:
        await bench.write(REG["PROG_SEL"], case.select_word)
        await bench.write(REG["PROG_DATA"], CREAD_PROGRAM[1])
    await bench.write(REG["ERR"], 0xFFFF_FFFF)


@cocotb.test()
async def apb_write_meets_tap_start(dut):
    """A RUN_CFG, BUDGET or PROG_DATA write over APB placed around a START through the TAP,
    swept over the cycles where they meet. The register block's accepts are found from the
    ports, the APB one from PREADY and the START from the fall of ctrl_done, calibrated on
    a START over APB. A write accepted first is used by the run, charged weights included;
    after the START a RUN_CFG or BUDGET write is only read back and a PROG_DATA write is
    refused with PROG_LOCKED."""
    bench = await bring_up(dut)
    trace = ApbTrace(dut)
    rng = bench.rng
    select = frozenset({0, 3})
    rows = dict(row_first=0, row_last=1)
    faults = {macro: [Fault(FaultKind.STUCK, bench.addresses(macro, 0, 1)[1], 1, value=1)] for macro in select}
    cases = [
        MeetCase("RUN_CFG", RunSettings(algo=3, budget=4, select=select, **rows),
                 RunSettings(algo=0, budget=4, select=select, **rows), REG["RUN_CFG"], 0),
        MeetCase("BUDGET", RunSettings(algo=3, budget=4, select=select, **rows),
                 RunSettings(algo=3, budget=8, select=select, **rows), REG["BUDGET"], 8),
    ]
    plain = list(CREAD_PROGRAM)
    plain[1] = PLAIN_ELEM_1
    cases.append(MeetCase("PROG_DATA",
                          RunSettings(algo=2, budget=4, select=select, programs={0: CREAD_PROGRAM, 2: CREAD_PROGRAM},
                                      **rows),
                          RunSettings(algo=2, budget=4, select=select, programs={0: CREAD_PROGRAM, 2: plain}, **rows),
                          REG["PROG_DATA"], PLAIN_ELEM_1, select_word=1 | (2 << 4)))
    for ctrl in (0, 2):
        await store_program(bench, ctrl, CREAD_PROGRAM)

    # calibration: a START over APB, from its accept to the fall of ctrl_done
    calib = cases[0].old
    await bench.prepare_apb(calib, faults)
    trace.take()
    since = bench.cycle()
    await apb_start(bench)
    transfer = trace.take()[-1]
    fall = await done_fall(bench, since)
    accept_to_fall = fall - (transfer.ready - 2)
    await wait_all_done(bench)
    await bench.read_results(ctrls_of(bench, calib))
    bench.log.info("START over APB: PREADY at clk %d, ctrl_done fell at clk %d, %d clk after the accept",
                   transfer.ready, fall, accept_to_fall)

    # the time from a TAP START's issue to the fall of ctrl_done
    await fill(bench, calib, faults)
    since = bench.cycle()
    status, _ = await bench.reg.access(REG["RUN_CTRL"], True, 1)
    tap_delay = (await done_fall(bench, since)) - since
    await wait_all_done(bench)
    await bench.read_results(ctrls_of(bench, calib))
    bench.log.info("START through the TAP: ctrl_done fell %d clk after the scan began", tap_delay)

    offsets = {}
    for case in cases:
        old = bench.predict(case.old, faults)
        new = bench.predict(case.new, faults)
        check_weights(bench, old, f"{case.name} before")
        check_weights(bench, new, f"{case.name} after")
        if not differ(old, new):
            bench.scoreboard.error(f"{case.name}: both runs give the same log and run cycles")
        await restore(bench, case)
        await bench.configure_apb(case.old)
        seen_offsets = []
        # the START's accept less the APB accept is about a constant less the delay, so
        # each run's offset corrects the delay of the next toward the wanted offset
        constants = [tap_delay - accept_to_fall - 1]
        for wanted in WANTED_OFFSETS:
            delay = max(0, sorted(constants)[len(constants) // 2] - wanted)
            await fill(bench, case.old, faults)
            await bench.clk_cycles(rng.randrange(4))
            since = bench.cycle()
            tap = cocotb.start_soon(bench.reg.access(REG["RUN_CTRL"], True, 1))
            await bench.clk_cycles(delay)
            trace.take()
            _, error = await bench.apb.write(case.address, case.data)
            transfer = trace.take()[-1]
            tap_status, _ = await tap
            fall = await done_fall(bench, since)
            if tap_status != RegStatus.READY or fall is None:
                bench.scoreboard.error(f"{case.name} delay {delay}: TAP START status {tap_status}, fall {fall}")
                await wait_all_done(bench)
                await bench.read_results(ctrls_of(bench, case.old))
                await restore(bench, case)
                continue
            apb_accept = transfer.ready - 2
            tap_accept = fall - accept_to_fall
            offset = tap_accept - apb_accept
            seen_offsets.append(offset)
            constants.append(offset + delay)
            bench.log.info("%s: delay %d, APB setup at clk %d, PREADY at clk %d, ctrl_done fell at clk %d, offset %+d",
                           case.name, delay, transfer.setup, transfer.ready, fall, offset)
            apb_first = offset > 0
            what = f"{case.name} accepted {offset:+d} clk before the START"
            await wait_all_done(bench)
            # a write that comes after the end of the short run is an ordinary write
            end = done_rise(bench, fall)
            after_run = end is not None and apb_accept >= end
            if after_run:
                what += " (after the end of the run)"
            if apb_first or after_run or case.address != REG["PROG_DATA"]:
                bench.scoreboard.check_equal(f"{what}: PSLVERR", error, False)
            else:
                bench.scoreboard.check_equal(f"{what}: PSLVERR", error, True)
                bench.scoreboard.check_equal(f"{what}: ERR", await bench.read(REG["ERR"]), ERR_PROG_LOCKED)
            readback = await bench.read(case.address)
            stored = case.data if (apb_first or after_run or case.address != REG["PROG_DATA"]) else CREAD_PROGRAM[1]
            bench.scoreboard.check_equal(f"{what}: read back", readback, stored)
            expected = new if apb_first else old
            errors = len(bench.scoreboard.errors)
            seen = await bench.read_results(ctrls_of(bench, expected.settings))
            bench.scoreboard.compare_result(expected, seen)
            if len(bench.scoreboard.errors) > errors:
                other = old if apb_first else new
                count = len(bench.scoreboard.errors)
                bench.scoreboard.compare_result(other, seen)
                matched = len(bench.scoreboard.errors) == count
                del bench.scoreboard.errors[count:]
                bench.scoreboard.error(f"{what}: run is not the model's for the write "
                                       f"{'before' if apb_first else 'after'} the START"
                                       f"{', it matches the other order' if matched else ''}")
            await restore(bench, case)
        offsets[case.name] = sorted(seen_offsets)
        before = min((o for o in seen_offsets if o > 0), default=None)
        after = max((o for o in seen_offsets if o < 0), default=None)
        bench.log.info("%s: accept offsets (START minus APB) %s, nearest %s before and %s after the START",
                       case.name, sorted(seen_offsets), before, after)
        if before is None or before > 3:
            bench.scoreboard.error(f"{case.name}: no APB write accepted within three cycles before the START")
        if after is None or after < -8:
            bench.scoreboard.error(f"{case.name}: no APB write accepted within eight cycles after the START")
    for ctrl in (0, 2):
        await store_program(bench, ctrl, MARCH_CM)
    trace.stop()
    bench.finish()


@cocotb.test()
async def start_held_by_an_open_window(dut):
    """A START accepted while a 64-word window of t2 is open is held until the window's
    release: RUN_STATUS.ACTIVE and CTRL_BUSY read 1 for every controller, a program write
    to any controller, the idle one included, is refused with PROG_LOCKED, no selected macro
    stalls, and every ctrl_done stays low. After the release the ALGO 3 run over t1 and t3
    gives the model's results."""
    bench = await bring_up(dut)
    faults = stuck_faults(bench)
    window_macro = 2
    window_ctrl = bench.table[window_macro]["ctrl"]
    select = frozenset({1, 3})
    settings = RunSettings(algo=3, budget=RUN_BUDGET, select=select)
    result = bench.predict(settings, faults)
    await bench.prepare_apb(settings, faults)
    await bench.faults.fill_seeded(window_macro, bench.fill_seed(window_macro))
    await bench.online_setup(enable=1 << window_ctrl, words=64, interval=200, timeout=256, macros=(window_macro,))

    for _ in range(20_000):
        await FallingEdge(dut.clk)
        if bench.win_req(window_macro) == 1 and bench.stall(window_macro) == 1:
            break
    else:
        bench.scoreboard.error("no window opened")
        bench.finish()
        return
    opened = bench.cycle()
    watch = PinWatch(bench, window_macro)
    if not await apb_start(bench):
        bench.scoreboard.error("START during the window refused")
    accepted = bench.cycle()

    checks = 0
    late_writes = set()
    while bench.win_req(window_macro) == 1:
        status = await bench.read(REG["RUN_STATUS"])
        if bench.win_req(window_macro) != 1:
            break
        bench.scoreboard.check_equal("RUN_STATUS.ACTIVE in the hold", status & 1, 1)
        bench.scoreboard.check_equal("RUN_STATUS.CTRL_DONE in the hold", (status >> 8) & 0xFF, 0)
        bench.scoreboard.check_equal("RUN_STATUS.CTRL_BUSY in the hold", status >> 24, bench.all_ctrls)
        for ctrl in range(bench.num_ctrls):
            word = await bench.read(REG["CTRL_STATUS0"] + 4 * ctrl)
            if bench.win_req(window_macro) != 1:
                break
            bench.scoreboard.check_equal(f"CTRL_STATUS{ctrl}.BUSY in the hold", word & 1, 1)
            await bench.write(REG["PROG_SEL"], 1 | (ctrl << 4))
            _, error = await bench.apb.write(REG["PROG_DATA"], PLAIN_ELEM_1)
            if bench.win_req(window_macro) != 1:
                if not error:
                    late_writes.add(ctrl)
                break
            bench.scoreboard.check_equal(f"PSLVERR of a program write to controller {ctrl} in the hold", error, True)
            err = await bench.read(REG["ERR"])
            bench.scoreboard.check_equal(f"ERR after a program write to controller {ctrl} in the hold", err,
                                         ERR_PROG_LOCKED)
            await bench.write(REG["ERR"], 0xFFFF_FFFF)
            checks += 1
        for macro in select:
            bench.scoreboard.check_equal(f"func_stall of selected macro {macro} in the hold", bench.stall(macro), 0)
    await wait_all_done(bench)
    watch.stop()
    await bench.online_setup(enable=0)
    released = watch.first(lambda s: s[4] == 0, after=accepted)
    if released is None:
        bench.scoreboard.error("no release seen")
        released = bench.cycle()

    # ctrl_done is cleared in the START's response cycle or the next
    early = [s[0] for s in watch.samples if accepted + 2 <= s[0] < released and s[1] != 0]
    if early:
        bench.scoreboard.error(f"ctrl_done not low in the hold, first at clk {early[0]} ({len(early)} cycles)")
    idle_done = watch.first(lambda s: s[1] is not None and s[1] & 1, after=released)
    bench.log.info("window open at clk %d, START by clk %d, release at clk %d, controller 0 done at clk %s, "
                   "%d rounds of program writes refused in the hold", opened, accepted, released, idle_done, checks)
    if checks == 0:
        bench.scoreboard.error("the hold ended before one round of checks")
    await check_run(bench, result, "ALGO 3 run after the hold")
    for ctrl in range(bench.num_ctrls):
        if ctrl in late_writes:
            bench.log.info("program write to controller %d met the end of the hold and was taken", ctrl)
            await bench.write(REG["PROG_SEL"], 1 | (ctrl << 4))
            await bench.write(REG["PROG_DATA"], MARCH_CM[1])
            continue
        bench.scoreboard.check_equal(f"store {ctrl} word 1 after the hold", await read_store(bench, ctrl, 1),
                                     MARCH_CM[1])
    bench.finish()


@cocotb.test()
async def start_held_while_an_engine_is_enabled(dut):
    """With an engine enabled and no window requested, a START is held for three cycles: a
    selected macro enters test mode exactly three cycles later than with every engine
    disabled, ctrl_done of the controller without a selected macro stays low through the
    hold, and both ALGO 3 runs give the model's results."""
    bench = await bring_up(dut)
    trace = ApbTrace(dut)
    faults = stuck_faults(bench)
    select = frozenset({1, 3})
    settings = RunSettings(algo=3, budget=RUN_BUDGET, select=select)
    result = bench.predict(settings, faults)
    idle_ctrl = POWERUP_CTRL
    figures = {}
    for enabled in (False, True):
        what = "engine enabled" if enabled else "engines disabled"
        # a long interval keeps the enabled engine from requesting a window
        await bench.online_setup(enable=(1 << 1) if enabled else 0, interval=1_000_000, macros=(2,))
        await bench.prepare_apb(settings, faults)
        await bench.clk_cycles(8)
        watch = PinWatch(bench, 1)
        trace.take()
        await apb_start(bench)
        response = trace.take()[-1].ready
        await wait_all_done(bench)
        watch.stop()
        stall = watch.first(lambda s: s[2] == 1, after=response)
        cleared = watch.first(lambda s: s[1] is not None and not (s[1] >> idle_ctrl) & 1, after=response - 2)
        idle_done = watch.first(lambda s: s[1] is not None and (s[1] >> idle_ctrl) & 1, after=(cleared or response))
        figures[enabled] = (stall - response if stall else None, idle_done - response if idle_done else None)
        levels = "".join(str((s[1] >> idle_ctrl) & 1) for s in watch.samples if response - 2 <= s[0] <= response + 8)
        bench.log.info("%s: START response at clk %d, func_stall of macro 1 at +%s, ctrl_done %d cleared at %+d "
                       "and high at +%s (levels from -2: %s)", what, response, figures[enabled][0], idle_ctrl,
                       (cleared or response) - response, figures[enabled][1], levels)
        await check_run(bench, result, f"ALGO 3 run with {what}")
    await bench.online_setup(enable=0)
    trace.stop()
    plain, held = figures[False], figures[True]
    if None in plain or None in held:
        bench.scoreboard.error(f"edges not seen: {figures}")
    else:
        bench.scoreboard.check_equal("test mode delay added by the hold", held[0] - plain[0], 3)
        if held[1] <= 3:
            bench.scoreboard.error(f"ctrl_done {idle_ctrl} high {held[1]} clk after the START, inside the hold")
    bench.finish()


@cocotb.test()
async def start_around_the_release_of_func_rst_n(dut):
    """func_rst_n of the power-up controller held with no run active, then released with an
    ALGO 3 START over APB accepted at offsets swept around the release. A START accepted
    first runs alone and the power-up run follows it, a refused one sets RUN_ACTIVE and the
    power-up run goes first, the power-up macro sees no access while the software run is
    active, and no START is accepted at a later offset than one that was refused."""
    bench = await bring_up(dut)
    trace = ApbTrace(dut)
    select = frozenset({3})
    settings = RunSettings(algo=3, budget=RUN_BUDGET, select=select, row_first=0, row_last=3)
    result = bench.predict(settings, {})
    outcomes = []
    for offset in range(-3, 12):
        await bench.prepare_apb(settings, {})
        await bench.write(REG["ERR"], 0xFFFF_FFFF)
        await FallingEdge(dut.clk)
        await Timer(700, unit="ps")
        set_func_rst(dut, ALL_CTRL & ~(1 << POWERUP_CTRL))
        await bench.clk_cycles(40)
        watch = PinWatch(bench, POWERUP_MACRO)
        await FallingEdge(dut.clk)
        # the setup phase starts about one cycle after the call, and the accept is in it
        if offset < 0:
            trace.take()
            task = cocotb.start_soon(bench.apb.write(REG["RUN_CTRL"], 1))
            await bench.clk_cycles(-offset - 1)
        await Timer(700, unit="ps")
        set_func_rst(dut, ALL_CTRL)
        released = bench.cycle()
        watch.armed = released
        if offset >= 0:
            await bench.clk_cycles(max(0, offset - 1))
            trace.take()
            task = cocotb.start_soon(bench.apb.write(REG["RUN_CTRL"], 1))
        _, error = await task
        accept = trace.take()[-1].ready - 2
        await bench.clk_cycles(8)
        await bench.wait_powerup([POWERUP_CTRL], max_cycles=50_000, restart=True)
        await wait_all_done(bench)
        watch.stop()
        what = f"START accepted at {accept - released:+d} clk from the release"
        outcomes.append((accept - released, not error))
        if error:
            bench.scoreboard.check_equal(f"{what}: ERR", await bench.read(REG["ERR"]), ERR_RUN_ACTIVE)
        else:
            fall = watch.first(lambda s: s[1] is not None and s[1] != bench.all_ctrls, after=accept)
            done = watch.first(lambda s: s[1] == bench.all_ctrls, after=(fall or accept) + 1)
            if watch.first_access is None or done is None or watch.first_access <= done:
                bench.scoreboard.error(f"{what}: power-up access at clk {watch.first_access}, software run done at "
                                       f"clk {done}")
            seen = await bench.drain_apb(bench.table[3]["ctrl"])
            bench.scoreboard.compare_log(bench.table[3]["ctrl"], seen, result.logs[bench.table[3]["ctrl"]])
        await bench.drain_apb(POWERUP_CTRL)
        await bench.write(REG["ERR"], 0xFFFF_FFFF)
    trace.stop()
    bench.log.info("START outcomes by accept offset from the release (True accepted): %s", outcomes)
    refused = [offset for offset, taken in outcomes if not taken]
    late = [offset for offset, taken in outcomes if taken and refused and offset > min(refused)]
    if late:
        bench.scoreboard.error(f"START accepted at offsets {late}, after one refused at {min(refused)}")
    if not refused:
        bench.scoreboard.error("no START refused after the release")
    bench.finish()
