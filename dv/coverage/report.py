#!/usr/bin/env python3
# ============================================================================
# report.py : RTL line, branch and cover point figures
# ============================================================================

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")
COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)", re.M)
COVER_PROPERTY = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)
HIT_NAME = re.compile(r"^\s*HIT_(\w+)\s*,", re.M)
COVER_LINE = re.compile(r"^cover:((?:\s+\w+=\d+)*)\s*$")
THRESHOLD = 90.0


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def add(self, ok, text):
        print(f"{'PASS' if ok else 'FAIL':6} {text}")
        if ok:
            self.passed += 1
        else:
            self.failed += 1


# ============================================================================
# Coverage data
# ============================================================================


def read_points(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = RECORD.match(line)
        if not match:
            if line.startswith("C "):
                raise ValueError(f"{path}: cannot parse {line[:80]!r}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points.append((fields, int(match.group(2))))
    return points


def expand_lines(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def rtl_file(name, pattern):
    return pathlib.PurePosixPath(name).match(pattern)


# ============================================================================
# Exclusions
# ============================================================================


def read_exclusions(path):
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            raise ValueError(f"{path}:{number}: needs a file, a place and a reason")
        entries.append({"where": f"{path.name}:{number}", "file": parts[0], "place": parts[1],
                        "reason": parts[2].strip(), "lines": 0, "arms": 0, "hit": 0})
    return entries


def excluded_lines(entry, source):
    place = entry["place"]
    if re.fullmatch(r"\d+(-\d+)?", place):
        return expand_lines(place)
    if not re.fullmatch(r"/.+/", place):
        raise ValueError(f"{entry['where']}: place {place!r} is not N, N-M or /regex/")
    lines = set()
    for match in re.finditer(place[1:-1], source, re.M | re.S):
        first = source.count("\n", 0, match.start()) + 1
        last = source.count("\n", 0, max(match.end() - 1, match.start())) + 1
        lines.update(range(first, last + 1))
    return lines


# ============================================================================
# Line and branch figures
# ============================================================================


def rtl_figures(points, pattern, root, exclusions):
    line_hits = collections.defaultdict(dict)
    arm_hits = collections.defaultdict(dict)
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t")
        if kind not in ("line", "branch") or not rtl_file(name, pattern):
            continue
        anchor = int(fields["l"])
        spread = expand_lines(fields["S"]) if fields.get("S") else {anchor}
        for line in spread:
            line_hits[name][line] = line_hits[name].get(line, 0) + count

        # Verilator files case items and some if arms as line points, so
        # every point other than a plain block counts as a branch arm
        if kind == "branch" or fields.get("o", "block") != "block":
            key = (anchor, int(fields.get("n", 0)), fields.get("o", ""))
            hits, _ = arm_hits[name].get(key, (0, spread))
            arm_hits[name][key] = (hits + count, spread)

    figures = {}
    for name in sorted(set(line_hits) | set(arm_hits)):
        source = (root / name).read_text(errors="replace")
        skip = set()
        for entry in exclusions:
            if fnmatch.fnmatchcase(name, entry["file"]):
                found = excluded_lines(entry, source)
                entry["lines"] += len(found & set(line_hits[name]))
                entry["hit"] += sum(1 for n in found if line_hits[name].get(n))
                entry["arms"] += sum(1 for _, spread in arm_hits[name].values() if spread <= found)
                skip |= found
        lines = {n: c for n, c in line_hits[name].items() if n not in skip}
        arms = {k: c for k, (c, spread) in arm_hits[name].items() if not spread <= skip}
        figures[name] = {
            "lines": len(lines),
            "lines_hit": sum(1 for c in lines.values() if c),
            "arms": len(arms),
            "arms_hit": sum(1 for c in arms.values() if c),
            "missed_lines": sorted(n for n, c in lines.items() if not c),
            "missed_arms": sorted(k for k, c in arms.items() if not c),
        }
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else None


def figure_text(hit, total):
    if not total:
        return f"{'-':>22}"
    return f"{hit:>7} / {total:<7} {percent(hit, total):5.1f}%"


def ranges(numbers):
    spans = []
    for n in numbers:
        if spans and n == spans[-1][1] + 1:
            spans[-1][1] = n
        else:
            spans.append([n, n])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def write_detail(path, figures):
    with open(path, "w") as out:
        for name, fig in figures.items():
            if not fig["missed_lines"] and not fig["missed_arms"]:
                continue
            out.write(f"{name}\n")
            if fig["missed_lines"]:
                out.write(f"  lines    {ranges(fig['missed_lines'])}\n")
            for line, column, kind in fig["missed_arms"]:
                out.write(f"  branch   {line}:{column} {kind}\n")


# ============================================================================
# Cover points
# ============================================================================


def natural(item):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", item[0])]


def cover_points(points, tb_dir, logs, checks):
    sources = "\n".join(p.read_text() for p in sorted(tb_dir.glob("*.sv")))
    groups = COVERGROUP.findall(sources)
    properties = COVER_PROPERTY.findall(sources)
    counters = [n.lower() for n in HIT_NAME.findall(sources) if n != "COUNT"]

    bins = collections.defaultdict(dict)
    users = collections.Counter()
    for fields, count in points:
        if fields.get("t") == "covergroup":
            group = fields.get("page", "").split("/", 1)[-1]
            label = fields.get("h", "").split(".", 1)[-1]
            bins[group][label] = bins[group].get(label, 0) + count
        elif fields.get("t") == "user":
            users[fields.get("o", "")] += count

    for group in groups:
        if not bins.get(group):
            checks.add(False, f"{group}: no bins in the coverage data")
        for label, count in sorted(bins.get(group, {}).items(), key=natural):
            checks.add(count > 0, f"{group}.{label} {count}")
    for name in properties:
        if name not in users:
            checks.add(False, f"{name}: not in the coverage data")
        else:
            checks.add(users[name] > 0, f"{name} {users[name]}")

    totals = collections.Counter()
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            match = COVER_LINE.match(line)
            if match:
                for item in match.group(1).split():
                    name, value = item.split("=")
                    totals[name] += int(value)
    for name in counters:
        checks.add(totals[name] > 0, f"hit {name} {totals[name]}")


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="RTL line, branch and cover point figures")
    parser.add_argument("merged", type=pathlib.Path, help="merged coverage data")
    parser.add_argument("--runs", type=pathlib.Path, required=True,
                        help="folder with <run>.dat and <run>.log")
    parser.add_argument("--expect", nargs="+", default=[], help="runs that must have data")
    parser.add_argument("--known", nargs="*", default=[], help="runs allowed to fail")
    parser.add_argument("--exclusions", type=pathlib.Path,
                        default=pathlib.Path("dv/coverage/exclusions.txt"))
    parser.add_argument("--rtl", default="rtl/*.sv")
    parser.add_argument("--tb", type=pathlib.Path, default=pathlib.Path("dv/tb"))
    parser.add_argument("--root", type=pathlib.Path, default=pathlib.Path("."))
    parser.add_argument("--detail", type=pathlib.Path, help="uncovered lines and branches")
    args = parser.parse_args()
    checks = Checks()

    # Runs
    logs = []
    for run in args.expect:
        rc = args.runs / f"{run}.rc"
        state = f"exit {rc.read_text().strip()}" if rc.exists() else "not run"
        if (args.runs / f"{run}.dat").exists():
            logs.append(args.runs / f"{run}.log")
            checks.add(True, f"run {run}: {state}")
        elif run in args.known:
            print(f"KNOWN  run {run}: {state}, no coverage data")
        else:
            checks.add(False, f"run {run}: {state}, no coverage data")

    try:
        points = read_points(args.merged)
        exclusions = read_exclusions(args.exclusions)
        figures = rtl_figures(points, args.rtl, args.root, exclusions)
    except (OSError, ValueError) as error:
        checks.add(False, str(error))
        print(f"{checks.passed} passed, {checks.failed} failed")
        return 1

    # Figures
    print()
    print(f"{'File':28} {'Lines':>22}   {'Branches':>22}")
    total = collections.Counter()
    for name, fig in figures.items():
        for key in ("lines", "lines_hit", "arms", "arms_hit"):
            total[key] += fig[key]
        print(f"{pathlib.PurePosixPath(name).name:28} {figure_text(fig['lines_hit'], fig['lines'])}   "
              f"{figure_text(fig['arms_hit'], fig['arms'])}")
    print(f"{'Total':28} {figure_text(total['lines_hit'], total['lines'])}   "
          f"{figure_text(total['arms_hit'], total['arms'])}")
    for name in sorted(str(p.relative_to(args.root)) for p in args.root.glob(args.rtl)):
        if name not in figures:
            print(f"{pathlib.PurePosixPath(name).name:28} no line or branch point")
    print()

    for entry in exclusions:
        print(f"Excluded by {entry['where']}: {entry['lines']} lines ({entry['hit']} hit), "
              f"{entry['arms']} branches. {entry['reason']}")
        if entry["lines"] + entry["arms"] == 0:
            checks.add(False, f"exclusion {entry['where']} matches no line or branch")
    print()
    if args.detail:
        write_detail(args.detail, figures)

    for label, hit, count in (("line", total["lines_hit"], total["lines"]),
                              ("branch", total["arms_hit"], total["arms"])):
        figure = percent(hit, count)
        if figure is None:
            checks.add(False, f"RTL {label} coverage: no {label} point in rtl/")
        else:
            checks.add(figure >= THRESHOLD,
                       f"RTL {label} coverage {figure:.1f}% (at least {THRESHOLD:.0f}%)")

    # Cover points
    cover_points(points, args.tb, logs, checks)

    print(f"{checks.passed} passed, {checks.failed} failed")
    return 1 if checks.failed else 0


if __name__ == "__main__":
    sys.exit(main())
