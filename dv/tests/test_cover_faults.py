import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "small"
RL2_MACRO = 0
RL1_MACRO = 1

# far longer than any run here, so that a retention cell is read but never decays
RETENTION_CYCLES = 50_000_000


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    return bench


def one_fault(bench, macro, kind):
    rng = bench.rng
    addresses = bench.addresses(macro)
    width = bench.table[macro]["width"]
    aggressor, victim = rng.sample(addresses, 2)
    cycles = RETENTION_CYCLES if kind == FaultKind.RETENTION else 0
    return Fault(kind, aggressor, rng.randrange(width), victim, rng.randrange(width), rng.randint(0, 1), cycles)


@cocotb.test()
async def every_fault_kind_at_both_latencies(dut):
    """Each fault kind alone on the RL 1 and the RL 2 macro under March C-, whose up and down
    elements read the faulty cell in both directions, compared with the model."""
    bench = await bring_up(dut)
    macros = (RL2_MACRO, RL1_MACRO)
    assert [bench.mtable[m].read_latency for m in macros] == [2, 1]
    for kind in FaultKind:
        if kind == FaultKind.NONE:
            continue
        faults = {macro: [one_fault(bench, macro, kind)] for macro in macros}
        bench.log.info("%s: %s", kind.name, faults)
        await bench.run_and_check(RunSettings(algo=0, bg=0, select=frozenset(macros)), faults=faults)
    bench.finish()
