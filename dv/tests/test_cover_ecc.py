import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

from env.ecc import ECC_CLEAR, EccRegs, Op  # noqa: E402
from env.faults import Fault, FaultKind  # noqa: E402
from model import ECC_INJECT1, ECC_INJECT2, ECC_RAW, ECC_THROUGH, RunSettings, ecc  # noqa: E402
from model.ecc_record import ErrorRecord, RecordBank, replay  # noqa: E402
from test_ecc import bring_up, entries_of, expect, macro_index, run_checked, stuck  # noqa: E402
from test_ecc_func import F0, F1, Owner, bring_up_safety, inverting  # noqa: E402
from test_online import apb_write_when  # noqa: E402

ALGO_MARCH_CM = 0
ALGO_MARCH_X = 1
BG_SOLID = 0
SMALL_LOG = 8


def toplevel():
    return os.environ.get("COCOTB_TOPLEVEL", "")


def cell_cases(table, macro):
    """Stuck cells on five words of an ECC entry, each named by what it does to a read that
    expects data 0 under a solid background, whose injection sits on raw bit 0 (and bit 1 in
    double injection). Data bit 0 has column 0b111, the check bits 0, 1 and 2 together."""
    config = table[macro]
    d = config.data_width
    ones = {
        # data bit 0 with check bits 0 and 1 has the syndrome of check bit 2, so through mode
        # corrects the wrong bit
        1: (0, d, d + 1),
        # with check bit 2 as well it is a code word of other data, class none
        2: (0, d, d + 1, d + 2),
        # single injection adds data bit 0 to these two, as in word 1
        3: (d, d + 1),
    }
    # cells at 0 that undo an injection on raw bit 0, and on bits 0 and 1
    zeros = {4: (0,), 5: (0, 1)}
    faults = [stuck(config, row, bit, 1) for row, bits in ones.items() for bit in bits]
    faults += [stuck(config, row, bit, 0) for row, bits in zeros.items() for bit in bits]
    return faults


@cocotb.test()
async def entry_classes_of_each_mode(dut):
    """Through mode and single and double injection under March X with a solid background,
    on two ECC entries with stuck cells chosen from the code so that a read of data 0 is
    corrected at the wrong bit, reads a code word of other data, or has an injected bit
    undone by its cell: the log entry by entry against the model, which must give a
    corrected fail and a class none fail in through mode, a class none and a corrected fail
    in single injection, and a class none and a corrected entry in double injection.
    Reads of data 1 meet other classes, info entries among them."""
    if toplevel() != "gmb_tb_prod":
        pytest.skip("a test of the production build")
    bench, repair = await bring_up(dut)
    if bench.log_depth <= SMALL_LOG:
        pytest.skip(f"LOG_DEPTH {bench.log_depth}: a test of the full log")
    table = bench.mtable
    macros = [macro_index(bench, name) for name in ("e8", "e64")]
    faults = {macro: cell_cases(table, macro) for macro in macros}
    wanted = {
        ECC_THROUGH: {(ecc.CLASS_CORRECTED, 0), (ecc.CLASS_NONE, 0)},
        ECC_INJECT1: {(ecc.CLASS_CORRECTED, 0), (ecc.CLASS_NONE, 0)},
        ECC_INJECT2: {(ecc.CLASS_CORRECTED, 0), (ecc.CLASS_NONE, 0)},
    }
    for mode, kinds in wanted.items():
        settings = RunSettings(algo=ALGO_MARCH_X, bg=BG_SOLID, row_first=0, row_last=7, select=frozenset(macros),
                               ecc=mode)
        result, _ = await run_checked(bench, repair, settings, faults, "stuck cells from the code", pins=True)
        for macro in macros:
            entries = entries_of(result, {macro})
            seen = {(e.ecc_class, e.info) for e in entries}
            expect(bench, f"mode {mode}, macro {macro}: entries {sorted(kinds)} among {sorted(seen)}", kinds <= seen)
            if mode != ECC_INJECT2:
                expect(bench, f"mode {mode}, macro {macro}: failing data bits in the corrected entries",
                       any(e.fail_bits for e in entries if e.ecc_class == ecc.CLASS_CORRECTED))
    bench.finish()


@cocotb.test()
async def raw_mode_log_stop(dut):
    """Raw mode under March C- on e8 with a check bit stuck at 1 in 16 words, so that their
    r0 reads fill the small log many times over and the run stops and resumes while the log
    is drained: the log entry by entry against the model, and the spare column taken."""
    if toplevel() != "gmb_tb_prod":
        pytest.skip("a test of the production build")
    bench, repair = await bring_up(dut)
    if bench.log_depth > SMALL_LOG:
        pytest.skip(f"LOG_DEPTH {bench.log_depth}: a test of the small log")
    macro = macro_index(bench, "e8")
    config = bench.mtable[macro]
    faults = {macro: [Fault(FaultKind.STUCK, address, config.width - 1, value=1)
                      for address in bench.addresses(macro)[::4]]}
    settings = RunSettings(algo=ALGO_MARCH_CM, bg=BG_SOLID, select=frozenset({macro}), ecc=ECC_RAW)
    result, verdicts, start, stopped = await repair.run(settings, faults)
    await repair.check_analyzer(result, verdicts, start)
    entries = entries_of(result, {macro})
    expect(bench, f"more than twice LOG_DEPTH {bench.log_depth} entries ({len(entries)})",
           len(entries) > 2 * bench.log_depth)
    expect(bench, "repairable with the spare column", verdicts[macro].repairable and verdicts[macro].cols)
    bench.scoreboard.check_equal("RUN_STATUS.STOPPED seen during the run", stopped > 0, True)
    bench.finish()


