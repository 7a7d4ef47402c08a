#!/usr/bin/env python3
"""Write the vectors of the ecc codec bench from a reference written from the code's rule."""

import argparse
import itertools
import random
import sys
from pathlib import Path

RAW_MAX = 144
CLASS_NONE, CLASS_CORRECTED, CLASS_UNCORRECTABLE = range(3)
EXAMPLE, CLEAN, SINGLE, DOUBLE, UPPER, TRIPLE = range(6)
# every pair of flips for these widths, a sample for the others
EXHAUSTIVE = (8, 16, 32, 64)
# every data word at 8 bits; the other widths take these many data words
DATA_WORDS = {16: 8, 32: 16, 64: 8}
SAMPLED_WORDS = 12
SAMPLED_PAIRS = 300
# three flips can alias a column, so they reach the odd syndromes that no column takes
TRIPLES = {8: 20}
SAMPLED_TRIPLES = 100
# the widths of the bench: the common ones, the largest and smallest of each check-bit count
# and the largest entry
WIDTHS = (8, 11, 12, 16, 26, 27, 32, 57, 58, 64, 120, 121, 128, 135)


def check_bits(data_bits):
    check = 2
    while 2 ** (check - 1) - check < data_bits:
        check += 1
    return check


def columns(data_bits):
    check = check_bits(data_bits)
    odd = sorted((value for value in range(2 ** check) if bin(value).count("1") % 2 == 1
                  and bin(value).count("1") >= 3),
                 key=lambda value: (bin(value).count("1"), value))
    return odd[:data_bits] + [1 << k for k in range(check)]


class Code:
    def __init__(self, data_bits):
        self.data_bits = data_bits
        self.check = check_bits(data_bits)
        self.raw_bits = data_bits + self.check
        self.columns = columns(data_bits)
        self.position = {column: index for index, column in enumerate(self.columns)}

    def syndrome(self, raw):
        value = 0
        for index in range(self.raw_bits):
            if raw >> index & 1:
                value ^= self.columns[index]
        return value

    def encode(self, data):
        data &= (1 << self.data_bits) - 1
        check = 0
        for k in range(self.check):
            parity = 0
            for index in range(self.data_bits):
                if data >> index & 1 and self.columns[index] >> k & 1:
                    parity ^= 1
            check |= parity << k
        return data | check << self.data_bits

    def decode(self, raw):
        raw &= (1 << self.raw_bits) - 1
        data = raw & ((1 << self.data_bits) - 1)
        syndrome = self.syndrome(raw)
        if syndrome == 0:
            return data, syndrome, CLASS_NONE
        if syndrome in self.position:
            index = self.position[syndrome]
            if index < self.data_bits:
                data ^= 1 << index
            return data, syndrome, CLASS_CORRECTED
        return data, syndrome, CLASS_UNCORRECTABLE


def self_check():
    """The reference against the worked example of the code's rule."""
    code = Code(8)
    assert code.check == 5 and [check_bits(d) for d in (8, 16, 32, 64, 128, 135)] == \
        [5, 6, 7, 8, 9, 9]
    assert code.columns[:8] == [0b00111, 0b01011, 0b01101, 0b01110, 0b10011, 0b10101,
                                0b10110, 0b11001]
    assert code.columns[8:] == [1, 2, 4, 8, 16]
    assert code.encode(0xA5) == 0x6A5
    assert code.decode(0x6A5 ^ 1 << 3) == (0xA5, 0b01110, CLASS_CORRECTED)
    assert code.decode(0x6A5 ^ 0b11) == (0xA6, 0b01100, CLASS_UNCORRECTABLE)
    assert all(code.raw_bits <= RAW_MAX for code in map(Code, WIDTHS))


def line(kind, code, data, raw):
    clean = code.encode(data)
    expect_data, syndrome, ecc_class = code.decode(raw)
    return f"{kind} {data:x} {clean:x} {raw:x} {expect_data:x} {syndrome:x} {ecc_class:x}\n"


def data_words(code, rng):
    if code.data_bits == 8:
        return list(range(256))
    full = (1 << code.data_bits) - 1
    count = DATA_WORDS.get(code.data_bits, SAMPLED_WORDS)
    fixed = [0, full, full // 3, full // 3 * 2]
    return fixed + [rng.getrandbits(code.data_bits) for _ in range(count - len(fixed))]


def vectors(data_bits, rng):
    code = Code(data_bits)
    lines = []
    if data_bits == 8:
        lines.append(line(EXAMPLE, code, 0xA5, 0x6A5))
        lines.append(line(EXAMPLE, code, 0xA5, 0x6A5 ^ 1 << 3))
        lines.append(line(EXAMPLE, code, 0xA5, 0x6A5 ^ 0b11))
    positions = range(code.raw_bits)
    for data in data_words(code, rng):
        clean = code.encode(data)
        lines.append(line(CLEAN, code, data, clean))
        for index in positions:
            lines.append(line(SINGLE, code, data, clean ^ 1 << index))
        if data_bits in EXHAUSTIVE:
            pairs = itertools.combinations(positions, 2)
        else:
            pairs = [tuple(rng.sample(positions, 2)) for _ in range(SAMPLED_PAIRS)]
        for first, second in pairs:
            lines.append(line(DOUBLE, code, data, clean ^ 1 << first ^ 1 << second))
        # bits above the data word at the encoder and above the raw word at the decoder
        upper = rng.getrandbits(RAW_MAX - code.raw_bits) << code.raw_bits if \
            code.raw_bits < RAW_MAX else 0
        extra = rng.getrandbits(RAW_MAX - data_bits) << data_bits
        index = rng.randrange(code.raw_bits)
        lines.append(line(UPPER, code, data | extra, clean ^ 1 << index | upper))
        for _ in range(TRIPLES.get(data_bits, SAMPLED_TRIPLES)):
            first, second, third = rng.sample(positions, 3)
            lines.append(line(TRIPLE, code, data, clean ^ 1 << first ^ 1 << second ^ 1 << third))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="folder for one file per data width")
    args = parser.parse_args()
    self_check()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    for data_bits in WIDTHS:
        (out / f"d{data_bits}.txt").write_text("".join(vectors(data_bits, rng)))
    print(f"vectors for data widths {', '.join(map(str, WIDTHS))} in {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
