from dataclasses import dataclass


@dataclass(frozen=True)
class RepairPlan:
    repairable: bool
    rows: tuple = ()
    cols: tuple = ()
    analysed: bool = True


NOT_ANALYSED = RepairPlan(False, analysed=False)


def failing_cells(fails):
    """(physical row, data bit) of every failing cell in log entries or fails."""
    cells = set()
    for fail in fails:
        bits = fail.fail_bits
        bit = 0
        while bits:
            if bits & 1:
                cells.add((fail.row, bit))
            bits >>= 1
            bit += 1
    return cells


def find_repair(fails, spare_rows, spare_cols, used_rows=(), used_cols=()):
    """Search every assignment of the free spares for one that covers every logged fail.

    A spare row replaces a physical row at every column select and a spare column replaces
    a data bit at every column select. A fail in a used spare row can only be covered by a
    free spare column, and a fail in a used spare column only by a free spare row. The plan
    lists the newly allocated rows and columns, as few as cover every fail.
    """
    free_rows = spare_rows - len(used_rows)
    free_cols = spare_cols - len(used_cols)
    if free_rows < 0 or free_cols < 0:
        raise ValueError("more spares in use than the macro has")
    used_rows = frozenset(used_rows)
    used_cols = frozenset(used_cols)
    cells = sorted(failing_cells(fails))

    def search(rows, cols, spares):
        for row, bit in cells:
            if row in rows or bit in cols:
                continue
            if len(rows) + len(cols) == spares:
                return None
            if row not in used_rows and len(rows) < free_rows:
                found = search(rows | {row}, cols, spares)
                if found:
                    return found
            if bit not in used_cols and len(cols) < free_cols:
                found = search(rows, cols | {bit}, spares)
                if found:
                    return found
            return None
        return rows, cols

    for spares in range(free_rows + free_cols + 1):
        found = search(frozenset(), frozenset(), spares)
        if found is not None:
            rows, cols = found
            return RepairPlan(True, tuple(sorted(rows)), tuple(sorted(cols)))
    return RepairPlan(False)


@dataclass(frozen=True)
class SpareState:
    """Repair outputs of one macro slot by slot, as (enable, address) pairs for spare rows
    0 and 1 and spare columns 0 and 1. The address of a disabled slot is not significant."""

    rows: tuple = ()
    cols: tuple = ()

    @classmethod
    def blank(cls, spare_rows, spare_cols):
        return cls(((False, 0),) * spare_rows, ((False, 0),) * spare_cols)

    @classmethod
    def from_pins(cls, spare_rows, spare_cols, row_en, row_addr, col_en, col_addr):
        rows = tuple((bool((row_en >> k) & 1), row_addr[k]) for k in range(spare_rows))
        cols = tuple((bool((col_en >> k) & 1), col_addr[k]) for k in range(spare_cols))
        return cls(rows, cols).normal()

    def normal(self):
        """The same state with the addresses of disabled slots set to 0, for comparisons."""
        return SpareState(
            tuple((True, a) if e else (False, 0) for e, a in self.rows),
            tuple((True, a) if e else (False, 0) for e, a in self.cols),
        )

    @property
    def used_rows(self):
        return tuple(a for e, a in self.rows if e)

    @property
    def used_cols(self):
        return tuple(a for e, a in self.cols if e)

    @property
    def row_en(self):
        return sum(1 << k for k, (e, _) in enumerate(self.rows) if e)

    @property
    def col_en(self):
        return sum(1 << k for k, (e, _) in enumerate(self.cols) if e)

    def repair(self):
        from .memory import Repair

        return Repair(self.used_rows, self.used_cols)

    def with_new(self, rows=(), cols=()):
        """New spares placed in the free slots in slot order."""

        def place(slots, addresses):
            slots = list(slots)
            for address in addresses:
                free = next((k for k, (e, _) in enumerate(slots) if not e), None)
                if free is None:
                    raise ValueError("no free slot for a new spare")
                slots[free] = (True, address)
            return tuple(slots)

        return SpareState(place(self.rows, rows), place(self.cols, cols))


def analyze(fails, spare_rows, spare_cols, start=None):
    """The analyzer's expected verdict for one macro: the plan of find_repair over the
    spares that are free in the state at START."""
    start = start or SpareState.blank(spare_rows, spare_cols)
    if not spare_rows and not spare_cols:
        return RepairPlan(not failing_cells(fails))
    return find_repair(fails, spare_rows, spare_cols, start.used_rows, start.used_cols)


def verdict(macro, fails, start=None, ecc_mode=0):
    """The analyzer's expected verdict for one macro in a run with the given ECC mode. An
    ECC entry tested through the code (modes 1 to 3) is not analysed."""
    if macro.ecc and ecc_mode:
        return NOT_ANALYSED
    return analyze(fails, macro.spare_rows, macro.spare_cols, start)


def uncovered_cells(fails, start, alloc):
    """Failing cells that the allocation leaves uncovered. A new spare is one enabled in
    alloc in a slot that was free at START. A cell in a row of a spare row in use needs a
    new spare column, and a cell in a data bit of a spare column in use a new spare row."""
    new_rows = {a for (e0, _), (e1, a) in zip(start.rows, alloc.rows) if e1 and not e0}
    new_cols = {a for (e0, _), (e1, a) in zip(start.cols, alloc.cols) if e1 and not e0}
    used_rows = set(start.used_rows)
    used_cols = set(start.used_cols)
    missing = []
    for row, bit in sorted(failing_cells(fails)):
        if row in used_rows:
            covered = bit in new_cols
        elif bit in used_cols:
            covered = row in new_rows
        else:
            covered = row in new_rows or bit in new_cols
        if not covered:
            missing.append((row, bit))
    return missing