@cocotb.test()
async def clear_with_same_cycle_events(dut):
    """Safety build: one corrected event of controller 0, then a corrected and an
    uncorrectable event whose flags rise in one cycle, with ECC_CLEAR written over APB at
    every offset around the pair. For one fixed skew between the clear and the events, the
    same for every offset and within the bound of the specification, each record read back
    is the model's, in which the events reaching the record in the cycle of the clear are
    counted in the cleared record, the uncorrectable one is the first event and the other
    sets OVERFLOW. The sweep must run from the pair kept without the first event to nothing
    kept."""
    if toplevel() != "gmb_tb_safety":
        pytest.skip("a test of the safety build")
    bench = await bring_up_safety(dut)
    rng = bench.rng
    owner = Owner(bench)
    regs = EccRegs(bench, apb=True)
    single, double, lone = 3, 9, 21
    words = {F0: {single: rng.getrandbits(32), lone: rng.getrandbits(32)}, F1: {double: rng.getrandbits(8)}}
    faults = {F0: inverting(bench, F0, single, words[F0][single], [5])
              + inverting(bench, F0, lone, words[F0][lone], [33]),
              F1: inverting(bench, F1, double, words[F1][double], [2, 10])}
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")
    await regs.clear(1)
    owner.bank.step(clear=1)

    # F1 has the longer path, so it reads one cycle ahead of F0
    outcomes = []
    apart = []
    span = bench.link_stages + 16
    for offset in range(-4, span):
        await regs.clear(1)
        await bench.clk_cycles(8)
        await FallingEdge(dut.clk)
        base = bench.cycle() + 30
        clear_task = cocotb.start_soon(apb_write_when(bench, base + offset, ECC_CLEAR, 1))
        owner.step_now([Op(F0, read_addr=lone)])
        await FallingEdge(dut.clk)
        owner.driver.release_now()
        while bench.cycle() < base - 1:
            await FallingEdge(dut.clk)
        owner.step_now([Op(F1, read_addr=double)])
        await FallingEdge(dut.clk)
        owner.step_now([Op(F0, read_addr=single)])
        await FallingEdge(dut.clk)
        owner.driver.release_now()
        ready = await clear_task
        flags = list(owner.events)
        await owner.finish(f"clear at offset {offset}", check_records=False)
        seen = ErrorRecord.from_words(*await regs.words(0))
        outcomes.append((offset, ready, flags, seen))
        pair = [(cycle, event) for cycle, event in flags if event.addr != lone]
        if len(pair) != 2 or pair[0][0] != pair[1][0]:
            apart.append(offset)
        bench.log.debug("offset %d: clear ready at %d, flags %s, %s", offset, ready, flags, seen)

    bench.scoreboard.check_equal("model: offsets whose pair of flags is not in one cycle", apart, [])
    fits = []
    for skew in range(-10, span + 30):
        if all(replay(RecordBank.for_table(bench.mtable), flags, [(ready, 1)], skew=skew)[0] == seen
               for _, ready, flags, seen in outcomes):
            fits.append(skew)
    kept = [(o[0], o[3].corrected, o[3].uncorrectable) for o in outcomes]
    bench.log.info("counts kept by offset %s, skews that fit every outcome %s", kept, fits)
    if not fits:
        bench.scoreboard.error(f"no single skew between the clear and the events explains every outcome: "
                               f"{[(o[0], o[3]) for o in outcomes]}")
    low, high = -1, bench.link_stages + 7
    if fits and not any(low <= skew <= high for skew in fits):
        bench.scoreboard.error(f"skews {fits} outside {low} to {high}")
    pair_only = [replay(RecordBank.for_table(bench.mtable),
                        [(cycle, event) for cycle, event in flags if event.addr != lone])[0]
                 for _, _, flags, _ in outcomes]
    bench.scoreboard.check_equal("model: the pair alone makes an uncorrectable first event and OVERFLOW",
                                 all(r.valid and r.overflow and r.cls == ecc.CLASS_UNCORRECTABLE and r.macro == F1
                                     for r in pair_only), True)
    found = [offset for (offset, _, _, seen), record in zip(outcomes, pair_only) if seen == record]
    bench.scoreboard.check_equal("the pair kept without the first event at some offset", bool(found), True)
    bench.scoreboard.check_equal("nothing kept at the last offsets", outcomes[-1][3], ErrorRecord())
    await bench.set_faults({})
    bench.finish()
