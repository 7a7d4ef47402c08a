import random
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env.ecc_words import EccWords  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.gate import GateBench  # noqa: E402
from env.repair import RepairBench  # noqa: E402
from env.two_port import PORT_READ_DISTURB, inside_indices, pair_fault, up_order  # noqa: E402
from model import ECC_THROUGH, RunSettings, ecc  # noqa: E402

TABLE = "layout"
ALGO_MARCH_CM = 0
ALGO_TWO_PORT = 3
LAST_ROW = 15

# macros of the layout table
PLAIN = 0
COLUMNS = 1
ROWS_RL2 = 2
BOTH = 3
TWO_PORT = 4

# width of func_wdata and func_rdata of the layout top
FUNC_DATA_W = 62

# clk cycles between the START write and the fall of ctrl_done
START_CYCLES = 64
# clk cycles between drains of a log that the model fills past its depth
DRAIN_CYCLES = 2000


class GateRepair(RepairBench):
    """The spare pins lie inside the layout top, which a netlist does not show, so the
    analyzer's results are read through the registers alone."""

    def check_pins(self, what, expected=None):
        pass


def control_outputs(dut):
    return {name: getattr(dut, name).value for name in (
        "tdo_en", "PREADY", "PSLVERR", "ctrl_done", "ctrl_pass", "safety_error", "func_stall", "func_ecc_corrected",
        "func_ecc_uncorrectable", "win_req")}


def check_known(bench, when):
    for name, value in control_outputs(bench.dut).items():
        if not value.is_resolvable:
            bench.scoreboard.error(f"{when}: {name} is {value}")


def stuck(config, row, bit, value, col=0):
    return Fault(FaultKind.STUCK, config.logical(row, col), bit, value=value)


def fault_sets(rng, table):
    """Stuck-at-0 cells inside physical rows 0 to LAST_ROW, each failing the r1 reads of its
    word on a solid background, so that every spared macro needs each of its spares and the
    macro without spares fails."""
    plain, columns, rows, both = (table[m] for m in (PLAIN, COLUMNS, ROWS_RL2, BOTH))
    column_rows = rng.sample(range(LAST_ROW + 1), 2)
    column_bits = rng.sample(range(columns.width), 2)
    row_pair = rng.sample(range(LAST_ROW + 1), 2)
    both_row, cell_row = rng.sample(range(LAST_ROW + 1), 2)
    both_bits = rng.sample(range(both.width), 4)
    return {
        PLAIN: [stuck(plain, rng.randrange(LAST_ROW + 1), rng.randrange(plain.width), 0, rng.randrange(plain.col_mux))],
        COLUMNS: [stuck(columns, r, b, 0, rng.randrange(columns.col_mux)) for r, b in zip(column_rows, column_bits)],
        ROWS_RL2: [stuck(rows, r, b, 0, rows.col_mux - 1) for r in row_pair for b in rng.sample(range(rows.width), 2)],
        BOTH: [stuck(both, both_row, b, 0, 1) for b in both_bits[:3]] + [stuck(both, cell_row, both_bits[3], 0, 2)],
    }


def two_port_faults(rng, config, settings):
    """A read disturb between neighbours of the order inside the rows of the run, which only
    a concurrent read finds, and a stuck-at-0 cell in another row."""
    positions = up_order(config, settings)
    index = rng.choice(inside_indices(positions, settings.col_fast))
    disturb = pair_fault(rng, PORT_READ_DISTURB, config, positions, index)
    used = {positions[index][2], positions[index + 1][2]}
    free = [position[2] for position in positions if position[2] not in used]
    return [disturb, Fault(FaultKind.STUCK, rng.choice(free), rng.randrange(config.width), value=0)]


async def run_apb(bench, repair, settings, faults):
    """One run against the model with set-up, START, log drain and results over APB. The
    test sleeps on ctrl_done, and on a timer only where a log would overflow."""
    score = bench.scoreboard
    result, verdicts, start = repair.predict(settings, faults)
    await bench.prepare(settings, faults)
    ctrls = sorted(ctrl for ctrl, entries in result.logs.items() if entries)
    heavy = [ctrl for ctrl in ctrls if len(result.logs[ctrl]) > bench.log_depth]
    logs = {ctrl: [] for ctrl in ctrls}
    max_cycles = 4 * result.run_cycles + 20000

    begin = await bench.start_run()
    while bench.done() and bench.cycle() - begin < START_CYCLES:
        await bench.sleep(START_CYCLES)
    if bench.done():
        score.error(f"ctrl_done still {bench.dut.ctrl_done.value} {START_CYCLES} clk after START")

    while not bench.done():
        if bench.cycle() - begin > max_cycles:
            raise TimeoutError(f"run not done {max_cycles} clk after START, ctrl_done {bench.dut.ctrl_done.value}")
        if heavy:
            await bench.sleep(DRAIN_CYCLES)
            for ctrl in heavy:
                logs[ctrl] += await bench.drain_apb(ctrl)
        else:
            await bench.sleep(max_cycles)
    done = bench.cycle()
    check_known(bench, "at ctrl_done")

    for ctrl in ctrls:
        logs[ctrl] += await bench.drain_apb(ctrl)
    seen = await bench.read_results()
    seen["logs"] = logs
    score.compare_result(result, seen)
    bench.check_status(seen, result)
    bench.log.info("run of %s: %d log entries (model %d), RUN_CYCLES %s (model %d), done %d clk after START",
                   sorted(settings.select), sum(len(v) for v in logs.values()),
                   sum(len(result.logs[c]) for c in ctrls), seen["run_cycles"], result.run_cycles, done - begin)
    return result, verdicts, start, seen


