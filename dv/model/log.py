from dataclasses import dataclass, fields

# gmb_log_t from the least significant field up
LOG_LAYOUT = (
    ("fail_bits", 144),
    ("walk", 8),
    ("bg", 3),
    ("op", 3),
    ("elem", 3),
    ("col", 3),
    ("row", 14),
    ("addr", 14),
    ("stamp", 32),
    ("concurrent", 1),
    ("syndrome", 9),
    ("ecc_class", 2),
    ("info", 1),
    ("macro", 7),
)
LOG_BITS = sum(width for _, width in LOG_LAYOUT)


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
    concurrent: int = 0
    syndrome: int = 0
    ecc_class: int = 0
    info: int = 0

    def pack(self):
        """The entry as the packed gmb_log_t, 244 bits."""
        value = 0
        shift = 0
        for name, width in LOG_LAYOUT:
            value |= (getattr(self, name) & ((1 << width) - 1)) << shift
            shift += width
        return value

    @classmethod
    def unpack(cls, value):
        values = {}
        shift = 0
        for name, width in LOG_LAYOUT:
            values[name] = (value >> shift) & ((1 << width) - 1)
            shift += width
        return cls(**values)

    def head_words(self):
        """LOG_HEAD0 to LOG_HEAD7 while this entry is the head."""
        fail = self.fail_bits
        return [
            1 | (self.macro << 1) | (self.elem << 8) | (self.op << 11) | (self.bg << 14) | (self.concurrent << 17)
            | (self.ecc_class << 18) | (self.info << 20) | (self.walk << 24),
            self.row | (self.col << 14) | (self.addr << 18),
            self.stamp & 0xFFFF_FFFF,
            fail & 0xFFFF_FFFF,
            (fail >> 32) & 0xFFFF_FFFF,
            (fail >> 64) & 0xFFFF_FFFF,
            (fail >> 96) & 0xFFFF_FFFF,
            ((fail >> 128) & 0xFFFF) | (self.syndrome << 16),
        ]

    @classmethod
    def from_head_words(cls, words):
        head0, head1, stamp = words[0], words[1], words[2]
        fail = 0
        for k, word in enumerate(words[3:8]):
            fail |= word << (32 * k)
        return cls(
            macro=(head0 >> 1) & 0x7F,
            stamp=stamp,
            addr=(head1 >> 18) & 0x3FFF,
            row=head1 & 0x3FFF,
            col=(head1 >> 14) & 7,
            elem=(head0 >> 8) & 7,
            op=(head0 >> 11) & 7,
            bg=(head0 >> 14) & 7,
            walk=(head0 >> 24) & 0xFF,
            concurrent=(head0 >> 17) & 1,
            ecc_class=(head0 >> 18) & 3,
            info=(head0 >> 20) & 1,
            syndrome=(words[7] >> 16) & 0x1FF,
            fail_bits=fail & ((1 << 144) - 1),
        )

    @classmethod
    def coerce(cls, other):
        """A LogEntry from another entry object or a dict with the same field names."""
        if isinstance(other, cls):
            return other
        # fields added after release 1.1 read 0 where the other entry has none
        if isinstance(other, dict):
            return cls(**{f.name: int(other.get(f.name, 0)) for f in fields(cls)})
        return cls(**{f.name: int(getattr(other, f.name, 0)) for f in fields(cls)})

    def as_dict(self):
        return {f.name: getattr(self, f.name) for f in fields(self)}

    def diff(self, expected):
        return [
            f"{f.name}: expected {getattr(expected, f.name):#x}, seen {getattr(self, f.name):#x}"
            for f in fields(self)
            if getattr(self, f.name) != getattr(expected, f.name)
        ]

    def __str__(self):
        return (
            f"macro {self.macro} stamp {self.stamp} addr {self.addr} row {self.row} col {self.col} "
            f"elem {self.elem} op {self.op} bg {self.bg} walk {self.walk} fail {self.fail_bits:#x}"
            + (" concurrent" if self.concurrent else "")
            + (f" syndrome {self.syndrome:#x} class {self.ecc_class} info {self.info}"
               if self.syndrome or self.ecc_class or self.info else "")
        )
