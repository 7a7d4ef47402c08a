import pytest

from model import (
    ALGO_MARCH_CM,
    ALGO_MARCH_CM_2P,
    ALGO_MARCH_X,
    ECC_INJECT1,
    ECC_INJECT2,
    ECC_RAW,
    ECC_THROUGH,
    Fault,
    FaultKind,
    LogEntry,
    MacroSetup,
    RunSettings,
    Table,
    ecc,
    run,
    verdict,
)
from model.powerup import run_powerup

E8 = 0
PLAIN = 1
E8_2P = 2
COL3 = 0b01110
COL4 = 0b10011


@pytest.fixture(scope="module")
def table():
    return Table.from_entries(
        [
            {"name": "e8", "ctrl": 0, "depth": 64, "width": 13, "data_width": 8, "spare_rows": 1, "spare_cols": 1},
            {"name": "plain", "ctrl": 0, "depth": 64, "width": 8},
            {"name": "e8_2p", "ctrl": 1, "depth": 64, "width": 13, "data_width": 8, "ports": 2, "read_latency": 2},
            {"name": "e128", "ctrl": 1, "depth": 128, "width": 137, "data_width": 128, "col_mux": 8,
             "read_latency": 2, "spare_rows": 2, "spare_cols": 2},
        ],
        "ecc_unit",
    )


def run_one(table, macro, faults=(), ecc_mode=ECC_THROUGH, **settings):
    settings.setdefault("algo", ALGO_MARCH_CM)
    return run(
        table,
        RunSettings(select=frozenset({macro}), ecc=ecc_mode, **settings),
        setups={macro: MacroSetup(faults=faults)},
    )


def entry(stamp, addr, elem, op, fail_bits, syndrome=0, ecc_class=0, info=0, macro=E8, walk=0, bg=0):
    return LogEntry(macro, stamp, addr, addr, 0, elem, op, bg, walk, fail_bits, 0, syndrome, ecc_class, info)


def stuck(bit, value, addr=5):
    return Fault(FaultKind.STUCK_AT, addr, bit, value=value)


def test_table_fields(table):
    assert table[E8].ecc and table[E8].data_mask == 0xFF and table[E8].test_latency == 2
    assert not table[PLAIN].ecc and table[PLAIN].data_mask == 0xFF and table[PLAIN].test_latency == 1
    with pytest.raises(ValueError):
        Table.from_entries([{"ctrl": 0, "depth": 64, "width": 14, "data_width": 8}])


def test_settings_ecc_field():
    settings = RunSettings.from_registers(3 << 15)
    assert settings.ecc == ECC_INJECT2 and settings.run_cfg() == 3 << 15
    assert RunSettings.from_registers(0x7FFF).ecc == ECC_RAW


def test_raw_mode_timing(table):
    # the r1 reads of elements 2 and 4 issue in run cycles 204 and 566, one cycle later than
    # on a plain entry in the stamp, and the lane finishes at 641 + 1 + 7
    result = run_one(table, E8, [stuck(3, 0)], ECC_RAW)
    assert result.logs[0] == [entry(211, 5, 2, 0, 0x08), entry(573, 5, 4, 0, 0x08)]
    lane = result.lanes[E8]
    assert (lane.last_issue, lane.finish, lane.weight_return) == (641, 649, 654)
    assert result.macro_fail == {E8} and result.not_analysed == frozenset()
    plain = run_one(table, PLAIN, [stuck(3, 0)], ECC_RAW)
    assert [e.stamp for e in plain.logs[0]] == [210, 572] and plain.lanes[PLAIN].finish == 648


def test_raw_mode_check_bit(table):
    # check bit 2 of the all-ones word is 1, so only the r0 reads of elements 1, 3 and 5 see it
    assert ecc.encode(8, 0xFF) >> 10 & 1 == 1
    result = run_one(table, E8, [stuck(10, 1)], ECC_RAW)
    assert [(e.stamp, e.elem) for e in result.logs[0]] == [(83, 1), (445, 3), (590, 5)]
    assert {e.fail_bits for e in result.logs[0]} == {1 << 10}


