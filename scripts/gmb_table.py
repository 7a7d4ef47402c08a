#!/usr/bin/env python3
"""Write a MACRO_CFG table package and its JSON twin from a macro list."""

import argparse
import heapq
import json
import math
import random
import sys
from pathlib import Path

import yaml

CTRL_MAX = 8
LANES_PER_CTRL = 16
MACRO_MAX = 128
SCR_ROW_BITS_MAX = 8
COL_W = 3
BUDGET_MAX = 0xFFFF
BUDGET_DEFAULT = 0xFFFF
LINK_STAGES_DEFAULT = 1

# a March C- lane returns its weight 10N + RL + 2L + 10 run cycles after its start:
# first operation at s + 2, finish RL + 6 after the last one, return 2L + 3 after that
MARCH_CM_OPS = 10
LANE_FIXED = 10
POWERUP_SLACK = 1.10

# tables up to this size are always refined by single moves
REFINE_MAX = 48
ANNEAL_STEPS = 60000

FIELDS = (
    "ctrl",
    "depth",
    "width",
    "data_width",
    "col_mux",
    "spare_rows",
    "spare_cols",
    "read_latency",
    "ports",
    "weight",
    "weight_concurrent",
    "powerup",
)


def fail(message):
    sys.exit(f"gmb_table: {message}")


def check_bits(data_bits):
    """Check bits of an ecc entry: the smallest c with 2^(c-1) - c >= d."""
    check = 2
    while (1 << (check - 1)) - check < data_bits:
        check += 1
    return check


def check_perm(name, sel, bits):
    if len(sel) != bits or sorted(sel) != list(range(bits)):
        fail(f"{name}: select list {sel} is not a permutation of {bits} bits")


def normalise(index, entry):
    macro = {
        "name": entry.get("name", f"m{index}"),
        "ctrl": int(entry["ctrl"]),
        "depth": int(entry["depth"]),
        "width": int(entry["width"]),
        "data_width": int(entry.get("data_width", 0)),
        "col_mux": int(entry.get("col_mux", 1)),
        "spare_rows": int(entry.get("spare_rows", 0)),
        "spare_cols": int(entry.get("spare_cols", 0)),
        "read_latency": int(entry.get("read_latency", 1)),
        "ports": int(entry.get("ports", 1)),
        "weight": int(entry.get("weight", 1)),
        "powerup": int(bool(entry.get("powerup", 1))),
    }
    # a two-port macro under concurrent reads draws the power of both ports at once
    default_concurrent = min(2 * macro["weight"], 255) if macro["ports"] == 2 else macro["weight"]
    macro["weight_concurrent"] = int(entry.get("weight_concurrent", default_concurrent))
    name = macro["name"]
    if not 0 <= macro["ctrl"] < CTRL_MAX:
        fail(f"{name}: controller out of range")
    if macro["col_mux"] not in (1, 2, 4, 8):
        fail(f"{name}: column mux must be 1, 2, 4 or 8")
    if not 64 <= macro["depth"] <= 16384 or macro["depth"] % macro["col_mux"]:
        fail(f"{name}: depth must be 64 to 16384 and a whole number of rows")
    if not 8 <= macro["width"] <= 144:
        fail(f"{name}: width must be 8 to 144")
    if macro["data_width"]:
        if not 8 <= macro["data_width"] <= 135:
            fail(f"{name}: data_width must be 0 or 8 to 135")
        if macro["width"] != macro["data_width"] + check_bits(macro["data_width"]):
            fail(f"{name}: an ecc entry's width is data_width plus its check bits")
    if not 0 <= macro["spare_rows"] <= 2 or not 0 <= macro["spare_cols"] <= 2:
        fail(f"{name}: spares must be 0 to 2")
    if macro["read_latency"] not in (1, 2):
        fail(f"{name}: read latency must be 1 or 2")
    if macro["ports"] not in (1, 2):
        fail(f"{name}: ports must be 1 or 2")
    if not 1 <= macro["weight"] <= 255:
        fail(f"{name}: weight must be 1 to 255")
    if not macro["weight"] <= macro["weight_concurrent"] <= 255:
        fail(f"{name}: weight_concurrent must be the weight to 255")
    if macro["ports"] == 1 and macro["weight_concurrent"] != macro["weight"]:
        fail(f"{name}: a single-port macro has no weight_concurrent of its own")

    rows = macro["depth"] // macro["col_mux"]
    col_bits = macro["col_mux"].bit_length() - 1
    scramble = entry.get("scramble", {})
    row_bits = int(scramble.get("row_bits", 0))
    if row_bits > SCR_ROW_BITS_MAX or rows % (1 << row_bits):
        fail(f"{name}: a block of 2^{row_bits} rows must divide {rows} rows")
    row_sel = [int(v) for v in scramble.get("row_sel", range(row_bits))]
    check_perm(name, row_sel, row_bits)
    col_sel = [int(v) for v in scramble.get("col_sel", range(col_bits))]
    check_perm(name, col_sel, col_bits)
    row_inv = int(scramble.get("row_inv", 0))
    col_inv = int(scramble.get("col_inv", 0))
    if row_inv >> row_bits or col_inv >> col_bits:
        fail(f"{name}: inversion mask wider than the scrambled bits")
    macro["scramble"] = {
        "row_bits": row_bits,
        "row_sel": row_sel + list(range(row_bits, SCR_ROW_BITS_MAX)),
        "row_inv": row_inv,
        "col_sel": col_sel + list(range(col_bits, COL_W)),
        "col_inv": col_inv,
    }
    return macro


