import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.repair import RepairBench  # noqa: E402
from model import RunSettings, SpareState, analyze, must_repair_steps  # noqa: E402
from test_cycles import MUST_REPAIR_PATTERNS, last_read_faults  # noqa: E402
from test_cycles_end import LAST_16_PATTERN  # noqa: E402
from test_two_port_system import ALGO_2P, expected_ports  # noqa: E402

TABLE = "tpcycle"
PLAIN = (0, 1)
LONGEST = 2
SPARED = (3, 4)


async def empty_run(bench):
    """An empty run, so that ctrl_done is high and its fall marks the next START."""
    await bench.configure(RunSettings())
    await bench.start_run()
    await bench.wait_done(max_cycles=2000)


def start_to_done(bench, marker, ctrl):
    events = bench.done_events[marker:]
    fall = next((c for c, v in events if v is not None and not (v >> ctrl) & 1), None)
    rise = next((c for c, v in events if fall is not None and c > fall and v is not None and (v >> ctrl) & 1), None)
    assert fall is not None and rise is not None, f"ctrl_done[{ctrl}] events: {events}"
    return rise - fall


def read_cycles(bench, result, macro):
    """Run cycles of every read of the lane, operation and concurrent reads, in order, and
    those of the concurrent reads alone."""
    _, reads = expected_ports(bench, result, macro)
    concurrent = [a.cycle for a in result.plans[macro].accesses(result.lanes[macro].start) if a.concurrent]
    return [cycle for cycle, _ in reads], concurrent


async def measure(bench, macro):
    """clk cycles from START to ctrl_done for the two-port March C- on one RL 2 two-port
    macro, against 10N + 32."""
    config = bench.mtable[macro]
    settings = RunSettings(algo=ALGO_2P, bg=0, select=frozenset({macro}))
    await empty_run(bench)
    marker = len(bench.done_events)
    result, _ = await bench.run_and_check(settings)
    measured = start_to_done(bench, marker, config.ctrl)
    _, concurrent = read_cycles(bench, result, macro)
    bench.scoreboard.check_equal(f"N={config.depth}: model's concurrent reads", len(concurrent),
                                 4 * (config.depth - 1))
    limit = 10 * config.depth + 32
    message = f"two-port March C- N={config.depth} RL 2: START to ctrl_done {measured} clk cycles, target {limit}"
    bench.log.info(message)
    print(message)
    bench.scoreboard.check_equal(f"N={config.depth} within 10N + 32", measured <= limit, True)
    return measured


@cocotb.test()
async def march_cm_2p_cycle_target(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=600_000)
    await bench.start()
    for macro in PLAIN:
        await measure(bench, macro)
    bench.finish()


@cocotb.test()
async def march_cm_2p_cycle_target_16384(dut):
    """The longest two-port macro: 16,384 words."""
    bench = Bench(dut, TABLE, watchdog_cycles=400_000)
    await bench.start()
    await measure(bench, LONGEST)
    bench.finish()


async def measure_spares(bench, repair, macro, faults, what, last_reads=None):
    """clk cycles from START to ctrl_done of one two-port March C- run with faults, against
    10N + 32, with the analyzer's verdict checked against the model's exhaustive search.
    With last_reads, only the last last_reads reads of the run, concurrent reads counted,
    may fail."""
    config = bench.mtable[macro]
    settings = RunSettings(algo=ALGO_2P, bg=0, select=frozenset({macro}))
    await empty_run(bench)
    marker = len(bench.done_events)
    result, _ = await bench.run_and_check(settings, faults=faults)
    reads, _ = read_cycles(bench, result, macro)
    delay = config.read_latency + 5
    if last_reads is not None:
        early = [f for f in result.fails[macro] if f.stamp - delay not in reads[-last_reads:]]
        bench.scoreboard.check_equal(f"N={config.depth} {what}: fails before the last {last_reads} reads",
                                     early[:4], [])
    measured = start_to_done(bench, marker, config.ctrl)
    limit = 10 * config.depth + 32
    message = (f"two-port March C- N={config.depth} RL 2, 2 spare rows and 2 spare columns, {what}: "
               f"START to ctrl_done {measured} clk cycles, target {limit}")
    bench.log.info(message)
    print(message)
    bench.scoreboard.check_equal(f"N={config.depth} {what} within 10N + 32", measured <= limit, True)

    verdicts = {macro: analyze(result.fails[macro], config.spare_rows, config.spare_cols)}
    start = {macro: SpareState.blank(config.spare_rows, config.spare_cols)}
    await repair.check_analyzer(result, verdicts, start)
    return measured, result


async def measure_last_read_fail(bench, repair, macro):
    """The run whose last read fails in one cell and forces no allocation."""
    config = bench.mtable[macro]
    address = config.order(0, 0x3FFF, False)[-1][2]
    faults = {macro: [Fault(FaultKind.STUCK, address, config.width - 1, value=1)]}
    measured, result = await measure_spares(bench, repair, macro, faults, "fail on the last read")
    reads, _ = read_cycles(bench, result, macro)
    bench.scoreboard.check_equal(f"N={config.depth} last read fails", result.fails[macro][-1].stamp,
                                 reads[-1] + config.read_latency + 5)
    return measured


