import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, ValueChange  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from model import RunSettings  # noqa: E402
from test_fail_credit import credit_reserve  # noqa: E402

TABLE = "logstop"


class StallEvents:
    """func_stall at the falling edge of clk after each change."""

    def __init__(self, bench):
        self.bench = bench
        self.events = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await ValueChange(dut.func_stall)
            await FallingEdge(dut.clk)
            value = dut.func_stall.value
            self.events.append((self.bench.cycle(), int(value) if value.is_resolvable else None))

    def span(self, marker, macros):
        """clk cycles from the first rise of a macro's func_stall to the fall of the last,
        that is from the first macro entering test mode to the last lane finishing."""
        mask = sum(1 << m for m in macros)
        events = [(c, v & mask) for c, v in self.events[marker:] if v is not None]
        rise = next((c for c, v in events if v), None)
        fall = next((c for c, v in reversed(events) if not v), None)
        assert rise is not None and fall is not None and fall > rise, f"func_stall events: {events}"
        return fall - rise


async def run_cycles_and_spans(bench, stalls, settings, faults):
    """One March C- run compared with the model; returns RUN_CYCLES, the clk cycles from the
    first entry into test mode to the last lane's finish, and from the fall of ctrl_done at
    START to its rise."""
    macros = sorted(settings.select)
    ctrl = bench.table[macros[0]]["ctrl"]
    marker = len(bench.done_events)
    stall_marker = len(stalls.events)
    _, seen = await bench.run_and_check(settings, faults)
    events = bench.done_events[marker:]
    fall = next((c for c, v in events if v is not None and not (v >> ctrl) & 1), None)
    rise = next((c for c, v in events if fall is not None and c > fall and v is not None and (v >> ctrl) & 1), None)
    assert fall is not None and rise is not None, f"ctrl_done[{ctrl}] events: {events}"
    return seen["run_cycles"], stalls.span(stall_marker, macros), rise - fall


async def measure(bench, stalls, what, macros, row_last, faults):
    """The same run with and without the faults. The clk cycles that the failing run keeps
    its macros in test mode beyond the passing one are the time the run clock stopped; the
    ctrl_done figure adds the wait for the last log entries after the lanes have finished."""
    settings = RunSettings(algo=0, bg=0, row_last=row_last, select=frozenset(macros))
    run_cycles, passing, done_passing = await run_cycles_and_spans(bench, stalls, settings, {})
    failing_cycles, failing, done_failing = await run_cycles_and_spans(bench, stalls, settings, faults)
    bench.scoreboard.check_equal(f"{what}: RUN_CYCLES with and without fails", failing_cycles, run_cycles)
    lost = failing - passing
    latencies = "/".join(str(bench.table[m]["read_latency"]) for m in sorted(macros))
    count = sum(len(entries) for entries in faults.values())
    message = (f"fail margin, {what}, RL {latencies}, L {bench.link_stages}: {count} faults, "
               f"{run_cycles} run cycles, test mode {passing} clk passing and {failing} clk failing, {lost} clk "
               f"lost ({100.0 * lost / run_cycles:.1f} % of the run cycles), START to ctrl_done {done_passing} "
               f"and {done_failing} clk")
    bench.log.info(message)
    print(message)
    return lost, run_cycles


def every_read_faults(bench, macro, rows):
    """Two cells of each word stuck at opposite values, so that every read of a solid
    background fails."""
    faults = []
    for address in bench.addresses(macro, 0, rows - 1):
        faults.append(Fault(FaultKind.STUCK, address, 0, value=0))
        faults.append(Fault(FaultKind.STUCK, address, 1, value=1))
    return faults


def bit_line_faults(bench, macro, rows, data_bit, column):
    """Every cell of one bit line in the first rows stuck at 1."""
    config = bench.mtable[macro]
    return [Fault(FaultKind.STUCK, address, data_bit, value=1)
            for row, col, address in config.order(0, rows - 1, False) if col == column]


def pool_lost_bound(link_stages):
    """clk cycles that a lane failing on every read may lose at its first fails while the
    pool is handed over to it, as doc/interface.rst gives them."""
    return 6 * link_stages + 13


