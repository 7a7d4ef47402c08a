import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer, ValueChange  # noqa: E402

from env import RegStatus  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.functional import DATA_W, _bit, _field  # noqa: E402
from env.predict import model_faults  # noqa: E402
from env.resets import ALL_CTRL, set_func_rst  # noqa: E402
from env.safety import ERR_RUN_ACTIVE, REG, SafetyBench  # noqa: E402
from model import MacroSetup, RunSettings  # noqa: E402
from model.powerup import BOUND_FACTOR, run_powerup  # noqa: E402

TABLE = "powerup32"
# controllers 6 and 7 hold only small macros, so their power-up runs are short
SHORT = 6
OTHER_SHORT = 7
FUNC_MASK = 0x5
# clk cycles to wait for the power-up run of controllers 6 and 7, some ten times its length
SHORT_RUN_LIMIT = 20_000
# clk cycles by which releases may differ in their fixed delay from the weight return
RELEASE_SLACK = 4


class StallWatch:
    """Records the clk cycle of every rise and fall of each func_stall bit."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.count = len(bench.table)
        self.rises = {m: [] for m in range(self.count)}
        self.falls = {m: [] for m in range(self.count)}
        self.last = self._bits()
        self.task = cocotb.start_soon(self._run())

    def _bits(self):
        text = str(self.dut.func_stall.value)
        return [text[len(text) - 1 - m] for m in range(self.count)]

    async def _run(self):
        while True:
            await ValueChange(self.dut.func_stall)
            await FallingEdge(self.dut.clk)
            bits = self._bits()
            cycle = self.bench.cycle()
            for macro in range(self.count):
                if bits[macro] != self.last[macro]:
                    (self.rises if bits[macro] == "1" else self.falls)[macro].append(cycle)
            self.last = bits

    def stop(self):
        self.task.cancel()


class PinLeak:
    """Flags a write with the functional mask on a macro's pins while its stall is high."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = macros
        self.leaks = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            # each bus is read once a cycle, the mask only for a stalled write
            enable = str(dut.mem_ce.value)
            stall = str(dut.func_stall.value)
            write = None
            for macro in self.macros:
                if _bit(enable, macro) == 1 and _bit(stall, macro) == 1:
                    write = str(dut.mem_we.value) if write is None else write
                    if _bit(write, macro) == 1 and _field(dut.mem_mask.value, macro, DATA_W) == FUNC_MASK:
                        self.leaks.append((macro, self.bench.cycle()))

    def stop(self):
        self.task.cancel()


def ctrl_mask(*ctrls):
    return sum(1 << c for c in ctrls)


async def bring_up(dut, release, wait_powerup=True, **kwargs):
    bench = SafetyBench(dut, TABLE, watchdog_cycles=kwargs.pop("watchdog_cycles", 60_000), **kwargs)
    await bench.start(release=release, wait_powerup=wait_powerup, max_powerup_cycles=SHORT_RUN_LIMIT)
    return bench


def predict(bench, due, faults=None):
    """The power-up run of the controllers of due under the table's reset budget."""
    setups = {m: MacroSetup(faults=model_faults(f)) for m, f in (faults or {}).items()}
    return run_powerup(bench.mtable, set(due), bench.table.data["budget"], bench.link_stages, setups)


async def check_results(bench, prediction, what):
    """Logs of the run's controllers entry by entry, MACRO_DONE, MACRO_FAIL, RUN_CYCLES,
    ctrl_done, ctrl_pass and SAFETY_STATUS against the model."""
    seen = await bench.read_results(prediction.ctrls, method="apb")
    before = len(bench.scoreboard.errors)
    bench.scoreboard.compare_result(prediction.run, seen)
    # controllers outside the run keep the status of the last run that included them
    mask = prediction.done_bits()
    status = await bench.safety_status()
    bench.scoreboard.check_equal(f"{what}: SAFETY_STATUS.POWERUP_DONE", status.powerup_done & mask, mask)
    bench.scoreboard.check_equal(f"{what}: SAFETY_STATUS.POWERUP_PASS", status.powerup_pass & mask,
                                 prediction.pass_bits())
    bench.scoreboard.check_equal(f"{what}: SAFETY_STATUS.POWERUP_ACTIVE", status.powerup_active, 0)
    bench.scoreboard.check_equal(f"{what}: SAFETY_STATUS.SAFETY_ERROR", status.safety_error & mask,
                                 prediction.safety_error_bits())
    bench.scoreboard.check_equal(f"{what}: safety_error", int(bench.dut.safety_error.value) & mask,
                                 prediction.safety_error_bits())
    if len(bench.scoreboard.errors) > before:
        bench.log.error("%s: %d differences from the model", what, len(bench.scoreboard.errors) - before)
    return seen


