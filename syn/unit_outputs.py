#!/usr/bin/env python3
# ============================================================================
# unit_outputs.py : unit outputs that reach another unit through logic
# ============================================================================
"""List every output of a bcy_top unit that feeds another unit and is not
driven straight from a register or macro, with the registers behind it.

Yosys reads the RTL once, keeps each unit of bcy_top as one flattened module
and follows every output bit back through logic to registers, macros and
inputs. The result is a tab-separated table with one line per output bus:
unit, output, reading units, registers and inputs. The synthesis script
times the paths from those registers to the reading units.
"""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

FLOP_TYPES = {
    "$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe",
    "$aldff", "$aldffe", "$dffsr", "$dffsre", "$ff",
}
MACRO = "fakeram7_256x256"


def run_yosys(script, work):
    script_file = Path(work) / "run.ys"
    script_file.write_text(script)
    done = subprocess.run(["yosys", "-q", "-s", str(script_file)],
                          capture_output=True, text=True)
    if done.returncode != 0:
        sys.exit(f"yosys failed:\n{done.stdout}\n{done.stderr}")


def read_sources(file_list):
    sources = []
    for line in Path(file_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//")):
            sources.append(line)
    return sources


def read_design(sources, work):
    """bcy_top with each unit flattened into one module of its own."""
    out = Path(work) / "design.json"
    top_text = Path(next(source for source in sources if source.endswith("bcy_top.sv"))).read_text()
    units = " ".join(f"{module}$bcy_top.{instance}" for module, instance
                     in re.findall(r"^\s*(bcy_\w+)\s+(u_\w+)\s*\(", top_text, re.M))
    run_yosys(f"read_slang --keep-hierarchy --top bcy_top {' '.join(sources)}\n"
              "hierarchy -top bcy_top\n"
              f"setattr -mod -set keep_hierarchy 1 {units}\n"
              "proc\nflatten\nopt_clean\n"
              f"write_json {out}\n", work)
    return json.loads(out.read_text())["modules"]


def top_connections(modules):
    """Instances of bcy_top, their modules, and the readers of every net."""
    top = modules["bcy_top"]
    instances = {}
    readers = {}
    for name, cell in top["cells"].items():
        if not name.startswith("u_"):
            continue
        instances[name] = cell["type"]
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                for bit in bits:
                    if isinstance(bit, int):
                        readers.setdefault(bit, set()).add(name)
    return top, instances, readers


def unit_drivers(body):
    """Output bits of a flattened unit and the cells that drive every net."""
    names = {}
    for name, net in body["netnames"].items():
        if net.get("hide_name"):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                names.setdefault(bit, name)
    drivers = {}
    for name, cell in body["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) == "output":
                for bit in bits:
                    if isinstance(bit, int):
                        drivers[bit] = (name, cell)
    inputs = {}
    for port, info in body["ports"].items():
        if info["direction"] == "input":
            for bit in info["bits"]:
                if isinstance(bit, int):
                    inputs[bit] = port
    return drivers, inputs, names


def register_name(cell_name, cell, names):
    """Name of the register variable or memory that a cell holds."""
    memory = cell.get("parameters", {}).get("MEMID")
    if memory:
        return memory.lstrip("\\")
    driven = re.match(r"^\\?(.*?)\$driver\$(.+)$", cell_name)
    if driven:
        return driven.group(1) + driven.group(2)
    q_names = [names[bit] for bit in cell["connections"].get("Q", [])
               if isinstance(bit, int) and bit in names]
    q_names.sort(key=lambda name: not name.endswith("_r"))
    return q_names[0].lstrip("\\") if q_names else cell_name


def clean_name(name):
    """Register name as the netlist spells it: no flatten marks, struct
    members or bit indices after the register itself."""
    name = name.replace("$flatten\\", "").replace("\\", "")
    parts = name.split(".")
    for index in range(len(parts) - 1, -1, -1):
        if re.sub(r"\[\d+\]$", "", parts[index]).endswith("_r"):
            parts = parts[:index] + [re.sub(r"\[\d+\]$", "", parts[index])]
            break
    return ".".join(parts)


def cone(bits, drivers, inputs, names):
    """Registers and inputs behind bits, and whether any logic lies between."""
    registers = set()
    sources = set()
    through_logic = False
    seen = set()
    stack = list(bits)
    first = True
    while stack:
        level = stack
        stack = []
        for bit in level:
            if not isinstance(bit, int) or bit in seen:
                continue
            seen.add(bit)
            if bit in inputs and bit not in drivers:
                sources.add(inputs[bit])
                if first:
                    through_logic = True
                continue
            if bit not in drivers:
                continue
            cell_name, cell = drivers[bit]
            kind = cell["type"]
            if kind in FLOP_TYPES:
                registers.add(register_name(cell_name, cell, names))
                continue
            if kind.lstrip("\\") == MACRO or kind.startswith("$mem"):
                registers.add(register_name(cell_name, cell, names))
                continue
            through_logic = True
            for port, port_bits in cell["connections"].items():
                if cell.get("port_directions", {}).get(port) == "input":
                    stack.extend(port_bits)
        first = False
    return registers, sources, through_logic


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", default="rtl/bcy.f")
    parser.add_argument("--macro", default="rtl/sim/fakeram7_256x256.sv")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sources = [args.macro] + read_sources(args.files)
    rows = []
    with tempfile.TemporaryDirectory() as work:
        modules = read_design(sources, work)
    top, instances, readers = top_connections(modules)
    for instance, module in sorted(instances.items()):
        body = modules[module]
        drivers, inputs, names = unit_drivers(body)
        cell = top["cells"][instance]
        for port, info in sorted(body["ports"].items()):
            if info["direction"] != "output":
                continue
            units = set()
            for bit in cell["connections"].get(port, []):
                if isinstance(bit, int):
                    units |= readers.get(bit, set())
            units.discard(instance)
            if not units:
                continue
            registers, inputs_used, through = cone(info["bits"], drivers, inputs, names)
            if not through:
                continue
            registers = sorted({clean_name(register) for register in registers})
            rows.append((instance, port, ",".join(sorted(units)),
                         " ".join(registers), " ".join(sorted(inputs_used))))

    if not rows:
        sys.exit("no output was classified: the RTL was not read")
    with open(args.out, "w") as table:
        table.write("unit\toutput\treaders\tregisters\tinputs\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"{len(rows)} unit outputs reach other units through logic")


if __name__ == "__main__":
    main()
