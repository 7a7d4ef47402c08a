from dataclasses import dataclass, field

WINDOW_MAX = 64
FAULT_CAUSE_ONLINE = 2

# transparent March C-: (descending, read the complement, write after the read)
ELEMENTS = (
    (False, False, True),
    (False, True, True),
    (True, False, True),
    (True, True, True),
    (False, False, False),
)


def offline_limit(words):
    """clk cycles a window of words may keep func_stall high."""
    return 16 * words + 32


def offline_cycles(words, read_latency, link_stages):
    """clk cycles a completed window of words keeps func_stall high."""
    turn = 2 * link_stages + read_latency
    return max(words + 1, turn + 5) + 9 * words + turn + 3


def window_addresses(macro, start, words):
    """Logical addresses of the positions of one window, in up order. Position p is row
    p / M and column select p mod M."""
    end = min(start + words, macro.depth)
    return [macro.logical(p // macro.col_mux, p % macro.col_mux) for p in range(start, end)]


@dataclass(frozen=True)
class Window:
    macro: int
    start: int
    length: int


@dataclass
class Engine:
    """Window order of one controller's online engine."""

    table: object
    ctrl: int
    last_macro: object = None
    positions: dict = field(default_factory=dict)

    def next_macro(self, enabled):
        own = sorted(m for m in enabled if self.table[m].ctrl == self.ctrl)
        if not own:
            return None
        if self.last_macro is None:
            return own[0]
        later = [m for m in own if m > self.last_macro]
        return later[0] if later else own[0]

    def take(self, enabled, words):
        """The next window; a window that timed out is taken and skipped alike."""
        macro = self.next_macro(enabled)
        if macro is None:
            return None
        depth = self.table[macro].depth
        start = self.positions.get(macro, 0)
        length = min(words, depth - start)
        following = start + length
        self.positions[macro] = 0 if following >= depth else following
        self.last_macro = macro
        return Window(macro, start, length)


@dataclass(frozen=True)
class Access:
    write: bool
    addr: int
    data: int
    elem: int


@dataclass
class WindowOutcome:
    buffer: list
    reads: list
    mismatch_elem: object
    accesses: list

    @property
    def mismatch(self):
        return self.mismatch_elem is not None


def transparent_window(memory, addresses, now=0):
    """Run one window over a MacroMemory in place: the prediction pass, then the five
    transparent elements. A read that returns a word other than the one predicted from the
    buffer makes its element's signature differ; the first such element is reported."""
    mask = memory.macro.width_mask
    accesses = []
    buffer = []
    for addr in addresses:
        buffer.append(memory.read(addr, now))
        accesses.append(Access(False, addr, buffer[-1], -1))
        now += 1

    reads = []
    mismatch_elem = None
    order = list(range(len(addresses)))
    for elem, (down, read_inverted, writes) in enumerate(ELEMENTS):
        for index in reversed(order) if down else order:
            addr = addresses[index]
            expected = buffer[index] ^ (mask if read_inverted else 0)
            seen = memory.read(addr, now)
            now += 1
            reads.append((elem, addr, expected, seen))
            accesses.append(Access(False, addr, expected, elem))
            if seen != expected and mismatch_elem is None:
                mismatch_elem = elem
            if writes:
                data = buffer[index] ^ (0 if read_inverted else mask)
                memory.write(addr, data, now)
                now += 1
                accesses.append(Access(True, addr, data, elem))
    return WindowOutcome(buffer, reads, mismatch_elem, accesses)


def operation_count(length):
    """Pin operations of a window of length words: the pass, four read-write elements and
    the final read."""
    return length + 4 * 2 * length + length


def fault_info_word(macro, elem):
    return 1 | (FAULT_CAUSE_ONLINE << 1) | (macro << 4) | (elem << 12)
