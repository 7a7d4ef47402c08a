import copy
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402

from env.apb import ApbPins  # noqa: E402
from env.ecc import ECC_ADDR, ECC_CLEAR, ECC_COUNT, ECC_EVENT, EccRegs, Op, data_width  # noqa: E402
from model.ecc_record import ErrorRecord, RecordBank, replay  # noqa: E402
from test_ecc_func import (  # noqa: E402
    CTRL_OF,
    F0,
    F1,
    F3,
    F4,
    Owner,
    bring_up,
    bring_up_safety,
    flag_delay,
    inverting,
)
from test_online import apb_write_when  # noqa: E402

# words written on every ECC entry: 1 and 3 read corrected, 2 and 4 uncorrectable
CORRECTED = (1, 3)
UNCORRECTABLE = (2, 4)
REGISTERS = {"ECC_COUNT": ECC_COUNT, "ECC_EVENT": ECC_EVENT, "ECC_ADDR": ECC_ADDR}
# the stream of the clear tests reads four words per macro in turn
STREAM_WORDS = 4


async def prepare(owner):
    """Words with one and two raw bits in error at addresses 1 to 4 of every ECC entry, and
    at STREAM_WORDS more addresses from 8 up: corrected on macros 0, 3 and 4, uncorrectable
    on macro 1."""
    bench = owner.bench
    rng = bench.rng
    words = {}
    faults = {}
    for macro in (F0, F1, F3, F4):
        d = data_width(bench.table, macro)
        width = bench.table[macro]["width"]
        addresses = list(CORRECTED + UNCORRECTABLE) + [8 + k for k in range(STREAM_WORDS)]
        words[macro] = {a: rng.getrandbits(d) for a in addresses}
        cells = []
        for address in addresses:
            double = address in UNCORRECTABLE or (address >= 8 and macro == F1)
            bits = rng.sample(range(width), 2) if double else [rng.randrange(width)]
            cells += inverting(bench, macro, address, words[macro][address], bits)
        faults[macro] = cells
    await owner.set_faults(faults)
    await owner.wait_ready()
    await owner.write_words(words)
    await owner.finish("writes")


async def drive(owner, schedule):
    """Drives {issue cycle: [Op]} at the falling edges of those cycles and releases the ports
    in the cycles between; the first issue cycle must lie ahead."""
    bench = owner.bench
    dut = bench.dut
    last = max(schedule)
    if min(schedule) <= bench.cycle():
        raise ValueError(f"issue cycles {sorted(schedule)} not ahead of clk cycle {bench.cycle()}")
    while True:
        await FallingEdge(dut.clk)
        cycle = bench.cycle()
        if cycle in schedule:
            owner.step_now(schedule[cycle])
        else:
            owner.driver.release_now()
        if cycle >= last:
            break
    await owner.driver.release()


def reads_flagged_at(bench, flags):
    """{issue cycle: [Op]} for reads given as (flag cycle, macro, address)."""
    schedule = {}
    for flag, macro, address in flags:
        schedule.setdefault(flag - flag_delay(bench, macro), []).append(Op(macro, read_addr=address))
    return schedule


async def apb_read_when(bench, cycle, address):
    """One APB read whose setup phase is clk cycle - 1, so that a transfer that meets no other
    access is executed in cycle; returns (cycle of PREADY, PRDATA, PSLVERR)."""
    dut = bench.dut
    pins = ApbPins(dut)
    while bench.cycle() < cycle - 1:
        await FallingEdge(dut.clk)
    pins.setup(False, address)
    await RisingEdge(dut.clk)
    dut.PENABLE.value = 1
    for _ in range(1000):
        await FallingEdge(dut.clk)
        ready = dut.PREADY.value
        if ready.is_resolvable and int(ready) == 1:
            value = dut.PRDATA.value
            error = dut.PSLVERR.value
            cycle_seen = bench.cycle()
            await RisingEdge(dut.clk)
            pins.idle()
            data = int(value) if value.is_resolvable else None
            return cycle_seen, data, not error.is_resolvable or int(error) != 0
    raise TimeoutError("no PREADY within 1000 clk")


def check_placed(bench, what, execute, ready):
    """A transfer that meets no other access answers two cycles after its setup phase, so it
    was executed in the cycle before its PREADY."""
    bench.scoreboard.check_equal(f"{what}: PREADY of the access executed in cycle {execute}", ready, execute + 1)


async def settle_and_clear(owner, regs, mask):
    """Clears the records of mask and lets every earlier event reach them first."""
    bench = owner.bench
    await bench.clk_cycles(bench.link_stages + 8)
    await owner.clear(regs, mask)


