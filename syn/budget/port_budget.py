#!/usr/bin/env python3
"""Usage: port_budget.py OUT.tcl SPLIT.."""
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?)"
PORT_LINE = re.compile(rf"^port (\S+) (\S+) (\S+) (\S+) (in|out) (\S+) {NUMBER} {NUMBER} {NUMBER}$")
THROUGH_LINE = re.compile(r"^through (\S+) (\S+) (\S+)$")
BITS_LINE = re.compile(r"^bits (\S+) (\S+) (\S+) (\S+) :((?: \S+)*)$")
BIT = re.compile(r"\[\d+\]$")

def split_point(arrival, required, period):
    """Point of the period at which the paths through a port are split.

    The worst path through the port has used arrival of the period and needs
    period - required more, each with the allowance for the unit ports on it.
    Each side gets its part of the whole period in proportion.
    """
    before = max(arrival, 0.0)
    after = max(period - required, 0.0)
    if before + after <= 0:
        return period / 2
    return before * period / (before + after)


def read_splits(paths):
    """Port bits, and the paths straight through, of every place of every unit."""
    bits_of = []
    variants = {}
    through_bits = defaultdict(list)
    through = defaultdict(set)
    directions = {}
    for path in paths:
        lines = path.read_text().splitlines()
        if not any(line.startswith("port ") for line in lines):
            sys.exit(f"{path}: no unit port was timed")
        for number, line in enumerate(lines, 1):
            match = PORT_LINE.match(line)
            if match:
                unit, instance, variant, port, direction, source = match.groups()[:6]
                group = BIT.sub("", port)
                if directions.setdefault((unit, group), direction) != direction:
                    sys.exit(f"{path}:{number}: {unit} {group} is both an input and an output")
                arrival, required, period = map(float, match.groups()[6:])
                bits_of.append((path, instance, unit, port, direction, source, arrival, required, period))
                variants[(path, instance)] = variant
                continue
            match = BITS_LINE.match(line)
            if match:
                through_bits[(path, match[1], match[2], match[3])].append((match[4], match[5].split()))
                continue
            match = THROUGH_LINE.match(line)
            if match:
                through[(path, match[1])].add((match[2], match[3]))
                continue
            sys.exit(f"{path}:{number}: unparsed line: {line!r}")
    return bits_of, variants, through_bits, through, directions


def pick_into(table, key, time, direction):
    pick = max if direction == "in" else min
    table[key] = pick(table[key], time) if key in table else time


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    out_path = Path(sys.argv[1])
    bits_of, variants, through_bits, through, directions = read_splits(
        [Path(name) for name in sys.argv[2:]])

    # An output bit splits its worst path in proportion, or leaves the whole
    # period up to its required time to the unit where only chip outputs load
    # it. An output group takes the earliest split of its bits over every place
    # of the unit in both builds of the top.
    splits = {}
    driven_by = {}
    for path, instance, unit, port, direction, source, arrival, required, period in bits_of:
        if direction == "out":
            time = required if source == "chip" else split_point(arrival, required, period)
            pick_into(splits, (unit, BIT.sub("", port)), time, "out")
            driven_by[(path, source)] = (unit, BIT.sub("", port))

    # An input bit takes the split of the output group that drives its net, its
    # arrival where a chip input drives it, and otherwise its own split, which is
    # never earlier than that of an output before it. An input group takes the
    # latest split of its bits, so no unit on a path between registers is given
    # time that another unit on it also has.
    times = defaultdict(dict)
    for path, instance, unit, port, direction, source, arrival, required, period in bits_of:
        if direction == "out":
            times[(path, instance, unit)][port] = splits[(unit, BIT.sub("", port))]
            continue
        if source == "chip":
            time = arrival
        elif (path, source) in driven_by:
            time = splits[driven_by[(path, source)]]
        else:
            time = split_point(arrival, required, period)
        times[(path, instance, unit)][port] = time
    for (_, _, unit), place in times.items():
        for port, time in place.items():
            group = BIT.sub("", port)
            if directions[(unit, group)] == "in":
                pick_into(splits, (unit, group), time, "in")

    # A path from an input straight to an output gets the least time between the
    # split of an input bit and that of the output group that it reaches, over
    # the places of the unit where the top times such a path.
    limits = {}
    for (path, instance, unit), place in times.items():
        variant = variants[(path, instance)]
        for source, sink in through.get((path, instance), ()):
            for end, starts in through_bits[(path, variant, source, sink)]:
                if end not in place:
                    continue
                for start in starts:
                    if start in place:
                        pick_into(limits, (unit, source, sink),
                                  splits[(unit, sink)] - place[start], "out")

    units = sorted({unit for unit, _ in splits})
    lines = [
        "# Generated by make port-budget (syn/budget/port_split.tcl and syn/budget/port_budget.py)",
        "# from the synthesized tops. Do not edit.",
        "# Split point of the period at each port group of each layout unit, in ps.",
        "set ::port_split {",
    ]
    for unit in units:
        lines.append(f"  {unit} {{")
        for (name, group), time in sorted(splits.items()):
            if name == unit:
                # rounded towards the tighter side
                if directions[(name, group)] == "in":
                    time = math.ceil(time * 10) / 10
                else:
                    time = math.floor(time * 10) / 10
                lines.append(f"    {group} {time:.1f}")
        lines.append("  }")
    lines.append("}")
    lines.append("# Most delay from an input group to an output group without a register, in ps.")
    lines.append("set ::port_through {")
    for unit in sorted({unit for unit, _, _ in limits}):
        lines.append(f"  {unit} {{")
        for (name, source, sink), limit in sorted(limits.items()):
            if name == unit:
                lines.append(f"    {{{source} {sink} {math.floor(limit * 10) / 10:.1f}}}")
        lines.append("  }")
    lines.append("}")
    out_path.write_text("\n".join(lines) + "\n")
    print(f"{out_path}: {len(splits)} port groups and {len(limits)} paths through of {len(units)} units")


if __name__ == "__main__":
    main()
