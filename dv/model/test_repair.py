from model import Fail, failing_cells, find_repair, must_repair_steps


def fail(row, bits, col=0):
    return Fail(stamp=0, addr=0, row=row, col=col, elem=0, op=0, walk=0, fail_bits=bits)


def test_no_fails():
    plan = find_repair([], 0, 0)
    assert plan.repairable and plan.rows == () and plan.cols == ()


def test_cells():
    assert failing_cells([fail(3, 0b101, col=2), fail(3, 0b100, col=1)]) == {(3, 0), (3, 2)}


def test_single_cell_prefers_row():
    assert find_repair([fail(7, 1 << 4)], 1, 1).rows == (7,)
    plan = find_repair([fail(7, 1 << 4)], 0, 1)
    assert plan.repairable and plan.cols == (4,)
    assert not find_repair([fail(7, 1 << 4)], 0, 0).repairable


def test_column_fault_needs_column():
    fails = [fail(row, 1 << 9, col=row % 4) for row in range(50)]
    plan = find_repair(fails, 2, 1)
    assert plan.repairable and plan.rows == () and plan.cols == (9,)
    assert not find_repair(fails, 2, 0).repairable


def test_cross_needs_both():
    fails = [fail(12, 0xFF)] + [fail(row, 1 << 3) for row in range(20)]
    plan = find_repair(fails, 1, 1)
    assert plan.repairable and plan.rows == (12,) and plan.cols == (3,)
    assert not find_repair(fails, 2, 0).repairable
    assert not find_repair(fails, 0, 2).repairable


def test_search_backtracks():
    # the first cell covered by a row leaves too many columns, so columns 0 and 1 must be chosen
    fails = [fail(0, 0b11), fail(1, 0b01), fail(2, 0b10), fail(3, 0b01)]
    plan = find_repair(fails, 1, 2)
    assert plan.repairable
    cells = failing_cells(fails)
    assert all(row in plan.rows or bit in plan.cols for row, bit in cells)


def test_four_corners():
    fails = [fail(0, 0b1001), fail(5, 0b1001)]
    assert find_repair(fails, 2, 0).rows == (0, 5)
    assert find_repair(fails, 0, 2).cols == (0, 3)
    assert find_repair(fails, 1, 1).repairable is False


def test_used_spares_are_not_reallocated():
    # spare row 0 already holds row 10, so a fail in row 40 needs the second spare row
    assert not find_repair([fail(40, 1)], 1, 0, used_rows=(10,)).repairable
    assert find_repair([fail(40, 1)], 2, 0, used_rows=(10,)).rows == (40,)


def test_fail_in_used_spare_column_needs_row():
    plan = find_repair([fail(8, 1 << 5)], 1, 2, used_cols=(5,))
    assert plan.repairable and plan.rows == (8,) and plan.cols == ()
    assert not find_repair([fail(8, 1 << 5)], 0, 2, used_cols=(5,)).repairable


def test_fail_in_used_spare_row_needs_column():
    plan = find_repair([fail(8, 1 << 5)], 2, 1, used_rows=(8,))
    assert plan.repairable and plan.rows == () and plan.cols == (5,)
    assert not find_repair([fail(8, 1 << 5)], 2, 0, used_rows=(8,)).repairable


def test_log_entries_accepted():
    from model import LogEntry

    entry = LogEntry(3, 100, 9, 2, 1, 0, 0, 0, 0, 1 << 70)
    assert find_repair([entry], 0, 1).cols == (70,)


def test_must_repair_rows_then_columns():
    fails = [fail(60, 0b111), fail(61, 0b111 << 3), fail(62, 1 << 9), fail(63, 1 << 10)]
    assert must_repair_steps(fails, 2, 2) == [(0, "row", 60), (1, "row", 61), (2, "col", 9), (3, "col", 10)]


def test_must_repair_cascade_from_one_fail():
    fails = [fail(10, 0b11), fail(11, 0b11), fail(12, 1 << 5), fail(13, 0b11100)]
    assert must_repair_steps(fails, 2, 2) == [(3, "row", 13), (3, "col", 0), (3, "col", 1), (3, "row", 12)]


def test_must_repair_beyond_the_spares():
    fails = [fail(1, 0b111), fail(2, 0b111), fail(3, 0b111)]
    assert must_repair_steps(fails, 2, 2)[-1] == (2, "row", None)
