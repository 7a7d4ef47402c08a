import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from env import Bench, Reg, RegStatus  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from env.repair import (  # noqa: E402
    ERR_BAD_VALUE,
    ERR_FUSE_BUSY,
    ERR_RUN_ACTIVE,
    FUSE_LOAD,
    FUSE_PROGRAM,
    FUSE_SOFT_REPAIR,
    FUSE_VERIFY,
    PinMonitor,
    RepairBench,
)
from env.simulator import four_state_only  # noqa: E402
from env.resets import set_func_rst  # noqa: E402
from model import RunSettings, SpareState, failing_cells  # noqa: E402
from model import fuse as fuse_model  # noqa: E402
from model.repair import SpareStuck  # noqa: E402

TABLE = "fuse"
F0, F1, F2, F3, F4, F5 = range(6)
CTRL3_MACROS = (F3, F4)
ALL = frozenset(range(6))


def stuck(config, row, bit, value, col=0):
    return Fault(FaultKind.STUCK, config.logical(row, col), bit, value=value)


def first_insertion(table):
    """Faults of a first wafer-sort insertion; every macro with spares is repairable."""
    return {
        F0: [stuck(table[F0], 10, 3, 1)],
        F2: [stuck(table[F2], 5, b, 0, 1) for b in (1, 2, 3)] + [stuck(table[F2], 40, 20, 1)],
        F3: [stuck(table[F3], 3, 7, 1, 2), stuck(table[F3], 3, 9, 0, 1), stuck(table[F3], 12, 7, 1, 3)],
        F4: [stuck(table[F4], 1, 5, 0), stuck(table[F4], 50, 5, 1)],
        F5: [stuck(table[F5], 2, 70, 1, 4), stuck(table[F5], 9, 0, 0, 7)],
    }


def second_insertion(table):
    """New fails of a second insertion in macros with spares left."""
    return {
        F2: [stuck(table[F2], 60, 31, 1, 1)],
        F5: [stuck(table[F5], 14, 33, 0, 2)],
    }


def merge(*fault_sets):
    merged = {}
    for faults in fault_sets:
        for macro, entries in faults.items():
            merged.setdefault(macro, []).extend(entries)
    return merged


async def bring_up(dut):
    bench = Bench(dut, TABLE, watchdog_cycles=2_000_000)
    await bench.start()
    repair = RepairBench(bench)
    await repair.restore_blank()
    return bench, repair


def records(repair):
    return len(fuse_model.chain(repair.mtable))


async def stored_image(bench, repair):
    return dict(enumerate(await bench.fuse.read_image(records(repair) + 1)))


async def check_fuse(repair, what, **expected):
    """FUSE_STATUS and FUSE_COUNT fields by name."""
    seen = await repair.fuse_status()
    repair.bench.log.info("%s: %s", what, seen)
    for name, value in expected.items():
        repair.bench.scoreboard.check_equal(f"{what}: FUSE {name.upper()}", getattr(seen, name), int(value))
    return seen


async def test_insertion(repair, faults):
    """A run with faults, its verdicts, SOFT_REPAIR, and a retest on the repaired macros
    that passes."""
    bench = repair.bench
    settings = RunSettings(algo=1, bg=1, select=ALL)
    result, verdicts, start, _ = await repair.run(settings, faults)
    await repair.check_analyzer(result, verdicts, start)
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after SOFT_REPAIR")
    result, _, _, _ = await repair.run(RunSettings(algo=0, bg=0, select=ALL), faults)
    bench.scoreboard.check_equal("retest after SOFT_REPAIR, failing macros", sorted(result.macro_fail), [])


