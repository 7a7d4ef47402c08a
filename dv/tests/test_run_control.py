import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench, Reg, RegStatus  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.program import MARCH_X, program  # noqa: E402
from model import RunSettings  # noqa: E402

TABLE = "small"
ERR_PROG_LOCKED = 1 << 2
ERR_RUN_ACTIVE = 1 << 3
# no macro of the busy run below is on controller 0, so its store takes writes
IDLE_CTRL = 0
MARCH_CM_ELEM_1 = 0x00000C40


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=1_500_000, tck_period_ps=30030)
    await bench.start()
    return bench


@cocotb.test()
async def refused_while_running(dut):
    """START during a run and a program write to a busy controller are refused and change
    nothing; a program write to an idle controller is taken."""
    bench = await bring_up(dut)
    faults = {2: [Fault(FaultKind.STUCK, bench.addresses(2)[300], 5, value=1)]}
    # three walking passes keep controller 1 busy through every access below
    settings = RunSettings(algo=2, bg=4, walk_passes=3, select=frozenset({2}))
    result = bench.predict(settings, faults)
    await bench.prepare(settings, faults)
    await bench.start_run()

    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal("RUN_STATUS.ACTIVE during the run", status & 1, 1)
    bench.scoreboard.check_equal("RUN_STATUS.CTRL_BUSY during the run", (status >> 24) & 0xFF, 0x02)
    ctrl_status = await bench.reg.read(Reg.CTRL_STATUS0 + 4)
    bench.scoreboard.check_equal("CTRL_STATUS1.BUSY during the run", ctrl_status & 1, 1)

    status, _ = await bench.reg.access(Reg.RUN_CTRL, True, 1)
    bench.scoreboard.check_equal("START during a run", status, RegStatus.ERROR)
    bench.scoreboard.check_equal("ERR after START during a run", await bench.reg.read(Reg.ERR), ERR_RUN_ACTIVE)
    await bench.reg.write(Reg.ERR, 0xFF)

    await bench.reg.write(Reg.PROG_SEL, 1 | (1 << 4))
    status, _ = await bench.reg.access(Reg.PROG_DATA, True, MARCH_X[1] ^ 0x100)
    bench.scoreboard.check_equal("program write to a busy controller", status, RegStatus.ERROR)
    bench.scoreboard.check_equal("ERR after the program write", await bench.reg.read(Reg.ERR), ERR_PROG_LOCKED)
    bench.scoreboard.check_equal("store 1 element 1", await bench.reg.read(Reg.PROG_DATA), MARCH_CM_ELEM_1)
    await bench.reg.write(Reg.ERR, 0xFF)

    words = program("up(w1) up(r1)")
    await bench.load_program(IDLE_CTRL, words)
    bench.scoreboard.check_equal("RUN_STATUS.ACTIVE after the refused accesses",
                                 (await bench.reg.read(Reg.RUN_STATUS)) & 1, 1)

    await bench.wait_done()
    seen = await bench.read_results([1])
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)
    for index, word in enumerate(words):
        await bench.reg.write(Reg.PROG_SEL, index | (IDLE_CTRL << 4))
        bench.scoreboard.check_equal(f"store {IDLE_CTRL} element {index}", await bench.reg.read(Reg.PROG_DATA), word)
    bench.finish()


@cocotb.test()
async def abort(dut):
    """ABORT ends the run: every ctrl_done rises, ctrl_pass stays low where a macro was
    selected, ABORTED reads 1 until the next START, and the collars leave test mode."""
    bench = await bring_up(dut)
    # walking passes keep both lanes running well past the ABORT
    await bench.prepare(RunSettings(algo=0, bg=4, walk_passes=4, select=frozenset({0, 2})))
    await bench.start_run()
    await bench.clk_cycles(300)
    await bench.reg.write(Reg.RUN_CTRL, 3)
    await bench.wait_done(max_cycles=5000)
    await bench.clk_cycles(20)
    bench.scoreboard.check_equal("ctrl_pass after ABORT", int(dut.ctrl_pass.value) & 0x03, 0)
    bench.scoreboard.check_equal("func_stall after ABORT", int(dut.func_stall.value), 0)
    status = await bench.reg.read(Reg.RUN_STATUS)
    bench.scoreboard.check_equal("RUN_STATUS after ABORT", status & 0x7, 0x4)
    bench.scoreboard.check_equal("RUN_STATUS.CTRL_DONE after ABORT", (status >> 8) & 0xFF, bench.all_ctrls)
    snapshot = await bench.reg.status_tdr()
    bench.scoreboard.check_equal("STATUS TDR ABORTED", snapshot.aborted, 1)

    # the next run clears ABORTED and runs as predicted
    await bench.run_and_check(RunSettings(algo=1, bg=3, select=frozenset({0, 1, 2})), method="regs")
    bench.finish()


@cocotb.test()
async def start_right_after_abort(dut):
    """With tck far faster than clk, a START can follow an ABORT within a few clk while fail
    words of the aborted run are still on the link. None of them, and none of their credits,
    may reach the next run: its log must end with exactly the model's entries, and it must
    finish. START is retried while it is refused with RUN_ACTIVE."""
    bench = Bench(dut, TABLE, watchdog_cycles=1_500_000, tck_period_ps=300)
    await bench.start()
    macro = 0
    ctrl = bench.table[macro]["ctrl"]
    order = bench.addresses(macro)
    faults = {macro: [Fault(FaultKind.STUCK, order[p], 0, value=1) for p in range(8)]}
    settings = RunSettings(algo=0, bg=0, select=frozenset({macro}))
    prediction = bench.predict(settings, faults)
    expected = prediction.logs[ctrl]

    for delay in range(236, 300, 4):
        await bench.prepare(settings, faults)
        await bench.start_run()
        await bench.clk_cycles(delay)
        await bench.reg.write(Reg.RUN_CTRL, 2)
        refused = 0
        while True:
            status, _ = await bench.reg.access(Reg.RUN_CTRL, True, 1)
            if status == RegStatus.READY:
                break
            refused += 1
            await bench.reg.write(Reg.ERR, 0xFF)
            assert refused < 1000, "START refused for too long after ABORT"
        await bench.wait_done(max_cycles=200_000)
        seen = await bench.drain.drain_tdr(ctrl)
        bench.log.info("abort %d clk after START, START refused %d times, %d entries in the log",
                       delay, refused, len(seen))
        bench.scoreboard.compare_log(ctrl, seen[max(0, len(seen) - len(expected)):], expected)
        bench.scoreboard.check_equal("RUN_CYCLES after the restart", await bench.reg.read(Reg.RUN_CYCLES),
                                     prediction.run_cycles)
    bench.finish()