def records_after(bank, flags, clear_cycle, mask, skew):
    return replay(copy.deepcopy(bank), flags, [(clear_cycle, mask)], skew=skew)


async def placed_clear(owner, regs, flags, mask, what):
    """Reads flagged at the given cycles, offsets from X, and an ECC_CLEAR of mask over APB
    executed in clk cycle X. No event of a cleared controller may be flagged from L + 4 to 1
    cycles before X, where the outcome is not defined, so the records must equal the model's
    for every delay from a flag to the record from 0 to L + 4."""
    bench = owner.bench
    link = bench.link_stages
    ambiguous = [f for f in flags if -(link + 4) <= f[0] < 0 and (mask >> CTRL_OF[f[1]]) & 1]
    assert not ambiguous, f"{what}: reads flagged in the undefined cycles before the clear {ambiguous}"
    await FallingEdge(bench.dut.clk)
    earliest = min(f[0] for f in flags)
    clear_cycle = bench.cycle() + 8 + max(0, -earliest) + max(flag_delay(bench, m) for m in (F0, F1, F3, F4))
    cycles = [(clear_cycle + offset, macro, address) for offset, macro, address in flags]
    clear_task = cocotb.start_soon(apb_write_when(bench, clear_cycle, ECC_CLEAR, mask))
    await drive(owner, reads_flagged_at(bench, cycles))
    ready = await clear_task
    check_placed(bench, f"{what}: ECC_CLEAR", clear_cycle, ready)
    events = list(owner.events)
    before = copy.deepcopy(owner.bank)
    await owner.finish(what, check_records=False)
    expected = records_after(before, events, clear_cycle, mask, 0)
    latest = records_after(before, events, clear_cycle, mask, link + 4)
    for ctrl in range(bench.num_ctrls):
        bench.scoreboard.check_equal(f"{what}: model record of controller {ctrl} for delays 0 and L + 4",
                                     expected[ctrl], latest[ctrl])
    owner.bank = expected
    for ctrl in range(bench.num_ctrls):
        await regs.check(ctrl, expected[ctrl], what)
    return expected


def clear_cases(link):
    """(name, reads as (offset from the clear's cycle, macro, address), ECC_CLEAR mask). The
    reads before the clear are flagged L + 5 or more cycles earlier, so they are cleared."""
    old = -(link + 5)
    return [
        ("a corrected event in the cycle of the clear", [(old - 4, F1, 1), (old, F0, 2), (0, F0, 1)], 1),
        ("an uncorrectable event in the cycle of the clear", [(old, F0, 1), (0, F1, 2)], 1),
        ("two events in the cycle of the clear", [(old, F1, 1), (0, F0, 1), (0, F1, 2)], 1),
        ("two corrected events in the cycle of the clear", [(old - 1, F0, 2), (0, F1, 3), (0, F0, 3)], 1),
        ("an event in the cycle of the clear and one after it", [(old, F1, 2), (0, F1, 1), (1, F0, 4)], 1),
        ("controller 1 cleared in the cycle of its event", [(old, F4, 2), (old, F0, 1), (-2, F0, 3), (0, F3, 1)],
         2),
        ("both controllers cleared in the cycle of their events",
         [(old, F1, 2), (old - 2, F3, 2), (0, F0, 1), (0, F4, 4)], 3),
    ]


@cocotb.test()
async def clear_in_the_cycle_of_an_event(dut):
    """Safety build: ECC_CLEAR written over APB so that the register block executes it in
    exactly the clk cycle in which the flag of a new event rises, with older events flagged
    L + 5 cycles or more before it. The new event is kept: it is counted and becomes the
    first event, and the older ones are cleared. Two events in that cycle are both kept,
    the uncorrectable one or else the lower macro first, and a controller whose bit is 0
    keeps its record."""
    bench = await bring_up_safety(dut)
    owner = Owner(bench)
    regs = EccRegs(bench, apb=True)
    await prepare(owner)
    for name, flags, mask in clear_cases(bench.link_stages):
        await settle_and_clear(owner, regs, 3)
        # the older reads first give each record a first event to clear
        record = await placed_clear(owner, regs, flags, mask, name)
        for ctrl in range(bench.num_ctrls):
            if (mask >> ctrl) & 1:
                kept = sorted((f[1], f[2]) for f in flags if f[0] >= 0 and CTRL_OF[f[1]] == ctrl)
                bench.scoreboard.check_equal(f"{name}: events counted by controller {ctrl} (model)",
                                             record[ctrl].corrected + record[ctrl].uncorrectable, len(kept))
        bench.log.info("%s: records %s", name, [record[c] for c in range(bench.num_ctrls)])
    await owner.safety_clear(3)
    await bench.set_faults({})
    bench.finish()


