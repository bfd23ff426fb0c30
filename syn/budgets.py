#!/usr/bin/env python3
# ============================================================================
# budgets.py : setup budgets of the ports between units
# ============================================================================
"""Split the period between the two sides of every net that joins two units
of bcy_top, and write the split as port delays for each unit's synthesis
and layout.

Each net between units gets one arrival time A, counted from the clock at
the units' reference registers. Its driver must bring the net to its port
by A (output delay period - margin - A) and every reader gets the rest of
the period (input delay A + join). A path through a unit from one such net
to another gets the difference of their times. Every path between units is
therefore within the period once every unit meets its own constraints.

A is set from the delays that port_delays.tcl measured in routed units: the
latest arrival that the drivers reach and the longest path that the
readers need, along chains of units in order. The slack left on a net is
split evenly between its two sides. The join allows for the load of the
readers' port wires and the slew that reaches them, which a unit laid out
alone sees only as the estimate below.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

CLOCK_PORTS = {"i_clk", "i_cam_clk"}


def read_top(path):
    """Top ports, and the unit ports on every net of bcy_top."""
    text = Path(path).read_text()
    header = text[:text.index(");")]
    top_ports = set(re.findall(r"^\s*(?:input|output)\s+logic\b[^,\n]*?\b([io]_\w+)\s*,?\s*$",
                               header, re.M))
    drivers = defaultdict(list)
    readers = defaultdict(list)
    for module, instance, body in re.findall(r"^\s*(bcy_\w+)\s+(u_\w+)\s*\((.*?)^\s*\);",
                                             text, re.M | re.S):
        for port, expression in re.findall(r"\.(\w+)\s*\(([^()]*)\)", body):
            if port in CLOCK_PORTS:
                continue
            match = re.match(r"\s*(\w+)", expression)
            if not match:
                sys.exit(f"{module}.{port}: no net in '{expression}'")
            net = match.group(1)
            if port.startswith("o_"):
                drivers[net].append((module, port))
            elif port.startswith("i_"):
                readers[net].append((module, port))
            else:
                sys.exit(f"{module}.{port}: port is neither i_ nor o_")
    return top_ports, drivers, readers


def read_delays(files):
    """Measured delays: out[(module, port)], into[(module, port)] and
    through[(module, input)] -> list of (output, delay)."""
    out = {}
    into = {}
    through = defaultdict(list)
    modules = set()
    for file in files:
        for line in Path(file).read_text().splitlines():
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 5:
                sys.exit(f"{file}: cannot read '{line}'")
            module, kind, port, to, delay = fields
            modules.add(module)
            delay = float(delay)
            if kind == "out":
                out[(module, port)] = delay
            elif kind == "in":
                into[(module, port)] = delay
            elif kind == "through":
                through[(module, port)].append((to, delay))
            else:
                sys.exit(f"{file}: unknown kind '{kind}'")
    return modules, out, into, through


def order(nets, edges):
    """Nets in an order in which every net follows those that feed it."""
    incoming = {net: 0 for net in nets}
    for source in nets:
        for target, _ in edges[source]:
            incoming[target] += 1
    ready = sorted(net for net in nets if incoming[net] == 0)
    result = []
    while ready:
        net = ready.pop(0)
        result.append(net)
        for target, _ in edges[net]:
            incoming[target] -= 1
            if incoming[target] == 0:
                ready.append(target)
    if len(result) != len(nets):
        loop = sorted(net for net in nets if incoming[net] > 0)
        sys.exit(f"combinational loop between units through {', '.join(loop)}")
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rtl/bcy_top.sv")
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--margin", type=float, required=True,
                        help="setup uncertainty of the clock, ps")
    parser.add_argument("--join", type=float, required=True,
                        help="allowance at each join of two units, ps")
    parser.add_argument("--external", type=float, required=True,
                        help="delay outside the top's own ports, ps")
    parser.add_argument("--load", type=float, required=True,
                        help="load of each reading unit on an output, fF")
    parser.add_argument("--out", required=True)
    parser.add_argument("--table", help="table of the split, one line a net")
    parser.add_argument("delays", nargs="+")
    args = parser.parse_args()

    top_ports, drivers, readers = read_top(args.top)
    modules, out, into, through = read_delays(args.delays)
    missing = sorted({module for net in drivers for module, _ in drivers[net]} - modules)
    if missing:
        sys.exit(f"no delays for {', '.join(missing)}")

    # Nets between units, some of them also top outputs
    nets = sorted(net for net in drivers if net in readers)
    net_of_output = {port: net for net in nets for port in drivers[net]}
    net_of_input = {port: net for net in readers for port in readers[net]}
    budget = args.period - args.margin

    # Latest arrival that the drivers reach, and the longest path behind
    start = {net: max((out.get(port, 0.0) for port in drivers[net]), default=0.0)
             for net in nets}
    need = {net: max((into.get(port, 0.0) + args.join for port in readers[net]), default=0.0)
            for net in nets}
    for net in nets:
        if net in top_ports:
            need[net] = max(need[net], args.external)

    # Paths through units, with the join at the input of each. A path from
    # or to a port of the top has the external delay on that side.
    edges = defaultdict(list)
    for (module, port), paths in through.items():
        source = net_of_input.get((module, port))
        if source is None:
            continue
        for to, delay in paths:
            target = net_of_output.get((module, to))
            if source in nets and target is not None:
                edges[source].append((target, delay + args.join))
            elif source in nets:
                need[source] = max(need[source], delay + args.join + args.external)
            elif target is not None and source in top_ports:
                start[target] = max(start[target], args.external + delay)
    sequence = order(nets, edges)
    behind = {}
    for net in reversed(sequence):
        behind[net] = max([need[net]] + [delay + behind[target] for target, delay in edges[net]])

    # Arrivals in order, each net's slack split evenly
    arrival = {}
    earliest = {net: start[net] for net in nets}
    for net in sequence:
        low = earliest[net]
        high = budget - behind[net]
        arrival[net] = low + (high - low) / 2
        for target, delay in edges[net]:
            earliest[target] = max(earliest[target], arrival[net] + delay)

    # Port delays of each unit
    lines = defaultdict(list)
    for net in nets:
        load = args.load * len({module for module, _ in readers[net]})
        for module, port in drivers[net]:
            lines[module].append((port, f"output {budget - arrival[net]:7.1f} {load:5.1f}"))
        for module, port in readers[net]:
            lines[module].append((port, f"input  {arrival[net] + args.join:7.1f}"))

    with open(args.out, "w") as handle:
        handle.write("# " + "=" * 76 + "\n")
        handle.write("# budgets.sdc : setup budgets of the ports between units\n")
        handle.write("# " + "=" * 76 + "\n")
        handle.write("# Generated by syn/budgets.py from the delays of routed units\n")
        handle.write("# (make budgets), not edited by hand. Each port of a unit that\n")
        handle.write("# meets another unit has its direction, its maximum delay in ps\n")
        handle.write("# and, for an output, the load of its readers in fF.\n\n")
        handle.write("set port_budgets {\n")
        for module in sorted(lines):
            handle.write(f"  {module} {{\n")
            width = max(len(port) for port, _ in lines[module])
            for port, budget_text in sorted(lines[module]):
                handle.write(f"    {port:<{width}} {{{budget_text}}}\n")
            handle.write("  }\n")
        handle.write("}\n")

    if args.table:
        with open(args.table, "w") as handle:
            handle.write("# net\tdriver_ps\treader_ps\tslack_ps\tarrival_ps\n")
            for net in sequence:
                slack = budget - earliest[net] - behind[net]
                handle.write(f"{net}\t{earliest[net]:.1f}\t{behind[net]:.1f}\t{slack:.1f}\t"
                             f"{arrival[net]:.1f}\n")

    short = [net for net in nets if budget - earliest[net] - behind[net] < 0]
    print(f"{len(nets)} nets between units, {len(short)} with less than no slack")


if __name__ == "__main__":
    main()
