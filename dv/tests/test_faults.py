import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import STATIC_KINDS, Fault, FaultKind  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "small"
SCRAMBLED = 2


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    return bench


FAMILY_ROWS = 31


def family_fault(bench, macro, kind):
    rng = bench.rng
    addresses = bench.addresses(macro, 0, FAMILY_ROWS)
    width = bench.table[macro]["width"]
    a, v = rng.sample(addresses, 2)
    return Fault(kind, a, rng.randrange(width), v, rng.randrange(width), rng.randint(0, 1), 0)


@cocotb.test()
async def scrambled_1536(dut):
    """March C- over the 1,536-word macro at column mux 8, scrambled in blocks of 64 rows,
    with faults on both sides of a scramble block edge."""
    bench = await bring_up(dut)
    macro = bench.mtable[SCRAMBLED]
    edge_low = macro.logical(63, 7)
    edge_high = macro.logical(64, 0)
    faults = {
        SCRAMBLED: [
            Fault(FaultKind.STUCK, edge_low, 71, value=1),
            Fault(FaultKind.CFIN_RISE, edge_high, 3, edge_low, 0),
            Fault(FaultKind.AD_ALIAS, macro.logical(191, 4), 0, macro.logical(0, 3), 0),
        ]
    }
    for col_fast in (False, True):
        await bench.run_and_check(
            RunSettings(algo=0, bg=1, col_fast=col_fast, select=frozenset({SCRAMBLED})), faults=faults
        )
    bench.finish()


@cocotb.test()
async def fail_on_last_address_of_down_element(dut):
    """At RL 2 the last read of a down element fails: the cell visited just before it is the
    rising aggressor of an idempotent coupling onto it."""
    bench = await bring_up(dut)
    macro_index = 0
    macro = bench.mtable[macro_index]
    assert macro.read_latency == 2
    last = macro.logical(0, 0)
    aggressor = macro.logical(1, 0)
    faults = {macro_index: [Fault(FaultKind.CFID_RISE, aggressor, 4, last, 9, value=1)]}
    result, seen = await bench.run_and_check(
        RunSettings(algo=0, bg=0, select=frozenset({macro_index})), faults=faults
    )
    hits = [e for e in result.logs[macro.ctrl] if e.elem == 3 and e.op == 0 and e.addr == last]
    assert hits, f"the model logs no fail at the last address of element 3: {result.logs[macro.ctrl]}"
    bench.finish()


@cocotb.test()
async def every_fault_family(dut):
    """Each static fault family alone on the RL 2 macro and on the scrambled macro (first 32
    rows), then all of them together; retention faults are in test_programs."""
    bench = await bring_up(dut)
    for kind in STATIC_KINDS:
        faults = {m: [family_fault(bench, m, kind)] for m in (0, SCRAMBLED)}
        settings = RunSettings(
            algo=0, bg=bench.rng.randrange(4), row_last=FAMILY_ROWS, select=frozenset({0, SCRAMBLED})
        )
        bench.log.info("fault family %s: %s", kind.name, faults)
        result, _ = await bench.run_and_check(settings, faults=faults)
        assert result.entries(), f"the model predicts no fail for {kind.name}"

    faults = {m: [family_fault(bench, m, kind) for kind in STATIC_KINDS] for m in (0, 1)}
    await bench.run_and_check(RunSettings(algo=0, bg=1, row_last=FAMILY_ROWS, select=frozenset({0, 1})), faults=faults)
    bench.finish()
