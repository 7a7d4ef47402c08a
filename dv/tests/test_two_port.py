import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cocotb  # noqa: E402

from env import Bench  # noqa: E402
from env.faults import TWO_PORT_KINDS, Fault, FaultKind, random_faults  # noqa: E402
from env.program import program  # noqa: E402
from env.two_port import (  # noqa: E402
    COUPLING_KINDS,
    DECODER_KINDS,
    PORT_KINDS,
    SINGLE_PORT_KINDS,
    inside_indices,
    pair_fault,
    spread_indices,
    up_order,
    wrap_indices,
)
from model import MARCH_CM, RunSettings  # noqa: E402

TABLE = "twoport"
ALL = frozenset(range(6))
TWO_PORT = frozenset({0, 2, 3, 4, 5})
SINGLE_PORT = 1
CTRL0 = frozenset({0, 1, 2})
MARCH_CM_ALGO = 0
MARCH_X_ALGO = 1
ALGO_PROG = 2
ALGO_2P = 3


async def bring_up(dut, watchdog_cycles=2_000_000):
    bench = Bench(dut, TABLE, watchdog_cycles=watchdog_cycles)
    await bench.start()
    return bench


async def load_programs(bench, programs):
    for ctrl, words in programs.items():
        await bench.load_program(ctrl, words)
    return {ctrl: list(words) for ctrl, words in programs.items()}


async def check(bench, settings, faults=None):
    """One run compared with the model, drained during the run when a log would fill."""
    predicted = bench.predict(settings, faults)
    if max(len(entries) for entries in predicted.logs.values()) < bench.log_depth:
        result, _ = await bench.run_and_check(settings, faults=faults)
    else:
        result, _, _ = await bench.run_with_drain(settings, faults=faults, gap_cycles=(50, 400), burst=(4, 10))
    return result


def concurrent_entries(result):
    return [entry for entry in result.entries() if entry.concurrent]


@cocotb.test()
async def march_algorithms(dut):
    """March C-, March X and the two-port March C- on every macro, in both orders, up and
    down, over whole macros and a row range, and under a budget that the second weight
    fills."""
    bench = await bring_up(dut)
    runs = (
        RunSettings(algo=MARCH_CM_ALGO, bg=1, select=ALL),
        RunSettings(algo=MARCH_X_ALGO, bg=3, col_fast=True, either_down=True, select=ALL),
        RunSettings(algo=ALGO_2P, bg=0, select=ALL),
        RunSettings(algo=ALGO_2P, bg=2, col_fast=True, either_down=True, select=ALL),
        RunSettings(algo=ALGO_2P, bg=1, row_first=3, row_last=9, either_down=True, select=ALL),
        RunSettings(algo=ALGO_2P, bg=3, budget=14, row_first=40, row_last=47, select=ALL),
    )
    for settings in runs:
        result, _ = await bench.run_and_check(settings)
        assert not result.entries(), "the model logs fails on good macros"
    weights = {index: lane.effective_weight for index, lane in result.lanes.items()}
    assert weights == {0: 8, 1: 4, 2: 14, 3: 14, 4: 4, 5: 6}, weights
    bench.finish()


@cocotb.test()
async def mixed_ports_one_controller(dut):
    """ALGO 3 over the two-port and single-port macros of controller 0 with faults: the
    single-port lane runs exactly March C- and is charged its weight."""
    bench = await bring_up(dut)
    mtable = bench.mtable
    for col_fast in (False, True):
        settings = RunSettings(algo=ALGO_2P, bg=1, col_fast=col_fast, row_first=0, row_last=11, select=CTRL0)
        faults = {}
        for macro in sorted(CTRL0):
            addresses = [addr for _, _, addr in up_order(mtable[macro], settings)]
            faults[macro] = random_faults(bench.rng, mtable[macro], 3, addresses, kinds=SINGLE_PORT_KINDS[:-1])
        result = await check(bench, settings, faults)

        alone = bench.predict(replace(settings, algo=MARCH_CM_ALGO, select=frozenset({SINGLE_PORT})), faults)
        offset = result.lanes[SINGLE_PORT].start - alone.lanes[SINGLE_PORT].start
        own = [e for e in result.entries() if e.macro == SINGLE_PORT]
        assert [replace(e, stamp=e.stamp - offset) for e in own] == alone.entries()
        assert result.plans[SINGLE_PORT].length == alone.plans[SINGLE_PORT].length
        assert not any(e.macro == SINGLE_PORT for e in concurrent_entries(result))
        assert result.lanes[SINGLE_PORT].effective_weight == mtable[SINGLE_PORT].weight
        assert result.lanes[0].effective_weight == mtable[0].weight_concurrent
    bench.finish()


