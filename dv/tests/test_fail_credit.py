import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "geom"

# (failing lane, lane failing once, last row of the run, every read or every r0 read) on
# controller 0. The pool goes to one of the two lanes, so each kind runs once with the pool
# on the failing lane and once without it. Every read fails on 8 words, and every r0 read on
# 16 words, whose final element fails back to back for longer than the credit round trip.
CASES = ((0, 1, 3, "every read"), (1, 0, 1, "every read"), (0, 1, 7, "every r0 read"), (1, 0, 3, "every r0 read"))

COUPLING_KINDS = (FaultKind.CFIN_RISE, FaultKind.CFIN_FALL, FaultKind.CFID_RISE, FaultKind.CFID_FALL)


def greedy_faults(bench, macro, row_last, kind, limit=16):
    """Faults in the first words of the range, up to the 16 entries of the fault table: two
    cells of each word stuck at opposite values, so that every read of a solid background
    fails, or one cell stuck at 1, so that every r0 read fails."""
    width = bench.table[macro]["width"]
    addresses = bench.addresses(macro, 0, row_last)
    if kind == "every read":
        return [Fault(FaultKind.STUCK, address, bit, value=bit)
                for address in addresses[:limit // 2] for bit in (0, 1)]
    return [Fault(FaultKind.STUCK, address, index % width, value=1) for index, address in enumerate(addresses[:limit])]


def single_fail_fault(bench, settings, greedy, once, faults, tries=800):
    """A coupling fault on the lane failing once whose only fail follows as many fails of the
    other lane within one round trip of the link as can be found. Returns the fault, its stamp
    and that count."""
    rng = bench.rng
    addresses = bench.addresses(once, settings.row_first, settings.row_last)
    width = bench.table[once]["width"]
    round_trip = 2 * bench.link_stages + 6
    stamps = [fail.stamp for fail in bench.predict(settings, {greedy: faults[greedy]}).fails[greedy]]
    best = None
    for _ in range(tries):
        aggressor, victim = rng.sample(addresses, 2)
        fault = Fault(rng.choice(COUPLING_KINDS), aggressor, rng.randrange(width), victim, rng.randrange(width),
                      value=rng.randint(0, 1))
        fails = bench.predict(settings, {**faults, once: [fault]}).fails[once]
        if len(fails) != 1:
            continue
        ahead = sum(1 for stamp in stamps if fails[0].stamp - round_trip <= stamp <= fails[0].stamp)
        if best is None or ahead > best[2]:
            best = (fault, fails[0].stamp, ahead)
        if ahead > round_trip:
            break
    assert best is not None and best[2] > 0, f"no single fail of macro {once} among the fails of macro {greedy}"
    return best


async def credit_reserve(bench, greedy, once, row_last, kind, max_cycles=50_000):
    """One lane fails on every read (or every r0 read) while another lane of the same
    controller fails once, among the first lane's fails. The second lane's fail must still
    reach the log: the run finishes, and its log and RUN_CYCLES equal the model's."""
    ctrl = bench.table[greedy]["ctrl"]
    assert bench.table[once]["ctrl"] == ctrl, f"macros {greedy} and {once} are on different controllers"
    settings = RunSettings(algo=0, bg=0, row_last=row_last, select=frozenset({greedy, once}))
    faults = {greedy: greedy_faults(bench, greedy, row_last, kind)}
    fault, stamp, ahead = single_fail_fault(bench, settings, greedy, once, faults)
    faults[once] = [fault]
    prediction = bench.predict(settings, faults)
    assert len(prediction.logs[ctrl]) <= bench.log_depth, "the log must not fill in this run"
    bench.log.info(
        "macro %d failing on %s: %d fails, %d of them in the round trip before the one fail of macro %d in "
        "run cycle %d (%s)", greedy, kind, len(prediction.fails[greedy]), ahead, once, stamp, fault,
    )
    await bench.run_and_check(settings, faults, max_cycles=max_cycles)


@cocotb.test()
async def one_lane_failing_on_every_read(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=1_200_000)
    await bench.start()
    for case in CASES:
        await credit_reserve(bench, *case)
    bench.finish()


@cocotb.test()
async def pool_to_failing_lane(dut):
    """Both macros of controller 0 run one row, and only the one on the higher lane fails on
    every read. The pool must go to it from the lower lane."""
    from test_fail_margin import pool_hand_over

    bench = Bench(dut, TABLE, watchdog_cycles=1_200_000)
    await bench.start()
    await pool_hand_over(bench, 0, 0)
    bench.finish()
