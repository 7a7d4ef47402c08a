import random

import pytest

from model.ecc import (
    CLASS_CORRECTED,
    CLASS_NONE,
    CLASS_UNCORRECTABLE,
    check_bits,
    columns,
    decode,
    encode,
    syndrome,
)

EXHAUSTIVE_WIDTHS = (8, 32, 64)
SAMPLED_WIDTHS = (128, 135)


def data_words(d, rng, count):
    mask = (1 << d) - 1
    fixed = [0, mask, 0x5555555555555555555555555555555555 & mask]
    return fixed + [rng.getrandbits(d) for _ in range(count)]


def test_check_bit_counts():
    assert [check_bits(d) for d in (8, 16, 32, 64, 128, 135)] == [5, 6, 7, 8, 9, 9]
    for d in range(8, 136):
        count = check_bits(d)
        assert (1 << (count - 1)) - count >= d
        assert (1 << (count - 2)) - (count - 1) < d
        assert d + count <= 144


def test_widths_refused():
    for d in (0, 7, 136):
        with pytest.raises(ValueError):
            check_bits(d)


@pytest.mark.parametrize("d", range(8, 136))
def test_columns_distinct_odd(d):
    count = check_bits(d)
    column_list = columns(d)
    assert len(column_list) == d + count
    assert len(set(column_list)) == len(column_list)
    for bit, column in enumerate(column_list):
        assert column and column >> count == 0
        if bit < d:
            assert column.bit_count() >= 3 and column.bit_count() % 2 == 1
        else:
            assert column == 1 << (bit - d)
    weights = [column.bit_count() for column in column_list[:d]]
    assert weights == sorted(weights)
    for first, second in zip(column_list[: d - 1], column_list[1:d]):
        if first.bit_count() == second.bit_count():
            assert first < second


def test_worked_example_matrix():
    assert columns(8) == (
        0b00111,
        0b01011,
        0b01101,
        0b01110,
        0b10011,
        0b10101,
        0b10110,
        0b11001,
        0b00001,
        0b00010,
        0b00100,
        0b01000,
        0b10000,
    )
    check_sets = {0: {0, 1, 2, 4, 5, 7}, 1: {0, 1, 3, 4, 6}, 2: {0, 2, 3, 5, 6}, 3: {1, 2, 3, 7}, 4: {4, 5, 6, 7}}
    for k, bits in check_sets.items():
        assert {j for j in range(8) if columns(8)[j] >> k & 1} == bits


def test_worked_example_words():
    assert encode(8, 0xA5) == 0x6A5
    assert decode(8, 0x6A5) == (0xA5, 0b00000, CLASS_NONE)
    assert decode(8, 0x6AD) == (0xA5, 0b01110, CLASS_CORRECTED)
    assert decode(8, 0x6A6) == (0xA6, 0b01100, CLASS_UNCORRECTABLE)


def test_encode_every_byte():
    for data in range(256):
        raw = encode(8, data)
        assert raw & 0xFF == data
        assert syndrome(8, raw) == 0
        assert decode(8, raw) == (data, 0, CLASS_NONE)


def check_single(d, data):
    raw = encode(d, data)
    for bit in range(d + check_bits(d)):
        read, value, cls = decode(d, raw ^ (1 << bit))
        assert cls == CLASS_CORRECTED, (d, hex(data), bit)
        assert value == columns(d)[bit]
        assert read == data


def check_double(d, data, pairs):
    raw = encode(d, data)
    for first, second in pairs:
        read, value, cls = decode(d, raw ^ (1 << first) ^ (1 << second))
        assert cls == CLASS_UNCORRECTABLE, (d, hex(data), first, second)
        assert value == columns(d)[first] ^ columns(d)[second]
        assert read == (raw ^ (1 << first) ^ (1 << second)) & ((1 << d) - 1)


def all_pairs(width):
    return [(first, second) for first in range(width) for second in range(first + 1, width)]


@pytest.mark.parametrize("d", EXHAUSTIVE_WIDTHS)
def test_single_errors_exhaustive(d):
    rng = random.Random(d)
    for data in data_words(d, rng, 8):
        check_single(d, data)


@pytest.mark.parametrize("d", EXHAUSTIVE_WIDTHS)
def test_double_errors_exhaustive(d):
    rng = random.Random(d + 1)
    pairs = all_pairs(d + check_bits(d))
    for data in data_words(d, rng, 2):
        check_double(d, data, pairs)


@pytest.mark.parametrize("d", SAMPLED_WIDTHS)
def test_single_errors_sampled(d):
    rng = random.Random(1000 + d)
    for data in data_words(d, rng, 4):
        check_single(d, data)


@pytest.mark.parametrize("d", SAMPLED_WIDTHS)
def test_double_errors_sampled(d):
    rng = random.Random(2000 + d)
    pairs = all_pairs(d + check_bits(d))
    for data in data_words(d, rng, 4):
        check_double(d, data, rng.sample(pairs, 2000))


def test_data_width_eight_all_bytes_all_doubles():
    pairs = all_pairs(13)
    for data in range(256):
        check_single(8, data)
        check_double(8, data, pairs)


def test_wrap_pair_of_injection():
    for d in (8, 135):
        width = d + check_bits(d)
        raw = encode(d, 0)
        assert decode(d, raw ^ 1 ^ (1 << (width - 1)))[2] == CLASS_UNCORRECTABLE