@cocotb.test()
async def march_cm_apb(dut):
    """From X through reset and the power-up run, then March C- over physical rows 0 to 15
    of the four single-port macros with stuck cells in those rows, and the built-in
    two-port March C- over the same rows of the two-port entry with a read disturb and a
    stuck cell, and March C- through the code over the same rows of the ECC entry with one
    stuck raw cell, each set up, started and drained over APB: the log against the model
    entry by entry, the analyzer's verdict, coverage and new spares of every macro, or the
    ECC entry's not-analysed result, and the STATUS TDR read through the TAP. The owner then
    writes and reads the faulty word and a clean one of the ECC entry: data and flags against
    the model, and the error record and fault report over APB. The runs are kept short for
    the netlist."""
    wall = time.monotonic()
    bench = GateBench(dut, TABLE, watchdog_cycles=400_000)
    await bench.start()
    check_known(bench, "after the power-up run")
    status = await bench.safety_status()
    bench.scoreboard.check_equal("SAFETY_STATUS.SAFETY_ERROR", status.safety_error, 0)
    powerup_end = bench.cycle()

    repair = GateRepair(bench)
    rng = random.Random(bench.seed + 2)
    faults = fault_sets(rng, bench.mtable)
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=0, row_first=0, row_last=LAST_ROW, select=frozenset(faults))
    result, verdicts, start, seen = await run_apb(bench, repair, settings, faults)
    for macro in (COLUMNS, ROWS_RL2, BOTH):
        bench.scoreboard.check_equal(f"model verdict of macro {macro}", verdicts[macro].repairable, True)
    bench.scoreboard.check_equal("macro 0 fails", bool(result.fails[PLAIN]), True)
    bench.scoreboard.check_equal("log entries compared", bench.scoreboard.compared > 0, True)
    await repair.check_analyzer(result, verdicts, start)

    # the built-in two-port program over the same rows of the two-port entry
    settings = RunSettings(algo=ALGO_TWO_PORT, bg=0, row_first=0, row_last=LAST_ROW, select=frozenset({TWO_PORT}))
    faults = {TWO_PORT: two_port_faults(rng, bench.mtable[TWO_PORT], settings)}
    result, verdicts, start, seen = await run_apb(bench, repair, settings, faults)
    concurrent = [entry for entry in result.entries() if entry.concurrent]
    bench.scoreboard.check_equal("concurrent fails of the two-port entry", bool(concurrent), True)
    await repair.check_analyzer(result, verdicts, start)

    # the ECC entry through the code, with one stuck raw cell
    config = bench.mtable[ROWS_RL2]
    row, col = rng.randrange(LAST_ROW + 1), rng.randrange(config.col_mux)
    bit, value = rng.randrange(config.width), rng.randint(0, 1)
    faults = {ROWS_RL2: [stuck(config, row, bit, value, col)]}
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=0, row_first=0, row_last=LAST_ROW, select=frozenset(faults),
                           ecc=ECC_THROUGH)
    result, verdicts, start, seen = await run_apb(bench, repair, settings, faults)
    fails = result.fails[ROWS_RL2]
    bench.scoreboard.check_equal("model: info entries of class corrected with the cell's column",
                                 bool(fails) and all(f.info and f.ecc_class == ecc.CLASS_CORRECTED and f.fail_bits == 0
                                                     and f.syndrome == ecc.columns(config.data_width)[bit]
                                                     for f in fails), True)
    bench.scoreboard.check_equal("model: pass kept in through mode", result.ctrl_pass[config.ctrl], True)
    await repair.check_analyzer(result, verdicts, start)

    # the owner's reads of the faulty word and of a clean one
    address = config.logical(row, col)
    owner = EccWords(bench, ROWS_RL2, rng, FUNC_DATA_W, faults[ROWS_RL2])
    clean = rng.choice([a for a in range(config.depth) if a != address])
    data = rng.getrandbits(config.data_width)
    while (ecc.encode(config.data_width, data) >> bit) & 1 == value:
        data = rng.getrandbits(config.data_width)
    await owner.write({address: data, clean: rng.getrandbits(config.data_width)})
    reads = await owner.read([address, clean], "owner's reads")
    bench.scoreboard.check_equal("model: the faulty word reads corrected, the clean one without a flag",
                                 [(r.corrected, r.uncorrectable) for r in reads], [(1, 0), (0, 0)])
    owner.check_flags("owner's reads")
    await owner.check_record("after the owner's reads", safety=True)

    snapshot = await bench.tap_status()
    if seen["run_status"] is not None:
        bench.scoreboard.check_equal("STATUS TDR ctrl_done", snapshot.ctrl_done, (seen["run_status"] >> 8) & 0xFF)
        bench.scoreboard.check_equal("STATUS TDR ctrl_pass", snapshot.ctrl_pass, (seen["run_status"] >> 16) & 0xFF)
    bench.scoreboard.check_equal("STATUS TDR active", snapshot.active, 0)
    await FallingEdge(dut.clk)
    check_known(bench, "at the end")

    bench.log.info("power-up done by clk cycle %d, test ended at clk cycle %d after %d APB transfers, %.0f s of wall "
                   "time", powerup_end, bench.cycle(), bench.apb.transfers, time.monotonic() - wall)
    bench.finish()