def check_releases(bench, watch, prediction, what, stretch=None):
    """Every held macro is released once, when its weight returns. Run cycles can only fall
    behind clk cycles (the run clock stops but never skips), so the clk offset of a release
    from its weight return in run cycles grows with the return, and by no more than the clk
    cycles that the whole run lost, stretch, when it is known."""
    offsets = {}
    for macro, lane in prediction.run.lanes.items():
        falls = watch.falls[macro]
        if len(falls) != 1:
            bench.scoreboard.error(f"{what}: func_stall of macro {macro} fell {len(falls)} times")
            continue
        offsets[macro] = falls[0] - lane.weight_return
    if not offsets:
        return None
    order = sorted(offsets, key=lambda m: prediction.run.lanes[m].weight_return)
    for macro in order:
        lane = prediction.run.lanes[macro]
        bench.log.info("%s: macro %d starts %d, returns %d, released at clk %d", what, macro, lane.start,
                       lane.weight_return, lane.weight_return + offsets[macro])
    backwards = [(a, b) for a, b in zip(order, order[1:]) if offsets[b] < offsets[a] - RELEASE_SLACK]
    bench.scoreboard.check_equal(f"{what}: releases earlier than the weight return order allows", backwards, [])
    spread = max(offsets.values()) - min(offsets.values())
    if stretch is not None and spread > stretch + 2 * RELEASE_SLACK:
        bench.scoreboard.error(f"{what}: releases spread over {spread} clk beyond their returns, the run lost "
                               f"{stretch} clk")
    return min(offsets.values()), spread


async def busy_while_running(bench, expected, what, limit=2000):
    """Waits for the power-up run to start and checks RUN_STATUS.CTRL_BUSY in it; a run of
    other controllers is aborted and fails the test at once."""
    for _ in range(limit):
        status = await bench.safety_status()
        if status.powerup_active:
            busy = (await bench.read(REG["RUN_STATUS"])) >> 24
            if busy != expected:
                await bench.write(REG["RUN_CTRL"], 2)
                bench.scoreboard.check_equal(f"{what}: controllers busy in the power-up run", busy, expected)
                bench.finish()
            return
    bench.scoreboard.error(f"{what}: no power-up run started")


@cocotb.test()
async def powerup_run_after_power_on(dut):
    """Power-on with every func_rst_n: the power-up run over the 32-macro mix gives the
    model's log, results and run cycle count, releases each macro when its weight returns,
    and ends within 1.10 times the lower bound after the reset."""
    bench = SafetyBench(dut, TABLE, watchdog_cycles=250_000)
    prediction = predict(bench, range(8))
    watch = StallWatch(bench)
    await bench.start(release=ALL_CTRL, wait_powerup=False)
    stopped = 0
    polls = 0
    for _ in range(300):
        safety = await bench.safety_status()
        if not safety.powerup_active and safety.powerup_done == prediction.done_bits():
            break
        stopped += (await bench.read(REG["RUN_STATUS"])) >> 1 & 1
        polls += 1
        await bench.clk_cycles(1024)
    else:
        bench.scoreboard.error(f"power-up run not done: {safety}")

    rises = {}
    previous = 0
    for cycle, value in bench.done_events:
        if value is None:
            continue
        for ctrl in range(8):
            if (value >> ctrl) & 1 and not (previous >> ctrl) & 1:
                rises[ctrl] = cycle
        previous = value
    if len(rises) != 8:
        bench.scoreboard.error(f"ctrl_done rose for controllers {sorted(rises)} only")
    last = max(rises.values(), default=bench.cycle())
    measured = last - bench.reset_end
    limit = BOUND_FACTOR * prediction.bound
    bench.log.info(
        "power-up run of %d macros: end of reset to the last ctrl_done %d clk, lower bound %.0f, "
        "1.10 times the bound %.0f, ratio %.4f, model run %d run cycles",
        len(prediction.run.lanes), measured, prediction.bound, limit, measured / prediction.bound,
        prediction.run_cycles,
    )
    if measured > limit:
        bench.scoreboard.error(f"power-up run took {measured} clk, more than {limit:.0f}")
    await check_results(bench, prediction, "power-up run")
    stretch = measured - prediction.run_cycles
    bench.log.info("RUN_STATUS.STOPPED seen in %d of %d polls; the run took %d clk more than its run cycles",
                   stopped, polls, stretch)
    released = check_releases(bench, watch, prediction, "power-up run", stretch)
    bench.log.info("held macros released from %s clk after their weight return, spread over %s clk",
                   *(released or (None, None)))
    watch.stop()
    bench.finish()


