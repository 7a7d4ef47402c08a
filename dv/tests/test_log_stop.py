import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "logstop"
CTRL0 = frozenset({0, 1, 2, 3})
ALONE = 4


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=3_000_000)
    await bench.start()
    return bench


def stuck_faults(bench, macros, count):
    rng = bench.rng
    faults = {}
    for macro in macros:
        addresses = rng.sample(bench.addresses(macro), count)
        width = bench.table[macro]["width"]
        faults[macro] = [Fault(FaultKind.STUCK, a, rng.randrange(width), value=rng.randint(0, 1)) for a in addresses]
    return faults


def same_cycle_fails(result, ctrl):
    stamps = [entry.stamp for entry in result.logs[ctrl]]
    return len(stamps) - len(set(stamps))


@cocotb.test()
async def stop_and_resume(dut):
    """Four lanes of one controller fail into a small log, some in the same run cycle; the
    log is drained at random times and must equal the unbroken run entry by entry."""
    bench = await bring_up(dut)
    assert bench.log_depth <= 8, f"LOG_DEPTH {bench.log_depth}: this suite needs a small log"
    settings = RunSettings(algo=0, bg=1, select=CTRL0 | {ALONE})
    for _ in range(50):
        faults = stuck_faults(bench, sorted(CTRL0 | {ALONE}), 6)
        prediction = bench.predict(settings, faults)
        if same_cycle_fails(prediction, 0) >= 2:
            break
    else:
        raise AssertionError("no fault set found with two lanes failing in one run cycle")
    bench.log.info(
        "%d entries predicted on controller 0, %d in a run cycle shared with another lane",
        len(prediction.logs[0]), same_cycle_fails(prediction, 0),
    )
    result, seen, stopped = await bench.run_with_drain(settings, faults, gap_cycles=(100, 1500))
    bench.log.info("RUN_STATUS.STOPPED seen in %d snapshots", stopped)
    bench.scoreboard.check_equal("STOPPED seen during the run", stopped > 0, True)
    bench.finish()


@cocotb.test()
async def log_fills_on_element_boundary(dut):
    """The lone macro's log fills with the fail of the last read of element 1, and the next
    fail is the first read of element 2."""
    bench = await bring_up(dut)
    macro = bench.mtable[ALONE]
    order = bench.addresses(ALONE)
    depth = bench.log_depth
    faults = [Fault(FaultKind.STUCK, order[p], 0, value=1) for p in range(1, depth)]
    faults.append(Fault(FaultKind.STUCK, order[-1], 2, value=1))
    faults.append(Fault(FaultKind.STUCK, order[0], 5, value=0))
    settings = RunSettings(algo=0, bg=0, select=frozenset({ALONE}))
    prediction = bench.predict(settings, {ALONE: faults})
    log = prediction.logs[macro.ctrl]
    assert (log[depth - 1].elem, log[depth - 1].addr) == (1, order[-1]), f"entry {depth - 1}: {log[depth - 1]}"
    assert (log[depth].elem, log[depth].op, log[depth].addr) == (2, 0, order[0]), f"entry {depth}: {log[depth]}"

    await bench.prepare(settings, {ALONE: faults})
    await bench.start_run()
    await bench.clk_cycles(4 * macro.depth)
    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal("RUN_STATUS.STOPPED with a full log", (status >> 1) & 1, 1)
    await bench.reg.write(Reg.LOG_SEL, macro.ctrl)
    # the run may stop before the log is full, since it stops for what may still arrive
    log_status = await bench.reg.read(Reg.LOG_STATUS)
    level = log_status & 0xFF
    bench.log.info("stopped with LOG_STATUS %#x", log_status)
    if not 1 <= level <= depth:
        bench.scoreboard.error(f"LOG_STATUS.LEVEL {level} while stopped, LOG_DEPTH {depth}")
    bench.scoreboard.check_equal("LOG_STATUS.FULL", (log_status >> 8) & 1, int(level == depth))
    bench.scoreboard.check_equal("ctrl_done while stopped", (int(dut.ctrl_done.value) >> macro.ctrl) & 1, 0)

    logs = {macro.ctrl: []}
    while not (int(dut.ctrl_done.value) >> macro.ctrl) & 1:
        logs[macro.ctrl] += await bench.drain.drain_tdr(macro.ctrl, limit=bench.rng.randint(1, 2))
        await bench.clk_cycles(bench.rng.randint(50, 1500))
    await bench.wait_done()
    logs[macro.ctrl] += await bench.drain.drain_tdr(macro.ctrl)
    seen = await bench.read_results()
    seen["logs"] = logs
    bench.scoreboard.compare_result(prediction, seen)
    bench.check_status(seen, prediction)
    bench.finish()
