from dataclasses import dataclass
from enum import IntEnum

FAULTS_MAX = 16


class FaultKind(IntEnum):
    NONE = 0
    STUCK_AT = 1
    TRANSITION_UP = 2
    TRANSITION_DOWN = 3
    INVERSION_RISE = 4
    INVERSION_FALL = 5
    IDEMPOTENT_RISE = 6
    IDEMPOTENT_FALL = 7
    DECODER_ALIAS = 8
    DECODER_MULTIPLE = 9
    READ_DESTRUCTIVE = 10
    RETENTION = 11
    PORT_READ_DISTURB = 12
    PORT_WRITE_DISTURB = 13


COUPLING_KINDS = {
    FaultKind.INVERSION_RISE: (1, True),
    FaultKind.INVERSION_FALL: (0, True),
    FaultKind.IDEMPOTENT_RISE: (1, False),
    FaultKind.IDEMPOTENT_FALL: (0, False),
}

PORT_KINDS = (FaultKind.PORT_READ_DISTURB, FaultKind.PORT_WRITE_DISTURB)
VICTIM_KINDS = {FaultKind.DECODER_ALIAS, FaultKind.DECODER_MULTIPLE, *COUPLING_KINDS, *PORT_KINDS}


@dataclass(frozen=True)
class Fault:
    kind: int
    addr_a: int = 0
    bit_a: int = 0
    addr_v: int = 0
    bit_v: int = 0
    value: int = 0
    cycles: int = 0


@dataclass(frozen=True)
class Repair:
    """Enabled spares: physical rows for spare rows 0 and 1, data bits for spare columns 0 and 1."""

    rows: tuple = ()
    cols: tuple = ()


class UndefinedRead(Exception):
    """A read returned bits that were never written, so the compare result is X."""