@cocotb.test()
async def rst_n_alone_keeps_owners_running(dut):
    """rst_n alone while the owners of controller 6 run starts no power-up run, raises no
    stall and changes no memory word."""
    bench = await bring_up(dut, ctrl_mask(SHORT))
    macros = bench.table.ctrl_macros(SHORT)
    contents = {}
    for macro in macros:
        contents[macro] = bench.random_words(macro)
        await bench.load_words(macro, contents[macro])
    watch = StallWatch(bench)

    async def owner():
        reads = []
        for step in range(40):
            macro = macros[step % len(macros)]
            address = bench.rng.randrange(bench.table[macro]["depth"])
            held, data = await bench.func.read(macro, address)
            reads.append((macro, address, held, data))
        return reads

    task = cocotb.start_soon(owner())
    await bench.clk_cycles(10)
    await bench.resets.pulse_rst(cycles=6)
    reads = await task
    await bench.clk_cycles(2000)
    bench.forget_settings()
    for macro, address, held, data in reads:
        bench.scoreboard.check_equal(f"functional read of macro {macro} word {address} around rst_n", data,
                                     contents[macro][address])
        bench.scoreboard.check_equal(f"stall of macro {macro} around rst_n", held, 0)
    status = await bench.safety_status()
    bench.scoreboard.check_equal("SAFETY_STATUS after rst_n alone", status.word, 0)
    bench.scoreboard.check_equal("RUN_STATUS after rst_n alone", await bench.read(REG["RUN_STATUS"]), 0)
    for macro in macros:
        bench.scoreboard.check_equal(f"func_stall rises of macro {macro} after rst_n alone", watch.rises[macro], [])
        bench.scoreboard.check_equal(f"contents of macro {macro} after rst_n alone", await bench.dump_words(macro),
                                     contents[macro])
    watch.stop()
    bench.finish()


async def abort_first_run(bench):
    """Aborts the power-up run that power-on starts, which clears every due flag."""
    for _ in range(2000):
        if (await bench.safety_status()).powerup_active:
            break
    await bench.write(REG["RUN_CTRL"], 2)
    await bench.clk_cycles(100)
    bench.scoreboard.check_equal("POWERUP_ACTIVE after ABORT", (await bench.safety_status()).powerup_active, 0)


