import re
from dataclasses import dataclass

DIR_UP = 0
DIR_DOWN = 1
DIR_EITHER = 2
DIR_PAUSE = 3

ALGO_MARCH_CM = 0
ALGO_MARCH_X = 1
ALGO_PROG = 2
ALGO_MARCH_CM_2P = 3

PROG_ELEMS = 8
PROG_OPS = 6
ARG_MASK = (1 << 24) - 1
CREAD_LSB = 12

DIR_NAMES = {"up": DIR_UP, "down": DIR_DOWN, "either": DIR_EITHER, "pause": DIR_PAUSE}


@dataclass(frozen=True)
class Operation:
    write: bool
    invert: bool
    concurrent: bool = False
    polarity: bool = False

    @property
    def has_concurrent_read(self):
        """A write that carries a concurrent read (on a two-port macro)."""
        return self.write and self.concurrent

    def __str__(self):
        text = ("w" if self.write else "r") + ("1" if self.invert else "0")
        if self.concurrent:
            text += ":r" + ("1" if self.polarity else "0")
        return text


@dataclass(frozen=True)
class Element:
    dir: int
    ops: tuple = ()
    pause: int = 0

    @property
    def is_pause(self):
        return self.dir == DIR_PAUSE

    @property
    def cycles(self):
        """Run cycles of a pause element, an arg of 0 counting as 1."""
        return max(self.pause, 1)

    @classmethod
    def decode(cls, word):
        word &= 0xFFFF_FFFF
        direction = word & 3
        op_count = (word >> 5) & 7
        arg = (word >> 8) & ARG_MASK
        if direction == DIR_PAUSE:
            return cls(DIR_PAUSE, (), arg)
        if not 1 <= op_count <= PROG_OPS:
            raise ValueError(f"element {word:#010x}: op_count {op_count} is refused by the store")
        ops = []
        for k in range(op_count):
            write = bool((arg >> (2 * k + 1)) & 1)
            # a read carries no concurrent read, so its fields are dropped like reserved bits
            concurrent = write and bool((arg >> (CREAD_LSB + 2 * k + 1)) & 1)
            ops.append(
                Operation(
                    write=write,
                    invert=bool((arg >> (2 * k)) & 1),
                    concurrent=concurrent,
                    polarity=concurrent and bool((arg >> (CREAD_LSB + 2 * k)) & 1),
                )
            )
        return cls(direction, tuple(ops), 0)

    def encode(self):
        if self.is_pause:
            return ((self.pause & ARG_MASK) << 8) | DIR_PAUSE
        arg = 0
        for k, op in enumerate(self.ops):
            arg |= (int(op.write) << (2 * k + 1)) | (int(op.invert) << (2 * k))
            arg |= (int(op.concurrent) << (CREAD_LSB + 2 * k + 1)) | (int(op.polarity) << (CREAD_LSB + 2 * k))
        return (arg << 8) | (len(self.ops) << 5) | self.dir

    @classmethod
    def parse(cls, text):
        """Element from March notation, for example "down(r1,w0)", "up(r0,w1:r0)" or "pause(500)"."""
        match = re.fullmatch(r"\s*(\w+)\s*\(([^)]*)\)\s*", text)
        if not match or match.group(1) not in DIR_NAMES:
            raise ValueError(f"cannot parse element {text!r}")
        direction = DIR_NAMES[match.group(1)]
        body = match.group(2).strip()
        if direction == DIR_PAUSE:
            return cls(DIR_PAUSE, (), int(body, 0))
        ops = []
        for item in body.split(","):
            match = re.fullmatch(r"\s*([rw])([01])\s*(?::\s*r([01]))?\s*", item)
            if not match or (match.group(1) == "r" and match.group(3) is not None):
                raise ValueError(f"cannot parse operation {item!r}")
            kind, value, cread = match.groups()
            ops.append(
                Operation(
                    write=kind == "w",
                    invert=value == "1",
                    concurrent=cread is not None,
                    polarity=cread == "1",
                )
            )
        if not 1 <= len(ops) <= PROG_OPS:
            raise ValueError(f"{text!r}: 1 to 6 operations per element")
        return cls(direction, tuple(ops), 0)

    def __str__(self):
        name = {v: k for k, v in DIR_NAMES.items()}[self.dir]
        if self.is_pause:
            return f"pause({self.pause})"
        return f"{name}({','.join(str(op) for op in self.ops)})"


def parse_program(text):
    """Program from March notation separated by spaces or semicolons."""
    items = re.findall(r"\w+\s*\([^)]*\)", text)
    return tuple(Element.parse(item) for item in items)


def encode_program(elements):
    return [Element.parse(e).encode() if isinstance(e, str) else e.encode() for e in elements]


def decode_program(words, count=None):
    words = list(words)
    if count is None:
        count = len(words)
    if not 1 <= count <= PROG_ELEMS or count > len(words):
        raise ValueError(f"element count {count} is refused by the store")
    return tuple(Element.decode(word) for word in words[:count])


def has_concurrent_reads(program):
    """True when a non-pause element has a write that carries a concurrent read."""
    return any(
        op.has_concurrent_read for element in program if not element.is_pause for op in element.ops
    )


MARCH_CM = parse_program("either(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) either(r0)")
MARCH_X = parse_program("up(w0) up(r0,w1) up(r1,w0)")
MARCH_CM_2P = parse_program("either(w0) up(r0,w1:r0) up(r1,w0:r1) down(r0,w1:r0) down(r1,w0:r1) either(r0)")

# reset contents of every program store
MARCH_CM_WORDS = (0x0000_0222, 0x0000_0C40, 0x0000_0940, 0x0000_0C41, 0x0000_0941, 0x0000_0022)
MARCH_X_WORDS = (0x0000_0220, 0x0000_0C40, 0x0000_0940)
MARCH_CM_2P_WORDS = (0x0000_0222, 0x0080_0C40, 0x00C0_0940, 0x0080_0C41, 0x00C0_0941, 0x0000_0022)


def program_for(algo, store_words=None, store_count=None):
    if algo == ALGO_MARCH_CM:
        return MARCH_CM
    if algo == ALGO_MARCH_X:
        return MARCH_X
    if algo == ALGO_MARCH_CM_2P:
        return MARCH_CM_2P
    if algo == ALGO_PROG:
        if store_words is None:
            return decode_program(MARCH_CM_WORDS)
        return decode_program(store_words, store_count)
    raise ValueError(f"ALGO {algo} is refused")


def walk_passes(bg, walk_setting, width):
    if bg not in (4, 5):
        return 1
    if walk_setting == 0 or walk_setting > width:
        return width
    return walk_setting
