import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.repair import RepairBench  # noqa: E402
from model import RunSettings, SpareState, analyze  # noqa: E402

TABLE = "cycle"


async def measure(bench, macro):
    """clk cycles from START (ctrl_done falling) to ctrl_done rising for one March C- run on
    one RL 2 macro, against the 10N + 32 target."""
    ctrl = bench.table[macro]["ctrl"]
    words = bench.table[macro]["depth"]
    settings = RunSettings(algo=0, bg=0, select=frozenset({macro}))

    # an empty run first so that ctrl_done is high and its fall marks START
    await bench.configure(RunSettings())
    await bench.start_run()
    await bench.wait_done(max_cycles=2000)

    marker = len(bench.done_events)
    result, seen = await bench.run_and_check(settings)
    events = bench.done_events[marker:]
    fall = next((c for c, v in events if v is not None and not (v >> ctrl) & 1), None)
    rise = next((c for c, v in events if fall is not None and c > fall and v is not None and (v >> ctrl) & 1), None)
    assert fall is not None and rise is not None, f"ctrl_done[{ctrl}] events: {events}"
    measured = rise - fall
    limit = 10 * words + 32
    message = f"March C- N={words} RL 2: START to ctrl_done {measured} clk cycles, target {limit}"
    bench.log.info(message)
    print(message)
    bench.scoreboard.check_equal(f"N={words} within 10N + 32", measured <= limit, True)
    return measured


@cocotb.test()
async def march_cm_cycle_target(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=600_000)
    await bench.start()
    for macro in range(3):
        await measure(bench, macro)
    bench.finish()


async def measure_with_fail(bench, repair, macro):
    """The cycle target on a macro with two spare rows and two spare columns whose last read
    fails, so that the analyzer's verdict is last to be ready."""
    config = bench.mtable[macro]
    address = config.order(0, 0x3FFF, False)[-1][2]
    faults = {macro: [Fault(FaultKind.STUCK, address, config.width - 1, value=1)]}
    measured, _ = await measure_spares(bench, repair, macro, faults, "fail on the last read")
    return measured


async def measure_spares(bench, repair, macro, faults, what, last_reads=None):
    """clk cycles from START to ctrl_done of one March C- run whose last read fails, against
    10N + 32, with the analyzer's verdict checked against the model's exhaustive search. With
    last_reads, no read before the last last_reads reads may fail."""
    config = bench.mtable[macro]
    ctrl = config.ctrl
    settings = RunSettings(algo=0, bg=0, select=frozenset({macro}))

    await bench.configure(RunSettings())
    await bench.start_run()
    await bench.wait_done(max_cycles=2000)

    marker = len(bench.done_events)
    result, seen = await bench.run_and_check(settings, faults=faults)
    start_cycle = result.lanes[macro].start
    reads = [access.cycle for access in result.plans[macro].accesses(start_cycle) if not access.write]
    bench.scoreboard.check_equal(
        f"N={config.depth} last read fails", result.fails[macro][-1].stamp, reads[-1] + config.read_latency + 5
    )
    if last_reads is not None:
        bench.scoreboard.check_equal(
            f"N={config.depth} {what}: fails only on the last {last_reads} reads",
            all(f.stamp - config.read_latency - 5 in reads[-last_reads:] for f in result.fails[macro]), True,
        )
    events = bench.done_events[marker:]
    fall = next((c for c, v in events if v is not None and not (v >> ctrl) & 1), None)
    rise = next((c for c, v in events if fall is not None and c > fall and v is not None and (v >> ctrl) & 1), None)
    assert fall is not None and rise is not None, f"ctrl_done[{ctrl}] events: {events}"
    measured = rise - fall
    limit = 10 * config.depth + 32
    message = (f"March C- N={config.depth} RL 2, 2 spare rows and 2 spare columns, {what}: "
               f"START to ctrl_done {measured} clk cycles, target {limit}")
    bench.log.info(message)
    print(message)
    bench.scoreboard.check_equal(f"N={config.depth} {what} within 10N + 32", measured <= limit, True)

    verdicts = {macro: analyze(result.fails[macro], config.spare_rows, config.spare_cols)}
    start = {macro: SpareState.blank(config.spare_rows, config.spare_cols)}
    await repair.check_analyzer(result, verdicts, start)
    return measured, result


@cocotb.test()
async def march_cm_cycle_target_with_spares(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=600_000)
    await bench.start()
    repair = RepairBench(bench)
    for macro in (4, 5):
        await measure_with_fail(bench, repair, macro)
    bench.finish()


# failing data bits of the last reads of March C-, in read order
MUST_REPAIR_PATTERNS = {
    # two rows of three failing bits take both spare rows, then two single bits take both
    # spare columns, one allocation per read
    "rows then columns on the last four reads": ((0, 3, 7), (1, 4, 9), (11,), (13,)),
    # the last read's row takes a spare row, which leaves two bits failing in two rows each
    # for the one spare row left, so both take columns, and the single bit left takes the
    # last row: four allocations from one fail
    "a cascade of four from the last read": ((2, 6), (2, 6), (12,), (2, 5, 14)),
}


def last_read_faults(config, pattern):
    """Idempotent coupling faults that make the last reads of March C- fail in the given bits
    and no earlier read fail. Each aggressor lies before its victim in up order, so its fall in
    the second down element sets the victim after the victim's own write, and only the final
    read element sees it."""
    order = config.order(0, 0x3FFF, False)
    victims = order[-len(pattern):]
    faults = []
    for (_, _, address), bits in zip(victims, pattern):
        for bit in bits:
            index = len(faults)
            aggressor = order[index % 4][2]
            faults.append(Fault(FaultKind.CFID_FALL, aggressor, (5 * index) % config.width, address, bit, value=1))
    return faults
