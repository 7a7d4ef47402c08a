#!/usr/bin/env python3
"""Writes a copy of the synthesis reference of the RTL (one flat module of Yosys word cells)
whose registers pair by name, one to one, with the flip-flops of the synthesized netlist, for
the paired job of equivalence-rtl (syn/README.rst, Sign-off checks).

The register record of the synthesis (ladder.txt among its stages) gives the fate of each
register bit of the RTL. The copy differs from the reference in three ways, and in no other:

* Each kept bit becomes a one-bit register of Yosys's gate cells ($_DFF_P_, $_DFF_PN0_ ..)
  named as its flip-flop in the netlist, so that the checker pairs the two by name.
* A kept bit whose flip-flop holds its complement (polarity "inverted": the ASAP7
  flip-flops store !D and have only QN) holds its complement in the copy too: its data and
  reset value are inverted ahead of the register and its output behind it, so that the copy
  computes what the reference computes.
* A bit that synthesis removed has no register in the copy. Its readers read the constant of
  the record ("constant 0", "constant 1") or, for a bit removed as "unused", 0.
* A bit that synthesis merged into an equal register ("merged", such as the copies of one
  request that each register area keeps) has no register in the copy either. Its readers read
  the bit that it was merged into.

The first two change nothing that the copy computes. The last two take the record on trust:
the free job of equivalence-rtl, which proves the reference itself against the netlist,
covers it. Every register bit of the reference must be in the record and every kept bit of
the record must be a register bit of the reference, or the script stops; a removed bit that
the reference lacks is only counted."""

import argparse
import re
import sys
from pathlib import Path

IDENT = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*")
DECLARATION = re.compile(r"^(\s*)wire\s+(\[(-?\d+):(-?\d+)\]\s+)?(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*;\s*$")
REGISTER = re.compile(r"^  \\\$(a?dff)  #\((.*?)\) (\S+) \((.*?)\n  \);\n", re.S | re.M)
PARAMETER = re.compile(r"\.([A-Z_]+)\(([^()]*)\)")
CONNECTION = re.compile(r"\.([A-Z]+)\((.*?)\)(?=,?\n|,?$)", re.S)
SUFFIX = "__paired"


def bare(name):
    return name[1:] if name.startswith("\\") else name


def escaped(name):
    return "\\" + name + " "


def spaced(value):
    """A connection as written, with the space that ends an escaped name."""
    value = value.strip()
    return value + " " if re.search(r"\\\S+$", value) else value


def concatenation(parts):
    return "{ " + ", ".join(parts) + " }"


class Word:
    """One register cell of the reference: its kind, pins and the fate of each bit."""

    def __init__(self, kind, parameters, connections, declared):
        self.kind = kind
        self.parameters = parameters
        self.connections = connections
        self.name = bare(connections["Q"].strip())
        self.width = int(parameters["WIDTH"].split("'d")[1])
        self.declared = declared
        if declared is None:
            self.indexes = [None]
        else:
            msb, lsb = declared
            step = 1 if msb >= lsb else -1
            self.indexes = [lsb + step * position for position in range(abs(msb - lsb) + 1)]
        if len(self.indexes) != self.width:
            raise SystemExit(f"paired_reference: {self.name} is declared with {len(self.indexes)} bits, its register has {self.width}")
        self.instance = [None] * self.width
        self.inverted = [False] * self.width
        self.tied = [None] * self.width

    def bit_name(self, position):
        index = self.indexes[position]
        return self.name if index is None else f"{self.name}[{index}]"

    def bit(self, position):
        index = self.indexes[position]
        return escaped(self.name) if index is None else f"{escaped(self.name)}[{index}]"

    def kept(self):
        return [position for position in range(self.width) if self.tied[position] is None]

    def mask(self, positions):
        value = sum(1 << place for place, position in enumerate(positions) if self.inverted[position])
        return f"{len(positions)}'h{value:x}"

    def reset_bit(self, position):
        value = re.match(r"(\d+)'h([0-9a-fA-F]+)$", self.parameters["ARST_VALUE"])
        return (int(value.group(2), 16) >> position) & 1


def read_ladder(path):
    fates = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 6 or fields[1] not in ("kept", "removed", "merged"):
            continue
        fates[fields[0]] = fields
    return fates


def xor(name, width, a, b, y):
    return (f"  \\$xor  #(\n    .A_SIGNED(32'd0),\n    .A_WIDTH(32'd{width}),\n    .B_SIGNED(32'd0),\n"
            f"    .B_WIDTH(32'd{width}),\n    .Y_WIDTH(32'd{width})\n  ) {escaped(name)} (\n"
            f"    .A({spaced(a)}),\n    .B({spaced(b)}),\n    .Y({spaced(y)})\n  );\n")