def sv_entry(macro):
    scramble = macro["scramble"]
    row_sel = ", ".join(f"3'd{v}" for v in reversed(scramble["row_sel"]))
    col_sel = ", ".join(f"2'd{v}" for v in reversed(scramble["col_sel"]))
    return (
        "'{"
        f"ctrl: 3'd{macro['ctrl']}, "
        f"depth: 15'd{macro['depth']}, "
        f"width: 8'd{macro['width']}, "
        f"data_width: 8'd{macro['data_width']}, "
        f"col_mux_log2: 2'd{macro['col_mux'].bit_length() - 1}, "
        f"spare_rows: 2'd{macro['spare_rows']}, "
        f"spare_cols: 2'd{macro['spare_cols']}, "
        f"read_latency: 2'd{macro['read_latency']}, "
        f"ports: 2'd{macro['ports']}, "
        f"weight: 8'd{macro['weight']}, "
        f"weight_concurrent: 8'd{macro['weight_concurrent']}, "
        f"powerup: 1'b{macro['powerup']}, "
        f"rank: 7'd{macro['rank']}, "
        "scramble: '{"
        f"row_bits: 4'd{scramble['row_bits']}, "
        f"row_sel: '{{{row_sel}}}, "
        f"row_inv: 8'h{scramble['row_inv']:02x}, "
        f"col_sel: '{{{col_sel}}}, "
        f"col_inv: 3'h{scramble['col_inv']:x}"
        "}}"
    )


def lane_time(macro, link_stages):
    """Run cycles from a power-up lane's start to its weight return."""
    # the decode register of an ecc entry is one more cycle of read latency
    latency = macro["read_latency"] + (1 if macro["data_width"] else 0)
    return MARCH_CM_OPS * macro["depth"] + latency + 2 * link_stages + LANE_FIXED


def effective_weight(macro, budget):
    return min(macro["weight"], budget)


def strict_run(order, times, weights, budget):
    """Run end of the power-up run when the macros start strictly in the given order."""
    running = []
    free = budget
    cycle = 0
    end = 0
    for index in order:
        weight = weights[index]
        while running and running[0][0] <= cycle:
            free += heapq.heappop(running)[1]
        while weight > free:
            cycle = running[0][0]
            while running and running[0][0] <= cycle:
                free += heapq.heappop(running)[1]
        done = cycle + times[index]
        heapq.heappush(running, (done, weight))
        free -= weight
        end = max(end, done)
        cycle += 1
    return end


def lower_bound(indices, times, weights, budget):
    longest = max(times[i] for i in indices)
    if budget == 0:
        return longest
    return max(longest, sum(times[i] * weights[i] for i in indices) / budget)


def improve(order, cost):
    """Move single macros to other places while that shortens the run."""
    best = cost(order)
    improved = True
    while improved:
        improved = False
        for source in range(len(order)):
            for target in range(len(order)):
                if source == target:
                    continue
                trial = list(order)
                trial.insert(target, trial.pop(source))
                value = cost(trial)
                if value < best:
                    order, best, improved = trial, value, True
    return order, best


def anneal(order, cost, rng, steps):
    """Simulated annealing over moves and swaps, from a fixed seed so the ranks repeat."""
    current = list(order)
    current_cost = cost(current)
    best, best_cost = list(current), current_cost
    start_temp = 0.02 * current_cost
    for step in range(steps):
        temp = start_temp * (1.0 - step / steps) + 1e-9
        trial = list(current)
        first, second = rng.sample(range(len(trial)), 2)
        if rng.random() < 0.5:
            trial.insert(second, trial.pop(first))
        else:
            trial[first], trial[second] = trial[second], trial[first]
        value = cost(trial)
        if value <= current_cost or rng.random() < math.exp((current_cost - value) / temp):
            current, current_cost = trial, value
            if value < best_cost:
                best, best_cost = list(trial), value
    return best, best_cost


