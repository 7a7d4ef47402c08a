import os
import random
from collections import namedtuple

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model.repair import failing_cells, find_repair

CLK_PERIOD_PS = 2353
# GMB_BIRA_SCALE multiplies the number of cases of every test, for longer runs by hand
SCALE = int(os.environ.get("GMB_BIRA_SCALE", 1))
DONE_WAIT = 64
# done comes at most this many clk cycles after the finish when the queue is empty: the
# verdict is ready in t + 5 after the last fail in cycle t, and the finish comes in t + 1 or later
DONE_LATENCY = 4

Fail = namedtuple("Fail", "row fail_bits")
Result = namedtuple("Result", "done repairable row_new col_new row_en row_addr col_en col_addr not_analysed",
                    defaults=(0,))


def cases(count):
    return count * SCALE


class InUse:
    """Spares in use at START, slot by slot; slots above the macro's spares are noise."""

    def __init__(self, rows=None, cols=None):
        self.rows = dict(rows or {})
        self.cols = dict(cols or {})

    def used_rows(self, spare_rows):
        return {slot: addr for slot, addr in self.rows.items() if slot < spare_rows}

    def used_cols(self, spare_cols):
        return {slot: addr for slot, addr in self.cols.items() if slot < spare_cols}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", 1))
        self.rng = random.Random(self.seed)
        self.cycle = 0
        self.latencies = []
        self.cases = 0
        # the wrapper's level for an ECC entry tested through the code, held from START to START
        self.not_analysed = 0

    def describe(self):
        return (f"{self.spare_rows} spare rows, {self.spare_cols} spare columns, width "
                f"{self.width}, {self.rows} rows")

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2).start(start_high=False)
        self.idle_inputs()
        dut.in_use_row_en.value = 0
        dut.in_use_row_addr.value = 0
        dut.in_use_col_en.value = 0
        dut.in_use_col_addr.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await self.tick()
        dut.rst_n.value = 1
        await self.tick()
        # the configuration outputs are constants, settled once the clock runs
        self.spare_rows = int(dut.cfg_spare_rows.value)
        self.spare_cols = int(dut.cfg_spare_cols.value)
        self.width = int(dut.cfg_width.value)
        self.rows = int(dut.cfg_row_count.value)
        dut._log.info("analyzer bench: %s, seed %d", self.describe(), self.seed)

    def idle_inputs(self):
        dut = self.dut
        dut.run_en.value = 0
        dut.run_clear.value = 0
        dut.run_abort.value = 0
        dut.finish.value = 0
        dut.not_analysed.value = self.not_analysed
        dut.fail_valid.value = 0
        dut.fail_row.value = self.rng.getrandbits(14)
        dut.fail_bits.value = self.rng.getrandbits(144)
        dut.fail_junk.value = self.rng.getrandbits(32)

    async def tick(self):
        """Inputs are set after the falling edge and sampled on the next rising edge."""
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        await FallingEdge(self.dut.clk)

    def drive_in_use(self, in_use):
        row_en = row_addr = col_en = col_addr = 0
        for slot, addr in in_use.rows.items():
            row_en |= 1 << slot
            row_addr |= addr << (14 * slot)
        for slot, addr in in_use.cols.items():
            col_en |= 1 << slot
            col_addr |= addr << (8 * slot)
        self.dut.in_use_row_en.value = row_en
        self.dut.in_use_row_addr.value = row_addr
        self.dut.in_use_col_en.value = col_en
        self.dut.in_use_col_addr.value = col_addr

    def read_result(self):
        dut = self.dut

        def slots(value, width):
            value = int(value)
            return [(value >> (width * slot)) & ((1 << width) - 1) for slot in range(2)]

        return Result(
            done=int(dut.done.value),
            repairable=int(dut.repairable.value),
            row_new=int(dut.row_new.value),
            col_new=int(dut.col_new.value),
            row_en=int(dut.alloc_row_en.value),
            row_addr=slots(dut.alloc_row_addr.value, 14),
            col_en=int(dut.alloc_col_en.value),
            col_addr=slots(dut.alloc_col_addr.value, 8),
            not_analysed=int(dut.result_not_analysed.value),
        )

    async def start_run(self, in_use, not_analysed=False, level_late=False):
        """START; the not-analysed level changes with the clear, or a cycle after it when
        level_late is set."""
        if not level_late:
            self.not_analysed = int(not_analysed)
        self.idle_inputs()
        self.drive_in_use(in_use)
        self.dut.run_clear.value = 1
        await self.tick()
        self.not_analysed = int(not_analysed)
        self.idle_inputs()
        # the analyzer must have taken the spares in use at START
        self.drive_in_use(InUse({0: self.rng.getrandbits(14)}, {1: self.rng.getrandbits(8)}))
        for _ in range(self.rng.randrange(1, 4)):
            await self.tick()

    async def run(self, stream, in_use, stop_rate=0.0, stop_max=6, tail_run_en=0.0, abort_at=None,
                  not_analysed=False, level_late=False):
        """Drive one run: START, the stream (a fail or None for each run cycle), the finish.

        Returns the result and the clk cycles from the finish cycle to the first with done.
        """
        rng = self.rng
        await self.start_run(in_use, not_analysed, level_late)
        stopped = 0
        index = 0
        finish_sent = False
        while not finish_sent:
            self.idle_inputs()
            if stopped:
                stopped -= 1
            elif rng.random() < stop_rate:
                stopped = rng.randrange(1, stop_max + 1) - 1
            else:
                self.dut.run_en.value = 1
                if index < len(stream):
                    fail = stream[index]
                    if fail is not None:
                        self.dut.fail_valid.value = 1
                        self.dut.fail_row.value = fail.row
                        self.dut.fail_bits.value = fail.fail_bits
                    index += 1
                    if abort_at is not None and index == abort_at:
                        self.dut.run_abort.value = 1
                        await self.tick()
                        self.idle_inputs()
                        return None, None
                else:
                    self.dut.finish.value = 1
                    finish_sent = True
            await self.tick()
        latency = None
        for wait in range(1, DONE_WAIT + 1):
            self.idle_inputs()
            self.dut.run_en.value = int(rng.random() < tail_run_en)
            if int(self.dut.done.value):
                latency = wait
                break
            await self.tick()
        result = self.read_result()
        if latency is not None:
            self.latencies.append(latency)
        return result, latency

    def check(self, label, fails, in_use, result, latency, latency_limit=None):
        self.cases += 1
        sr, sc = self.spare_rows, self.spare_cols
        used_rows = in_use.used_rows(sr)
        used_cols = in_use.used_cols(sc)
        plan = find_repair(fails, sr, sc, tuple(used_rows.values()), tuple(used_cols.values()))
        where = (f"{label}: {self.describe()}, in use rows {used_rows} cols {used_cols}, "
                 f"{len(fails)} fails")
        stimulus = [(f.row, hex(f.fail_bits)) for f in fails]
        assert result is not None and result.done, f"{where}: no done within {DONE_WAIT} clk cycles"
        assert not result.not_analysed, f"{where}: analysed run reads not analysed {result}"
        limit = DONE_LATENCY + sr + sc if latency_limit is None else latency_limit
        assert latency <= limit, f"{where}: done {latency} clk cycles after the finish, limit {limit}"
        assert result.repairable == int(plan.repairable), (
            f"{where}: repairable {result.repairable}, model {plan}, stimulus {stimulus}")

        used_row_en = sum(1 << slot for slot in used_rows)
        used_col_en = sum(1 << slot for slot in used_cols)
        row_slots = (1 << sr) - 1
        col_slots = (1 << sc) - 1
        if not plan.repairable:
            assert result.row_new == 0 and result.col_new == 0, f"{where}: new spares {result}"
            assert result.row_en == used_row_en and result.col_en == used_col_en, (
                f"{where}: allocation {result} is not the spares in use")
        else:
            assert result.row_new & ~(row_slots & ~used_row_en) == 0, f"{where}: row slot not free {result}"
            assert result.col_new & ~(col_slots & ~used_col_en) == 0, f"{where}: column slot not free {result}"
            assert result.row_en == used_row_en | result.row_new, f"{where}: row enables {result}"
            assert result.col_en == used_col_en | result.col_new, f"{where}: column enables {result}"
            new_rows = {result.row_addr[slot] for slot in range(2) if result.row_new >> slot & 1}
            new_cols = {result.col_addr[slot] for slot in range(2) if result.col_new >> slot & 1}
            count = bin(result.row_new).count("1") + bin(result.col_new).count("1")
            assert count == len(plan.rows) + len(plan.cols), (
                f"{where}: {count} new spares, model {plan}, result {result}, stimulus {stimulus}")
            assert len(new_rows) == bin(result.row_new).count("1"), f"{where}: a row twice {result}"
            assert len(new_cols) == bin(result.col_new).count("1"), f"{where}: a column twice {result}"
            held_rows = set(used_rows.values())
            held_cols = set(used_cols.values())
            for row, bit in failing_cells(fails):
                by_row = row in new_rows and row not in held_rows
                by_col = bit in new_cols and bit not in held_cols
                assert by_row or by_col, (
                    f"{where}: cell ({row}, {bit}) not covered by {result}, stimulus {stimulus}")
        for slot in range(2):
            if result.row_en >> slot & 1:
                expect = used_rows.get(slot)
                if expect is not None:
                    assert result.row_addr[slot] == expect, f"{where}: row slot {slot} {result}"
            else:
                assert result.row_addr[slot] == 0, f"{where}: unused row slot {slot} {result}"
            if result.col_en >> slot & 1:
                expect = used_cols.get(slot)
                if expect is not None:
                    assert result.col_addr[slot] == expect, f"{where}: column slot {slot} {result}"
            else:
                assert result.col_addr[slot] == 0, f"{where}: unused column slot {slot} {result}"
        return plan

    def check_not_analysed(self, label, in_use, result, latency, latency_expected):
        """A run that is not analysed: done, no new spare and the spares in use at START, as
        soon as a run without a fail."""
        self.cases += 1
        used_rows = in_use.used_rows(self.spare_rows)
        used_cols = in_use.used_cols(self.spare_cols)
        where = f"{label}: {self.describe()}, in use rows {used_rows} cols {used_cols}"
        assert result is not None and result.done, f"{where}: no done within {DONE_WAIT} clk cycles"
        assert latency == latency_expected, (
            f"{where}: done {latency} clk cycles after the finish, a run without a fail {latency_expected}")
        expected = Result(
            done=1, repairable=0, row_new=0, col_new=0,
            row_en=sum(1 << slot for slot in used_rows),
            row_addr=[used_rows.get(slot, 0) for slot in range(2)],
            col_en=sum(1 << slot for slot in used_cols),
            col_addr=[used_cols.get(slot, 0) for slot in range(2)],
            not_analysed=1)
        assert result == expected, f"{where}: result {result}, expected {expected}"

    # stimulus

    def random_in_use(self, rate, rows=None, cols=None):
        rng = self.rng
        in_use = InUse()
        for slot in range(2):
            if rng.random() < rate or slot >= self.spare_rows and rng.random() < 0.5:
                in_use.rows[slot] = rng.choice(rows) if rows else rng.randrange(self.rows)
            if rng.random() < rate or slot >= self.spare_cols and rng.random() < 0.5:
                in_use.cols[slot] = rng.choice(cols) if cols else rng.randrange(self.width)
        return in_use

    def random_cells(self, count, hot_rows, hot_cols):
        rng = self.rng
        cells = set()
        for _ in range(count):
            kind = rng.random()
            if kind < 0.3:
                cells.add((rng.choice(hot_rows), rng.randrange(self.width)))
            elif kind < 0.6:
                cells.add((rng.randrange(self.rows), rng.choice(hot_cols)))
            elif kind < 0.7:
                row = rng.randrange(self.rows)
                for bit in rng.sample(range(self.width), min(self.width, rng.randrange(1, 6))):
                    cells.add((row, bit))
            else:
                cells.add((rng.randrange(self.rows), rng.randrange(self.width)))
        return cells

    def stream(self, cells, passes=1, gap_rate=0.0, split=0.3, shuffle=True):
        """Fails of the cells as a lane reports them: one word per read, a row's bits spread
        over several reads, the whole set read again on every pass."""
        rng = self.rng
        words = {}
        for row, bit in cells:
            words[row] = words.get(row, 0) | (1 << bit)
        stream = []
        for _ in range(passes):
            rows = sorted(words)
            if shuffle:
                rng.shuffle(rows)
            elif rng.random() < 0.5:
                rows.reverse()
            for row in rows:
                bits = words[row]
                parts = []
                while bits and rng.random() < split:
                    part = bits & rng.getrandbits(self.width)
                    if part == 0 or part == bits:
                        break
                    parts.append(part)
                    bits &= ~part
                if bits:
                    parts.append(bits)
                for part in parts:
                    while rng.random() < gap_rate:
                        stream.append(None)
                    stream.append(Fail(row, part))
        return stream

    @staticmethod
    def fails_of(stream):
        return [fail for fail in stream if fail is not None]


