"""Functional side of ECC entries: the owner's reads through the code, the functional error
record of every controller and, in the safety build, cause 3 of the fault report."""

from dataclasses import dataclass

from .ecc import CLASS_CORRECTED, CLASS_NONE, CLASS_UNCORRECTABLE, check_bits, decode, encode
from .memory import MacroMemory

COUNT_MAX = 0xFFFF
FAULT_CAUSE_POWERUP = 1
FAULT_CAUSE_ONLINE = 2
FAULT_CAUSE_ECC = 3


@dataclass(frozen=True)
class EccEvent:
    """A functional read of an ECC entry that raised a flag."""

    macro: int
    cls: int
    addr: int
    syndrome: int

    @property
    def uncorrectable(self):
        return self.cls == CLASS_UNCORRECTABLE


def pick_order(event):
    """Order in which the record takes the events of one cycle: uncorrectable first, then the
    lowest macro index."""
    return (0 if event.uncorrectable else 1, event.macro)


@dataclass
class ErrorRecord:
    """The functional error record of one controller, as ECC_COUNT, ECC_EVENT and ECC_ADDR
    show it."""

    corrected: int = 0
    uncorrectable: int = 0
    valid: bool = False
    overflow: bool = False
    cls: int = CLASS_NONE
    macro: int = 0
    addr: int = 0
    syndrome: int = 0

    def clear(self):
        self.corrected = 0
        self.uncorrectable = 0
        self.valid = False
        self.overflow = False
        self.cls = CLASS_NONE
        self.macro = 0
        self.addr = 0
        self.syndrome = 0

    def step(self, events=(), clear=False):
        """One clk cycle: a clear, then every event that reaches the record in that cycle, so
        the events of the cycle of a clear land in the cleared record."""
        if clear:
            self.clear()
        events = sorted(events, key=pick_order)
        for event in events:
            if event.cls == CLASS_CORRECTED:
                self.corrected = min(self.corrected + 1, COUNT_MAX)
            elif event.cls == CLASS_UNCORRECTABLE:
                self.uncorrectable = min(self.uncorrectable + 1, COUNT_MAX)
            else:
                raise ValueError(f"macro {event.macro}: a read of class {event.cls} is no event")
        if not events:
            return
        rest = events
        if not self.valid:
            first = events[0]
            self.valid = True
            self.cls = first.cls
            self.macro = first.macro
            self.addr = first.addr
            self.syndrome = first.syndrome
            rest = events[1:]
        if rest:
            self.overflow = True

    def count_word(self):
        return self.corrected | (self.uncorrectable << 16)

    def event_word(self):
        return int(self.valid) | (int(self.overflow) << 1) | (self.cls << 2) | (self.macro << 4) | (self.syndrome << 16)

    def addr_word(self):
        return self.addr

    def words(self):
        """ECC_COUNT, ECC_EVENT and ECC_ADDR."""
        return self.count_word(), self.event_word(), self.addr_word()

    @classmethod
    def from_words(cls, count, event, addr):
        return cls(
            corrected=count & 0xFFFF,
            uncorrectable=count >> 16,
            valid=bool(event & 1),
            overflow=bool((event >> 1) & 1),
            cls=(event >> 2) & 3,
            macro=(event >> 4) & 0x7F,
            addr=addr & 0x3FFF,
            syndrome=(event >> 16) & 0x1FF,
        )


class RecordBank:
    """The records of every controller of a table; macro_ctrl maps a macro index to its
    controller."""

    def __init__(self, macro_ctrl, num_ctrls):
        self.macro_ctrl = dict(macro_ctrl)
        self.num_ctrls = num_ctrls
        self.records = [ErrorRecord() for _ in range(num_ctrls)]

    @classmethod
    def for_table(cls, table):
        return cls({macro.index: macro.ctrl for macro in table}, table.num_ctrls)

    def __getitem__(self, ctrl):
        return self.records[ctrl]

    def step(self, events=(), clear=0):
        """One clk cycle: events reaching the records and an ECC_CLEAR mask, whose bits of
        absent controllers are ignored."""
        by_ctrl = {}
        for event in events:
            by_ctrl.setdefault(self.macro_ctrl[event.macro], []).append(event)
        for ctrl, record in enumerate(self.records):
            record.step(by_ctrl.get(ctrl, ()), bool((clear >> ctrl) & 1))

    def reset(self):
        """rst_n; func_rst_n leaves the records alone."""
        for record in self.records:
            record.clear()


