#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults for the mutant table
# ============================================================================
#
# Lines are drawn with shuf from a fixed random source, so a draw can be
# repeated. Each drawn line gets the first operator of the list below that
# applies to it. A later draw only appends rows. With --since, only the lines
# added or changed after that revision are drawn from.

import argparse
import pathlib
import re
import subprocess
import sys

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
]

CONTROL = re.compile(
    r"\b(if|case)\b|valid|ready|state|done|go\b|abort|grant|busy|full|empty|"
    r"pending|start|stall|halt|phase|sample|fanout|_en\b|count")

SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|import\b|parameter\b|localparam\b|"
                  r"input\b|output\b|logic\b|typedef\b|assert|property|endproperty|"
                  r"assume|cover|\.|\)|end\b|begin\b)")

HEADER = "id\tunit\tfile\tclass\told\tnew\ttest\n"


def candidates(path):
    lines = path.read_text().splitlines()
    seen = {}
    for text in lines:
        seen[text.strip()] = seen.get(text.strip(), 0) + 1
    in_checks = False
    rows = []
    for number, text in enumerate(lines, 1):
        if "ifndef SYNTHESIS" in text:
            in_checks = True
        if in_checks:
            if text.strip().startswith("`endif"):
                in_checks = False
            continue
        if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
            continue
        if seen[text.strip()] > 1:
            continue
        code = text.split("//")[0]
        for old, new in OPERATORS:
            if old in code and "<=" not in old:
                if old == "!" and "!=" in code:
                    continue
                rows.append((number, text, old, new))
                break
    return rows


def changed_lines(revision):
    """Line numbers, per file, added or changed in rtl/ since revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl/"],
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            new = re.search(r"\+(\d+)(?:,(\d+))?", line.split("@@")[1])
            first, count = int(new.group(1)), int(new.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


UNITS = ("regs", "seq", "junction", "traj", "locate", "horner", "post",
         "dacout", "readout", "fb", "ttl")


def unit_of(path):
    name = path.stem
    for unit in UNITS:
        if name.startswith(f"bcy_{unit}"):
            return unit

    # A shared module belongs to a unit when every file that instantiates it
    # is a file of that unit
    users = set()
    for other in path.parent.glob("bcy_*.sv"):
        if other != path and re.search(rf"^\s*{name}\b", other.read_text(), re.M):
            users.add(next((unit for unit in UNITS if other.stem.startswith(f"bcy_{unit}")),
                           None))
    return users.pop() if len(users) == 1 else None


def shuffled(items, seed):
    source = pathlib.Path("build/mutants/random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", "--random-source", str(source)],
                            input=text, capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tests", default="dv/mutants/tests.txt")
    parser.add_argument("--since", help="draw only from lines changed after this revision")
    args = parser.parse_args()
    only = changed_lines(args.since) if args.since else None

    tests = {}
    for line in pathlib.Path(args.tests).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            unit, test = line.split()
            tests[unit] = test

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines()[1:] if table.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[4]) for row in existing}

    pool = {"control": [], "data": []}
    for path in sorted(pathlib.Path("rtl").glob("bcy_*.sv")):
        unit = unit_of(path)
        if unit is None:
            continue
        for number, text, old, new in candidates(path):
            if only is not None and number not in only.get(str(path), ()):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pool[kind].append(f"{path}\t{number}\t{unit}\t{old}\t{new}")

    rows = []
    per_kind = args.count // 2
    for kind in ("control", "data"):
        chosen = []
        units = {}
        for entry in shuffled(pool[kind], args.seed):
            path, number, unit, old, new = entry.split("\t")
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            if (path, text.strip()) in taken or units.get(unit, 0) >= 2:
                continue
            units[unit] = units.get(unit, 0) + 1
            chosen.append((unit, path, kind, text, text.replace(old, new, 1)))
            taken.add((path, text.strip()))
            if len(chosen) == per_kind:
                break
        rows.extend(chosen)

    start = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    with table.open("a" if existing else "w") as out:
        if not existing:
            out.write(HEADER)
        for offset, (unit, path, kind, old, new) in enumerate(rows):
            out.write(f"M{start + offset:02d}\t{unit}\t{path}\t{kind}\t{old.strip()}\t"
                      f"{new.strip()}\t{tests[unit]}\n")
    print(f"{len(rows)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
