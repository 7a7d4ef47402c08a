from dataclasses import dataclass, fields

from .regs import IR_LOG, Reg, RegStatus

LOG_TDR_LEN = 234

# gmb_log_t from its least significant bit
ENTRY_LAYOUT = (
    ("fail_bits", 144),
    ("walk", 8),
    ("bg", 3),
    ("op", 3),
    ("elem", 3),
    ("col", 3),
    ("row", 14),
    ("addr", 14),
    ("stamp", 32),
    ("macro", 7),
)
ENTRY_BITS = sum(width for _, width in ENTRY_LAYOUT)


@dataclass(frozen=True)
class LogEntry:
    macro: int
    stamp: int
    addr: int
    row: int
    col: int
    elem: int
    op: int
    bg: int
    walk: int
    fail_bits: int

    @classmethod
    def from_packed(cls, value):
        values = {}
        for name, width in ENTRY_LAYOUT:
            values[name] = value & ((1 << width) - 1)
            value >>= width
        return cls(**values)

    def packed(self):
        value = 0
        shift = 0
        for name, width in ENTRY_LAYOUT:
            value |= (getattr(self, name) & ((1 << width) - 1)) << shift
            shift += width
        return value

    @classmethod
    def from_head(cls, words):
        head0, head1, head2 = words[0], words[1], words[2]
        fail_bits = 0
        for index, word in enumerate(words[3:8]):
            fail_bits |= word << (32 * index)
        return cls(
            macro=(head0 >> 1) & 0x7F,
            elem=(head0 >> 8) & 7,
            op=(head0 >> 11) & 7,
            bg=(head0 >> 14) & 7,
            walk=(head0 >> 24) & 0xFF,
            row=head1 & 0x3FFF,
            col=(head1 >> 14) & 7,
            addr=(head1 >> 18) & 0x3FFF,
            stamp=head2,
            fail_bits=fail_bits & ((1 << 144) - 1),
        )

    @classmethod
    def coerce(cls, other):
        if isinstance(other, cls):
            return other
        if isinstance(other, dict):
            return cls(**{f.name: int(other[f.name]) for f in fields(cls)})
        return cls(**{f.name: int(getattr(other, f.name)) for f in fields(cls)})

    def diff(self, other):
        return [
            f"{f.name}: expected {getattr(other, f.name):#x}, seen {getattr(self, f.name):#x}"
            for f in fields(self)
            if getattr(self, f.name) != getattr(other, f.name)
        ]

    def __str__(self):
        return (
            f"macro {self.macro} stamp {self.stamp} addr {self.addr} row {self.row} col {self.col} "
            f"elem {self.elem} op {self.op} bg {self.bg} walk {self.walk} fail {self.fail_bits:#x}"
        )


class LogDrain:
    """Drains controller logs through the LOG TDR or the LOG_HEAD and LOG_POP registers."""

    def __init__(self, reg, table):
        self.reg = reg
        self.table = table
        self.selected = None

    async def _select(self, ctrl):
        await self.reg.tap.shift_dr(LOG_TDR_LEN, ctrl & 7, ir=IR_LOG)
        self.selected = ctrl

    async def tdr_scan(self, ctrl, pop):
        """One LOG scan: returns (status, valid, entry) of the capture. POP is shifted in only
        when the capture holds a valid entry and the bridge is not busy."""

        def hook(index, captured):
            if index == 3:
                valid = (captured >> 2) & 1
                status = captured & 3
                return int(pop and valid == 1 and status != RegStatus.BUSY)
            return None

        captured = await self.reg.tap.shift_dr(LOG_TDR_LEN, ctrl & 7, hook=hook, ir=IR_LOG)
        status = RegStatus(captured & 3)
        valid = (captured >> 2) & 1
        entry = LogEntry.from_packed(captured >> 3) if valid else None
        return status, valid, entry

    async def drain_tdr(self, ctrl, limit=None, busy_limit=64):
        """Shift out and pop entries of one controller until its log reads empty."""
        entries = []
        await self._select(ctrl)
        busy = 0
        while limit is None or len(entries) < limit:
            status, valid, entry = await self.tdr_scan(ctrl, pop=True)
            if status == RegStatus.BUSY:
                busy += 1
                if busy > busy_limit:
                    raise RuntimeError(f"LOG TDR of controller {ctrl} BUSY {busy} scans in a row")
                continue
            busy = 0
            if not valid:
                break
            if self.table[entry.macro]["ctrl"] != ctrl:
                raise RuntimeError(f"LOG TDR of controller {ctrl} gave an entry of macro {entry.macro}")
            entries.append(entry)
        return entries

    async def head_regs(self, ctrl):
        await self.reg.write(Reg.LOG_SEL, ctrl)
        words = [await self.reg.read(Reg.LOG_HEAD0 + 4 * i) for i in range(8)]
        return words

    async def drain_regs(self, ctrl, limit=None):
        entries = []
        await self.reg.write(Reg.LOG_SEL, ctrl)
        while limit is None or len(entries) < limit:
            words = [await self.reg.read(Reg.LOG_HEAD0 + 4 * i) for i in range(8)]
            if not words[0] & 1:
                if any(words):
                    raise RuntimeError(f"empty LOG_HEAD of controller {ctrl} reads {words}")
                break
            entries.append(LogEntry.from_head(words))
            await self.reg.write(Reg.LOG_POP, 0)
        return entries
