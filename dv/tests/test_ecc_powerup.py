import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env.faults import Fault, FaultKind  # noqa: E402
from env.predict import model_faults  # noqa: E402
from env.resets import ALL_CTRL, set_func_rst  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import MacroSetup  # noqa: E402
from model.powerup import BOUND_FACTOR, run_powerup  # noqa: E402
from test_powerup import StallWatch, check_releases, check_results  # noqa: E402

TABLE = "powerup32ecc"


def spec_bound(bench):
    """The lower bound of the power-up run from the rule of the specification: the larger of
    the longest single March C- test and the sum of test time times weight over the budget.
    A test lasts from its start to the return of its weight, 10N + RL + 2L + 10 run cycles,
    and one cycle more on an ECC entry, whose lane finishes at e + RL + 7."""
    budget = bench.table.data["budget"]
    link = bench.link_stages
    times = {}
    for index, entry in enumerate(bench.table.macros):
        if entry.get("powerup", 1):
            coded = 1 if entry.get("data_width", 0) else 0
            times[index] = 10 * entry["depth"] + entry["read_latency"] + coded + 2 * link + 10
    weighted = sum(times[m] * min(bench.table[m]["weight"], budget) for m in times) / budget
    return max(max(times.values()), weighted)


def ecc_macros(bench):
    return [m for m, entry in enumerate(bench.table.macros) if entry.get("data_width", 0)]


def predict(bench, faults=None):
    setups = {m: MacroSetup(faults=model_faults(f)) for m, f in (faults or {}).items()}
    return run_powerup(bench.mtable, set(range(8)), bench.table.data["budget"], bench.link_stages, setups)


@cocotb.test()
async def powerup_run_over_ecc_mix(dut):
    """Power-on with every func_rst_n: the power-up run over the 32-macro mix with ECC
    entries tests them in raw mode, gives the model's log, results and run cycle count, and
    ends within 1.10 times the lower bound after the reset."""
    bench = SafetyBench(dut, TABLE, watchdog_cycles=400_000)
    coded = ecc_macros(bench)
    assert coded, f"table {TABLE} has no ECC entry"
    prediction = predict(bench)
    bound = spec_bound(bench)
    bench.scoreboard.check_equal("model's lower bound against the specification's rule", prediction.bound, bound)
    for macro in coded:
        lane = prediction.run.lanes[macro]
        bench.scoreboard.check_equal(f"model: lane of ECC entry {macro} finishes at e + RL + 7",
                                     lane.finish - lane.last_issue, bench.table[macro]["read_latency"] + 7)
    watch = StallWatch(bench)
    await bench.start(release=ALL_CTRL, wait_powerup=False)
    for _ in range(400):
        safety = await bench.safety_status()
        if not safety.powerup_active and safety.powerup_done == prediction.done_bits():
            break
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
    if len(rises) != len(prediction.ctrls):
        bench.scoreboard.error(f"ctrl_done rose for controllers {sorted(rises)} only")
    last = max(rises.values(), default=bench.cycle())
    measured = last - bench.reset_end
    limit = BOUND_FACTOR * bound
    message = (f"ECC power-up run of {len(prediction.run.lanes)} macros ({len(coded)} ECC entries): end of reset "
               f"to the last ctrl_done {measured} clk, lower bound {bound:.0f}, 1.10 times the bound {limit:.0f}, "
               f"ratio {measured / bound:.4f}, model run {prediction.run_cycles} run cycles")
    bench.log.info(message)
    print(message)
    if measured > limit:
        bench.scoreboard.error(f"power-up run took {measured} clk, more than {limit:.0f}")
    await check_results(bench, prediction, "power-up run")
    check_releases(bench, watch, prediction, "power-up run", measured - prediction.run_cycles)
    watch.stop()
    bench.finish()


@cocotb.test()
async def faults_on_ecc_entries_at_powerup(dut):
    """Stuck cells on data and check bits of ECC entries at power-up are raw-mode fails:
    entries without syndrome or class, safety_error and the fault record of their
    controllers, and POWERUP_PASS low there, even for a single cell that the code would
    correct."""
    bench = SafetyBench(dut, TABLE, watchdog_cycles=400_000)
    await bench.start(release=0, wait_powerup=False)
    table = bench.mtable
    f2, f20, f13 = (table.by_name(n).index for n in ("f2", "f20", "f13"))
    faults = {
        # one check bit of f2 and one data bit of f20 on controller 5
        f2: [Fault(FaultKind.STUCK, 77, 140, value=1)],
        f20: [Fault(FaultKind.STUCK, 1500, 4, value=0)],
        # a check bit of f13 on controller 4 that the encoded words hold at 1 and at 0
        f13: [Fault(FaultKind.TRANS_DOWN, 600, 124)],
    }
    await bench.set_faults(faults)
    prediction = predict(bench, faults)
    entries = [e for ctrl in prediction.ctrls for e in prediction.run.logs[ctrl]]
    bench.scoreboard.check_equal("model: entries of every faulty macro", {e.macro for e in entries}, set(faults))
    bench.scoreboard.check_equal("model: raw entries", any(e.syndrome or e.ecc_class or e.info for e in entries),
                                 False)
    await FallingEdge(dut.clk)
    set_func_rst(dut, ALL_CTRL)
    await bench.wait_powerup(list(range(8)), 400_000, restart=True)
    await check_results(bench, prediction, "power-up run with ECC faults")
    records = prediction.fault_records()
    bench.scoreboard.check_equal("model: controllers with a fault record", sorted(records), [4, 5])
    for ctrl in range(8):
        info, where = await bench.fault_record(ctrl)
        if ctrl in records:
            bench.scoreboard.check_equal(f"FAULT_INFO of controller {ctrl}", info, records[ctrl].info_word())
            bench.scoreboard.check_equal(f"FAULT_WHERE of controller {ctrl}", where, records[ctrl].where)
        else:
            bench.scoreboard.check_equal(f"fault record of controller {ctrl}", (info, where), (0, 0))
    await bench.write(REG["SAFETY_CLEAR"], 0xFF)
    await bench.set_faults({})
    bench.finish()