def flip_flop(word, position, data):
    """The kept bit as a gate cell of Yosys, named as its flip-flop in the netlist."""
    clock = "P" if word.parameters["CLK_POLARITY"].endswith("1") else "N"
    pins = [("C", word.connections["CLK"]), ("D", data), ("Q", word.bit(position))]
    if word.kind == "adff":
        level = "P" if word.parameters["ARST_POLARITY"].endswith("1") else "N"
        value = word.reset_bit(position) ^ int(word.inverted[position])
        kind = f"$_DFF_{clock}{level}{value}_"
        pins.append(("R", word.connections["ARST"]))
    else:
        kind = f"$_DFF_{clock}_"
    body = ",\n".join(f"    .{pin}({spaced(value)})" for pin, value in pins)
    return f"  {escaped(kind)}{escaped(word.instance[position])} (\n{body}\n  );\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("reference", help="the reference of the RTL")
    parser.add_argument("ladder", help="the register record of the synthesis")
    parser.add_argument("output")
    args = parser.parse_args()

    text = Path(args.reference).read_text()
    fates = read_ladder(args.ladder)
    declared = {}
    for line in text.split("\n"):
        match = DECLARATION.match(line)
        if match:
            declared[bare(match.group(5))] = (int(match.group(3)), int(match.group(4))) if match.group(2) else None

    words = {}
    for match in REGISTER.finditer(text):
        parameters = dict(PARAMETER.findall(match.group(2)))
        connections = dict(CONNECTION.findall(match.group(4)))
        if "Q" not in connections or bare(connections["Q"].strip()) not in declared:
            raise SystemExit(f"paired_reference: register {match.group(3)} has no plain output wire")
        word = Word(match.group(1), parameters, connections, declared[bare(connections["Q"].strip())])
        words[word.name] = word

    seen = set()
    counts = {"kept": 0, "inverted": 0, "constant": 0, "unused": 0, "merged": 0}
    bits = {word.bit_name(position): (word, position) for word in words.values() for position in range(word.width)}
    for word in words.values():
        for position in range(word.width):
            name = word.bit_name(position)
            fields = fates.get(name)
            if fields is None:
                raise SystemExit(f"paired_reference: register bit {name} of the reference is not in {args.ladder}")
            seen.add(name)
            if fields[1] == "kept":
                counts["kept"] += 1
                word.instance[position] = fields[2]
                if fields[4] == "inverted":
                    word.inverted[position] = True
                    counts["inverted"] += 1
                elif fields[4] != "same":
                    raise SystemExit(f"paired_reference: unknown polarity {fields[4]} of {name}")
            elif fields[1] == "merged":
                if fields[5] not in bits:
                    raise SystemExit(f"paired_reference: {name} is merged into {fields[5]}, which is no register bit of the reference")
                word.tied[position] = ("merged", fields[5])
                counts["merged"] += 1
            elif fields[5] in ("constant 0", "constant 1"):
                word.tied[position] = fields[5][-1]
                counts["constant"] += 1
            elif fields[5] == "unused":
                word.tied[position] = "0"
                counts["unused"] += 1
            else:
                raise SystemExit(f"paired_reference: unknown fate '{fields[5]}' of {name}")
    missing = sorted(name for name in set(fates) - seen if fates[name][1] == "kept")
    if missing:
        raise SystemExit(f"paired_reference: {len(missing)} kept register bits of the ladder are not in the reference, such as {missing[0]}")
    absent = len(set(fates) - seen)

    # each word becomes one flip-flop for each kept bit, fed by its data in the flop's polarity
    def rewrite_register(match):
        word = words[bare(dict(CONNECTION.findall(match.group(4)))["Q"].strip())]
        kept = word.kept()
        if not kept:
            return ""
        data = escaped(word.name + "$d" + SUFFIX)
        parts = [f"  wire [{word.width - 1}:0] {data};\n",
                 xor(word.name + "$dxor" + SUFFIX, word.width, word.connections["D"], word.mask(range(word.width)), data)]
        parts.extend(flip_flop(word, position, f"{data}[{position}]") for position in kept)
        return "".join(parts)

    text = REGISTER.sub(rewrite_register, text)

    # readers of a register read its value as the reference has it, with the removed bits tied
    lines = []
    reads = 0

    def redirect(found):
        nonlocal reads
        if bare(found.group(0)) in words:
            reads += 1
            return escaped(bare(found.group(0)) + SUFFIX)
        return found.group(0)

    for line in text.split("\n"):
        match = DECLARATION.match(line)
        if match:
            lines.append(line)
            name = bare(match.group(5))
            if name in words:
                lines.append(f"{match.group(1)}wire {match.group(2) or ''}{escaped(name + SUFFIX)};")
                if words[name].kept():
                    lines.append(f"{match.group(1)}wire [{len(words[name].kept()) - 1}:0] {escaped(name + '$true' + SUFFIX)};")
            continue
        if line.lstrip().startswith((".Q(", "input ", "output ", "inout ", "module ")):
            lines.append(line)
            continue
        lines.append(IDENT.sub(redirect, line))
    text = "\n".join(lines)

    def bit_value(word, position, depth=0):
        tied = word.tied[position]
        if tied is None:
            return f"{escaped(word.name + '$true' + SUFFIX)}[{word.kept().index(position)}]"
        if isinstance(tied, tuple):
            if depth > len(bits):
                raise SystemExit(f"paired_reference: {word.bit_name(position)} is merged in a loop")
            return bit_value(*bits[tied[1]], depth + 1)
        return f"1'b{tied}"

    tail = []
    for word in words.values():
        kept = word.kept()
        true = escaped(word.name + "$true" + SUFFIX)
        if kept:
            outputs = concatenation(word.bit(position) for position in reversed(kept))
            tail.append(xor(word.name + "$qxor" + SUFFIX, len(kept), outputs, word.mask(kept), true))
        values = []
        for position in reversed(range(word.width)):
            values.append(bit_value(word, position))
        value = values[0] if word.declared is None else concatenation(values)
        tail.append(f"  assign {escaped(word.name + SUFFIX)}= {value};\n")
    end = text.rindex("endmodule")
    text = text[:end] + "".join(tail) + text[end:]
    Path(args.output).write_text(text)
    print(f"paired_reference: {counts['kept']} register bits kept ({counts['inverted']} held inverted), "
          f"{counts['constant']} removed as constant and {counts['unused']} as unused tied, "
          f"{counts['merged']} merged into an equal bit, "
          f"{reads} reads redirected, {absent} removed bits not in the reference")
    return 0


if __name__ == "__main__":
    sys.exit(main())