def cleared_words():
    return ErrorRecord().words()


async def read_sweep(owner, regs, macro, address, name, register, offsets):
    """For each offset k, one event of the macro flagged in cycle X - k and an APB read of the
    register executed in clk cycle X, on a cleared record. Returns the offsets whose read
    showed the event."""
    bench = owner.bench
    ctrl = CTRL_OF[macro]
    shown = []
    for offset in offsets:
        await settle_and_clear(owner, regs, 1 << ctrl)
        await regs.select(ctrl)
        await FallingEdge(bench.dut.clk)
        read_cycle = bench.cycle() + 8 + offset + flag_delay(bench, macro)
        read_task = cocotb.start_soon(apb_read_when(bench, read_cycle, register))
        await drive(owner, reads_flagged_at(bench, [(read_cycle - offset, macro, address)]))
        ready, data, error = await read_task
        what = f"macro {macro} address {address}: {name} read {offset} cycles after the flag"
        check_placed(bench, what, read_cycle, ready)
        events = list(owner.events)
        bench.scoreboard.check_equal(f"{what}: events flagged (model)", len(events), 1)
        await owner.finish(what, check_records=False)
        empty = cleared_words()[list(REGISTERS).index(name)]
        full = owner.bank[ctrl].words()[list(REGISTERS).index(name)]
        if error or data not in (empty, full):
            bench.scoreboard.error(f"{what}: read {data}, error {error}, neither the cleared word {empty:#x} nor "
                                   f"the word with the event {full:#x}")
        if data == full:
            shown.append(offset)
    return shown


async def clear_sweep(owner, regs, macro, address, offsets):
    """For each offset k, one event flagged in cycle X - k and an ECC_CLEAR executed in
    cycle X. Returns the offsets whose event was kept."""
    bench = owner.bench
    ctrl = CTRL_OF[macro]
    kept = []
    for offset in offsets:
        await settle_and_clear(owner, regs, 1 << ctrl)
        await FallingEdge(bench.dut.clk)
        clear_cycle = bench.cycle() + 8 + offset + flag_delay(bench, macro)
        clear_task = cocotb.start_soon(apb_write_when(bench, clear_cycle, ECC_CLEAR, 1 << ctrl))
        await drive(owner, reads_flagged_at(bench, [(clear_cycle - offset, macro, address)]))
        ready = await clear_task
        what = f"macro {macro} address {address}: ECC_CLEAR {offset} cycles after the flag"
        check_placed(bench, what, clear_cycle, ready)
        bench.scoreboard.check_equal(f"{what}: events flagged (model)", len(owner.events), 1)
        await owner.finish(what, check_records=False)
        seen = ErrorRecord.from_words(*await regs.words(ctrl))
        if seen == owner.bank[ctrl]:
            kept.append(offset)
        elif seen != ErrorRecord():
            bench.scoreboard.error(f"{what}: record {seen}, neither the event kept nor cleared")
        owner.bank.records[ctrl] = seen
    return kept


def first_of_suffix(bench, what, hits, offsets):
    """The first offset of hits, which must hold every offset from there on."""
    if not hits:
        bench.scoreboard.error(f"{what}: no offset of {offsets[0]} to {offsets[-1]} shows the event")
        return None
    first = min(hits)
    bench.scoreboard.check_equal(f"{what}: offsets from the first one", hits, [k for k in offsets if k >= first])
    return first


SWEEP_EVENTS = ((F0, 1), (F1, 2), (F3, 3), (F4, 4))


async def read_sweeps(bench, owner, regs):
    """{macro: {register name: first offset whose read shows the event}} over reads executed 0
    to L + 7 cycles after the flag of a corrected and an uncorrectable event on each
    controller, one event per read."""
    offsets = list(range(0, bench.link_stages + 8))
    firsts = {}
    for macro, address in SWEEP_EVENTS:
        firsts[macro] = {}
        for name, register in REGISTERS.items():
            shown = await read_sweep(owner, regs, macro, address, name, register, offsets)
            firsts[macro][name] = first_of_suffix(bench, f"macro {macro}: {name} reads", shown, offsets)
    return firsts


async def clear_sweeps(bench, owner, regs):
    """{macro: offsets whose event was kept} over ECC_CLEAR executed 0 to L + 6 cycles after
    the flag of the same events."""
    offsets = list(range(0, bench.link_stages + 7))
    return {macro: await clear_sweep(owner, regs, macro, address, offsets) for macro, address in SWEEP_EVENTS}


