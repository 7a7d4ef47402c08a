import pytest

from model import (
    MARCH_CM,
    MARCH_CM_WORDS,
    MARCH_X,
    MARCH_X_WORDS,
    Element,
    LanePlan,
    Table,
    decode_program,
    encode_program,
    parse_program,
    walk_passes,
)

PKG_WORDS = {
    "either(w0)": 0x222,
    "up(w0)": 0x220,
    "up(r0,w1)": 0xC40,
    "up(r1,w0)": 0x940,
    "down(r0,w1)": 0xC41,
    "down(r1,w0)": 0x941,
    "either(r0)": 0x022,
}


def one_macro(**fields):
    entry = {"ctrl": 0, "depth": 64, "width": 8}
    entry.update(fields)
    return Table.from_entries([entry])[0]


@pytest.mark.parametrize("text,word", PKG_WORDS.items())
def test_builtin_element_words(text, word):
    assert Element.parse(text).encode() == word
    assert Element.decode(word) == Element.parse(text)


def test_builtin_programs_match_store_words():
    assert decode_program(MARCH_CM_WORDS) == MARCH_CM
    assert decode_program(MARCH_X_WORDS) == MARCH_X
    assert [str(e) for e in MARCH_X] == ["up(w0)", "up(r0,w1)", "up(r1,w0)"]


def test_decode_fields():
    # down, six ops r0 r1 w0 w1 r1 w1, reserved bits set
    arg = 0b11_01_11_10_01_00
    element = Element.decode((arg << 8) | (6 << 5) | (0b111 << 2) | 1)
    assert str(element) == "down(r0,r1,w0,w1,r1,w1)"


def test_decode_ignores_ops_beyond_count():
    element = Element.decode((0xFFFFFC << 8) | (1 << 5) | 0)
    assert str(element) == "up(r0)"


@pytest.mark.parametrize("count", [0, 7])
def test_refused_op_count(count):
    with pytest.raises(ValueError):
        Element.decode((count << 5) | 0)


def test_pause_decode():
    element = Element.decode((1234 << 8) | (7 << 5) | 3)
    assert element.is_pause and element.pause == 1234 and element.cycles == 1234
    assert Element.decode(3).cycles == 1
    assert Element.decode(0xFFFFFF03).cycles == 0xFFFFFF


def test_element_count_limits():
    with pytest.raises(ValueError):
        decode_program([0x220], 0)
    with pytest.raises(ValueError):
        decode_program([0x220] * 9)
    assert len(decode_program([0x220] * 8, 3)) == 3


def test_encode_roundtrip():
    text = "up(w1) down(r1,w0,r0,w1,r1,w0) pause(77) either(r0)"
    program = parse_program(text)
    assert decode_program(encode_program(program)) == program


@pytest.mark.parametrize("depth,col_mux", [(64, 1), (256, 4), (1536, 8)])
def test_operation_counts(depth, col_mux):
    macro = one_macro(depth=depth, col_mux=col_mux)
    march_x = LanePlan(macro, MARCH_X, 0, 0, False, False, 0, 0x3FFF)
    march_cm = LanePlan(macro, MARCH_CM, 0, 0, False, False, 0, 0x3FFF)
    assert march_x.operations == 5 * depth and march_x.length == 5 * depth
    assert march_cm.operations == 10 * depth and march_cm.length == 10 * depth


def test_walk_passes_rule():
    assert walk_passes(0, 5, 32) == 1
    assert walk_passes(3, 0, 32) == 1
    assert walk_passes(4, 0, 32) == 32
    assert walk_passes(5, 33, 32) == 32
    assert walk_passes(4, 32, 32) == 32
    assert walk_passes(5, 3, 32) == 3


def test_walking_repeats_program():
    macro = one_macro()
    plan = LanePlan(macro, parse_program("up(w1) pause(10) up(r1)"), 4, 3, False, False, 0, 0x3FFF)
    assert plan.passes == 3
    assert plan.length == 3 * (64 + 10 + 64)
    assert [(s.walk, s.elem) for s in plan.segments] == [(p, e) for p in range(3) for e in range(3)]


def test_either_direction():
    macro = one_macro()
    up = LanePlan(macro, MARCH_CM, 0, 0, False, False, 0, 0x3FFF)
    down = LanePlan(macro, MARCH_CM, 0, 0, False, True, 0, 0x3FFF)
    assert [s.down for s in up.segments] == [False, False, False, True, True, False]
    assert [s.down for s in down.segments] == [True, False, False, True, True, True]


def test_empty_range_keeps_pauses():
    macro = one_macro()
    plan = LanePlan(macro, parse_program("up(w0) pause(0) pause(5) down(r0)"), 4, 2, False, False, 64, 100)
    assert plan.words == 0
    assert plan.length == 2 * (1 + 5)
    assert all(s.is_pause for s in plan.segments)
    empty = LanePlan(macro, MARCH_CM, 0, 0, False, False, 64, 100)
    assert empty.length == 0
    assert empty.last_issue(10) == 11
    assert empty.finish(10) == 11 + 1 + 6
