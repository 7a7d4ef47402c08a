from dataclasses import dataclass


@dataclass(frozen=True)
class RepairPlan:
    repairable: bool
    rows: tuple = ()
    cols: tuple = ()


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