def log_figure(bench, line):
    line = f"figure: L={bench.link_stages} {line}"
    bench.log.info(line)
    print(line)


@cocotb.test()
async def record_bound_at_the_registers(dut):
    """Safety build: for a corrected and an uncorrectable event on each controller, APB reads
    of ECC_COUNT, ECC_EVENT and ECC_ADDR executed 0 to L + 7 cycles after the event's flag,
    one event per read. A read shows the record as it stood at the start of its execute
    cycle, so an event that reached the record L + 4 cycles after its flag is shown by
    every read executed L + 5 or more cycles after the flag, and by no read before the
    first one that shows it."""
    bench = await bring_up_safety(dut)
    owner = Owner(bench)
    regs = EccRegs(bench, apb=True)
    await prepare(owner)
    link = bench.link_stages
    firsts = await read_sweeps(bench, owner, regs)
    for macro, registers in firsts.items():
        for name, first in registers.items():
            if first is not None and first > link + 5:
                bench.scoreboard.error(f"macro {macro}: {name} first shows the event in a read executed {first} "
                                       f"cycles after its flag, so it reached the record {first - 1} cycles after "
                                       f"it, more than L + 4 = {link + 4}")
        log_figure(bench, f"macro {macro}: first read showing the event {registers} cycles after the flag, "
                          f"limit L + 5 = {link + 5}")
    await owner.safety_clear(3)
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def clear_swept_after_an_event(dut):
    """Safety build: ECC_CLEAR executed 0 to L + 6 cycles after the flag of one event, for a
    corrected and an uncorrectable event on each controller: the event is kept when the
    clear is executed in the flag's own cycle, cleared when it is executed L + 5 or more
    cycles later, and the offsets that keep it run from 0 without a gap."""
    bench = await bring_up_safety(dut)
    owner = Owner(bench)
    regs = EccRegs(bench, apb=True)
    await prepare(owner)
    link = bench.link_stages
    offsets = list(range(0, link + 7))
    for macro, kept in (await clear_sweeps(bench, owner, regs)).items():
        score = bench.scoreboard
        last = max(kept) if kept else None
        score.check_equal(f"macro {macro}: ECC_CLEAR in the cycle of the flag keeps the event", 0 in kept, True)
        score.check_equal(f"macro {macro}: offsets of ECC_CLEAR that keep the event", kept,
                          [k for k in offsets if last is not None and k <= last])
        score.check_equal(f"macro {macro}: ECC_CLEAR L + 5 or more cycles after the flag keeps it",
                          [k for k in kept if k >= link + 5], [])
        log_figure(bench, f"macro {macro}: ECC_CLEAR keeps the event up to {last} cycles after its flag, "
                          f"clears it from L + 5 = {link + 5}")
    await owner.safety_clear(3)
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def read_and_clear_agree(dut):
    """Safety build: a read executed in a cycle shows the record as the clear executed in that
    cycle finds it, so for every offset from the flag exactly one of the two holds: the read
    shows the event, or ECC_CLEAR keeps it. The first read that shows the event is therefore
    one cycle after the last clear that keeps it."""
    bench = await bring_up_safety(dut)
    owner = Owner(bench)
    regs = EccRegs(bench, apb=True)
    await prepare(owner)
    firsts = await read_sweeps(bench, owner, regs)
    kept = await clear_sweeps(bench, owner, regs)
    for macro, registers in firsts.items():
        last = max(kept[macro]) if kept[macro] else None
        for name, first in registers.items():
            if first is None or last is None or first != last + 1:
                bench.scoreboard.error(f"macro {macro}: {name} first shows the event {first} cycles after its "
                                       f"flag, but ECC_CLEAR keeps it up to {last} cycles after it")
        log_figure(bench, f"macro {macro}: first read showing the event {registers}, last clear keeping it {last} "
                          f"cycles after the flag")
    await owner.safety_clear(3)
    await bench.set_faults({})
    bench.finish()


async def stream(owner, stop, first_cycle):
    """Reads of macros 0, 1 and 4 in every cycle from first_cycle until stop is set: one
    event per cycle on each, macro 1's uncorrectable."""
    bench = owner.bench
    dut = bench.dut
    index = 0
    while bench.cycle() < first_cycle - 1:
        await FallingEdge(dut.clk)
    while not stop[0]:
        await FallingEdge(dut.clk)
        word = 8 + index % STREAM_WORDS
        owner.step_now([Op(F0, read_addr=word), Op(F1, read_addr=word), Op(F4, read_addr=word)])
        index += 1
    await owner.driver.release()


