from dataclasses import dataclass

from . import ecc
from .background import Backgrounds
from .memory import UndefinedRead
from .program import DIR_DOWN, DIR_EITHER, walk_passes

ISSUE_LATENCY = 2
COMPARE_LATENCY = 5
FINISH_LATENCY = 6

ECC_RAW = 0
ECC_THROUGH = 1
ECC_INJECT1 = 2
ECC_INJECT2 = 3


@dataclass(frozen=True)
class Segment:
    offset: int
    length: int
    elem: int
    element: object
    walk: int
    down: bool

    @property
    def is_pause(self):
        return self.element.is_pause


@dataclass(frozen=True)
class Fail:
    stamp: int
    addr: int
    row: int
    col: int
    elem: int
    op: int
    walk: int
    fail_bits: int
    concurrent: int = 0
    syndrome: int = 0
    ecc_class: int = 0
    info: int = 0


@dataclass(frozen=True)
class ConcurrentRead:
    addr: int
    row: int
    col: int
    data: int


@dataclass(frozen=True)
class Access:
    cycle: int
    write: bool
    addr: int
    row: int
    col: int
    elem: int
    op: int
    walk: int
    data: int
    concurrent: object = None


class LanePlan:
    """Operation sequence of one macro for one run, in run cycles from the first issue.

    On an ECC entry in modes 1 to 3 (ecc_mode) a write puts the encoded D-bit background on
    the pins, with the injected bits inverted, and a read is judged by its decoded word.
    """

    def __init__(self, macro, program, bg, walk_setting, col_fast, either_down, row_first, row_last,
                 charge_concurrent=False, ecc_mode=ECC_RAW):
        self.macro = macro
        self.program = tuple(program)
        self.charge_concurrent = charge_concurrent
        self.ecc_mode = ecc_mode if macro.ecc else ECC_RAW
        self._encoded = {}
        self._decoded = {}
        self.bg = bg
        self.order = macro.order(row_first, row_last, col_fast)
        self.passes = walk_passes(bg, walk_setting, macro.width)
        self.walk_positions = range(self.passes) if bg in (4, 5) else (0,)

        words = len(self.order)
        segments = []
        offset = 0
        for walk in self.walk_positions:
            for elem, element in enumerate(self.program):
                if element.is_pause:
                    length = element.cycles
                    down = False
                else:
                    length = words * len(element.ops)
                    down = element.dir == DIR_DOWN or (element.dir == DIR_EITHER and either_down)
                if length:
                    segments.append(Segment(offset, length, elem, element, walk, down))
                offset += length
        self.segments = segments
        self.length = offset

    @property
    def words(self):
        return len(self.order)

    @property
    def weight(self):
        """Weight charged against the budget."""
        if self.charge_concurrent and self.macro.two_port:
            return self.macro.weight_concurrent
        return self.macro.weight

    @property
    def concurrent_reads(self):
        """True when the lane issues at least one concurrent read."""
        if not self.macro.two_port or self.words < 2:
            return False
        return any(
            op.has_concurrent_read for segment in self.segments if not segment.is_pause for op in segment.element.ops
        )

    def _concurrent_ops(self, segment):
        """Polarity of the concurrent read of every operation, None where it has none."""
        if not self.macro.two_port:
            return [None] * len(segment.element.ops)
        return [op.polarity if op.has_concurrent_read else None for op in segment.element.ops]

    @property
    def operations(self):
        return sum(s.length for s in self.segments if not s.is_pause)

    def last_issue(self, start):
        """Run cycle of the last operation or pause cycle, s + 1 when nothing issues."""
        return start + ISSUE_LATENCY - 1 + self.length

    def finish(self, start):
        return self.last_issue(start) + self.macro.test_latency + FINISH_LATENCY

    @property
    def stamp_delay(self):
        """Run cycles from the issue of a read to the stamp of its fail entry."""
        return self.macro.test_latency + COMPARE_LATENCY

    @property
    def coded(self):
        """The lane tests through the code (ECC modes 1 to 3)."""
        return self.ecc_mode != ECC_RAW

    def _background_width(self):
        return self.macro.data_width if self.coded else self.macro.width

    def pin_word(self, data, walk):
        """Word that a write of data puts on the macro pins in pass walk."""
        if not self.coded:
            return data
        raw = self._encode(data)
        if self.ecc_mode == ECC_INJECT1:
            raw ^= 1 << walk
        elif self.ecc_mode == ECC_INJECT2:
            raw ^= (1 << walk) | (1 << ((walk + 1) % self.macro.width))
        return raw

    def _encode(self, data):
        raw = self._encoded.get(data)
        if raw is None:
            raw = ecc.encode(self.macro.data_width, data)
            self._encoded[data] = raw
        return raw

    def judge(self, raw, expected):
        """None when a read of raw passes against the expected data, else (fail_bits,
        syndrome, class, info) of its log entry."""
        if not self.coded:
            return None if raw == expected else (raw ^ expected, 0, ecc.CLASS_NONE, 0)
        decoded = self._decoded.get(raw)
        if decoded is None:
            decoded = ecc.decode(self.macro.data_width, raw)
            self._decoded[raw] = decoded
        data, syndrome, cls = decoded
        match = data == expected
        if self.ecc_mode == ECC_THROUGH:
            if syndrome == 0 and match:
                return None
            info = int(cls == ecc.CLASS_CORRECTED and match)
        elif self.ecc_mode == ECC_INJECT1:
            if cls == ecc.CLASS_CORRECTED and match:
                return None
            info = 0
        else:
            if cls == ecc.CLASS_UNCORRECTABLE:
                return None
            info = 0
        return data ^ expected, syndrome, cls, info

    def accesses(self, start=0):
        """Every operation in issue order with its run cycle and data: the word on the
        pins for a write, the expected data (D bits through the code) for a read."""
        backgrounds = Backgrounds(self.bg, self._background_width(), self.macro.col_mux)
        mask = self.macro.data_mask if self.coded else self.macro.width_mask
        first_issue = start + ISSUE_LATENCY
        for segment in self.segments:
            if segment.is_pause:
                continue
            cycle = first_issue + segment.offset
            order = self.order[::-1] if segment.down else self.order
            creads = self._concurrent_ops(segment)
            for index, (row, col, addr) in enumerate(order):
                base = backgrounds.word(row, col, segment.walk)
                for op_index, op in enumerate(segment.element.ops):
                    data = base ^ mask if op.invert else base
                    concurrent = None
                    if creads[op_index] is not None and index + 1 < len(order):
                        next_row, next_col, next_addr = order[index + 1]
                        expected = backgrounds.word(next_row, next_col, segment.walk)
                        if creads[op_index]:
                            expected ^= mask
                        concurrent = ConcurrentRead(next_addr, next_row, next_col, expected)
                    if op.write:
                        data = self.pin_word(data, segment.walk)
                    yield Access(
                        cycle, op.write, addr, row, col, segment.elem, op_index, segment.walk, data, concurrent
                    )
                    cycle += 1

    def run(self, memory, start, clk_offset=0):
        """Apply the lane to memory and return its fails in stamp order."""
        # a concurrent read sees the next word at its own time, so words are not independent
        if memory.fault_free and not self.concurrent_reads and not self.coded:
            return self._run_independent(memory, start)
        return self._run_in_order(memory, start, clk_offset)

    def _run_in_order(self, memory, start, clk_offset):
        backgrounds = Backgrounds(self.bg, self._background_width(), self.macro.col_mux)
        mask = self.macro.data_mask if self.coded else self.macro.width_mask
        stamp_delay = self.stamp_delay
        pin_word = self.pin_word
        judge = self.judge
        first_issue = start + ISSUE_LATENCY
        write = memory.write
        read = memory.read
        fails = []
        for segment in self.segments:
            if segment.is_pause:
                continue
            creads = self._concurrent_ops(segment)
            ops = [
                (op.write, mask if op.invert else 0, k, None if creads[k] is None else (mask if creads[k] else 0))
                for k, op in enumerate(segment.element.ops)
            ]
            walk = segment.walk
            elem = segment.elem
            cycle = first_issue + segment.offset
            order = self.order[::-1] if segment.down else self.order
            last = len(order) - 1
            for index, (row, col, addr) in enumerate(order):
                base = backgrounds.word(row, col, walk)
                for is_write, invert, k, cread in ops:
                    data = base ^ invert
                    if is_write and cread is not None and index < last:
                        next_row, next_col, next_addr = order[index + 1]
                        expected = backgrounds.word(next_row, next_col, walk) ^ cread
                        got = memory.read_write(next_addr, addr, pin_word(data, walk), clk_offset + cycle)
                        verdict = judge(got, expected)
                        if verdict is not None:
                            fails.append(
                                Fail(cycle + stamp_delay, next_addr, next_row, next_col, elem, k, walk, verdict[0], 1,
                                     *verdict[1:])
                            )
                    elif is_write:
                        write(addr, pin_word(data, walk), clk_offset + cycle)
                    else:
                        got = read(addr, clk_offset + cycle)
                        verdict = judge(got, data)
                        if verdict is not None:
                            fails.append(Fail(cycle + stamp_delay, addr, row, col, elem, k, walk, verdict[0], 0,
                                              *verdict[1:]))
                    cycle += 1
        return fails

    def _run_independent(self, memory, start):
        # without faults every word is independent and its result depends only on its
        # background class and initial contents, so each class is simulated once and the
        # compares are then placed at the cycle each word has in the issue order
        stamp_delay = self.stamp_delay
        first_issue = start + ISSUE_LATENCY
        last_position = len(self.order) - 1
        steps = self._independent_steps()
        backgrounds = Backgrounds(self.bg, self.macro.width, self.macro.col_mux)
        outcomes = {}

        plain = not memory.repair.rows and not memory.repair.cols
        words = memory.words
        known_bits = memory.known
        mask = self.macro.width_mask

        fails = []
        for position, (row, col, addr) in enumerate(self.order):
            if plain:
                value, known = words[addr], known_bits[addr]
            else:
                value, known = memory.peek(addr)
            key = (row & 1, col, value, known)
            outcome = outcomes.get(key)
            if outcome is None:
                outcome = self._word_outcome(steps, backgrounds, row, col, value, known)
                outcomes[key] = outcome
            final, written, misses = outcome
            for offset, op_count, down, k, elem, walk, bits in misses:
                index = last_position - position if down else position
                cycle = first_issue + offset + index * op_count + k
                if bits is None:
                    raise UndefinedRead(
                        f"{self.macro.name}: read of address {addr} in run cycle {cycle} returns undefined bits"
                    )
                fails.append(Fail(cycle + stamp_delay, addr, row, col, elem, k, walk, bits))
            if not written:
                continue
            if plain:
                words[addr] = final
                known_bits[addr] = mask
            else:
                memory.write(addr, final)
        fails.sort(key=lambda fail: fail.stamp)
        return fails

    def _independent_steps(self):
        mask = self.macro.width_mask
        steps = []
        for segment in self.segments:
            if segment.is_pause:
                continue
            ops = tuple((op.write, mask if op.invert else 0, k) for k, op in enumerate(segment.element.ops))
            steps.append((segment.offset, len(ops), segment.down, segment.walk, segment.elem, ops))
        return steps

    def _word_outcome(self, steps, backgrounds, row, col, value, known):
        mask = self.macro.width_mask
        written = False
        misses = []
        for offset, op_count, down, walk, elem, ops in steps:
            base = backgrounds.word(row, col, walk)
            for is_write, invert, k in ops:
                data = base ^ invert
                if is_write:
                    value = data
                    known = mask
                    written = True
                elif known != mask:
                    misses.append((offset, op_count, down, k, elem, walk, None))
                    return value, written, misses
                elif value != data:
                    misses.append((offset, op_count, down, k, elem, walk, value ^ data))
        return value, written, misses