class MacroMemory:
    def __init__(self, macro, faults=(), initial=None, repair=None, initial_write_clk=0, ports=None):
        self.macro = macro
        self.ports = getattr(macro, "ports", 1) if ports is None else ports
        self.width_mask = macro.width_mask
        self.faults = tuple(faults)
        self.repair = repair or Repair()
        self.initial_write_clk = initial_write_clk

        depth = macro.depth
        if initial is None:
            self.words = [0] * depth
            self.known = [0] * depth
        elif isinstance(initial, int):
            self.words = [initial & self.width_mask] * depth
            self.known = [self.width_mask] * depth
        else:
            if len(initial) != depth:
                raise ValueError(f"{macro.name}: initial contents need {depth} words")
            self.words = [int(w) & self.width_mask for w in initial]
            self.known = [self.width_mask] * depth

        self._check_repair()
        self._build_spares()
        self._build_faults()

    # spares

    def _check_repair(self):
        macro = self.macro
        if len(self.repair.rows) > macro.spare_rows or len(self.repair.cols) > macro.spare_cols:
            raise ValueError(f"{macro.name}: more spares enabled than the macro has")
        for row in self.repair.rows:
            if not 0 <= row < macro.rows:
                raise ValueError(f"{macro.name}: spare row address {row} outside the macro")
        for bit in self.repair.cols:
            if not 0 <= bit < macro.width:
                raise ValueError(f"{macro.name}: spare column address {bit} outside the word")

    def _build_spares(self):
        macro = self.macro
        self.spare_row_of = {}
        for k, row in enumerate(self.repair.rows):
            for col in range(macro.col_mux):
                self.spare_row_of.setdefault(macro.logical(row, col), k)
        self.spare_row_words = [dict() for _ in self.repair.rows]
        # known bits of a spare row word after a masked write, absent once all are known
        self.spare_row_known = [dict() for _ in self.repair.rows]
        self.spare_col_bits = [dict() for _ in self.repair.cols]
        col_mask = 0
        for bit in self.repair.cols:
            col_mask |= 1 << bit
        self.array_mask = self.width_mask & ~col_mask

    # fault table

    def _build_faults(self):
        macro = self.macro
        if len(self.faults) > FAULTS_MAX:
            raise ValueError(f"{macro.name}: at most {FAULTS_MAX} faults per macro")
        self.stuck = {}
        self.transition_up = {}
        self.transition_down = {}
        self.couplings = {}
        self.aggressor_words = set()
        self.alias = {}
        self.multiple = {}
        self.read_destructive = {}
        self.retention = {}
        self.last_write = {}
        self.port_faults = []

        for fault in self.faults:
            kind = FaultKind(fault.kind)
            if kind == FaultKind.NONE:
                continue
            self._check_cell(fault.addr_a, fault.bit_a)
            if kind in VICTIM_KINDS:
                self._check_cell(fault.addr_v, fault.bit_v)
            a, bit = fault.addr_a, 1 << fault.bit_a

            if kind == FaultKind.STUCK_AT:
                mask, value = self.stuck.get(a, (0, 0))
                value = (value & ~bit) | (bit if fault.value & 1 else 0)
                self.stuck[a] = (mask | bit, value)
            elif kind == FaultKind.TRANSITION_UP:
                self.transition_up[a] = self.transition_up.get(a, 0) | bit
            elif kind == FaultKind.TRANSITION_DOWN:
                self.transition_down[a] = self.transition_down.get(a, 0) | bit
            elif kind in COUPLING_KINDS:
                rising, inverting = COUPLING_KINDS[kind]
                action = (rising, inverting, fault.addr_v, fault.bit_v, fault.value & 1)
                self.couplings.setdefault((a, fault.bit_a), []).append(action)
                self.aggressor_words.add(a)
            elif kind == FaultKind.DECODER_ALIAS:
                self.alias.setdefault(a, fault.addr_v)
            elif kind == FaultKind.DECODER_MULTIPLE:
                self.multiple.setdefault(a, []).append(fault.addr_v)
            elif kind == FaultKind.READ_DESTRUCTIVE:
                self.read_destructive[a] = self.read_destructive.get(a, 0) | bit
            elif kind == FaultKind.RETENTION:
                self.retention.setdefault(a, []).append((fault.bit_a, fault.value & 1, fault.cycles))
            elif kind in PORT_KINDS and a != fault.addr_v:
                self.port_faults.append((kind, a, fault.bit_a, fault.addr_v, fault.bit_v))

        for addr, (mask, value) in self.stuck.items():
            self.words[addr] = (self.words[addr] & ~mask) | value
            self.known[addr] |= mask

    def _check_cell(self, addr, bit):
        macro = self.macro
        if not 0 <= addr < macro.depth or not 0 <= bit < macro.width:
            raise ValueError(f"{macro.name}: fault cell ({addr}, {bit}) outside the macro")

    @property
    def fault_free(self):
        return not any(FaultKind(f.kind) != FaultKind.NONE for f in self.faults)

    def _force(self, addr):
        stuck = self.stuck.get(addr)
        if stuck:
            mask, value = stuck
            self.words[addr] = (self.words[addr] & ~mask) | value

    # pins

    def write(self, addr, data, now=0):
        data &= self.width_mask
        k = self.spare_row_of.get(addr)
        if k is not None:
            self.spare_row_words[k][addr] = data
            self.spare_row_known[k].pop(addr, None)
            return
        for k, bit in enumerate(self.repair.cols):
            self.spare_col_bits[k][addr] = (data >> bit) & 1

        mask = self.array_mask
        self._write_word(self.alias.get(addr, addr), data, mask, now)
        for target in self.multiple.get(addr, ()):
            self._write_word(target, data, mask, now)

    def write_masked(self, addr, data, mask, now=0):
        """A write of the bits whose mask bit is 1."""
        full = mask & self.width_mask == self.width_mask
        self._write_cycle(addr, data, mask & self.width_mask, full, now)

    def _write_masked(self, addr, data, mask, now):
        data &= self.width_mask
        mask &= self.width_mask
        k = self.spare_row_of.get(addr)
        if k is not None:
            words = self.spare_row_words[k]
            old = words.get(addr, 0)
            known = self.spare_row_known[k].get(addr, self.width_mask) if addr in words else 0
            words[addr] = (old & ~mask) | (data & mask)
            known |= mask
            if known == self.width_mask:
                self.spare_row_known[k].pop(addr, None)
            else:
                self.spare_row_known[k][addr] = known
            return
        for k, bit in enumerate(self.repair.cols):
            if (mask >> bit) & 1:
                self.spare_col_bits[k][addr] = (data >> bit) & 1

        mask &= self.array_mask
        self._write_word(self.alias.get(addr, addr), data, mask, now)
        for target in self.multiple.get(addr, ()):
            self._write_word(target, data, mask, now)

    def _write_word(self, target, data, mask, now):
        if target in self.aggressor_words:
            self._write_bits(target, data, mask, now)
            return

        old = self.words[target]
        known = self.known[target]
        new = (old & ~mask) | (data & mask)
        up = self.transition_up.get(target)
        if up:
            new &= ~(up & known & ~old & new & mask)
        down = self.transition_down.get(target)
        if down:
            new |= down & known & old & ~new & mask
        self.words[target] = new
        self.known[target] = known | mask
        self._force(target)
        if target in self.retention:
            self._restart_retention(target, mask, now)

    def _write_bits(self, target, data, mask, now):
        for bit in range(self.macro.width):
            if not (mask >> bit) & 1:
                continue
            cell = 1 << bit
            word = self.words[target]
            old = (word >> bit) & 1
            old_known = (self.known[target] >> bit) & 1
            value = (data >> bit) & 1
            if old_known:
                if old == 0 and value == 1 and self.transition_up.get(target, 0) & cell:
                    value = 0
                if old == 1 and value == 0 and self.transition_down.get(target, 0) & cell:
                    value = 1
            self.words[target] = (word & ~cell) | (value << bit)
            self.known[target] |= cell
            self._force(target)
            stored = (self.words[target] >> bit) & 1
            if target in self.retention:
                self._restart_retention(target, cell, now)
            if old_known and stored != old:
                for rising, inverting, victim, victim_bit, set_value in self.couplings.get((target, bit), ()):
                    if rising == stored:
                        self._disturb(victim, victim_bit, inverting, set_value)

    def _disturb(self, victim, bit, inverting, value):
        cell = 1 << bit
        if victim in self.spare_row_of or not self.array_mask & cell:
            return
        if inverting:
            self.words[victim] ^= cell
        else:
            self.words[victim] = (self.words[victim] & ~cell) | (value << bit)
            self.known[victim] |= cell
        self._force(victim)

    def _restart_retention(self, target, mask, now):
        for bit, _, _ in self.retention[target]:
            if (mask >> bit) & 1:
                self.last_write[(target, bit)] = now

    def read_write(self, read_addr, write_addr, data, now=0, mask=None):
        """One cycle of a two-port macro with a read and a write. Returns what read returns for
        the read, from the contents before the edge, then applies the write and the port faults.
        A read of the word being written returns undefined bits."""
        full = mask is None or mask & self.width_mask == self.width_mask
        enable = self.width_mask if mask is None else mask & self.width_mask
        if read_addr == write_addr:
            self._write_cycle(write_addr, data, enable, full, now)
            raise UndefinedRead(f"{self.macro.name}: read and write of address {read_addr} in one cycle")

        word, known = self._read_word(read_addr, now)
        self._write_cycle(write_addr, data, enable, full, now)
        if self.ports == 2:
            for kind, addr_a, bit_a, addr_v, bit_v in self.port_faults:
                if addr_a != write_addr or addr_v != read_addr or not (enable >> bit_a) & 1:
                    continue
                if self._replaced(addr_a, bit_a) or self._replaced(addr_v, bit_v):
                    continue
                if kind == FaultKind.PORT_READ_DISTURB:
                    word ^= 1 << bit_v
                else:
                    self.words[addr_v] ^= 1 << bit_v
                    self._force(addr_v)
        if known != self.width_mask:
            raise UndefinedRead(
                f"{self.macro.name}: read of address {read_addr} returns undefined bits {self.width_mask & ~known:#x}"
            )
        return word

    def _write_cycle(self, addr, data, enable, full, now):
        # a subclass may extend write(), so whole-word writes go through it
        if full:
            self.write(addr, data, now)
        else:
            self._write_masked(addr, data, enable, now)

    def _replaced(self, addr, bit):
        return addr in self.spare_row_of or bit in self.repair.cols

    def read(self, addr, now=0):
        word, known = self._read_word(addr, now)
        if known != self.width_mask:
            raise UndefinedRead(
                f"{self.macro.name}: read of address {addr} returns undefined bits {self.width_mask & ~known:#x}"
            )
        return word

    def _read_word(self, addr, now):
        k = self.spare_row_of.get(addr)
        if k is not None:
            word = self.spare_row_words[k].get(addr)
            return (0, 0) if word is None else (word, self.spare_row_known[k].get(addr, self.width_mask))

        target = self.alias.get(addr, addr)
        for bit, value, cycles in self.retention.get(target, ()):
            if now - self.last_write.get((target, bit), self.initial_write_clk) > cycles:
                cell = 1 << bit
                self.words[target] = (self.words[target] & ~cell) | (value << bit)
                self.known[target] |= cell
                self._force(target)
        destructive = self.read_destructive.get(target)
        if destructive:
            self.words[target] ^= destructive
            self._force(target)

        word = self.words[target]
        known = self.known[target]
        for k, bit in enumerate(self.repair.cols):
            cell = 1 << bit
            stored = self.spare_col_bits[k].get(addr)
            word &= ~cell
            if stored is None:
                known &= ~cell
            else:
                word |= stored << bit
                known |= cell
        return word, known

    def peek(self, addr):
        """Word and known mask at addr through the spares, with no fault acting."""
        k = self.spare_row_of.get(addr)
        if k is not None:
            word = self.spare_row_words[k].get(addr)
            return (0, 0) if word is None else (word, self.spare_row_known[k].get(addr, self.width_mask))
        word = self.words[addr]
        known = self.known[addr]
        for k, bit in enumerate(self.repair.cols):
            cell = 1 << bit
            stored = self.spare_col_bits[k].get(addr)
            word &= ~cell
            if stored is None:
                known &= ~cell
            else:
                word |= stored << bit
                known |= cell
        return word, known