def port_fault_setup(bench, kind, settings):
    """On every two-port macro one port fault inside a run of the order and one at a wrap
    (two inside on a macro of column mux 1), each on neighbours of the order."""
    faults = {}
    for macro in sorted(TWO_PORT):
        config = bench.mtable[macro]
        positions = up_order(config, settings)
        wraps = wrap_indices(positions, settings.col_fast)
        inside = spread_indices(bench.rng, inside_indices(positions, settings.col_fast), 2 if not wraps else 1)
        chosen = inside + ([bench.rng.choice(wraps)] if wraps else [])
        faults[macro] = [pair_fault(bench.rng, kind, config, positions, index) for index in chosen]
    return faults


@cocotb.test()
async def port_faults(dut):
    """Port read and port write disturbs on neighbours of the row-fast and the column-fast
    order, inside a run and at a wrap: March C- logs nothing, the two-port March C- logs
    exactly the model's entries."""
    bench = await bring_up(dut)
    for kind in PORT_KINDS:
        for col_fast in (False, True):
            settings = RunSettings(algo=ALGO_2P, bg=bench.rng.randrange(4), col_fast=col_fast, row_first=0,
                                   row_last=5, select=ALL)
            faults = port_fault_setup(bench, kind, settings)
            result = await check(bench, settings, faults)
            found = {e.macro for e in result.entries()}
            assert found == TWO_PORT, f"kind {kind}: the model finds the faults of macros {sorted(found)} only"
            if kind == PORT_KINDS[0]:
                assert all(e.concurrent for e in result.entries())

            march_cm = replace(settings, algo=MARCH_CM_ALGO)
            result = await check(bench, march_cm, faults)
            assert not result.entries(), "March C- sensitizes a port fault in the model"
    bench.finish()


@cocotb.test()
async def neighbour_couplings_and_decoders(dut):
    """Coupling and decoder faults on neighbours of the order under the two-port March C-,
    where the concurrent read of the victim meets the write of the aggressor."""
    bench = await bring_up(dut)
    for col_fast in (False, True):
        for kinds in (COUPLING_KINDS, DECODER_KINDS):
            settings = RunSettings(algo=ALGO_2P, bg=bench.rng.randrange(6), walk_passes=2, col_fast=col_fast,
                                   either_down=bench.rng.random() < 0.5, row_first=8, row_last=13, select=ALL)
            faults = {}
            for macro in sorted(TWO_PORT):
                config = bench.mtable[macro]
                positions = up_order(config, settings)
                chosen = spread_indices(bench.rng, list(range(len(positions) - 1)), 3)
                faults[macro] = [
                    pair_fault(bench.rng, bench.rng.choice(kinds), config, positions, index) for index in chosen
                ]
            result = await check(bench, settings, faults)
            assert result.entries(), f"kinds {kinds}: the model predicts no fail"
    bench.finish()


@cocotb.test()
async def walking_backgrounds_good(dut):
    """Walking 1 and walking 0 under the two-port March C- on good macros log nothing."""
    bench = await bring_up(dut)
    for bg, passes, col_fast in ((4, 3, False), (5, 2, True), (4, 0, True)):
        row_last = 3 if passes else 0
        settings = RunSettings(algo=ALGO_2P, bg=bg, walk_passes=passes, col_fast=col_fast, row_last=row_last,
                               select=TWO_PORT if passes else frozenset({0, 5}))
        result, _ = await bench.run_and_check(settings)
        assert not result.entries()
    bench.finish()


