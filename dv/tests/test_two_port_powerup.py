import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env.resets import ALL_CTRL  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model.powerup import BOUND_FACTOR, run_powerup  # noqa: E402
from test_powerup import StallWatch, check_releases, check_results  # noqa: E402

TABLE = "powerup32tp"


def spec_bound(bench):
    """The lower bound of the power-up run from the rule of the specification: the larger of
    the longest single March C- test and the sum of test time times weight over the budget,
    a test lasting from its start to the return of its weight, 10N + RL + 2L + 10 run
    cycles."""
    budget = bench.table.data["budget"]
    link = bench.link_stages
    times = {}
    for index, entry in enumerate(bench.table.macros):
        if entry.get("powerup", 1):
            times[index] = 10 * entry["depth"] + entry["read_latency"] + 2 * link + 10
    weighted = sum(times[m] * min(bench.table[m]["weight"], budget) for m in times) / budget
    return max(max(times.values()), weighted)


@cocotb.test()
async def powerup_run_over_two_port_mix(dut):
    """Power-on with every func_rst_n: the power-up run over the 32-macro mix with two-port
    macros charges the plain weight, gives the model's log, results and run cycle count, and
    ends within 1.10 times the lower bound after the reset."""
    bench = SafetyBench(dut, TABLE, watchdog_cycles=400_000)
    two_port = [m for m, entry in enumerate(bench.table.macros) if entry.get("ports", 1) == 2]
    assert two_port, f"table {TABLE} has no two-port macro"
    prediction = run_powerup(bench.mtable, set(range(8)), bench.table.data["budget"], bench.link_stages)
    bound = spec_bound(bench)
    bench.scoreboard.check_equal("model's lower bound against the specification's rule", prediction.bound, bound)
    for macro in two_port:
        lane = prediction.run.lanes[macro]
        bench.scoreboard.check_equal(f"model: weight charged to two-port macro {macro} at power-up",
                                     lane.effective_weight, min(bench.table[macro]["weight"],
                                                                bench.table.data["budget"]))
    watch = StallWatch(bench)
    await bench.start(release=ALL_CTRL, wait_powerup=False)
    stopped = 0
    for _ in range(400):
        safety = await bench.safety_status()
        if not safety.powerup_active and safety.powerup_done == prediction.done_bits():
            break
        stopped += (await bench.read(REG["RUN_STATUS"])) >> 1 & 1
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
    message = (f"two-port power-up run of {len(prediction.run.lanes)} macros ({len(two_port)} two-port): end of "
               f"reset to the last ctrl_done {measured} clk, lower bound {bound:.0f}, 1.10 times the bound "
               f"{limit:.0f}, ratio {measured / bound:.4f}, model run {prediction.run_cycles} run cycles")
    bench.log.info(message)
    print(message)
    if measured > limit:
        bench.scoreboard.error(f"power-up run took {measured} clk, more than {limit:.0f}")
    await check_results(bench, prediction, "power-up run")
    check_releases(bench, watch, prediction, "power-up run", measured - prediction.run_cycles)
    watch.stop()
    bench.finish()
