import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.program import program  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "logstop"
ALONE = 4
ALGO_PROG = 2
TAIL = 6
LONG_TAILS = [10, 13, 16]


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=3_000_000)
    await bench.start()
    return bench


@cocotb.test()
async def log_stops_at_a_pause(dut):
    """The lone macro fails on the last addresses of the element before a pause, so that the
    small log stops the run on the last addresses, on the element boundary and inside the
    pause. The log is drained at random times and must equal the unbroken run. Up to 16
    addresses fail, more than the fail credits of a lane with its controller's pool."""
    bench = await bring_up(dut)
    assert bench.log_depth <= 8, f"LOG_DEPTH {bench.log_depth}: this suite needs a small log"
    words = program("up(w0) up(r0,w1) pause(40) down(r1,w0) pause(3) up(r0)")
    programs = {}
    for ctrl in bench.table.ctrls():
        await bench.load_program(ctrl, words)
        programs[ctrl] = list(words)
    order = bench.addresses(ALONE)
    width = bench.table[ALONE]["width"]
    settings = RunSettings(algo=ALGO_PROG, bg=0, select=frozenset({ALONE}), programs=programs)
    stops = 0
    # the longer tails outrun the lane's own credits and the pool as well, so that the small
    # log stops the run inside the pause
    for tail in list(range(1, TAIL + 1)) + LONG_TAILS:
        # stuck at 1 fails every r0 of the last tail addresses and no r1
        faults = {ALONE: [Fault(FaultKind.STUCK, order[-p], bench.rng.randrange(width), value=1)
                          for p in range(1, tail + 1)]}
        _, _, stopped = await bench.run_with_drain(settings, faults, gap_cycles=(20, 400), burst=(1, 2))
        stops += stopped
    bench.log.info("RUN_STATUS.STOPPED seen in %d snapshots", stops)
    bench.scoreboard.check_equal("STOPPED seen in some run", stops > 0, True)
    bench.finish()