@cocotb.test()
async def single_port_kinds(dut):
    """Every fault kind of a single-port macro on the two-port macros, under March C- and the
    two-port March C-."""
    bench = await bring_up(dut)
    for algo, col_fast in ((ALGO_2P, False), (MARCH_CM_ALGO, True), (ALGO_2P, True)):
        settings = RunSettings(algo=algo, bg=bench.rng.randrange(4), col_fast=col_fast, row_first=20,
                               row_last=25, select=ALL)
        faults = {}
        for macro in sorted(ALL):
            config = bench.mtable[macro]
            addresses = [addr for _, _, addr in up_order(config, settings)]
            kinds = SINGLE_PORT_KINDS[:-1] if macro in TWO_PORT else (FaultKind.STUCK,)
            faults[macro] = random_faults(bench.rng, config, 4, addresses, kinds=kinds)
        result = await check(bench, settings, faults)
        assert result.entries()
    bench.finish()


@cocotb.test()
async def retention_and_pauses(dut):
    """A loaded program with concurrent reads and pauses, with retention cells that the
    concurrent read of the next position finds after the long pause."""
    bench = await bring_up(dut)
    retention = 3000
    words = program("up(w0) pause(6000) up(r0,w1:r0) pause(10) down(r1,w0:r1) either(r0)")
    programs = await load_programs(bench, {0: words, 1: words})
    settings = RunSettings(algo=ALGO_PROG, bg=0, row_last=2, select=ALL, programs=programs)
    faults = {}
    for macro in sorted(TWO_PORT):
        positions = up_order(bench.mtable[macro], settings)
        faults[macro] = [Fault(FaultKind.RETENTION, positions[1][2], 0, value=1, cycles=retention)]
    result = await check(bench, settings, faults)
    assert {e.macro for e in concurrent_entries(result)} == TWO_PORT
    bench.finish()


@cocotb.test()
async def loaded_programs(dut):
    """Programs with concurrent reads of both polarities loaded as words, reads of positions
    not yet written, walking backgrounds over passes, and the second weight charged to one
    controller only."""
    bench = await bring_up(dut)
    cases = (
        # every concurrent read passes on a good macro
        ("either(w1) up(r1,w0:r1,r0) down(r0,w1:r0,r1) up(r1,w0:r1) either(r0)",
         "up(w0) up(r0,w1) down(r1,w0,r0)",
         dict(bg=1, row_first=5, row_last=12), 20),
        # the first element reads positions not yet written by the pass
        ("up(w0:r1) pause(3) down(r0,w1:r1,r1)", "up(w1:r0) either(r1)",
         dict(bg=4, walk_passes=2, row_first=0, row_last=1, col_fast=True), 0xFFFF),
        ("down(w1) pause(0) up(r1,w0:r1,w1:r1) down(w0:r1,r0) either(r0,w1:r0)",
         "either(w0) up(r0,w1:r0) either(r1)",
         dict(bg=2, row_first=62, row_last=63, either_down=True), 12),
    )
    for ctrl0, ctrl1, fields, budget in cases:
        programs = await load_programs(bench, {0: program(ctrl0), 1: program(ctrl1)})
        settings = RunSettings(algo=ALGO_PROG, budget=budget, select=ALL, programs=programs, **fields)
        faults = {}
        for macro in sorted(ALL):
            config = bench.mtable[macro]
            addresses = [addr for _, _, addr in up_order(config, settings)]
            if addresses:
                faults[macro] = random_faults(bench.rng, config, 2, addresses, kinds=SINGLE_PORT_KINDS[:-1])
        result = await check(bench, settings, faults)
    bench.finish()


