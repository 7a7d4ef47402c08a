#!/usr/bin/env python3
"""Writes a copy of a flat netlist with one deliberate test bug of dv/gate/netlist_bugs.tsv
planted in it, for the equivalence check to find, or lists the rows planted in one of the two
netlists. The product is never changed."""

import argparse
import re
import sys
from pathlib import Path

from bug_table import read_table

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN"}
REGISTER_CELL = re.compile(r"^DFF")
BUFFER_CELL = re.compile(r"^BUFx(\d+)f?_(ASAP7_75t_[A-Z]+)$")
INVERTER_DRIVES = (1, 2, 3, 4, 5, 6, 8, 11, 13)
INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\((.*)\)\s*$", re.S)
PIN = re.compile(r"\.([A-Za-z_][A-Za-z0-9_]*)\s*\(\s*([^()]*?)\s*\)")
PLANTED_NET = "planted_bug_net"
PLANTED_CELL = "planted_bug_inverter"
# the netlist whose copy a row is planted in: the routed one for equivalence-route, the
# synthesized one for the paired job of equivalence-rtl
NETLISTS = ("routed", "synthesized")


class Instance:
    def __init__(self, cell, name, pins, start, end):
        self.cell = cell
        self.name = name
        self.pins = pins
        self.start = start
        self.end = end

    def outputs(self):
        return {pin: net for pin, net in self.pins.items() if pin in OUTPUT_PINS}

    def inputs(self):
        return {pin: net for pin, net in self.pins.items() if pin not in OUTPUT_PINS}


def read_instances(text):
    """Every cell instance of the netlist with the span of its statement."""
    instances = []
    position = 0
    for statement in text.split(";"):
        start = position
        position += len(statement) + 1
        match = INSTANCE.match(statement)
        if not match or match.group(1) in ("module", "input", "output", "wire", "inout", "assign"):
            continue
        pins = dict(PIN.findall(match.group(3)))
        if pins:
            instances.append(Instance(match.group(1), match.group(2).strip(), pins, start, position - 1))
    return instances


def drivers(instances):
    table = {}
    for instance in instances:
        for net in instance.outputs().values():
            table[net] = instance
    return table


def inverter_for(cell):
    match = BUFFER_CELL.match(cell)
    if not match:
        return None
    drive = int(match.group(1))
    fitting = [d for d in INVERTER_DRIVES if d <= drive]
    return f"INVx{max(fitting)}_{match.group(2)}" if fitting else None


def plant_port_buffer(text, instances, port):
    """The buffer that drives an output port becomes an inverter of the same drive or less."""
    found = [i for i in instances if port in i.outputs().values()]
    if len(found) != 1:
        raise SystemExit(f"netlist_bug: {len(found)} cells drive port {port}, expected one")
    buffer = found[0]
    inverter = inverter_for(buffer.cell)
    if inverter is None:
        raise SystemExit(f"netlist_bug: port {port} is driven by {buffer.cell} {buffer.name}, not a buffer")
    statement = text[buffer.start:buffer.end]
    changed = statement.replace(buffer.cell, inverter, 1)
    note = f"{buffer.cell} {buffer.name} driving port {port} replaced by {inverter}"
    return text[:buffer.start] + changed + text[buffer.end:], note


def plant_register_cone(text, instances, register, depth):
    """The gate depth levels up the data cone of a register gets its output inverted."""
    flops = [i for i in instances if REGISTER_CELL.match(i.cell) and i.name.lstrip("\\").startswith(register + "$")]
    if len(flops) != 1:
        raise SystemExit(f"netlist_bug: {len(flops)} flip-flops named {register}, expected one")
    return plant_cone(text, instances, flops[0].pins.get("D"), depth, f"the cone of {register}")


def plant_port_cone(text, instances, port, depth):
    """The gate depth levels up the cone of an output port gets its output inverted."""
    if not re.search(r"^\s*output\s+(\[[^]]*\]\s*)?" + re.escape(port) + r"\s*;", text, re.M):
        raise SystemExit(f"netlist_bug: no output port {port}")
    return plant_cone(text, instances, port, depth, f"the cone of port {port}")


def plant_cone(text, instances, net, depth, cone):
    """From the gate that drives the net, each level follows the first input, by pin name,
    that a gate drives; the gate at the last level gets an inverter behind its output."""
    table = drivers(instances)
    gate = table.get(net)
    path = []
    for level in range(1, depth + 1):
        if gate is None or REGISTER_CELL.match(gate.cell) or len(gate.outputs()) != 1:
            raise SystemExit(f"netlist_bug: no single-output gate at level {level} of {cone}")
        path.append(f"{gate.cell} {gate.name}")
        if level == depth:
            break
        following = None
        for pin in sorted(gate.inputs()):
            candidate = table.get(gate.pins[pin])
            if candidate is not None and not REGISTER_CELL.match(candidate.cell) and len(candidate.outputs()) == 1:
                following = candidate
                break
        gate = following

    (pin, net), = gate.outputs().items()
    statement = text[gate.start:gate.end]
    changed, count = re.subn(r"\." + pin + r"\s*\(\s*" + re.escape(net) + r"\s*\)", f".{pin}({PLANTED_NET})", statement)
    if count != 1:
        raise SystemExit(f"netlist_bug: output pin {pin} of {gate.name} not found once")
    inverter = f"\n INVx1_ASAP7_75t_R {PLANTED_CELL} (.A({PLANTED_NET}),\n    .Y({net}))"
    text = text[:gate.start] + changed + ";" + inverter + text[gate.end:]
    declaration = re.search(r"^\s*wire\s", text, re.M)
    if declaration is None:
        raise SystemExit("netlist_bug: no wire declaration in the netlist")
    text = text[:declaration.start()] + f" wire {PLANTED_NET};\n" + text[declaration.start():]
    note = f"output {pin} of {gate.cell} {gate.name} inverted, level {depth} of {cone}: " + " <- ".join(path)
    return text, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table")
    parser.add_argument("--list", metavar="NETLIST", choices=NETLISTS,
                        help="only print the ids of the rows planted in this netlist")
    parser.add_argument("bug", nargs="?")
    parser.add_argument("netlist", nargs="?")
    parser.add_argument("output", nargs="?")
    args = parser.parse_args()

    rows = read_table(args.table, "netlist_bug")
    for row in rows.values():
        if row.get("netlist") not in NETLISTS:
            raise SystemExit(f"netlist_bug: row {row['id']} names no netlist of {', '.join(NETLISTS)}")
    if args.list:
        print(" ".join(bug for bug, row in rows.items() if row["netlist"] == args.list))
        return 0
    if args.output is None:
        parser.error("BUG, NETLIST and OUTPUT are needed unless --list is given")
    if args.bug not in rows:
        raise SystemExit(f"netlist_bug: no row {args.bug} in {args.table}")
    row = rows[args.bug]
    text = Path(args.netlist).read_text()
    if PLANTED_NET in text or PLANTED_CELL in text:
        raise SystemExit(f"netlist_bug: {args.netlist} already holds a planted bug")
    instances = read_instances(text)
    if row["kind"] == "port_buffer":
        text, note = plant_port_buffer(text, instances, row["target"])
    elif row["kind"] == "register_cone":
        text, note = plant_register_cone(text, instances, row["target"], int(row["depth"]))
    elif row["kind"] == "port_cone":
        text, note = plant_port_cone(text, instances, row["target"], int(row["depth"]))
    else:
        raise SystemExit(f"netlist_bug: unknown kind {row['kind']}")
    Path(args.output).write_text(text)
    print(f"{args.bug}: {note}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
