"""Single-error-correcting, double-error-detecting code of the ECC entries.

Every function takes the data width ``d`` (8 to 135) first. Raw words hold the data in
bits 0 to d - 1 and the check bits above them.

``check_bits(d)``
    C, the number of check bits.
``columns(d)``
    the check matrix as a tuple of d + C column values, data bits first.
``encode(d, data)``
    the raw word of ``data``.
``syndrome(d, raw)``
    the syndrome of a raw word.
``decode(d, raw)``
    ``(data, syndrome, cls)``, the corrected data and the class ``CLASS_NONE`` (0),
    ``CLASS_CORRECTED`` (1) or ``CLASS_UNCORRECTABLE`` (2).
"""

from functools import lru_cache

CLASS_NONE = 0
CLASS_CORRECTED = 1
CLASS_UNCORRECTABLE = 2

DATA_WIDTH_MIN = 8
DATA_WIDTH_MAX = 135


def _check_width(d):
    if not DATA_WIDTH_MIN <= d <= DATA_WIDTH_MAX:
        raise ValueError(f"data width {d} is outside {DATA_WIDTH_MIN} to {DATA_WIDTH_MAX}")


@lru_cache(maxsize=None)
def check_bits(d):
    _check_width(d)
    count = 1
    while (1 << (count - 1)) - count < d:
        count += 1
    return count


@lru_cache(maxsize=None)
def columns(d):
    count = check_bits(d)
    data_columns = sorted(
        (value for value in range(1 << count) if value.bit_count() >= 3 and value.bit_count() & 1),
        key=lambda value: (value.bit_count(), value),
    )
    return tuple(data_columns[:d]) + tuple(1 << k for k in range(count))


@lru_cache(maxsize=None)
def _position_of(d):
    return {column: bit for bit, column in enumerate(columns(d))}


def _fold(column_list, word):
    value = 0
    bit = 0
    while word:
        if word & 1:
            value ^= column_list[bit]
        word >>= 1
        bit += 1
    return value


def encode(d, data):
    if data >> d:
        raise ValueError(f"data 0x{data:x} is wider than {d} bits")
    return data | (_fold(columns(d), data) << d)


def syndrome(d, raw):
    column_list = columns(d)
    if raw >> len(column_list):
        raise ValueError(f"raw word 0x{raw:x} is wider than {len(column_list)} bits")
    return _fold(column_list, raw)


def decode(d, raw):
    value = syndrome(d, raw)
    data = raw & ((1 << d) - 1)
    if value == 0:
        return data, value, CLASS_NONE
    bit = _position_of(d).get(value)
    if bit is None:
        return data, value, CLASS_UNCORRECTABLE
    if bit < d:
        data ^= 1 << bit
    return data, value, CLASS_CORRECTED