async def program_and_verify(repair, no_program=None, read_one=None):
    """PROGRAM and VERIFY against the model; returns the program outcome."""
    bench = repair.bench
    before = await stored_image(bench, repair)
    wanted = repair.wanted()
    expected = fuse_model.program(repair.mtable, before, wanted, no_program, read_one)
    pulses = bench.fuse.programs()
    await repair.fuse_command(FUSE_PROGRAM)
    await check_fuse(
        repair, "PROGRAM", busy=0, conflict=expected.conflict, programmed=expected.programmed,
        conflicts=expected.conflicts,
    )
    bench.scoreboard.check_equal("eFuse image after PROGRAM", await stored_image(bench, repair), expected.stored)
    bench.scoreboard.check_equal("fuse bits programmed", bench.fuse.programs() - pulses, len(expected.pulses))

    check = fuse_model.verify(repair.mtable, expected.stored, wanted, read_one)
    await repair.fuse_command(FUSE_VERIFY)
    await check_fuse(repair, "VERIFY", busy=0, verify_err=check.verify_err, mismatches=check.mismatches)
    return expected


async def power_on_and_load(repair, what, read_one=None):
    """Power-on reset, load from the eFuse, and the expected outputs, flags and counts."""
    bench = repair.bench
    image = await stored_image(bench, repair)
    await repair.power_on()
    await repair.wait_loaded()
    outcome = repair.expect_load(image, read_one)
    repair.check_pins(f"{what}: repair outputs after the load")
    await check_fuse(
        repair, what, busy=0, loaded=1, marker=outcome.marker, parity_err=outcome.parity_err,
        parity_errors=outcome.parity_errors,
    )
    return outcome


@cocotb.test()
async def wafer_sort_flow(dut):
    """Run, verdicts, SOFT_REPAIR, retest, PROGRAM, VERIFY, power-on load with LOADED and
    MARKER, the programmed repair on the outputs, and a retest that passes."""
    bench, repair = await bring_up(dut)
    await check_fuse(repair, "load of a blank eFuse", busy=0, loaded=1, marker=0, parity_err=0)
    faults = first_insertion(repair.mtable)
    await test_insertion(repair, faults)
    await program_and_verify(repair)

    programmed = dict(repair.outputs)
    await power_on_and_load(repair, "power-on load")
    bench.scoreboard.check_equal("loaded repair equals the programmed one", repair.outputs, programmed)
    for macro in (F1, F2):
        status = await repair.repair_status(macro)
        bench.scoreboard.check_equal(f"REPAIR_STATUS.LOADED of macro {macro}", status.loaded, 1)
    result, _, _, _ = await repair.run(RunSettings(algo=0, bg=3, select=ALL), faults)
    bench.scoreboard.check_equal("retest after the power-on load, failing macros", sorted(result.macro_fail), [])
    bench.finish()