def cfid(aggressor, bit_a, victim, bit_v, value):
    return Fault(FaultKind.CFID_FALL, aggressor, bit_a, victim, bit_v, value=value)


def concurrent_end_faults(config):
    """The last concurrent read fails in three bits of position 0, and so does the last
    read of element 4, which take a spare row; the last three reads of the run then take the
    other row and both columns. Falls of positions 5 to 7 in element 4 clear the three bits
    after position 0 was written in element 3 and before the write of position 1 reads it
    concurrently. Falls of positions 10 to 14 in element 4 set the victims of the last three
    reads after their own write."""
    order = [address for _, _, address in config.order(0, 0x3FFF, False)]
    faults = [cfid(order[5 + k], k, order[0], bit, 0) for k, bit in enumerate((0, 3, 7))]
    pattern = ((1, 4, 9), (11,), (13,))
    victims = order[-len(pattern):]
    index = 0
    for victim, bits in zip(victims, pattern):
        for bit in bits:
            faults.append(cfid(order[10 + index], (3 * index + 1) % config.width, victim, bit, 1))
            index += 1
    return faults


def concurrent_burst_faults(config, bit=6):
    """The reads of element 4 from the write of position 8 to the read of position 0 fail
    back to back, every other one a concurrent read: the fall of position 9 clears one bit of
    positions 0 to 7 after element 3 set it."""
    order = [address for _, _, address in config.order(0, 0x3FFF, False)]
    return [cfid(order[9], 2, order[k], bit, 0) for k in range(8)]


@cocotb.test()
async def march_cm_2p_cycle_target_worst_end(dut):
    """The worst end of the two-port March C- run on the 64-word and the 1,024-word two-port
    macro with two spare rows and two spare columns at RL 2: the last reads, the last
    concurrent read included, forcing must-repair allocations of every spare, and the last
    16 reads of the run failing back to back. ctrl_done must still rise within 10N + 32 clk
    cycles of START and the verdict must match the model's exhaustive search; it may come
    later than in the run whose last read fails without an allocation by the spares at most."""
    bench = Bench(dut, TABLE, watchdog_cycles=800_000)
    await bench.start()
    repair = RepairBench(bench)
    figures = []
    for macro in SPARED:
        config = bench.mtable[macro]
        baseline = await measure_last_read_fail(bench, repair, macro)
        figures.append((config.depth, "fail on the last read", baseline, None))
        cases = [(what, last_read_faults(config, pattern), len(pattern), True)
                 for what, pattern in MUST_REPAIR_PATTERNS.items()]
        cases.append(("the last concurrent read and the last reads", concurrent_end_faults(config), None, True))
        cases.append(("the last 16 reads failing", last_read_faults(config, LAST_16_PATTERN), len(LAST_16_PATTERN),
                      False))
        cases.append(("the last concurrent reads failing back to back", concurrent_burst_faults(config), None,
                      False))
        for what, faults, last_reads, every_spare in cases:
            assert len(faults) <= 16, f"{what}: {len(faults)} faults do not fit the fault table"
            measured, result = await measure_spares(bench, repair, macro, {macro: faults}, what, last_reads)
            fails = result.fails[macro]
            steps = must_repair_steps(fails, config.spare_rows, config.spare_cols)
            bench.scoreboard.check_equal(f"N={config.depth} {what}: allocations past the spares",
                                         [s for s in steps if s[2] is None], [])
            if every_spare:
                kinds = sorted(kind for _, kind, address in steps if address is not None)
                bench.scoreboard.check_equal(f"N={config.depth} {what}: must-repair allocations", kinds,
                                             ["col", "col", "row", "row"])
            bench.scoreboard.check_equal(
                f"N={config.depth} {what}: clk cycles beyond the run with one fail within the spares",
                measured - baseline <= config.spare_rows + config.spare_cols, True,
            )
            concurrent = sum(f.concurrent for f in fails)
            if "concurrent" in what:
                bench.scoreboard.check_equal(f"N={config.depth} {what}: concurrent fails", concurrent > 0, True)
            if "back to back" in what:
                stamps = [f.stamp for f in fails]
                bench.scoreboard.check_equal(f"N={config.depth} {what}: fails in consecutive run cycles",
                                             stamps, list(range(stamps[0], stamps[0] + len(stamps))))
            figures.append((config.depth, what, measured, steps))
    for depth, what, measured, steps in figures:
        bench.log.info("N=%d %s: %d of %d clk, must-repair %s", depth, what, measured, 10 * depth + 32, steps)
        print(f"two-port N={depth} {what}: START to ctrl_done {measured} clk, target {10 * depth + 32}")
    bench.finish()