def test_through_single_stuck_cell_is_info(table):
    result = run_one(table, E8, [stuck(3, 0)])
    assert result.logs[0] == [
        entry(211, 5, 2, 0, 0, COL3, ecc.CLASS_CORRECTED, 1),
        entry(573, 5, 4, 0, 0, COL3, ecc.CLASS_CORRECTED, 1),
    ]
    assert result.macro_fail == frozenset() and result.ctrl_pass[0]
    assert result.not_analysed == {E8}
    assert verdict(table[E8], result.fails[E8], ecc_mode=ECC_THROUGH).analysed is False


def test_through_check_bit_cell_is_info_on_every_read(table):
    # check bit 0 of both encoded words is 0, so a cell stuck at 1 there is seen by every read
    assert ecc.encode(8, 0xFF) >> 8 & 1 == 0
    result = run_one(table, E8, [stuck(8, 1)])
    assert [(e.elem, e.syndrome, e.ecc_class, e.info, e.fail_bits) for e in result.logs[0]] == [
        (elem, 1, ecc.CLASS_CORRECTED, 1, 0) for elem in (1, 2, 3, 4, 5)
    ]
    assert result.ctrl_pass[0]


def test_through_two_cells_uncorrectable(table):
    result = run_one(table, E8, [stuck(3, 0), stuck(4, 0)])
    assert result.logs[0] == [
        entry(211, 5, 2, 0, 0x18, COL3 ^ COL4, ecc.CLASS_UNCORRECTABLE),
        entry(573, 5, 4, 0, 0x18, COL3 ^ COL4, ecc.CLASS_UNCORRECTABLE),
    ]
    assert result.macro_fail == {E8} and not result.ctrl_pass[0]


def test_through_three_cells_miscorrected(table):
    # bits 0, 1 and 3 give the column of check bit 1, so the read is corrected with its data wrong
    result = run_one(table, E8, [stuck(0, 0), stuck(1, 0), stuck(3, 0)])
    assert result.logs[0][0] == entry(211, 5, 2, 0, 0x0B, 0b00010, ecc.CLASS_CORRECTED, 0)
    assert result.macro_fail == {E8}


@pytest.mark.parametrize("mode", (ECC_INJECT1, ECC_INJECT2))
def test_injection_on_good_macro_logs_nothing(table, mode):
    for macro in (E8, 3):
        result = run_one(table, macro, (), mode, bg=4)
        assert result.plans[macro].passes == table[macro].width
        assert result.logs[table[macro].ctrl] == [] and result.ctrl_pass == (True, True)


def test_single_injection_with_stuck_cell(table):
    # p = 0 and bit 3 stuck at 0 make a double error on the r1 reads
    result = run_one(table, E8, [stuck(3, 0)], ECC_INJECT1)
    syndrome = ecc.columns(8)[0] ^ COL3
    assert result.logs[0] == [
        entry(211, 5, 2, 0, 0x09, syndrome, ecc.CLASS_UNCORRECTABLE),
        entry(573, 5, 4, 0, 0x09, syndrome, ecc.CLASS_UNCORRECTABLE),
    ]
    assert not result.ctrl_pass[0]


def test_double_injection_with_stuck_cell(table):
    result = run_one(table, E8, [stuck(3, 0)], ECC_INJECT2)
    assert result.logs[0] == [
        entry(211, 5, 2, 0, 0x0B, 0b00010, ecc.CLASS_CORRECTED),
        entry(573, 5, 4, 0, 0x0B, 0b00010, ecc.CLASS_CORRECTED),
    ]


def test_double_injection_wraps(table):
    plan = run_one(table, E8, (), ECC_INJECT2, algo=ALGO_MARCH_X, bg=4).plans[E8]
    writes = [a for a in plan.accesses() if a.write and a.walk == 12 and a.op == 0 and a.elem == 0]
    assert writes[0].data == ecc.encode(8, 0) ^ (1 << 12) ^ 1


