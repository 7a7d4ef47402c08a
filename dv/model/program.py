import re
from dataclasses import dataclass

DIR_UP = 0
DIR_DOWN = 1
DIR_EITHER = 2
DIR_PAUSE = 3

ALGO_MARCH_CM = 0
ALGO_MARCH_X = 1
ALGO_PROG = 2

PROG_ELEMS = 8
PROG_OPS = 6
ARG_MASK = (1 << 24) - 1

DIR_NAMES = {"up": DIR_UP, "down": DIR_DOWN, "either": DIR_EITHER, "pause": DIR_PAUSE}


@dataclass(frozen=True)
class Operation:
    write: bool
    invert: bool

    def __str__(self):
        return ("w" if self.write else "r") + ("1" if self.invert else "0")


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
        ops = tuple(
            Operation(write=bool((arg >> (2 * k + 1)) & 1), invert=bool((arg >> (2 * k)) & 1))
            for k in range(op_count)
        )
        return cls(direction, ops, 0)

    def encode(self):
        if self.is_pause:
            return ((self.pause & ARG_MASK) << 8) | DIR_PAUSE
        arg = 0
        for k, op in enumerate(self.ops):
            arg |= (int(op.write) << (2 * k + 1)) | (int(op.invert) << (2 * k))
        return (arg << 8) | (len(self.ops) << 5) | self.dir

    @classmethod
    def parse(cls, text):
        """Element from March notation, for example "down(r1,w0)" or "pause(500)"."""
        match = re.fullmatch(r"\s*(\w+)\s*\(([^)]*)\)\s*", text)
        if not match or match.group(1) not in DIR_NAMES:
            raise ValueError(f"cannot parse element {text!r}")
        direction = DIR_NAMES[match.group(1)]
        body = match.group(2).strip()
        if direction == DIR_PAUSE:
            return cls(DIR_PAUSE, (), int(body, 0))
        ops = []
        for item in body.split(","):
            item = item.strip()
            if item not in ("r0", "r1", "w0", "w1"):
                raise ValueError(f"cannot parse operation {item!r}")
            ops.append(Operation(write=item[0] == "w", invert=item[1] == "1"))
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


MARCH_CM = parse_program("either(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) either(r0)")
MARCH_X = parse_program("up(w0) up(r0,w1) up(r1,w0)")

# reset contents of every program store
MARCH_CM_WORDS = (0x0000_0222, 0x0000_0C40, 0x0000_0940, 0x0000_0C41, 0x0000_0941, 0x0000_0022)
MARCH_X_WORDS = (0x0000_0220, 0x0000_0C40, 0x0000_0940)


def program_for(algo, store_words=None, store_count=None):
    if algo == ALGO_MARCH_CM:
        return MARCH_CM
    if algo == ALGO_MARCH_X:
        return MARCH_X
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