@dataclass(frozen=True)
class SpareStuck:
    """A stuck cell of spare storage: in spare row slot, at the logical column of addr and
    data bit bit, or in spare column slot at logical address addr."""

    column: bool
    slot: int
    addr: int
    bit: int
    value: int


def spare_memory(macro, state, faults=(), initial=None, spare_stuck=(), initial_write_clk=0):
    from .memory import MacroMemory

    class SpareMemory(MacroMemory):
        """Memory behind repair outputs given slot by slot, with stuck cells in spare storage.
        A data bit under a spare column in a row under a spare row is held where the two
        spares cross, a cell of neither, which a masked write changes only where its mask
        bit is 1."""

        def __init__(self):
            self.state = state
            self.row_index = {slot: j for j, slot in enumerate(k for k, (e, _) in enumerate(state.rows) if e)}
            self.col_index = {slot: j for j, slot in enumerate(k for k, (e, _) in enumerate(state.cols) if e)}
            self.spare_stuck = tuple(spare_stuck)
            self.cross = {}
            super().__init__(macro, faults, initial, state.repair(), initial_write_clk)

        @property
        def fault_free(self):
            return False

        def write(self, addr, data, now=0):
            super().write(addr, data, now)
            self._write_cross(addr, data, self.width_mask)

        def _write_masked(self, addr, data, mask, now):
            super()._write_masked(addr, data, mask, now)
            self._write_cross(addr, data, mask & self.width_mask)

        def _write_cross(self, addr, data, mask):
            k = self.spare_row_of.get(addr)
            if k is None:
                return
            for c, bit in enumerate(self.repair.cols):
                if (mask >> bit) & 1:
                    self.cross[(k, c, addr % macro.col_mux)] = (data >> bit) & 1

        def _stuck(self, addr, row_index, column, word, known):
            for fault in self.spare_stuck:
                if fault.column != column or fault.bit >= macro.width:
                    continue
                cell = 1 << fault.bit
                if column:
                    # where both spare columns name one bit, spare 0 is read
                    j = self.col_index.get(fault.slot)
                    hit = (
                        j is not None
                        and fault.bit in self.repair.cols
                        and self.repair.cols.index(fault.bit) == j
                        and fault.addr == addr
                    )
                else:
                    hit = (
                        row_index is not None
                        and self.row_index.get(fault.slot) == row_index
                        and fault.addr % macro.col_mux == addr % macro.col_mux
                    )
                if hit:
                    word = (word & ~cell) | ((fault.value & 1) << fault.bit)
                    known |= cell
            return word, known

        def _read_word(self, addr, now):
            word, known = super()._read_word(addr, now)
            k = self.spare_row_of.get(addr)
            if k is None:
                return self._stuck(addr, None, True, word, known)
            word, known = self._stuck(addr, k, False, word, known)
            return self._read_cross(addr, k, word, known)

        def peek(self, addr):
            word, known = super().peek(addr)
            k = self.spare_row_of.get(addr)
            if k is None:
                return word, known
            return self._read_cross(addr, k, word, known)

        def _read_cross(self, addr, k, word, known):
            # a data bit under a spare column lies where the spare row crosses it
            for c, bit in enumerate(self.repair.cols):
                cell = 1 << bit
                stored = self.cross.get((k, c, addr % macro.col_mux))
                word &= ~cell
                if stored is None:
                    known &= ~cell
                else:
                    word |= stored << bit
                    known |= cell
            return word, known

    return SpareMemory()


def must_repair_steps(fails, spare_rows, spare_cols):
    """Must-repair allocations in the order the fails arrive, with every spare free at START:
    after each fail, a row with more failing data bits than free spare columns takes a spare
    row and a data bit failing in more rows than free spare rows takes a spare column, rows
    first, until neither rule applies. Returns (fail index, 'row' or 'col', address) for each
    allocation, and None in place of the address when no spare of that kind is left."""
    cells = set()
    rows = set()
    cols = set()
    steps = []
    for index, fail in enumerate(fails):
        cells |= failing_cells([fail])
        while True:
            open_cells = [(r, b) for r, b in cells if r not in rows and b not in cols]
            free_rows = spare_rows - len(rows)
            free_cols = spare_cols - len(cols)
            per_row = {}
            per_col = {}
            for row, bit in open_cells:
                per_row.setdefault(row, set()).add(bit)
                per_col.setdefault(bit, set()).add(row)
            row = next((r for r in sorted(per_row) if len(per_row[r]) > free_cols), None)
            if row is not None:
                if not free_rows:
                    steps.append((index, "row", None))
                    return steps
                rows.add(row)
                steps.append((index, "row", row))
                continue
            bit = next((b for b in sorted(per_col) if len(per_col[b]) > free_rows), None)
            if bit is not None:
                if not free_cols:
                    steps.append((index, "col", None))
                    return steps
                cols.add(bit)
                steps.append((index, "col", bit))
                continue
            break
    return steps