def powerup_order(macros, budget, link_stages):
    """Start order of the power-up macros: the best of a few sorted orders, refined by
    single moves and annealing."""
    indices = [i for i, m in enumerate(macros) if m["powerup"]]
    times = {i: lane_time(macros[i], link_stages) for i in range(len(macros))}
    weights = {i: effective_weight(macros[i], budget) for i in range(len(macros))}
    if not indices:
        return [], 0, 0

    def cost(order):
        return strict_run(order, times, weights, budget)

    keys = (
        lambda i: (-times[i], -weights[i], i),
        lambda i: (-times[i] * weights[i], -times[i], i),
        lambda i: (-weights[i], -times[i], i),
    )
    candidates = [sorted(indices, key=key) for key in keys]
    order = min(candidates, key=cost)
    bound = lower_bound(indices, times, weights, budget)
    limit = POWERUP_SLACK * bound
    small = len(indices) <= REFINE_MAX
    if small or cost(order) > limit:
        order, _ = improve(order, cost)

    # small tables are annealed for margin, larger ones only when they miss the limit
    seeds = []
    if len(indices) > 1 and cost(order) > bound:
        if cost(order) > limit:
            seeds = [order] + candidates
        elif small:
            seeds = [order]
    rng = random.Random(1)
    for seed in seeds:
        trial, _ = anneal(seed, cost, rng, ANNEAL_STEPS)
        trial, _ = improve(trial, cost)
        if cost(trial) < cost(order):
            order = trial
        if cost(order) <= bound:
            break
    return order, cost(order), bound


def assign_ranks(macros, budget, link_stages):
    order, run_end, bound = powerup_order(macros, budget, link_stages)
    rest = [i for i, m in enumerate(macros) if not m["powerup"]]
    rest.sort(key=lambda i: (-lane_time(macros[i], link_stages), i))
    for rank, index in enumerate(order + rest):
        macros[index]["rank"] = rank
    return run_end, bound


def num_ctrls(macros):
    return max(m["ctrl"] for m in macros) + 1


def write_sv(path, name, macros, budget, source, options):
    lines = [
        f"// generated by scripts/gmb_table.py{options} from {source}, do not edit",
        f"package gmb_table_{name}_pkg;",
        "",
        "  import gmb_pkg::*;",
        "",
        f"  localparam int unsigned NUM_MACROS = {len(macros)};",
        f"  localparam int unsigned NUM_CTRLS = {num_ctrls(macros)};",
        f"  localparam logic [BUDGET_W-1:0] BUDGET_RESET = 16'h{budget:04X};",
        "",
        "  localparam gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '{",
    ]
    entries = [f"    {sv_entry(m)}" for m in reversed(macros)]
    lines.append(",\n".join(entries))
    lines += ["  };", "", "endpackage", ""]
    path.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("macro_list", type=Path)
    parser.add_argument("--name", required=True)
    parser.add_argument("--sv-dir", type=Path, required=True)
    parser.add_argument("--json-dir", type=Path, required=True)
    parser.add_argument(
        "--link-stages",
        type=int,
        default=LINK_STAGES_DEFAULT,
        help="LINK_STAGES assumed for the power-up run time",
    )
    parser.add_argument(
        "--budget",
        type=lambda text: int(text, 0),
        help="reset budget, in place of the list's budget key",
    )
    args = parser.parse_args()

    spec = yaml.safe_load(args.macro_list.read_text())
    macros = [normalise(i, e) for i, e in enumerate(spec["macros"])]
    if not 1 <= len(macros) <= MACRO_MAX:
        fail("a table holds 1 to 128 macros")
    for ctrl in range(CTRL_MAX):
        if sum(m["ctrl"] == ctrl for m in macros) > LANES_PER_CTRL:
            fail(f"controller {ctrl} serves more than {LANES_PER_CTRL} macros")

    budget = args.budget if args.budget is not None else int(spec.get("budget", BUDGET_DEFAULT))
    if not 0 <= budget <= BUDGET_MAX:
        fail("budget must be 0 to 0xFFFF")
    if not 0 <= args.link_stages <= 3:
        fail("link stages must be 0 to 3")

    run_end, bound = assign_ranks(macros, budget, args.link_stages)
    if any(m["powerup"] for m in macros):
        ratio = run_end / bound
        print(
            f"gmb_table: {args.name}: power-up run {run_end} run cycles, "
            f"lower bound {bound:.0f}, ratio {ratio:.4f} (limit {POWERUP_SLACK:.2f})"
        )
        if run_end > POWERUP_SLACK * bound:
            fail(f"{args.name}: no start order keeps the power-up run within "
                 f"{POWERUP_SLACK:.2f} times its lower bound")
    else:
        print(f"gmb_table: {args.name}: no power-up macro")

    source = args.macro_list.as_posix()
    options = "" if args.budget is None else f" --budget 0x{budget:04X}"
    write_sv(args.sv_dir / f"gmb_table_{args.name}_pkg.sv", args.name, macros, budget, source, options)
    table = {
        "name": args.name,
        "source": source,
        "budget": budget,
        "num_ctrls": num_ctrls(macros),
        "macros": macros,
    }
    (args.json_dir / f"{args.name}.json").write_text(json.dumps(table, indent=1) + "\n")


if __name__ == "__main__":
    main()
