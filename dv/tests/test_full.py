import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "full"


@cocotb.test()
async def full_table_every_controller(dut):
    """All 128 macros on eight controllers in one run over their first row, with one stuck-at
    0 cell on one macro of every controller, so that every controller merges and logs."""
    bench = Bench(dut, TABLE, watchdog_cycles=1_000_000)
    await bench.start()
    config = await bench.reg.read(Reg.CONFIG)
    bench.scoreboard.check_equal("CONFIG macros and controllers", config & 0xFFF, 128 | (8 << 8))

    row_last = 0
    faults = {}
    for ctrl in range(8):
        macro = bench.rng.choice(bench.table.ctrl_macros(ctrl))
        address = bench.rng.choice(bench.addresses(macro, 0, row_last))
        bit = bench.rng.randrange(bench.mtable[macro].width)
        faults[macro] = [Fault(FaultKind.STUCK, address, bit, value=0)]
    settings = RunSettings(algo=0, bg=1, row_last=row_last, budget=0x400, select=frozenset(range(128)))
    result, seen = await bench.run_and_check(settings, faults=faults)
    bench.log.info("full table: %d entries, RUN_CYCLES %d", len(result.entries()), result.run_cycles)
    bench.finish()