def test_walking_background_through(table):
    # the walking bit sits on data bit p while p < 8, and passes 8 to 12 have none
    result = run_one(table, E8, [stuck(3, 0)], ECC_THROUGH, algo=ALGO_MARCH_X, bg=4)
    plan = result.plans[E8]
    assert plan.passes == 13
    first = {a.walk: a.data for a in plan.accesses() if a.write and a.addr == 0 and a.elem == 0}
    assert [first[p] for p in range(13)] == [ecc.encode(8, 1 << p) for p in range(8)] + [0] * 5
    # data bit 3 is expected 1 by the r0 reads of pass 3 and by the r1 reads of every other pass
    seen = {(e.walk, e.elem) for e in result.logs[0]}
    assert seen == {(3, 1)} | {(p, 2) for p in range(13) if p != 3}
    assert all(e.syndrome == COL3 and e.fail_bits == 0 and e.info for e in result.logs[0])


def test_walking_zero_through_without_walking_bit(table):
    result = run_one(table, E8, [stuck(3, 0)], ECC_THROUGH, algo=ALGO_MARCH_X, bg=5, walk_passes=10)
    seen = {(e.walk, e.elem) for e in result.logs[0]}
    assert seen == {(3, 2)} | {(p, 1) for p in range(10) if p != 3}
    assert all(e.info for e in result.logs[0])


def test_plain_entry_ignores_mode(table):
    faults = [stuck(3, 0), Fault(FaultKind.INVERSION_RISE, 7, 2, addr_v=9, bit_v=6)]
    raw = run_one(table, PLAIN, faults, ECC_RAW)
    for mode in (ECC_THROUGH, ECC_INJECT1, ECC_INJECT2):
        coded = run_one(table, PLAIN, faults, mode)
        assert coded.logs == raw.logs and coded.run_cycles == raw.run_cycles
        assert coded.not_analysed == frozenset()


def test_two_port_concurrent_reads_through(table):
    clean = run_one(table, E8_2P, (), ECC_THROUGH, algo=ALGO_MARCH_CM_2P)
    assert clean.logs[1] == [] and clean.plans[E8_2P].concurrent_reads
    disturb = Fault(FaultKind.PORT_READ_DISTURB, 10, 0, addr_v=11, bit_v=2)
    result = run_one(table, E8_2P, [disturb], ECC_THROUGH, algo=ALGO_MARCH_CM_2P)
    assert result.logs[1]
    assert all(e.concurrent == 1 and e.info == 1 and e.addr == 11 for e in result.logs[1])
    assert all(e.syndrome == ecc.columns(8)[2] for e in result.logs[1])
    raw = run_one(table, E8_2P, [disturb], ECC_RAW, algo=ALGO_MARCH_CM_2P)
    assert [e.stamp for e in raw.logs[1]] == [e.stamp for e in result.logs[1]]
    # the writes to address 10 that carry the disturbed reads, RL 2 plus the decode register
    plan = result.plans[E8_2P]
    writes = [a.cycle for a in plan.accesses(result.lanes[E8_2P].start) if a.concurrent and a.addr == 10 and a.concurrent.addr == 11]
    assert [e.stamp for e in result.logs[1]] == [cycle + 2 + 6 for cycle in writes]
    assert {e.fail_bits for e in raw.logs[1]} == {1 << 2}


def test_wide_entry_stuck_cells(table):
    one = run_one(table, 3, [stuck(100, 1, addr=9)], ECC_THROUGH)
    assert one.logs[1] and all(e.info for e in one.logs[1]) and one.ctrl_pass[1]
    two = run_one(table, 3, [stuck(100, 1, addr=9), stuck(101, 1, addr=9)], ECC_THROUGH)
    assert two.logs[1] and not two.ctrl_pass[1]
    assert any(e.ecc_class == ecc.CLASS_UNCORRECTABLE and not e.info for e in two.logs[1])


def test_raw_mode_verdict_is_analysed(table):
    result = run_one(table, E8, [stuck(3, 0), stuck(4, 0)], ECC_RAW)
    plan = verdict(table[E8], result.fails[E8], ecc_mode=ECC_RAW)
    assert plan.analysed and plan.repairable and plan.rows == (5,)


def test_powerup_is_raw(table):
    result = run_powerup(table, {0, 1}, 0xFFFF, setups={E8: MacroSetup(faults=[stuck(3, 0)])})
    assert [(e.macro, e.stamp, e.fail_bits, e.syndrome) for e in result.run.logs[0]] == [
        (E8, 211, 0x08, 0),
        (E8, 573, 0x08, 0),
    ]
    assert result.pass_bits() == 0b10