async def pool_hand_over(bench, ctrl, row_last, fault_limit=16, stalls=None):
    """March C- over every macro of one controller, the macro of its highest lane failing on
    every read. The pool starts on the lowest busy lane, which never fails, and must go to
    the failing lane, so that only its first fails can stop the run clock."""
    macros = sorted(bench.table.ctrl_macros(ctrl))
    assert len(macros) > 1, f"controller {ctrl} has a single macro"
    failing = macros[-1]
    rows = row_last + 1
    while rows > 1 and 2 * len(bench.addresses(failing, 0, rows - 1)) > fault_limit:
        rows -= 1
    faults = {failing: every_read_faults(bench, failing, rows)}
    settings = RunSettings(algo=0, bg=0, row_last=rows - 1, select=frozenset(macros))
    fails = len(bench.predict(settings, faults).logs[ctrl])
    assert fails <= bench.log_depth, f"{fails} fails do not fit LOG_DEPTH {bench.log_depth}"
    what = f"macros {macros} running, macro {failing} failing on every read"
    if stalls is None:
        stalls = StallEvents(bench)
    lost, _ = await measure(bench, stalls, what, macros, rows - 1, faults)
    bound = pool_lost_bound(bench.link_stages)
    if lost > bound:
        bench.scoreboard.error(f"{what}, L {bench.link_stages}: {lost} clk cycles lost, bound {bound}")
    return lost


@cocotb.test()
async def fail_fifo_margin(dut):
    """March C- on a macro failing on every read and on a stuck bit line, at read latency 1
    and 2. A single failing macro must lose no clk cycle to fail FIFO stops, because its
    lane holds enough fail credits for the round trip of the link. Four macros of one
    controller failing on every read in the same cycles may stop the run, because the log
    takes one entry per cycle, so their lost cycles are reported only. Each run is compared
    with the model entry by entry, and its RUN_CYCLES with those of the same run without
    fails."""
    bench = Bench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    stalls = StallEvents(bench)
    assert bench.log_depth >= 48, f"LOG_DEPTH {bench.log_depth}: the log must not stop these runs"
    single = [
        ("every read failing", 0, 4, every_read_faults(bench, 0, 4)),
        ("every read failing", 1, 8, every_read_faults(bench, 1, 8)),
        ("stuck bit line", 3, 16, bit_line_faults(bench, 3, 16, 5, 1)),
        ("stuck bit line", 2, 16, bit_line_faults(bench, 2, 16, 3, 2)),
    ]
    for what, macro, rows, faults in single:
        assert 0 < len(faults) <= 16, f"{what}: {len(faults)} faults"
        lost, _ = await measure(bench, stalls, what, {macro}, rows - 1, {macro: faults})
        bench.scoreboard.check_equal(f"{what}, macro {macro}, L {bench.link_stages}: clk cycles lost", lost, 0)

    # one row of each keeps the 45 fails inside the log
    together = sorted(bench.table.ctrl_macros(0))
    faults = {macro: every_read_faults(bench, macro, 1) for macro in together}
    fails = len(bench.predict(RunSettings(algo=0, bg=0, row_last=0, select=frozenset(together)), faults).logs[0])
    assert fails <= bench.log_depth, f"{fails} fails do not fit LOG_DEPTH {bench.log_depth}"
    await measure(bench, stalls, f"macros {together} failing on every read", together, 0, faults)
    bench.finish()


@cocotb.test()
async def one_lane_failing_on_every_read(dut):
    """One lane failing on every read and another of controller 0 failing once among its
    fails, as in suite fail_credit, at this suite's LINK_STAGES."""
    bench = Bench(dut, TABLE, watchdog_cycles=1_200_000)
    await bench.start()
    for case in ((1, 3, 7, "every read"), (0, 2, 3, "every read"), (1, 3, 15, "every r0 read"),
                 (0, 2, 7, "every r0 read")):
        await credit_reserve(bench, *case)
    bench.finish()


@cocotb.test()
async def pool_to_failing_lane(dut):
    """Every macro of controller 0 runs and only the one on its highest lane fails on every
    read."""
    bench = Bench(dut, TABLE, watchdog_cycles=1_200_000)
    await bench.start()
    await pool_hand_over(bench, 0, 15)
    bench.finish()