async def clear_in_a_stream(owner, regs, port, what):
    """ECC_CLEAR of controller 0 while controllers 0 and 1 take a new event in every cycle.
    Whatever cycle the clear is executed in, an event is flagged in it. The records must
    show controller 0's events from one flag cycle b on, both macros' events of that cycle
    and every later one, with the uncorrectable event of cycle b first, and controller 1's
    every event. Over APB the clear's cycle X is known, and b must lie from X - L - 4 to X.
    Through the TAP only the span of the access is known: b must be later than L + 5 cycles
    before the access began and no later than its end."""
    bench = owner.bench
    link = bench.link_stages
    await settle_and_clear(owner, regs, 3)
    before = copy.deepcopy(owner.bank)
    stop = [False]
    await FallingEdge(bench.dut.clk)
    begin = bench.cycle() + 4
    task = cocotb.start_soon(stream(owner, stop, begin))
    clear_cycle = None
    if port == "APB":
        clear_cycle = begin + link + 24
        ready = await apb_write_when(bench, clear_cycle, ECC_CLEAR, 1)
        check_placed(bench, f"{what}: ECC_CLEAR", clear_cycle, ready)
        access = (clear_cycle, clear_cycle)
    else:
        while bench.cycle() < begin + link + 24:
            await FallingEdge(bench.dut.clk)
        start = bench.cycle()
        if await regs.clear(1):
            bench.scoreboard.error(f"{what}: ECC_CLEAR write failed")
        access = (start, bench.cycle())
    await bench.clk_cycles(link + 16)
    stop[0] = True
    await task
    events = list(owner.events)
    await owner.finish(what, check_records=False)
    seen = [ErrorRecord.from_words(*await regs.words(ctrl)) for ctrl in range(bench.num_ctrls)]

    mine = sorted(((c, e) for c, e in events if CTRL_OF[e.macro] == 0), key=lambda x: x[0])
    uncorrectable = [c for c, e in mine if e.macro == F1]
    count = seen[0].uncorrectable
    boundary = uncorrectable[-count] if 0 < count <= len(uncorrectable) else None
    if boundary is None:
        bench.scoreboard.error(f"{what}: controller 0 counts {count} uncorrectable events of "
                               f"{len(uncorrectable)} in the stream")
        kept = []
    else:
        kept = [(c, e) for c, e in mine if c >= boundary]
    expected = replay(RecordBank.for_table(bench.mtable), kept)
    bench.scoreboard.check_equal(f"{what}: controller 0 record from flag cycle {boundary} on", seen[0], expected[0])
    others = replay(copy.deepcopy(before), [(c, e) for c, e in events if CTRL_OF[e.macro] != 0])
    for ctrl in range(1, bench.num_ctrls):
        bench.scoreboard.check_equal(f"{what}: controller {ctrl} record", seen[ctrl], others[ctrl])
    low, high = access
    if boundary is not None:
        if port == "APB":
            inside = clear_cycle - link - 4 <= boundary <= clear_cycle
        else:
            inside = low - link - 4 < boundary <= high
        if not inside:
            bench.scoreboard.error(f"{what}: events kept from flag cycle {boundary}, clear executed in "
                                   f"{clear_cycle if port == 'APB' else f'cycles {low} to {high}'}")
    owner.bank.records[0] = seen[0]
    for ctrl in range(1, bench.num_ctrls):
        owner.bank.records[ctrl] = others[ctrl]
    line = (f"figure: L={link} {port} ECC_CLEAR, access from cycle {low} to {high}: events kept from flag cycle "
            f"{boundary}, {len(kept)} of {len(mine)} of controller 0")
    bench.log.info(line)
    print(line)


@cocotb.test()
async def clear_in_a_stream_of_events_tap(dut):
    """Production build: ECC_CLEAR through the TAP while an event is flagged in every cycle."""
    bench = await bring_up(dut)
    owner = Owner(bench)
    regs = EccRegs(bench)
    await prepare(owner)
    for round_index in range(3):
        await clear_in_a_stream(owner, regs, "TAP", f"TAP clear {round_index}")
    await bench.set_faults({})
    bench.finish()


@cocotb.test()
async def clear_in_a_stream_of_events_apb_and_tap(dut):
    """Safety build: the same over APB, where the clear's cycle is known, and through the TAP."""
    bench = await bring_up_safety(dut)
    owner = Owner(bench)
    await prepare(owner)
    for round_index in range(2):
        await clear_in_a_stream(owner, EccRegs(bench, apb=True), "APB", f"APB clear {round_index}")
        await clear_in_a_stream(owner, EccRegs(bench), "TAP", f"TAP clear {round_index}")
    await owner.safety_clear(3)
    await bench.set_faults({})
    bench.finish()