@cocotb.test()
async def ranges_of_one_and_two(dut):
    """Ranges of one row: one position on the macro of column mux 1, two on the macro of
    column mux 2; and ranges of two rows. Stuck cells on every position read."""
    bench = await bring_up(dut)
    for first, last, col_fast in ((7, 7, False), (7, 7, True), (30, 31, False), (63, 63, True)):
        settings = RunSettings(algo=ALGO_2P, bg=1, col_fast=col_fast, row_first=first, row_last=last,
                               either_down=bench.rng.random() < 0.5, select=ALL)
        faults = {}
        for macro in sorted(ALL):
            config = bench.mtable[macro]
            positions = up_order(config, settings)
            faults[macro] = [
                Fault(FaultKind.STUCK, addr, bench.rng.randrange(config.width), value=bench.rng.randint(0, 1))
                for _, _, addr in positions[:2]
            ]
        result = await check(bench, settings, faults)
        if (first, last) == (7, 7):
            assert not any(e.macro == 0 for e in concurrent_entries(result))
    bench.finish()


def random_program(rng):
    """A program of 2 to 6 elements that starts with a write of every position, with
    concurrent reads of either polarity on some of its writes."""
    ops = ["r0", "r1", "w0", "w1", "w0:r0", "w0:r1", "w1:r0", "w1:r1"]
    elements = [f"{rng.choice(['up', 'down', 'either'])}({rng.choice(['w0', 'w1', 'w0:r1', 'w1:r0'])})"]
    for _ in range(rng.randint(1, 5)):
        if rng.random() < 0.15:
            elements.append(f"pause({rng.randint(0, 40)})")
        else:
            body = ",".join(rng.choice(ops) for _ in range(rng.randint(1, 4)))
            elements.append(f"{rng.choice(['up', 'down', 'either'])}({body})")
    return " ".join(elements)


@cocotb.test()
async def random_runs(dut):
    """Random algorithms, settings and faults of every kind, port kinds included, over short
    row ranges. A draw whose log would exceed one and a half logs of a controller is drawn
    again, because a drain through the registers takes about 13,000 clk cycles an entry."""
    bench = await bring_up(dut, watchdog_cycles=6_000_000)
    rng = bench.rng
    runs = 0
    while runs < 6:
        algo = rng.choice((MARCH_CM_ALGO, MARCH_X_ALGO, ALGO_PROG, ALGO_2P, ALGO_2P))
        programs = None
        if algo == ALGO_PROG:
            texts = {ctrl: random_program(rng) for ctrl in bench.table.ctrls()}
            bench.log.info("programs %s", texts)
            programs = {ctrl: program(text) for ctrl, text in texts.items()}
        first = rng.randrange(64)
        settings = RunSettings(
            algo=algo, bg=rng.randrange(6), walk_passes=rng.randint(1, 2), col_fast=rng.random() < 0.5,
            either_down=rng.random() < 0.5, row_first=first, row_last=first + rng.randint(0, 3),
            budget=rng.choice((0xFFFF, 16, 9)), select=frozenset(m for m in ALL if rng.random() < 0.8) or ALL,
            programs=programs,
        )
        faults = {}
        for macro in sorted(settings.select):
            config = bench.mtable[macro]
            addresses = [addr for _, _, addr in up_order(config, settings)]
            if len(addresses) > 1:
                faults[macro] = random_faults(rng, config, rng.randint(0, 3), addresses, kinds=TWO_PORT_KINDS)
        predicted = bench.predict(settings, faults)
        if max(len(entries) for entries in predicted.logs.values()) > 3 * bench.log_depth // 2:
            continue
        if programs:
            await load_programs(bench, programs)
        await check(bench, settings, faults)
        runs += 1
    bench.finish()


@cocotb.test()
async def concurrent_fails_fill_the_log(dut):
    """Every concurrent read fails (the positions read still hold their seeded contents),
    so the log of controller 1 fills and the run stops and resumes while it is drained."""
    bench = await bring_up(dut, watchdog_cycles=4_000_000)
    words = program("up(w1:r1) down(r1)")
    programs = await load_programs(bench, {0: words, 1: words})
    settings = RunSettings(algo=ALGO_PROG, bg=0, row_last=5, select=ALL, programs=programs)
    predicted = bench.predict(settings)
    assert len(predicted.logs[1]) > bench.log_depth, len(predicted.logs[1])
    result = await check(bench, settings)
    assert all(e.concurrent for e in result.entries())
    bench.finish()
