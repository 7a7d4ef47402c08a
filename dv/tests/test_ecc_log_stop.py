import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench, Reg  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.program import program  # noqa: E402
from model import ECC_THROUGH, RunSettings, ecc  # noqa: E402

TABLE = "ecc"
ALGO_MARCH_CM = 0
ALGO_PROG = 2
BG_CHECKER = 1
READ_ONLY_PROGRAM = "either(w0) up(r0)"


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=3_000_000)
    await bench.start()
    assert bench.log_depth <= 8, f"LOG_DEPTH {bench.log_depth}: this suite needs a small log"
    return bench


def macro_index(bench, name):
    return bench.mtable.by_name(name).index


@cocotb.test()
async def stop_in_read_only_element(dut):
    """The wide RL 2 entry in through mode fills the log with info and uncorrectable entries
    in the read-only element of a loaded program, so the run stops there. Drained a little
    at a time, the log equals the model's unbroken run entry by entry."""
    bench = await bring_up(dut)
    macro = macro_index(bench, "e128")
    config = bench.mtable[macro]
    order = bench.addresses(macro)
    faults = [Fault(FaultKind.STUCK, order[p], (17 * p) % config.width, value=1) for p in range(2, 12)]
    faults += [Fault(FaultKind.STUCK, order[20], 3, value=1), Fault(FaultKind.STUCK, order[20], 4, value=1)]
    faults += [Fault(FaultKind.STUCK, order[-1], 130, value=1)]
    words = program(READ_ONLY_PROGRAM)
    await bench.load_program(config.ctrl, words)
    settings = RunSettings(algo=ALGO_PROG, bg=0, select=frozenset({macro}), programs=words, ecc=ECC_THROUGH)
    prediction = bench.predict(settings, {macro: faults})
    log = prediction.logs[config.ctrl]
    depth = bench.log_depth
    assert len(log) > depth + 2, f"{len(log)} entries predicted, the log holds {depth}"
    assert all(entry.elem == 1 for entry in log), "an entry outside the read-only element"
    assert config.read_latency == 2 and config.ecc
    kinds = {(entry.ecc_class, entry.info) for entry in log}
    assert kinds == {(ecc.CLASS_CORRECTED, 1), (ecc.CLASS_UNCORRECTABLE, 0)}, kinds
    bench.log.info("%d entries predicted in element 1, LOG_DEPTH %d", len(log), depth)

    await bench.prepare(settings, {macro: faults})
    await bench.start_run()
    await bench.clk_cycles(4 * config.depth)
    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal("RUN_STATUS.STOPPED with a full log", (status >> 1) & 1, 1)
    bench.scoreboard.check_equal("ctrl_done while stopped", (int(dut.ctrl_done.value) >> config.ctrl) & 1, 0)
    await bench.reg.write(Reg.LOG_SEL, config.ctrl)
    level = (await bench.reg.read(Reg.LOG_STATUS)) & 0xFF
    if not 1 <= level <= depth:
        bench.scoreboard.error(f"LOG_STATUS.LEVEL {level} while stopped, LOG_DEPTH {depth}")

    logs = {config.ctrl: []}
    turn = 0
    while not (int(dut.ctrl_done.value) >> config.ctrl) & 1:
        # the TDR and the LOG_HEAD registers in turn, so that both carry the new fields
        if turn % 2:
            logs[config.ctrl] += await bench.drain.drain_regs(config.ctrl, limit=bench.rng.randint(1, 2))
        else:
            logs[config.ctrl] += await bench.drain.drain_tdr(config.ctrl, limit=bench.rng.randint(1, 2))
        turn += 1
        await bench.clk_cycles(bench.rng.randint(50, 800))
    await bench.wait_done()
    logs[config.ctrl] += await bench.drain.drain_tdr(config.ctrl)
    seen = await bench.read_results()
    seen["logs"] = logs
    bench.scoreboard.compare_result(prediction, seen)
    bench.check_status(seen, prediction)
    bench.finish()


@cocotb.test()
async def stop_and_resume_through_mode(dut):
    """Two ECC entries and the plain entry of controller 0 fail into the small log in
    through mode under March C-, drained at random times; the log equals the unbroken
    run."""
    bench = await bring_up(dut)
    names = ("e8", "e128", "plain")
    macros = [macro_index(bench, n) for n in names]
    rng = bench.rng
    faults = {}
    for macro in macros:
        config = bench.mtable[macro]
        addresses = rng.sample(bench.addresses(macro, 0, 7), 5)
        faults[macro] = [Fault(FaultKind.STUCK, a, rng.randrange(config.width), value=rng.randint(0, 1))
                         for a in addresses]
        # a second cell in one word of each ECC entry makes uncorrectable entries
        if config.ecc:
            faults[macro].append(Fault(FaultKind.STUCK, addresses[0], (faults[macro][0].bit_a + 1) % config.width,
                                       value=faults[macro][0].value))
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_CHECKER, row_first=0, row_last=7, select=frozenset(macros),
                           ecc=ECC_THROUGH)
    result, seen, stopped = await bench.run_with_drain(settings, faults, gap_cycles=(100, 1200))
    bench.log.info("%d entries, RUN_STATUS.STOPPED seen in %d snapshots", len(result.logs[0]), stopped)
    bench.scoreboard.check_equal("model: more entries than the log holds", len(result.logs[0]) > bench.log_depth,
                                 True)
    bench.scoreboard.check_equal("STOPPED seen during the run", stopped > 0, True)
    bench.finish()
