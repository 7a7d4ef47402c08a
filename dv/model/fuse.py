from dataclasses import dataclass, field

from .repair import SpareState

FUSE_WORDS = 256
FUSE_MARKER = 0x474D_4655
WORD_MASK = 0xFFFF_FFFF
COUNT_MASK = 0xFF

# record fields
ENABLE_BIT = 0
ADDR_SHIFT = 1
ROW_ADDR_MASK = 0x3FFF
COL_ADDR_MASK = 0xFF
RESERVED_MASK = 0x7FFF_8000
PARITY_SHIFT = 31


def parity(word):
    return bin(word & 0x7FFF_FFFF).count("1") & 1


def record_word(enable, address):
    """Record of one spare; a spare that is not in use is blank."""
    if not enable:
        return 0
    word = (1 << ENABLE_BIT) | ((address & ROW_ADDR_MASK) << ADDR_SHIFT)
    return word | (parity(word) << PARITY_SHIFT)


def record_valid(word):
    return not word & RESERVED_MASK and (word >> PARITY_SHIFT) & 1 == parity(word)


@dataclass(frozen=True)
class ChainSlot:
    macro: int
    kind: str  # "row" or "col"
    slot: int

    @property
    def address_mask(self):
        return ROW_ADDR_MASK if self.kind == "row" else COL_ADDR_MASK


def chain(table):
    """Spares in chain order: macros with spares in index order, each with its spare rows
    and then its spare columns."""
    slots = []
    for macro in table:
        slots += [ChainSlot(macro.index, "row", k) for k in range(macro.spare_rows)]
        slots += [ChainSlot(macro.index, "col", k) for k in range(macro.spare_cols)]
    if len(slots) + 1 > FUSE_WORDS:
        raise ValueError(f"{len(slots)} records do not fit in {FUSE_WORDS} fuse words")
    return slots


def record_address(position):
    return 1 + position


def blank_states(table):
    return {m.index: SpareState.blank(m.spare_rows, m.spare_cols) for m in table if m.spare_rows or m.spare_cols}


def image_words(table, states):
    """The image that holds the given spare states, marker first, as a list of words."""
    words = [FUSE_MARKER]
    for entry in chain(table):
        macro = table[entry.macro]
        state = states.get(entry.macro) or SpareState.blank(macro.spare_rows, macro.spare_cols)
        enable, address = (state.rows if entry.kind == "row" else state.cols)[entry.slot]
        words.append(record_word(enable, address & entry.address_mask))
    return words


def read_word(stored, read_one, address):
    return (stored.get(address, 0) | read_one.get(address, 0)) & WORD_MASK


# load


@dataclass
class LoadOutcome:
    marker: bool
    parity_errors: int
    states: dict

    @property
    def parity_err(self):
        return self.parity_errors > 0


def load(table, stored, read_one=None, macros=None):
    """Repairs that a load takes from the image. stored maps addresses to the fuse words,
    read_one to the bits that read as 1; macros limits the segments that are updated."""
    read_one = read_one or {}
    marker = read_word(stored, read_one, 0) == FUSE_MARKER
    states = {}
    parity_errors = 0
    slots = {}
    for position, entry in enumerate(chain(table)):
        word = read_word(stored, read_one, record_address(position)) if marker else 0
        if word and not record_valid(word):
            parity_errors += 1
            word = 0
        enable = bool(word & 1)
        address = (word >> ADDR_SHIFT) & entry.address_mask if enable else 0
        slots.setdefault(entry.macro, {"row": [], "col": []})[entry.kind].append((enable, address))
    for macro, kinds in slots.items():
        if macros is None or macro in macros:
            states[macro] = SpareState(tuple(kinds["row"]), tuple(kinds["col"]))
    return LoadOutcome(marker, min(parity_errors, COUNT_MASK), states)


# soft repair and the wanted image


@dataclass(frozen=True)
class AnalyzerResult:
    done: bool
    repairable: bool
    alloc: SpareState


def soft_repair(outputs, results):
    """Repair outputs after SOFT_REPAIR: the allocation of every macro whose result is done
    and repairable, the current outputs elsewhere."""
    after = dict(outputs)
    for macro, result in results.items():
        if macro in after and result.done and result.repairable:
            after[macro] = result.alloc
    return after


def wanted_states(outputs, results):
    return soft_repair(outputs, results)


# program and verify


@dataclass
class ProgramOutcome:
    programmed: int
    conflicts: int
    conflict: bool
    stored: dict
    pulses: list = field(default_factory=list)


def program(table, stored, wanted, no_program=None, read_one=None):
    """PROGRAM over an eFuse whose words are stored, with the bits that do not program and
    the bits that read as 1. wanted maps macros to the wanted spare states."""
    no_program = no_program or {}
    read_one = read_one or {}
    stored = dict(stored)
    pulses = []

    def burn(address, word):
        for bit in range(32):
            if (word >> bit) & 1:
                pulses.append((address, bit))
                if not (no_program.get(address, 0) >> bit) & 1:
                    stored[address] = stored.get(address, 0) | (1 << bit)

    marker = read_word(stored, read_one, 0)
    if marker == 0:
        burn(0, FUSE_MARKER)
    elif marker != FUSE_MARKER:
        return ProgramOutcome(0, 1, True, stored, pulses)

    programmed = 0
    conflicts = 0
    words = image_words(table, wanted)
    for position in range(1, len(words)):
        got = read_word(stored, read_one, position)
        want = words[position]
        if got == want:
            continue
        if got == 0:
            burn(position, want)
            programmed += 1
        else:
            conflicts += 1
    return ProgramOutcome(min(programmed, COUNT_MASK), min(conflicts, COUNT_MASK), conflicts > 0, stored, pulses)


@dataclass
class VerifyOutcome:
    mismatches: int
    words: list

    @property
    def verify_err(self):
        return self.mismatches > 0


def verify(table, stored, wanted, read_one=None):
    read_one = read_one or {}
    words = image_words(table, wanted)
    differ = [a for a, want in enumerate(words) if read_word(stored, read_one, a) != want]
    return VerifyOutcome(min(len(differ), COUNT_MASK), differ)


# registers


def fuse_status_word(busy=False, loaded=False, marker=False, parity_err=False, conflict=False, verify_err=False):
    return (
        int(busy)
        | (int(loaded) << 1)
        | (int(marker) << 2)
        | (int(parity_err) << 3)
        | (int(conflict) << 4)
        | (int(verify_err) << 5)
    )


def fuse_count_word(programmed=0, conflicts=0, mismatches=0, parity_errors=0):
    return (
        (programmed & COUNT_MASK)
        | ((conflicts & COUNT_MASK) << 8)
        | ((mismatches & COUNT_MASK) << 16)
        | ((parity_errors & COUNT_MASK) << 24)
    )