@cocotb.test()
async def second_insertion_adds_blank_records(dut):
    """A second insertion on a programmed part: its new fail is allocated beside the fused
    spares, and PROGRAM writes only the blank records that it needs."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    first = fuse_model.blank_states(table)
    first[F2] = SpareState(((True, 5), (False, 0)), ((True, 20), (False, 0)))
    first[F5] = SpareState(((True, 2),), ((True, 0), (False, 0)))
    first[F4] = SpareState((), ((True, 5),))
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(table, first))))
    await power_on_and_load(repair, "load of the first insertion")

    faults = merge(first_insertion(table), second_insertion(table))
    settings = RunSettings(algo=1, bg=0, select=ALL)
    result, verdicts, start, _ = await repair.run(settings, faults)
    for macro in (F2, F5):
        bench.scoreboard.check_equal(f"macro {macro} model verdict", verdicts[macro].repairable, True)
    await repair.check_analyzer(result, verdicts, start)
    before = await stored_image(bench, repair)
    outcome = await program_and_verify(repair)
    changed = sorted(a for a in outcome.stored if outcome.stored[a] != before.get(a, 0))
    bench.scoreboard.check_equal("words written by the second PROGRAM are blank before", all(before.get(a, 0) == 0
                                 for a in changed), True)
    bench.scoreboard.check_equal("records of the second insertion", outcome.programmed, len(changed))
    await power_on_and_load(repair, "load after the second insertion")
    result, _, _, _ = await repair.run(RunSettings(algo=1, bg=1, select=ALL), faults)
    bench.scoreboard.check_equal("retest after the second insertion, failing macros", sorted(result.macro_fail), [])
    bench.finish()


@cocotb.test()
async def conflicts(dut):
    """A fused record that the wanted image would need cleared is a conflict and is left
    alone, the others are programmed, and VERIFY counts the mismatch. A foreign marker
    ends PROGRAM with nothing written."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    chain = fuse_model.chain(table)
    first = fuse_model.blank_states(table)
    first[F0] = SpareState(((True, 10),), ((False, 0),))
    words = fuse_model.image_words(table, first)
    # f0's spare row record loses its parity, so the load leaves the spare free
    row_record = 1 + chain.index(fuse_model.ChainSlot(F0, "row", 0))
    words[row_record] ^= 1 << 31
    await bench.fuse.write_image(dict(enumerate(words)))
    outcome = await power_on_and_load(repair, "load with a bad record")
    bench.scoreboard.check_equal("parity errors of the load", outcome.parity_errors, 1)

    # f0 row 20 with two failing bits needs the spare row, whose record is not blank
    faults = {F0: [stuck(table[F0], 20, 1, 1), stuck(table[F0], 20, 2, 0)], F4: [stuck(table[F4], 9, 6, 1)]}
    result, verdicts, start, _ = await repair.run(RunSettings(algo=1, select=frozenset(faults)), faults)
    await repair.check_analyzer(result, verdicts, start)
    program = await program_and_verify(repair)
    bench.scoreboard.check_equal("conflicts of the model", program.conflicts, 1)
    bench.scoreboard.check_equal("bad record left as it was", (await stored_image(bench, repair))[row_record],
                                 words[row_record])

    # a foreign marker
    await bench.fuse.write(0, 0x1234_5678)
    before = await stored_image(bench, repair)
    pulses = bench.fuse.programs()
    await repair.fuse_command(FUSE_PROGRAM)
    seen = await check_fuse(repair, "PROGRAM with a foreign marker", busy=0, conflict=1, programmed=0)
    bench.log.info("CONFLICTS after a foreign marker: %d", seen.conflicts)
    bench.scoreboard.check_equal("eFuse after PROGRAM with a foreign marker", await stored_image(bench, repair), before)
    bench.scoreboard.check_equal("bits programmed with a foreign marker", bench.fuse.programs(), pulses)
    bench.finish()


@cocotb.test()
async def verify_error_from_a_bit_that_does_not_program(dut):
    """A record bit that does not program: PROGRAM counts the record, VERIFY reports the
    mismatch, and the next load takes the record as blank with a parity error."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    chain = fuse_model.chain(table)
    faults = {F5: [stuck(table[F5], 9, 0, 0, 7)], F2: [stuck(table[F2], 33, 4, 1)]}
    result, verdicts, start, _ = await repair.run(RunSettings(algo=1, select=frozenset(faults)), faults)
    await repair.check_analyzer(result, verdicts, start)

    # the enable bit of every f5 record does not program
    no_program = {1 + k: 1 for k, slot in enumerate(chain) if slot.macro == F5}
    for address, mask in no_program.items():
        await bench.fuse.set_faults(address, no_program=mask)
    outcome = await program_and_verify(repair, no_program=no_program)
    bench.scoreboard.check_equal("model mismatches", fuse_model.verify(table, outcome.stored, repair.wanted())
                                 .mismatches > 0, True)
    load = await power_on_and_load(repair, "load after the failed program")
    bench.scoreboard.check_equal("model parity errors", load.parity_errors > 0, True)
    await bench.fuse.clear()
    bench.finish()


@cocotb.test()
async def corrupted_records_at_load(dut):
    """Records with a wrong parity bit or a reserved bit set are taken as blank and counted,
    the others load; without the marker every record is blank."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    states = fuse_model.blank_states(table)
    states[F0] = SpareState(((True, 33),), ((True, 15),))
    states[F2] = SpareState(((True, 1), (True, 63)), ((False, 0), (True, 31)))
    states[F3] = SpareState(((True, 15), (False, 0)), ((True, 23),))
    words = fuse_model.image_words(table, states)
    words[2] ^= 1 << 31
    words[5] |= 1 << 22
    words[5] ^= 1 << 31
    await bench.fuse.write_image(dict(enumerate(words)))
    outcome = await power_on_and_load(repair, "power-on load with two bad records")
    bench.scoreboard.check_equal("model parity errors", outcome.parity_errors, 2)

    await bench.fuse.write(0, 0)
    await repair.fuse_command(FUSE_LOAD)
    outcome = repair.expect_load(await stored_image(bench, repair))
    repair.check_pins("LOAD without the marker")
    await check_fuse(repair, "LOAD without the marker", busy=0, loaded=1, marker=0, parity_err=0, parity_errors=0)
    bench.scoreboard.check_equal("model outputs without the marker", outcome.states, fuse_model.blank_states(table))
    bench.finish()