async def bring_up(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def report(bench, name):
    worst = max(bench.latencies) if bench.latencies else None
    bench.dut._log.info("%s: %d cases, done at most %s clk cycles after the finish", name,
                        bench.cases, worst)


@cocotb.test()
async def random_faults(dut):
    """Random fault sets with spares in use, gaps and stopped run cycles."""
    bench = await bring_up(dut)
    rng = bench.rng
    for case in range(cases(100)):
        hot_rows = [rng.randrange(bench.rows) for _ in range(3)]
        hot_cols = [rng.randrange(bench.width) for _ in range(3)]
        cells = bench.random_cells(rng.randrange(1, 14), hot_rows, hot_cols)
        in_use = bench.random_in_use(0.25, hot_rows, hot_cols)
        stream = bench.stream(cells, passes=rng.randrange(1, 4), gap_rate=rng.choice([0.0, 0.3, 0.8]))
        result, latency = await bench.run(stream, in_use, stop_rate=rng.choice([0.0, 0.1, 0.3]))
        bench.check(f"random case {case}", bench.fails_of(stream), in_use, result, latency)
    report(bench, "random_faults")


@cocotb.test()
async def every_read_fails(dut):
    """Every read of a March C- fails in every data bit, reads back to back in the last element."""
    bench = await bring_up(dut)
    rng = bench.rng
    all_bits = (1 << bench.width) - 1
    for case in range(cases(6)):
        rows = min(bench.rows, rng.choice([1, 2, 3, 16, 64]))
        col_mux = rng.choice([1, 2, 4])
        stream = []
        for element in range(5):
            order = list(range(rows)) if element % 2 == 0 else list(reversed(range(rows)))
            for row in order:
                for _ in range(col_mux):
                    stream.append(Fail(row, all_bits))
                    if element < 4:
                        stream.append(None)
        in_use = bench.random_in_use(0.3 if case >= 3 else 0.0)
        result, latency = await bench.run(stream, in_use)
        bench.check(f"every read fails, {rows} rows", bench.fails_of(stream), in_use, result, latency,
                    latency_limit=DONE_LATENCY)
    report(bench, "every_read_fails")


async def line_over_spares(dut, name, by_row):
    """Rows (by_row) or data bits, each failing in more places than the free spares of the
    other kind can cover."""
    bench = await bring_up(dut)
    rng = bench.rng
    lines, across, spread = (bench.rows, bench.width, 3) if by_row else (bench.width, bench.rows, 6)
    for case in range(cases(24)):
        in_use = bench.random_in_use(0.2)
        if by_row:
            free = bench.spare_cols - len(in_use.used_cols(bench.spare_cols))
        else:
            free = bench.spare_rows - len(in_use.used_rows(bench.spare_rows))
        cells = set()
        for _ in range(rng.randrange(1, 3)):
            line = rng.randrange(lines)
            for place in rng.sample(range(across), min(across, free + 1 + rng.randrange(spread))):
                cells.add((line, place) if by_row else (place, line))
        count = rng.randrange(0, 4)
        other = rng.randrange(across)
        hot_rows, hot_cols = ([line], [other]) if by_row else ([other], [line])
        cells |= bench.random_cells(count, hot_rows, hot_cols)
        stream = bench.stream(cells, passes=rng.randrange(1, 3), gap_rate=rng.choice([0.0, 0.5]))
        result, latency = await bench.run(stream, in_use)
        bench.check(f"{name} {case}", bench.fails_of(stream), in_use, result, latency)
    report(bench, name.replace(" ", "_"))


@cocotb.test()
async def row_over_columns(dut):
    """A row with more failing bits than the free spare columns can cover."""
    await line_over_spares(dut, "row over columns", by_row=True)


@cocotb.test()
async def column_over_rows(dut):
    """A data bit failing in more rows than the free spare rows can cover."""
    await line_over_spares(dut, "column over rows", by_row=False)


@cocotb.test()
async def must_repair_cascades(dut):
    """A column that becomes must-repair and so forces a row, one fail per run cycle, with
    the fails that close the cascade read last."""
    bench = await bring_up(dut)
    rng = bench.rng
    for case in range(cases(40)):
        in_use = bench.random_in_use(0.15)
        cells = set()
        # spread rows of two bits each, then a column through more rows than there are spare rows
        spread = rng.sample(range(bench.rows), min(bench.rows, 2 + rng.randrange(4)))
        for row in spread:
            for bit in rng.sample(range(bench.width), min(bench.width, rng.randrange(1, 3))):
                cells.add((row, bit))
        column = rng.randrange(bench.width)
        trigger = []
        for row in rng.sample(range(bench.rows), min(bench.rows, bench.spare_rows + 1 + rng.randrange(2))):
            trigger.append(Fail(row, 1 << column))
        if rng.random() < 0.5:
            wide = rng.randrange(bench.rows)
            trigger.append(Fail(wide, (1 << bench.width) - 1))
        stream = bench.stream(cells, passes=1, gap_rate=0.0) + trigger
        result, latency = await bench.run(stream, in_use)
        bench.check(f"cascade {case}", bench.fails_of(stream), in_use, result, latency)
    report(bench, "must_repair_cascades")


@cocotb.test()
async def spares_in_use(dut):
    """Fails inside spares in use: covered by a free spare of the other kind, or a cell in
    both a row and a data bit in use, which no spare can cover."""
    bench = await bring_up(dut)
    rng = bench.rng
    for case in range(cases(30)):
        in_use = InUse()
        for slot in range(bench.spare_rows):
            if rng.random() < 0.6:
                in_use.rows[slot] = rng.randrange(bench.rows)
        for slot in range(bench.spare_cols):
            if rng.random() < 0.6:
                in_use.cols[slot] = rng.randrange(bench.width)
        cells = set()
        for row in in_use.rows.values():
            for bit in rng.sample(range(bench.width), min(bench.width, rng.randrange(1, 3))):
                cells.add((row, bit))
        for bit in in_use.cols.values():
            for row in rng.sample(range(bench.rows), min(bench.rows, rng.randrange(1, 4))):
                cells.add((row, bit))
        if in_use.rows and in_use.cols and rng.random() < 0.3:
            cells.add((rng.choice(list(in_use.rows.values())), rng.choice(list(in_use.cols.values()))))
        if not cells:
            cells.add((rng.randrange(bench.rows), rng.randrange(bench.width)))
        stream = bench.stream(cells, passes=rng.randrange(1, 3), gap_rate=rng.choice([0.0, 0.4]))
        result, latency = await bench.run(stream, in_use)
        bench.check(f"spares in use {case}", bench.fails_of(stream), in_use, result, latency)
    report(bench, "spares_in_use")


@cocotb.test()
async def stopped_run_cycles(dut):
    """Run clock stops in the middle give the same verdict and number of new spares."""
    bench = await bring_up(dut)
    rng = bench.rng
    for case in range(cases(30)):
        hot_rows = [rng.randrange(bench.rows) for _ in range(2)]
        hot_cols = [rng.randrange(bench.width) for _ in range(2)]
        cells = bench.random_cells(rng.randrange(1, 12), hot_rows, hot_cols)
        in_use = bench.random_in_use(0.2, hot_rows, hot_cols)
        stream = bench.stream(cells, passes=2, gap_rate=rng.choice([0.0, 0.3]))
        fails = bench.fails_of(stream)
        plain, latency = await bench.run(stream, in_use)
        bench.check(f"unbroken run {case}", fails, in_use, plain, latency)
        stopped, latency = await bench.run(stream, in_use, stop_rate=0.4, stop_max=12, tail_run_en=0.5)
        bench.check(f"stopped run {case}", fails, in_use, stopped, latency)
        spares = [bin(r.row_new).count("1") + bin(r.col_new).count("1") for r in (plain, stopped)]
        assert plain.repairable == stopped.repairable and spares[0] == spares[1], (
            f"stopped run {case}: {stopped} differs from the unbroken run {plain}")
    report(bench, "stopped_run_cycles")


@cocotb.test()
async def clear_and_restart(dut):
    """ABORT and the next START clear the result, and the following run starts afresh."""
    bench = await bring_up(dut)
    rng = bench.rng
    for case in range(cases(12)):
        cells = bench.random_cells(rng.randrange(2, 10), [rng.randrange(bench.rows)], [rng.randrange(bench.width)])
        stream = bench.stream(cells, passes=2, gap_rate=0.2)
        in_use = bench.random_in_use(0.2)
        if rng.random() < 0.5:
            await bench.run(stream, in_use, abort_at=rng.randrange(1, len(stream) + 1))
        else:
            result, _ = await bench.run(stream, in_use)
            assert result.done
        await bench.tick()
        after = bench.read_result()
        if not after.done:
            assert after == Result(0, 0, 0, 0, 0, [0, 0], 0, [0, 0]), f"aborted result {after}"
        bench.idle_inputs()
        bench.dut.run_clear.value = 1
        await bench.tick()
        bench.idle_inputs()
        cleared = bench.read_result()
        assert cleared == Result(0, 0, 0, 0, 0, [0, 0], 0, [0, 0]), f"START leaves {cleared}"
        cells = bench.random_cells(rng.randrange(1, 8), [rng.randrange(bench.rows)], [rng.randrange(bench.width)])
        stream = bench.stream(cells, passes=1, gap_rate=0.3)
        result, latency = await bench.run(stream, in_use)
        bench.check(f"run after a clear {case}", bench.fails_of(stream), in_use, result, latency)
    report(bench, "clear_and_restart")


@cocotb.test()
async def fail_on_last_read(dut):
    """With nothing queued before it, a fail on the last read gives done within four clk
    cycles of the finish."""
    bench = await bring_up(dut)
    rng = bench.rng
    for case in range(cases(30)):
        cells = bench.random_cells(rng.randrange(1, 6), [rng.randrange(bench.rows)], [rng.randrange(bench.width)])
        stream = bench.stream(cells, passes=1, gap_rate=0.0)
        spaced = []
        for fail in stream[:-1]:
            spaced += [fail] + [None] * 8
        spaced.append(stream[-1])
        in_use = bench.random_in_use(0.2)
        result, latency = await bench.run(spaced, in_use)
        bench.check(f"fail on the last read {case}", bench.fails_of(spaced), in_use, result, latency,
                    latency_limit=DONE_LATENCY)
    report(bench, "fail_on_last_read")


@cocotb.test()
async def covered_line_every_cycle(dut):
    """A stuck bit line that a new spare column already covers fails on every cycle of a
    row-fast element, and a stuck row that a new spare row covers on every cycle of a
    column-fast one. Each fail must leave the queue in the cycle after it arrives."""
    bench = await bring_up(dut)
    rng = bench.rng
    kinds = (["column"] if bench.spare_cols else []) + (["row"] if bench.spare_rows else [])
    for case in range(cases(4)):
        for kind in kinds:
            in_use = InUse()
            reads = min(2048, 4 * bench.rows)
            if kind == "column":
                bit = rng.randrange(bench.width)
                # more failing rows than spare rows makes the bit line a must-repair column
                first = [Fail(row, 1 << bit) for row in rng.sample(range(bench.rows),
                                                                   min(bench.rows, bench.spare_rows + 1))]
                rows = list(range(bench.rows))
                element = [Fail(rows[index % len(rows)], 1 << bit) for index in range(reads)]
            else:
                row = rng.randrange(bench.rows)
                width = min(bench.width, bench.spare_cols + 1)
                first = [Fail(row, sum(1 << bit for bit in rng.sample(range(bench.width), width)))]
                element = [Fail(row, 1 << rng.randrange(bench.width)) for _ in range(reads)]
            stream = first + [None] * 4 + element
            result, latency = await bench.run(stream, in_use)
            bench.check(f"covered {kind} every cycle {case}", bench.fails_of(stream), in_use, result,
                        latency, latency_limit=DONE_LATENCY)
    report(bench, "covered_line_every_cycle")


def worst_end_burst(bench):
    """Fails read back to back at the end of a run that make the loop allocate its spares as
    must-repair, with the allocations that keep their head (a row taken to make room, a head
    with two new must-repair columns) among the last reads."""
    rng = bench.rng
    rows = rng.sample(range(bench.rows), min(bench.rows, 12))
    bits = rng.sample(range(bench.width), min(bench.width, 5))
    if bench.spare_rows == 2 and bench.spare_cols == 2 and len(rows) == 12 and len(bits) == 5:
        wide = (1 << bits[2]) | (1 << bits[3]) | (1 << bits[4])
        x, y = 1 << bits[0], 1 << bits[1]
        return [Fail(rows[0], wide), Fail(rows[1], wide), Fail(rows[2], x), Fail(rows[3], x),
                Fail(rows[4], x), Fail(rows[5], y),
                # the table is full and the head is no must-repair: a must row is taken first
                Fail(rows[6], y),
                # both bits are must-repair columns: one is taken, and the head waits for the other
                Fail(rows[7], x | y),
                Fail(rows[8], y), Fail(rows[9], y), Fail(rows[10], y), Fail(rows[11], y)]
    # the same kinds of fails with the spares at hand
    burst = []
    for index in range(bench.spare_rows):
        width = min(bench.width, bench.spare_cols + 1)
        burst.append(Fail(rows[index], sum(1 << bit for bit in rng.sample(range(bench.width), width))))
    for index in range(bench.spare_cols):
        bit = bits[index % len(bits)]
        for row in rows[bench.spare_rows:2 * bench.spare_rows + 1]:
            burst.append(Fail(row, 1 << bit))
    return burst


@cocotb.test()
async def worst_end_of_run(dut):
    """The last reads force must-repair allocations of the spares back to back, so that each
    allocation that keeps its head delays the verdict by a cycle, and random bursts of the
    same kind. The verdict stays within DONE_LATENCY plus one cycle per spare."""
    bench = await bring_up(dut)
    rng = bench.rng
    limit = DONE_LATENCY + bench.spare_rows + bench.spare_cols
    worst = 0
    for case in range(cases(40)):
        if case == 0:
            burst = worst_end_burst(bench)
        else:
            rows = rng.sample(range(bench.rows), min(bench.rows, rng.randrange(3, 9)))
            bits = rng.sample(range(bench.width), min(bench.width, rng.randrange(2, 6)))
            burst = []
            for _ in range(rng.randrange(6, 16)):
                word = 0
                for bit in rng.sample(bits, rng.randrange(1, min(len(bits), 3) + 1)):
                    word |= 1 << bit
                burst.append(Fail(rng.choice(rows), word))
        in_use = InUse()
        stream = [None] * 4 + burst
        result, latency = await bench.run(stream, in_use)
        bench.check(f"worst end of run {case}", bench.fails_of(stream), in_use, result, latency,
                    latency_limit=limit)
        worst = max(worst, latency)
    dut._log.info("worst end of run: done %d clk cycles after the finish, limit %d", worst, limit)
    report(bench, "worst_end_of_run")


# failing data bits of the last reads of March C-, in read order, on the last rows
LAST_READS_PATTERNS = {
    "rows then columns": ((0, 3, 7), (1, 4, 9), (11,), (13,)),
    "cascade of four": ((2, 6), (2, 6), (12,), (2, 5, 14)),
}


@cocotb.test()
async def last_reads_must_repair(dut):
    """Only the last four reads of the run fail, back to back, and need every spare. Each
    fail finds room in the table, so the loop keeps no head and the verdict comes exactly as
    many clk cycles after the finish as for a lone fail on the last read."""
    bench = await bring_up(dut)
    if bench.spare_rows != 2 or bench.spare_cols != 2 or bench.width < 15 or bench.rows < 8:
        dut._log.info("last_reads_must_repair: not run, the patterns need 2 spare rows, 2 spare "
                      "columns and 15 data bits")
        return
    lone = [None] * 4 + [Fail(bench.rows - 1, 1 << (bench.width - 1))]
    result, baseline = await bench.run(lone, InUse())
    bench.check("lone fail on the last read", bench.fails_of(lone), InUse(), result, baseline,
                latency_limit=DONE_LATENCY)
    for what, pattern in LAST_READS_PATTERNS.items():
        rows = range(bench.rows - len(pattern), bench.rows)
        burst = [Fail(row, sum(1 << bit for bit in bits)) for row, bits in zip(rows, pattern)]
        stream = [None] * 4 + burst
        result, latency = await bench.run(stream, InUse())
        dut._log.info("%s: done %d clk cycles after the finish, lone fail %d", what, latency, baseline)
        bench.check(what, bench.fails_of(stream), InUse(), result, latency, latency_limit=baseline)
        assert latency == baseline, f"{what}: done {latency} clk cycles after the finish, lone fail {baseline}"
    report(bench, "last_reads_must_repair")


# unrepairable arms of the loop, in the order of tb_bira's arm_hits
ARMS = ("must-repair row of the head without a free row",
        "must-repair column of the head's low bit without a free column",
        "must-repair column of the head's high bit without a free column",
        "fatal entry found while a head waits",
        "fatal entry found with the queue empty",
        "must-repair row found with the queue empty and no free row",
        "full table without a must-repair")


def read_arm_hits(bench):
    value = int(bench.dut.arm_hits.value)
    return [(value >> (16 * arm)) & 0xFFFF for arm in range(len(ARMS))]


def arm_cases(bench):
    """Directed runs that end in each unrepairable arm this configuration can reach, as
    (arm, in_use, stream). Back-to-back fails fill the table, so that the head in question
    finds no room."""
    sr, sc, width = bench.spare_rows, bench.spare_cols, bench.width
    entries = sc if sr == 0 else sr * (1 + sc)
    rows = bench.rng.sample(range(bench.rows), min(bench.rows, entries + 8))

    def word(*bits):
        return sum(1 << bit for bit in bits)

    gap = [None] * 6
    all_rows = {slot: rows[slot] for slot in range(sr)}
    cases = []
    # every spare row in use, then a new row with more bits than the spare columns
    if width >= sc + 1:
        fills = [Fail(row, word(0)) for row in rows[sr:sr + entries]]
        head = Fail(rows[sr + entries], word(*range(width - sc - 1, width)))
        cases.append((0, InUse(all_rows), gap + fills + [head]))
    # every spare column in use, then a bit of a spare row in use
    if sr >= 1 and sc >= 1 and width >= sc + 1:
        used_cols = {slot: slot for slot in range(sc)}
        fills = [Fail(row, word(sc)) for row in rows[1:1 + entries]]
        cases.append((1, InUse({0: rows[0]}, used_cols), gap + fills + [Fail(rows[0], word(sc))]))
    # the last free column taken by a must-repair column, then a spare row in use with that
    # bit and a new one above it
    if sr >= 1 and sc >= 1 and width >= sc + 2:
        used_cols = {slot: slot for slot in range(sc - 1)}
        low, fill_bit, high = sc - 1, sc, sc + 1
        fills = [Fail(row, word(fill_bit)) for row in rows[sr + 1:sr + 1 + entries]]
        stream = gap + [Fail(rows[sr], word(low))] + gap + fills + [Fail(rows[0], word(low, high))]
        cases.append((2, InUse(all_rows, used_cols), stream))
    # two bits of a spare row in use with one free column, found while a head with a bit of
    # its own waits, or once the queue is empty
    if sc == 2 and sr >= 1 and width >= 4:
        used_cols = {0: width - 1}
        low, high, other = 0, 1, 2
        fills = [Fail(row, word(low)) for row in rows[1:entries]]
        stream = gap + [Fail(rows[0], word(low))] + fills + [Fail(rows[0], word(high))]
        if sr == 2:
            cases.append((3, InUse({0: rows[0]}, used_cols), stream + [Fail(rows[entries], word(other))]))
        cases.append((4, InUse({0: rows[0]}, used_cols), stream + gap))
    # a bit of a spare row in use, whose only free column the scan gives to an earlier row
    if sc == 1 and sr >= 1 and width >= 2:
        stream = gap + [Fail(rows[sr], word(1)), Fail(rows[0], word(0))] + gap + gap
        cases.append((4, InUse(all_rows), stream))
    # a must-repair row without a free row, found once the queue is empty
    if width >= sc + 1:
        stream = gap + [Fail(rows[sr], word(*range(sc + 1)))] + gap
        cases.append((5, InUse(all_rows), stream))
    # a full table of rows each with a bit of its own, and one more
    if sr >= 1 and sc >= 1 and width >= entries + 1:
        stream = gap + [Fail(row, word(index)) for index, row in enumerate(rows[:entries + 1])]
        cases.append((6, InUse(), stream))
    return cases


@cocotb.test()
async def unrepairable_arms(dut):
    """Each arm of the loop that declares the macro unrepairable, reached by a directed run
    and checked against the model's exhaustive search."""
    bench = await bring_up(dut)
    hit = set()
    for arm, in_use, stream in arm_cases(bench):
        before = read_arm_hits(bench)
        result, latency = await bench.run(stream, in_use)
        plan = bench.check(f"arm {arm} ({ARMS[arm]})", bench.fails_of(stream), in_use, result, latency)
        after = read_arm_hits(bench)
        assert not plan.repairable, f"arm {arm}: the model repairs {plan}, the case is not for this arm"
        assert after[arm] > before[arm], (
            f"arm {arm} ({ARMS[arm]}) not reached, arm hits {before} then {after}")
        hit.add(arm)
    dut._log.info("unrepairable arms reached: %s", ", ".join(ARMS[arm] for arm in sorted(hit)) or "none")
    report(bench, "unrepairable_arms")


async def no_fail_latency(bench):
    """clk cycles from the finish to done for an analysed run without a fail."""
    result, latency = await bench.run([None] * 4, InUse())
    bench.check("run without a fail", [], InUse(), result, latency, latency_limit=DONE_LATENCY)
    return latency


def any_stream(bench):
    """Fails of any kind, up to a fail on every read."""
    rng = bench.rng
    if rng.random() < 0.2:
        all_bits = (1 << bench.width) - 1
        return [Fail(row, all_bits) for row in range(min(bench.rows, 64)) for _ in range(2)]
    hot_rows = [rng.randrange(bench.rows) for _ in range(3)]
    hot_cols = [rng.randrange(bench.width) for _ in range(3)]
    cells = bench.random_cells(rng.randrange(0, 14), hot_rows, hot_cols)
    return bench.stream(cells, passes=rng.randrange(1, 3), gap_rate=rng.choice([0.0, 0.3]))


@cocotb.test()
async def not_analysed_runs(dut):
    """While the not-analysed level is set the analyzer takes no fail, and when the lane
    finishes it gives done and not analysed with the spares in use at START and no new spare,
    as soon as for a run without a fail. The next analysed run gets its verdict as usual."""
    bench = await bring_up(dut)
    rng = bench.rng
    baseline = await no_fail_latency(bench)
    for case in range(cases(40)):
        in_use = bench.random_in_use(0.4)
        stream = any_stream(bench)
        accepted = int(dut.accept_count.value)
        result, latency = await bench.run(stream, in_use, stop_rate=rng.choice([0.0, 0.2]),
                                          tail_run_en=0.5, not_analysed=True,
                                          level_late=rng.random() < 0.5)
        taken = int(dut.accept_count.value) - accepted
        assert taken == 0, f"not analysed {case}: the analyzer took {taken} of {len(bench.fails_of(stream))} fails"
        bench.check_not_analysed(f"not analysed {case}", in_use, result, latency, baseline)
        if rng.random() < 0.4:
            result, latency = await bench.run(stream, in_use, level_late=rng.random() < 0.5)
            bench.check(f"analysed run after not analysed {case}", bench.fails_of(stream), in_use, result,
                        latency)
    report(bench, "not_analysed_runs")


@cocotb.test()
async def not_analysed_cleared(dut):
    """START, ABORT and rst_n clear a result that is not analysed, an ABORT in the middle of
    such a run leaves no result, and a run that is not analysed follows an analysed one."""
    bench = await bring_up(dut)
    rng = bench.rng
    baseline = await no_fail_latency(bench)
    cleared = Result(0, 0, 0, 0, 0, [0, 0], 0, [0, 0], 0)
    for case in range(cases(16)):
        in_use = bench.random_in_use(0.4)
        stream = any_stream(bench)
        if rng.random() < 0.3 and bench.fails_of(stream):
            await bench.run(stream, in_use, not_analysed=True, abort_at=rng.randrange(1, len(stream) + 1))
            await bench.tick()
            after = bench.read_result()
            assert after == cleared, f"abort of a run not analysed {case}: result {after}"
        if rng.random() < 0.5:
            # an analysed verdict first, which the START of a run not analysed replaces
            result, latency = await bench.run(stream, in_use)
            bench.check(f"analysed run before {case}", bench.fails_of(stream), in_use, result, latency)
        result, latency = await bench.run(stream, in_use, not_analysed=True)
        bench.check_not_analysed(f"clear case {case}", in_use, result, latency, baseline)
        how = rng.choice(["start", "start again", "abort", "reset"])
        bench.idle_inputs()
        if how == "abort":
            bench.dut.run_abort.value = 1
        elif how == "reset":
            bench.dut.rst_n.value = 0
        else:
            bench.not_analysed = int(how == "start again")
            bench.idle_inputs()
            bench.dut.run_clear.value = 1
        await bench.tick()
        bench.dut.rst_n.value = 1
        bench.idle_inputs()
        after = bench.read_result()
        assert after == cleared, f"{how} after a result not analysed {case}: result {after}"
        for _ in range(4):
            await bench.tick()
        after = bench.read_result()
        assert after == cleared, f"{how} after a result not analysed {case}: later result {after}"
    report(bench, "not_analysed_cleared")