def replay(bank, flags, clears=(), skew=0):
    """Feeds a bank with events given by the cycle of their flags and ECC_CLEAR writes given
    by the cycle in which they act, an event reaching the record skew cycles after its flag.
    flags holds (cycle, EccEvent), clears (cycle, mask). Returns the bank."""
    arrivals = {}
    for cycle, event in flags:
        arrivals.setdefault(cycle + skew, []).append(event)
    masks = {}
    for cycle, mask in clears:
        masks[cycle] = masks.get(cycle, 0) | mask
    for cycle in sorted(set(arrivals) | set(masks)):
        bank.step(arrivals.get(cycle, ()), masks.get(cycle, 0))
    return bank


@dataclass
class FaultReport:
    """Fault record of one controller in the safety build; safety_error follows valid."""

    valid: bool = False
    cause: int = 0
    macro: int = 0
    elem: int = 0
    where: int = 0

    def clear(self):
        self.valid = False
        self.cause = 0
        self.macro = 0
        self.elem = 0
        self.where = 0

    def step(self, powerup=None, online=None, events=(), clear=False):
        """One clk cycle. powerup and online are (macro, elem, where) of a fault of that cause
        arriving in the cycle, events the functional error events arriving in it, of which
        only uncorrectable ones are faults. A clear acts before the faults of its cycle."""
        if clear:
            self.clear()
        if self.valid:
            return
        uncorrectable = sorted((e for e in events if e.uncorrectable), key=lambda e: e.macro)
        if powerup is not None:
            self._take(FAULT_CAUSE_POWERUP, *powerup)
        elif online is not None:
            self._take(FAULT_CAUSE_ONLINE, *online)
        elif uncorrectable:
            first = uncorrectable[0]
            self._take(FAULT_CAUSE_ECC, first.macro, 0, first.addr)

    def _take(self, cause, macro, elem, where):
        self.valid = True
        self.cause = cause
        self.macro = macro
        self.elem = elem
        self.where = where

    @property
    def safety_error(self):
        return self.valid

    def info_word(self):
        if not self.valid:
            return 0
        return 1 | (self.cause << 1) | (self.macro << 4) | (self.elem << 12)

    def where_word(self):
        return self.where if self.valid else 0


@dataclass(frozen=True)
class FuncRead:
    """What the owner sees of one functional read, RL + 1 cycles after its edge."""

    data: int
    syndrome: int
    cls: int

    @property
    def corrected(self):
        return int(self.cls == CLASS_CORRECTED)

    @property
    def uncorrectable(self):
        return int(self.cls == CLASS_UNCORRECTABLE)


class EccMacro:
    """The owner's view of one ECC entry: D-bit writes through the encoder into a raw memory
    with the SRAM models' faults, and reads through the decoder."""

    def __init__(self, macro, data_width, faults=(), initial=None):
        width = data_width + check_bits(data_width)
        if width != macro.width:
            raise ValueError(f"{macro.name}: width {macro.width} is not {data_width} data and check bits")
        self.macro = macro
        self.index = macro.index
        self.data_width = data_width
        self.memory = MacroMemory(macro, faults=faults, initial=initial)
        self.now = 0

    def write(self, addr, data):
        """A whole-word functional write; func_mask is not used on an ECC entry."""
        raw = encode(self.data_width, data & ((1 << self.data_width) - 1))
        self.memory.write(addr, raw, self.now)
        self.now += 1
        return raw

    def read(self, addr):
        raw = self.memory.read(addr, self.now)
        self.now += 1
        data, syndrome, cls = decode(self.data_width, raw)
        return FuncRead(data, syndrome, cls)

    def event(self, addr, read):
        """The event of a read, or None for class none."""
        if read.cls == CLASS_NONE:
            return None
        return EccEvent(self.index, read.cls, addr, read.syndrome)