@cocotb.test()
async def func_rst_n_then_rst_n(dut):
    """With every owner running and no controller due, func_rst_n of controller 6 followed
    by rst_n: controller 6 alone runs its power-up test, from scratch again when rst_n cuts
    the run, and no other macro is held."""
    bench = await bring_up(dut, ALL_CTRL, wait_powerup=False)
    await abort_first_run(bench)
    prediction = predict(bench, {SHORT})
    watch = StallWatch(bench)
    await bench.resets.pulse_func(ctrl_mask(SHORT))
    await bench.resets.pulse_rst()
    bench.forget_settings()
    await busy_while_running(bench, ctrl_mask(SHORT), "after func_rst_n then rst_n")
    await bench.wait_powerup([SHORT], SHORT_RUN_LIMIT, restart=True)
    await check_results(bench, prediction, "after func_rst_n then rst_n")

    # rst_n in the middle of the run: it starts again after the reset
    await bench.resets.pulse_func(ctrl_mask(SHORT))
    await busy_while_running(bench, ctrl_mask(SHORT), "after func_rst_n")
    await bench.clk_cycles(prediction.run_cycles // 3)
    await bench.resets.pulse_rst()
    bench.forget_settings()
    await busy_while_running(bench, ctrl_mask(SHORT), "after rst_n cut the run")
    await bench.wait_powerup([SHORT], SHORT_RUN_LIMIT, restart=True)
    await check_results(bench, prediction, "after rst_n cut the power-up run")
    others = [m for m in range(len(bench.table)) if bench.table[m]["ctrl"] != SHORT]
    bench.scoreboard.check_equal("func_stall rises of other controllers' macros",
                                 {m: watch.rises[m] for m in others if watch.rises[m]}, {})
    watch.stop()
    bench.finish()


@cocotb.test()
async def held_controllers_stay_out(dut):
    """Controllers 0 to 5 and 7 stay in functional reset from power-on: the power-up run
    after func_rst_n of controller 6 and rst_n leaves them out and their macros stay held;
    controller 7, still due, is tested alone by the run that its release starts."""
    bench = await bring_up(dut, ctrl_mask(SHORT))
    prediction = predict(bench, {SHORT})
    await bench.resets.pulse_func(ctrl_mask(SHORT))
    await bench.resets.pulse_rst()
    bench.forget_settings()
    await busy_while_running(bench, ctrl_mask(SHORT), "with the other controllers in functional reset")
    await bench.wait_powerup([SHORT], SHORT_RUN_LIMIT, restart=True)
    await check_results(bench, prediction, "with the other controllers in functional reset")
    held = [m for m in range(len(bench.table)) if bench.table[m]["ctrl"] != SHORT]
    bench.scoreboard.check_equal("macros of controllers in functional reset not held",
                                 [m for m in held if bench.stall(m) != 1], [])

    await FallingEdge(dut.clk)
    set_func_rst(dut, ctrl_mask(SHORT, OTHER_SHORT))
    await busy_while_running(bench, ctrl_mask(OTHER_SHORT), "after the release of controller 7")
    await bench.wait_powerup([OTHER_SHORT], SHORT_RUN_LIMIT, restart=True)
    await check_results(bench, predict(bench, {OTHER_SHORT}), "after the release of controller 7")
    bench.finish()


@cocotb.test()
async def functional_write_held_until_tested(dut):
    """A functional write to a macro waiting for its power-up test is held with func_stall
    high and reaches the macro only after its own test has returned its weight."""
    bench = await bring_up(dut, 0, wait_powerup=False)
    macros = bench.table.ctrl_macros(SHORT)
    prediction = predict(bench, {SHORT})
    leak = PinLeak(bench, macros)
    watch = StallWatch(bench)
    for macro in macros:
        bench.scoreboard.check_equal(f"func_stall of macro {macro} in functional reset", bench.stall(macro), 1)

    writes = {}
    for macro in macros:
        address = bench.rng.randrange(bench.table[macro]["depth"])
        value = bench.rng.getrandbits(bench.table[macro]["width"]) | 1
        writes[macro] = (address, value, cocotb.start_soon(bench.func.write(macro, address, value, mask=FUNC_MASK)))
    await bench.clk_cycles(50)
    for macro, (_, _, task) in writes.items():
        bench.scoreboard.check_equal(f"write to macro {macro} before the release", task.done(), False)
    await FallingEdge(dut.clk)
    set_func_rst(dut, ctrl_mask(SHORT))
    await bench.wait_powerup([SHORT], SHORT_RUN_LIMIT, restart=True)
    for macro, (address, value, task) in writes.items():
        await task
        word = await bench.faults.peek(macro, address)
        bench.scoreboard.check_equal(f"macro {macro} word {address} after the held write", word, value & FUNC_MASK)
        bench.scoreboard.check_equal(f"func_stall of macro {macro} after its test", bench.stall(macro), 0)
    check_releases(bench, watch, prediction, "held writes")
    bench.scoreboard.check_equal("functional writes on the pins while held", leak.leaks, [])
    await check_results(bench, prediction, "power-up run with held writes")
    leak.stop()
    watch.stop()
    bench.finish()


@cocotb.test()
async def fault_at_powerup(dut):
    """Faults found by the power-up run of controllers 6 and 7 in controller 6 only raise
    safety_error[6] with its first log entry as the fault record; SAFETY_CLEAR clears it."""
    bench = await bring_up(dut, 0, wait_powerup=False)
    macros = bench.table.ctrl_macros(SHORT)
    first, second = macros[0], macros[-1]
    order_first = bench.addresses(first)
    order_second = bench.addresses(second)
    faults = {
        first: [Fault(FaultKind.STUCK, order_first[len(order_first) // 2], 1, value=1)],
        second: [Fault(FaultKind.TRANS_DOWN, order_second[3], 0), Fault(FaultKind.STUCK, order_second[9], 2, value=0)],
    }
    await bench.set_faults(faults)
    prediction = predict(bench, {SHORT, OTHER_SHORT}, faults)
    await FallingEdge(dut.clk)
    set_func_rst(dut, ctrl_mask(SHORT, OTHER_SHORT))
    await bench.wait_powerup([SHORT, OTHER_SHORT], SHORT_RUN_LIMIT, restart=True)
    await check_results(bench, prediction, "failing power-up run")
    records = prediction.fault_records()
    bench.scoreboard.check_equal("controllers with a fault record", sorted(records), [SHORT])
    for ctrl in range(8):
        info, where = await bench.fault_record(ctrl)
        if ctrl in records:
            bench.scoreboard.check_equal(f"FAULT_INFO of controller {ctrl}", info, records[ctrl].info_word())
            bench.scoreboard.check_equal(f"FAULT_WHERE of controller {ctrl}", where, records[ctrl].where)
        else:
            bench.scoreboard.check_equal(f"fault record of controller {ctrl}", (info, where), (0, 0))
    bench.log.info("fault record of controller 6: %s", records.get(SHORT))

    await bench.write(REG["SAFETY_CLEAR"], ctrl_mask(SHORT))
    await bench.clk_cycles(2)
    bench.scoreboard.check_equal("safety_error after SAFETY_CLEAR", int(dut.safety_error.value), 0)
    bench.scoreboard.check_equal("fault record after SAFETY_CLEAR", await bench.fault_record(SHORT), (0, 0))
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def start_while_due(dut):
    """A software START issued around the end of func_rst_n of controller 6: refused with
    RUN_ACTIVE once the controller is due and out of functional reset, and the power-up
    run always follows."""
    bench = await bring_up(dut, ctrl_mask(OTHER_SHORT), watchdog_cycles=150_000)
    prediction = predict(bench, {SHORT})
    run_macro = bench.table.ctrl_macros(OTHER_SHORT)[0]
    settings = RunSettings(algo=1, bg=0, select=frozenset({run_macro}))
    await bench.configure(settings)
    outcomes = {}
    for offset in range(-3, 8):
        await FallingEdge(dut.clk)
        set_func_rst(dut, ctrl_mask(OTHER_SHORT))
        await bench.clk_cycles(20)
        # release controller 6 and write START offset clk cycles later (before it when negative)
        if offset < 0:
            bench.apb.queue(True, REG["RUN_CTRL"], 1)
            await bench.clk_cycles(-offset)
            set_func_rst(dut, ctrl_mask(SHORT, OTHER_SHORT))
        else:
            set_func_rst(dut, ctrl_mask(SHORT, OTHER_SHORT))
            await bench.clk_cycles(offset)
            bench.apb.queue(True, REG["RUN_CTRL"], 1)
        ((_, refused),) = await bench.apb.wait_all()
        outcomes[offset] = "refused" if refused else "accepted"
        if refused:
            bench.scoreboard.check_equal(f"ERR after START at offset {offset}", await bench.read(REG["ERR"]),
                                         ERR_RUN_ACTIVE)
            await bench.write(REG["ERR"], 0xFF)
        elif offset >= 4:
            bench.scoreboard.error(f"START {offset} clk after controller 6 left functional reset was accepted")
        await bench.wait_powerup([SHORT], SHORT_RUN_LIMIT, restart=True)
        await check_results(bench, prediction, f"power-up run after START at offset {offset}")
    bench.log.info("START around the end of func_rst_n: %s", outcomes)
    bench.finish()


@cocotb.test()
async def abort_releases_held_macros(dut):
    """ABORT of the power-up run releases every macro it held, ends the run, clears the due
    flags so that no power-up run follows, and a software START is accepted after it."""
    bench = await bring_up(dut, ALL_CTRL, wait_powerup=False, watchdog_cycles=120_000)
    prediction = predict(bench, range(8))
    waited = 0
    while not (await bench.safety_status()).powerup_active:
        waited += 1
        if waited > 5000:
            bench.scoreboard.error("no power-up run after power-on")
            break
    await bench.clk_cycles(6000)
    stalled = sum(1 for m in range(len(bench.table)) if bench.stall(m) == 1)
    bench.log.info("%d macros held when the ABORT is written", stalled)
    await bench.write(REG["RUN_CTRL"], 2)
    await bench.clk_cycles(40)
    for macro in range(len(bench.table)):
        bench.scoreboard.check_equal(f"func_stall of macro {macro} after ABORT", bench.stall(macro), 0)
    status = await bench.read(REG["RUN_STATUS"])
    bench.scoreboard.check_equal("RUN_STATUS after ABORT", status & 0x7, 0x4)
    unfinished = {bench.table[m]["ctrl"] for m, lane in prediction.run.lanes.items() if lane.weight_return > 8000}
    passed = int(dut.ctrl_pass.value)
    for ctrl in sorted(unfinished):
        bench.scoreboard.check_equal(f"ctrl_pass of controller {ctrl} after ABORT", (passed >> ctrl) & 1, 0)
    await bench.clk_cycles(3000)
    safety = await bench.safety_status()
    bench.scoreboard.check_equal("POWERUP_ACTIVE after ABORT", safety.powerup_active, 0)
    bench.scoreboard.check_equal("func_stall after ABORT", int(dut.func_stall.value), 0)
    settings = RunSettings(algo=1, bg=0, select=frozenset(bench.table.ctrl_macros(OTHER_SHORT)))
    await bench.prepare(settings)
    await bench.write(REG["RUN_CTRL"], 1)
    result = bench.predict(settings)
    # ctrl_done falls a few cycles after an APB START
    await bench.clk_cycles(16)
    await bench.wait_done(max_cycles=50_000)
    seen = await bench.read_results([OTHER_SHORT], method="apb")
    bench.scoreboard.compare_result(result, seen)
    bench.finish()


@cocotb.test()
async def start_while_held_in_reset(dut):
    """Every controller held in functional reset after the power-on load: a software START
    over APB and over the TAP is accepted and runs as any run, and the held macros stay
    held. Releasing controllers 6 and 7 then starts their power-up run, and releasing the
    others starts one over controllers 0 to 5."""
    bench = await bring_up(dut, 0, wait_powerup=False, watchdog_cycles=80_000)
    fuse = await bench.wait_fuse_idle()
    bench.log.info("FUSE_STATUS %#x after the power-on load", fuse)
    watch = StallWatch(bench)
    everything = range(len(bench.table))
    bench.scoreboard.check_equal("macros not held after power-on", [m for m in everything if bench.stall(m) != 1], [])
    bench.scoreboard.check_equal("SAFETY_STATUS with every controller held", (await bench.safety_status()).word, 0)

    # one macro of each short controller, both held
    select = frozenset({bench.table.ctrl_macros(SHORT)[0], bench.table.ctrl_macros(OTHER_SHORT)[0]})
    settings = RunSettings(algo=1, bg=0, select=select)
    ctrls = sorted({bench.table[m]["ctrl"] for m in select})
    for port in ("APB", "TAP"):
        result = bench.predict(settings)
        await bench.prepare_apb(settings)
        if port == "APB":
            _, refused = await bench.apb.write(REG["RUN_CTRL"], 1)
        else:
            status, _ = await bench.reg.access(REG["RUN_CTRL"], write=True, data=1)
            refused = status != RegStatus.READY
        bench.scoreboard.check_equal(f"START over the {port} refused", refused, False)
        bench.scoreboard.check_equal(f"ERR after START over the {port}", await bench.read(REG["ERR"]), 0)
        if refused:
            bench.finish()
        safety = await bench.safety_status()
        bench.scoreboard.check_equal(f"POWERUP_ACTIVE after START over the {port}", safety.powerup_active, 0)
        await bench.clk_cycles(16)
        await bench.wait_done(max_cycles=20_000)
        seen = await bench.read_results(ctrls, method="apb")
        bench.scoreboard.compare_result(result, seen)
        bench.check_status(seen, result)
        bench.scoreboard.check_equal(f"macros not held after the run started over the {port}",
                                     [m for m in everything if bench.stall(m) != 1], [])
        bench.scoreboard.check_equal(f"SAFETY_STATUS after the run started over the {port}",
                                     (await bench.safety_status()).word, 0)
    bench.scoreboard.check_equal("func_stall falls while every controller is held",
                                 {m: watch.falls[m] for m in everything if watch.falls[m]}, {})

    # release controllers 6 and 7, still due
    prediction = predict(bench, {SHORT, OTHER_SHORT})
    await FallingEdge(dut.clk)
    set_func_rst(dut, ctrl_mask(SHORT, OTHER_SHORT))
    await busy_while_running(bench, ctrl_mask(SHORT, OTHER_SHORT), "after the release of controllers 6 and 7")
    await bench.wait_powerup([SHORT, OTHER_SHORT], SHORT_RUN_LIMIT, restart=True)
    await check_results(bench, prediction, "after the release of controllers 6 and 7")
    check_releases(bench, watch, prediction, "after the release of controllers 6 and 7")
    held = [m for m in everything if m not in prediction.run.lanes]
    bench.scoreboard.check_equal("macros of controllers in functional reset not held",
                                 [m for m in held if bench.stall(m) != 1], [])

    # the others, still due, make the next power-up run, which ABORT ends
    await FallingEdge(dut.clk)
    set_func_rst(dut, ALL_CTRL)
    await busy_while_running(bench, ALL_CTRL & ~ctrl_mask(SHORT, OTHER_SHORT), "after the release of the others")
    await bench.write(REG["RUN_CTRL"], 2)
    await bench.clk_cycles(40)
    bench.scoreboard.check_equal("macros held after ABORT", [m for m in everything if bench.stall(m) != 0], [])
    watch.stop()
    bench.finish()


def ctrl_done_fall(bench, ctrl, after):
    """clk cycle of the first fall of ctrl_done[ctrl] after cycle after, or None."""
    previous = None
    for cycle, value in bench.done_events:
        if value is None:
            continue
        if previous is not None and cycle > after and (previous >> ctrl) & 1 and not (value >> ctrl) & 1:
            return cycle
        previous = value
    return None


async def next_run(bench, ctrl, after, limit=SHORT_RUN_LIMIT):
    """Waits for the next run that clears ctrl_done[ctrl] after cycle after; returns the clk
    cycle of that fall, or None after limit cycles."""
    while bench.cycle() - after < limit:
        cycle = ctrl_done_fall(bench, ctrl, after)
        if cycle is not None:
            return cycle
        await bench.clk_cycles(8)
    bench.scoreboard.error(f"no run cleared ctrl_done[{ctrl}] within {limit} clk after clk {after}")
    return None


async def timed_write(bench, macro, address, value):
    """A functional write held while func_stall is high; returns the clk cycle it ends in."""
    await bench.func.write(macro, address, value, mask=FUNC_MASK)
    return bench.cycle()


async def falling_edge_of(bench, cycle):
    await bench.clk_cycles(cycle - bench.cycle() - 2)
    while bench.cycle() < cycle:
        await FallingEdge(bench.dut.clk)


@cocotb.test()
async def func_rst_n_at_release(dut):
    """func_rst_n of controller 6 asserted at clk offsets around the release of its first
    macro in a power-up run, for one cycle and for six: the macros stay held from the
    assertion with no functional write on their pins, the run releases none of them, and
    the next power-up run of the controller, still due, releases each at its weight
    return."""
    bench = await bring_up(dut, ctrl_mask(SHORT), watchdog_cycles=80_000)
    macros = bench.table.ctrl_macros(SHORT)
    prediction = predict(bench, {SHORT})
    lanes = prediction.run.lanes
    first = min(macros, key=lambda m: lanes[m].weight_return)
    watch = StallWatch(bench)
    leak = PinLeak(bench, macros)

    # reference run: where the releases fall after the run clears ctrl_done
    before = bench.cycle()
    await bench.resets.pulse_func(ctrl_mask(SHORT))
    anchor = await next_run(bench, SHORT, before)
    await bench.wait_powerup([SHORT], SHORT_RUN_LIMIT, restart=True)
    await check_results(bench, prediction, "reference run")
    check_releases(bench, watch, prediction, "reference run")
    if anchor is None or any(len(watch.falls[m]) != 1 for m in macros):
        bench.finish()
        return
    release_after = {m: watch.falls[m][0] - anchor for m in macros}
    aim = release_after[first]
    bench.log.info("releases %s clk after ctrl_done[%d] falls", release_after, SHORT)

    # each pulse falls in the run that the previous one left due, so macros with a later
    # weight return stay held from the first pulse to the last run
    cases = [(1, offset) for offset in (-9, -8, -7, -6, -5, -4, 0)] + [(6, -10)]
    anchors = [anchor]
    asserted = []
    writes = {}
    before = bench.cycle()
    await bench.resets.pulse_func(ctrl_mask(SHORT))
    anchor = await next_run(bench, SHORT, before)
    for width, offset in cases:
        if anchor is None:
            break
        anchors.append(anchor)
        safety = await bench.safety_status()
        busy = (await bench.read(REG["RUN_STATUS"])) >> 24
        if not safety.powerup_active or not (busy >> SHORT) & 1:
            bench.scoreboard.error(f"pulse {width} at {offset}: run at clk {anchor} is no power-up run of "
                                   f"controller {SHORT}: {safety}, CTRL_BUSY {busy:#04x}")
        await falling_edge_of(bench, anchor + aim + offset)
        await Timer(700, unit="ps")
        set_func_rst(dut, int(dut.func_rst_n.value) & ~ctrl_mask(SHORT))
        asserted.append(bench.cycle())
        for macro in macros:
            if macro not in writes or writes[macro][-1][2].done():
                address = bench.rng.randrange(bench.table[macro]["depth"])
                value = bench.rng.getrandbits(bench.table[macro]["width"])
                writes.setdefault(macro, []).append(
                    (address, value, cocotb.start_soon(timed_write(bench, macro, address, value))))
        await FallingEdge(dut.clk)
        bench.scoreboard.check_equal(f"pulse {width} at {offset}: macros not held after the assertion",
                                     [m for m in macros if bench.stall(m) != 1], [])
        await bench.clk_cycles(width - 1)
        await Timer(700, unit="ps")
        set_func_rst(dut, int(dut.func_rst_n.value) | ctrl_mask(SHORT))
        anchor = await next_run(bench, SHORT, asserted[-1])

    # the last run has no pulse and releases every macro
    if anchor is not None:
        anchors.append(anchor)
        await bench.wait_powerup([SHORT], SHORT_RUN_LIMIT)
        await check_results(bench, prediction, "run after the last pulse")

    # a release is due only in a run with no assertion between its start and the release
    for macro in macros:
        for fall in watch.falls[macro]:
            start = max((a for a in anchors if a <= fall), default=None)
            cut = [t for t in asserted if start is not None and start <= t < fall]
            if start is None or cut or abs(fall - start - release_after[macro]) > RELEASE_SLACK:
                bench.scoreboard.error(f"func_stall of macro {macro} fell at clk {fall}, run from clk {start}, "
                                       f"func_rst_n asserted at {cut}")
        last = [f for f in watch.falls[macro] if anchor is not None and f >= anchor]
        bench.scoreboard.check_equal(f"releases of macro {macro} in the run after the last pulse", len(last), 1)
    outcome = {}
    for index, case in enumerate(cases[:len(asserted)]):
        start = anchors[index + 1]
        outcome[case] = [m for m in macros if any(start <= f <= asserted[index] for f in watch.falls[m])]
    bench.log.info("macros released before the pulse (width, offset): %s", outcome)

    # a write held into the last run is performed after its macro's release there and stays
    for macro, entries in writes.items():
        for address, value, task in entries:
            if not task.done():
                bench.scoreboard.error(f"write to macro {macro} word {address} still held")
                task.cancel()
            elif anchor is not None and task.result() >= anchor:
                word = await bench.faults.peek(macro, address)
                bench.scoreboard.check_equal(f"macro {macro} word {address} after a write held into the last run",
                                             word, value & FUNC_MASK)
    bench.scoreboard.check_equal("functional writes on the pins while held", leak.leaks, [])
    leak.stop()
    watch.stop()
    bench.finish()