@cocotb.test()
async def both_spares_of_a_kind_on_one_row_or_bit(dut):
    """Records that put both spare rows of macro 2 on one row and both spare columns of
    macro 5 on one data bit load as they are, and spare 0 is used: a stuck cell of spare 1
    never fails and one of spare 0 does. The analyzer counts both spares of each pair as
    in use, so macro 2 cannot cover two failing bits of another row, and macro 5 covers
    the fail in its spare column with its free spare row."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    score = bench.scoreboard
    states = fuse_model.blank_states(table)
    states[F2] = SpareState(((True, 5), (True, 5)), ((False, 0), (False, 0)))
    states[F5] = SpareState(((False, 0),), ((True, 71), (True, 71)))
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(table, states))))
    await power_on_and_load(repair, "load of two spares on one row or bit")

    await repair.set_spare_stuck(
        F2, [SpareStuck(False, 1, table[F2].logical(5, 0), 4, 1), SpareStuck(False, 0, table[F2].logical(5, 1), 7, 1)]
    )
    await repair.set_spare_stuck(
        F5, [SpareStuck(True, 1, table[F5].logical(3, 2), 71, 0), SpareStuck(True, 0, table[F5].logical(11, 5), 71, 1)]
    )
    faults = {F2: [stuck(table[F2], 30, 1, 1), stuck(table[F2], 30, 2, 0)]}
    result, verdicts, start, _ = await repair.run(RunSettings(algo=1, bg=1, select=frozenset((F2, F5))), faults)
    cells = {macro: failing_cells(result.fails[macro]) for macro in (F2, F5)}
    score.check_equal("model fails of macro 2 in row 5", sorted(c for c in cells[F2] if c[0] == 5), [(5, 7)])
    score.check_equal("model fails of macro 5", sorted(cells[F5]), [(11, 71)])
    score.check_equal("model verdict of macro 2", verdicts[F2].repairable, False)
    score.check_equal("model new spares of macro 5", (verdicts[F5].rows, verdicts[F5].cols), ((11,), ()))
    await repair.check_analyzer(result, verdicts, start)

    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.expect_soft_repair()
    repair.check_pins("after SOFT_REPAIR")
    result, _, _, _ = await repair.run(RunSettings(algo=0, bg=0, select=frozenset((F5,))))
    score.check_equal("retest of macro 5 after SOFT_REPAIR, failing macros", sorted(result.macro_fail), [])
    await repair.clear_spare_stuck()
    bench.finish()

def programmed_states(table):
    states = fuse_model.blank_states(table)
    states[F0] = SpareState(((True, 10),), ((True, 3),))
    states[F2] = SpareState(((True, 5), (True, 40)), ((True, 20), (False, 0)))
    states[F3] = SpareState(((True, 3), (True, 12)), ((False, 0),))
    states[F4] = SpareState((), ((True, 5),))
    states[F5] = SpareState(((True, 2),), ((True, 0), (True, 71)))
    return states


def check_unchanged(repair, monitor, macros, what):
    for macro in macros:
        repair.bench.scoreboard.check_equal(f"{what}: changes of the repair outputs of macro {macro}",
                                            monitor.changes[macro], [])


def check_ctrl3_reload(repair, monitor, release_cycle, what):
    """Controller 3's stalls stay high until its release and fall only after it, once its
    repair is on the outputs."""
    bench = repair.bench
    for macro in CTRL3_MACROS:
        stall = monitor.stall_of(macro)
        falls = [cycle for cycle, value in stall[1:] if value == 0]
        bench.scoreboard.check_equal(f"{what}: func_stall of macro {macro} high before the release",
                                     any(value == 1 and cycle <= release_cycle for cycle, value in stall), True)
        loaded = [cycle for cycle, state in monitor.changes[macro] if state == repair.outputs[macro].normal()]
        first_fall = min(falls) if falls else None
        first_load = min(loaded) if loaded else None
        bench.log.info("%s: macro %d released at %d, repair at %s, stall low at %s", what, macro, release_cycle,
                       first_load, first_fall)
        bench.scoreboard.check_equal(f"{what}: func_stall of macro {macro} falls after the release",
                                     first_fall is not None and first_fall > release_cycle, True)
        bench.scoreboard.check_equal(f"{what}: repair of macro {macro} reloaded after the release",
                                     first_load is not None and first_load > release_cycle, True)
        bench.scoreboard.check_equal(f"{what}: repair of macro {macro} on its outputs when its stall falls",
                                     None not in (first_fall, first_load) and first_load <= first_fall, True)


@cocotb.test()
async def func_rst_held_through_the_power_on_load(dut):
    """func_rst_n[3] held low through the power-on load: every other macro gets its repair
    and keeps it, controller 3 reloads after its release and stalls until then, and the
    held controller keeps the fuse controller neither busy nor loaded."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(table, programmed_states(table)))))
    expected = programmed_states(table)

    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    set_func_rst(dut, 0)
    await bench.clk_cycles(6)
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    dut.rst_n.value = 1
    set_func_rst(dut, 0xF7)
    bench.forget_settings()
    access = cocotb.start_soon(bench.reg.access(Reg.FUSE_STATUS))
    others = [m for m in repair.spared if m not in CTRL3_MACROS]
    await repair.wait_loaded(others)
    status, _ = await access
    bench.scoreboard.check_equal("register access right after the power-on reset",
                                 status in (RegStatus.READY, RegStatus.ABORTED), True)
    for macro in others:
        repair.outputs[macro] = expected[macro]
    repair.check_pins("controller 3 held, others loaded")
    monitor = PinMonitor(repair)
    monitor.start()
    status = await repair.fuse_status()
    bench.scoreboard.check_equal("FUSE_STATUS.BUSY with controller 3 held", status.busy, 0)
    bench.scoreboard.check_equal("FUSE_STATUS.LOADED with controller 3 held", status.loaded, 0)
    for macro in CTRL3_MACROS:
        bench.scoreboard.check_equal(f"func_stall of macro {macro} while held", repair.bench.func.stall(macro), 1)
    await bench.clk_cycles(500)

    await FallingEdge(dut.clk)
    release = bench.cycle()
    set_func_rst(dut, 0xFF)
    await repair.wait_loaded()
    for macro in CTRL3_MACROS:
        repair.outputs[macro] = expected[macro]
    repair.check_pins("after controller 3's reload")
    check_ctrl3_reload(repair, monitor, release, "held through the power-on load")
    check_unchanged(repair, monitor, others, "held through the power-on load")
    monitor.stop()
    await check_fuse(repair, "after controller 3's reload", busy=0, loaded=1, marker=1)
    bench.finish()


@cocotb.test()
async def func_rst_pulsed_in_a_load(dut):
    """func_rst_n[3] pulsed at several points of a LOAD and of a power-on load: the other
    controllers' repair outputs never change, controller 3 is reloaded after the pulse."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(table, programmed_states(table)))))
    await power_on_and_load(repair, "power-on load")
    others = [m for m in repair.spared if m not in CTRL3_MACROS]
    count = records(repair) + 1

    points = ((1, 0, False), (count // 2, 0, False), (count, 0, False), (count, 8, False), (count // 2, 0, True))
    for reads_before, extra, power_on in points:
        what = f"pulse {extra} cycles after {reads_before} fuse reads of a {'power-on load' if power_on else 'LOAD'}"
        monitor = PinMonitor(repair)
        monitor.start()
        first = bench.fuse.reads()
        command = None
        if power_on:
            await repair.power_on()
        else:
            command = cocotb.start_soon(bench.reg.write(Reg.FUSE_CMD, FUSE_LOAD))
        while bench.fuse.reads() - first < reads_before:
            await FallingEdge(dut.clk)
        if extra:
            await bench.clk_cycles(extra)
        await Timer(700, unit="ps")
        set_func_rst(dut, 0xF7)
        await bench.clk_cycles(3)
        await FallingEdge(dut.clk)
        release = bench.cycle()
        set_func_rst(dut, 0xFF)
        if command is not None:
            await command
        await repair.wait_loaded()
        await repair.wait_fuse_idle()
        repair.check_pins(what)
        if not power_on:
            check_unchanged(repair, monitor, others, what)
        check_ctrl3_reload(repair, monitor, release, what)
        monitor.stop()
    await check_fuse(repair, "after the pulses", busy=0, loaded=1, marker=1)
    bench.finish()


@cocotb.test()
async def rst_n_in_functional_traffic(dut):
    """rst_n alone while the owners read and write repaired rows and columns keeps every
    repair output and loaded flag, reads no fuse, and stalls no owner; a functional access
    and a register access in the first cycle after the reset ends complete."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(table, programmed_states(table)))))
    await power_on_and_load(repair, "power-on load")
    states = programmed_states(table)
    # words in repaired rows and columns
    targets = [(F0, table[F0].logical(10, 0)), (F2, table[F2].logical(40, 1)), (F5, table[F5].logical(2, 5)),
               (F1, 7)]
    for index, (macro, address) in enumerate(targets):
        await bench.func.write(macro, address, 0x5A5A_0000 + index)

    monitor = PinMonitor(repair)
    monitor.start()
    reads = bench.fuse.reads()
    stop = []

    async def traffic():
        count = 0
        while not stop:
            macro, address = targets[count % len(targets)]
            value = (0x1000 + count) & repair.mtable[macro].width_mask
            await bench.func.write(macro, address, value)
            _, seen = await bench.func.read(macro, address)
            bench.scoreboard.check_equal(f"functional read-back of macro {macro} word {address}", seen, value)
            count += 1
        return count

    task = cocotb.start_soon(traffic())
    await bench.clk_cycles(40)
    await FallingEdge(dut.clk)
    await Timer(900, unit="ps")
    dut.rst_n.value = 0
    await bench.clk_cycles(5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.forget_settings()
    access = cocotb.start_soon(bench.reg.access(Reg.FUSE_STATUS))
    held = await bench.func.write(F3, table[F3].logical(3, 0), 0x77)
    bench.scoreboard.check_equal("functional write right after rst_n held", held, 0)
    await bench.clk_cycles(60)
    stop.append(True)
    done = await task
    status, _ = await access
    bench.scoreboard.check_equal("register access right after rst_n", status in (RegStatus.READY, RegStatus.ABORTED),
                                 True)
    bench.log.info("%d functional write and read pairs around rst_n", done)

    for macro in repair.spared:
        bench.scoreboard.check_equal(f"repair outputs of macro {macro} across rst_n", monitor.changes[macro], [])
    bench.scoreboard.check_equal("fuse reads after rst_n alone", bench.fuse.reads(), reads)
    bench.scoreboard.check_equal("func_stall changes across rst_n", monitor.stall[1:], [])
    monitor.stop()
    repair.outputs = states
    repair.check_pins("after rst_n")
    status = await repair.fuse_status()
    bench.scoreboard.check_equal("FUSE_STATUS.LOADED after rst_n", status.loaded, 1)
    bench.scoreboard.check_equal("FUSE_STATUS.BUSY after rst_n", status.busy, 0)
    for macro in (F0, F3):
        seen = await repair.repair_status(macro)
        bench.scoreboard.check_equal(f"REPAIR_STATUS.LOADED of macro {macro} after rst_n", seen.loaded, 1)
        bench.scoreboard.check_equal(f"REPAIR_STATUS.DONE of macro {macro} after rst_n", seen.done, 0)
    bench.finish()


# a write that reached the core row would leave a defined word there, which only a
# four-state simulator tells from the unwritten word
@cocotb.test()
@four_state_only("the core word under the spare row is checked to be X after the write")
async def access_after_func_rst(dut):
    """A functional write in the first cycle after func_rst_n[3] ends waits for the reload
    and lands in the spare row; a register access at the same time completes."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(table, programmed_states(table)))))
    await power_on_and_load(repair, "power-on load")
    address = table[F3].logical(12, 2)
    await bench.faults.forget(F3)

    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    set_func_rst(dut, 0xF7)
    await bench.clk_cycles(4)
    await FallingEdge(dut.clk)
    await Timer(700, unit="ps")
    set_func_rst(dut, 0xFF)
    access = cocotb.start_soon(bench.reg.access(Reg.REPAIR_STATUS))
    held = await bench.func.write(F3, address, 0xABCDEF)
    bench.log.info("functional write after func_rst_n[3] held %d cycles", held)
    bench.scoreboard.check_equal("write after func_rst_n[3] waited for the reload", held > 0, True)
    bench.scoreboard.check_equal("core word under the spare row after the write", await bench.faults.peek(F3, address),
                                 None)
    _, value = await bench.func.read(F3, address)
    bench.scoreboard.check_equal("read-back through the spare row", value, 0xABCDEF)
    status, _ = await access
    bench.scoreboard.check_equal("register access right after func_rst_n[3]", status, RegStatus.READY)
    repair.check_pins("after func_rst_n[3]")
    bench.finish()


@cocotb.test()
async def refusals(dut):
    """START and FUSE_CMD while the fuse controller is busy are refused with FUSE_BUSY, a
    FUSE_CMD during a run with RUN_ACTIVE, and a FUSE_CMD value other than 1 to 4 with
    BAD_VALUE; each refusal changes nothing else."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    for value in (0, 5, 7):
        await bench.reg.write(Reg.FUSE_CMD, value, expect=RegStatus.ERROR)
        bench.scoreboard.check_equal(f"ERR after FUSE_CMD {value}", await repair.take_err(), ERR_BAD_VALUE)

    # a long PROGRAM: every spare in use on the outputs and a blank eFuse
    states = programmed_states(table)
    await bench.fuse.write_image(dict(enumerate(fuse_model.image_words(table, states))))
    await repair.fuse_command(FUSE_LOAD)
    repair.expect_load(await stored_image(bench, repair))
    repair.check_pins("LOAD of every record")
    await bench.fuse.clear()
    expected = fuse_model.program(table, {}, repair.wanted())
    pulses = bench.fuse.programs()
    await bench.reg.write(Reg.FUSE_CMD, FUSE_PROGRAM)
    await bench.reg.write(Reg.RUN_CTRL, 1, expect=RegStatus.ERROR)
    busy_at_start = bench.fuse.programs() - pulses < len(expected.pulses)
    await bench.reg.write(Reg.FUSE_CMD, FUSE_VERIFY, expect=RegStatus.ERROR)
    busy_at_cmd = bench.fuse.programs() - pulses < len(expected.pulses)
    bench.scoreboard.check_equal("PROGRAM still running at the refused START and FUSE_CMD",
                                 (busy_at_start, busy_at_cmd), (True, True))
    bench.scoreboard.check_equal("ERR after START and FUSE_CMD in PROGRAM", await repair.take_err(), ERR_FUSE_BUSY)
    bench.scoreboard.check_equal("RUN_STATUS after the refused START", await bench.reg.read(Reg.RUN_STATUS) & 1, 0)
    await repair.wait_fuse_idle()
    await check_fuse(repair, "PROGRAM after the refusals", conflict=0, programmed=expected.programmed)
    bench.scoreboard.check_equal("fuse bits programmed", bench.fuse.programs() - pulses, len(expected.pulses))

    # FUSE_CMD during a long run, then ABORT
    await bench.prepare(RunSettings(algo=0, bg=4, select=frozenset({F5})))
    await bench.start_run()
    reads = bench.fuse.reads()
    for command in (FUSE_LOAD, FUSE_SOFT_REPAIR, FUSE_PROGRAM, FUSE_VERIFY):
        await bench.reg.write(Reg.FUSE_CMD, command, expect=RegStatus.ERROR)
        bench.scoreboard.check_equal(f"ERR after FUSE_CMD {command} in a run", await repair.take_err(), ERR_RUN_ACTIVE)
    bench.scoreboard.check_equal("run still active", await bench.reg.read(Reg.RUN_STATUS) & 1, 1)
    bench.scoreboard.check_equal("fuse reads of the refused commands", bench.fuse.reads(), reads)
    repair.check_pins("after the refused commands")
    await bench.reg.write(Reg.RUN_CTRL, 2)
    await bench.wait_done(max_cycles=2000)
    await bench.fuse.clear()
    bench.finish()


@cocotb.test()
async def results_cleared(dut):
    """An analyzer result stays until a START that selects its macro, an ABORT or rst_n; a
    SOFT_REPAIR with no result done leaves every repair output as it is."""
    bench, repair = await bring_up(dut)
    table = repair.mtable
    faults = {F0: [stuck(table[F0], 10, b, 1) for b in (3, 4)], F2: [stuck(table[F2], r, 7, 0) for r in (1, 2, 3)]}
    result, verdicts, start, _ = await repair.run(RunSettings(algo=1, select=frozenset(faults)), faults)
    await repair.check_analyzer(result, verdicts, start)
    kept = await repair.repair_status(F2, full=True)

    # a long run of f5 alone
    await bench.prepare(RunSettings(algo=0, bg=4, select=frozenset({F5})))
    await bench.start_run()
    seen = await repair.repair_status(F2, full=True)
    bench.scoreboard.check_equal("result of f2 during a run that does not select it", seen.word, kept.word)
    bench.scoreboard.check_equal("allocation of f2 during that run", seen.alloc(table[F2]), kept.alloc(table[F2]))
    seen = await repair.repair_status(F5)
    bench.scoreboard.check_equal("REPAIR_STATUS.DONE of f5 in its run", seen.done, 0)
    await bench.reg.write(Reg.RUN_CTRL, 2)
    await bench.wait_done(max_cycles=2000)
    seen = await repair.repair_status(F5)
    bench.scoreboard.check_equal("REPAIR_STATUS.DONE of f5 after ABORT", seen.done, 0)
    bench.scoreboard.check_equal("UNREPAIRABLE0 bit of f5 after ABORT", (await repair.unrepairable())[0] >> F5 & 1, 0)
    seen = await repair.repair_status(F2)
    bench.log.info("f2 after an ABORT of a run that did not select it: %s", seen)

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.clk_cycles(4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.forget_settings()
    for macro in (F0, F2):
        seen = await repair.repair_status(macro)
        bench.scoreboard.check_equal(f"REPAIR_STATUS.DONE of macro {macro} after rst_n", seen.done, 0)
        bench.scoreboard.check_equal(f"REPAIR_STATUS.REPAIRABLE of macro {macro} after rst_n", seen.repairable, 0)
    bench.scoreboard.check_equal("UNREPAIRABLE0 after rst_n", (await repair.unrepairable())[0], 0)
    repair.results = {}
    await repair.fuse_command(FUSE_SOFT_REPAIR)
    repair.check_pins("SOFT_REPAIR with no result done")
    bench.finish()
