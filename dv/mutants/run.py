#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")


def load_table(path):
    lines = pathlib.Path(path).read_text().splitlines()
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_waivers(path):
    waivers = {}
    if pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split(None, 1)
                waivers[ident] = reason
    return waivers


def drop_assertions(copy, units):
    """Compiles the files of units in the copy as synthesis reads them, so
    that their assertion sections drop out."""
    for unit in units:
        for path in sorted((copy / "rtl").glob(f"bcy_{unit}*.sv")):
            text = path.read_text()
            path.write_text("`define SYNTHESIS\n" + text + "\n`undef SYNTHESIS\n")


def prepare(row, root, work, unchecked=()):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    shutil.copytree(root / "rtl", copy / "rtl")
    (copy / "dv").symlink_to(root / "dv")
    (copy / "include").symlink_to(root / "include")
    (copy / "formal").symlink_to(root / "formal")
    (copy / "build").mkdir()
    (copy / "build" / "cases").symlink_to(root / "build" / "cases")

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(hits) != 1:
        return None, f"line found {len(hits)} times"
    index = hits[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    drop_assertions(copy, unchecked)
    return copy, ""


def load_times(path):
    """Measured seconds by test (unit:name, top:case), the longest seed of a case."""
    times = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines()[1:]:
            name, seconds = line.split("\t")
            kind, _, rest = name.partition("_")
            test = f"{kind}:{rest.rsplit('.', 1)[0] if kind == 'top' else rest}"
            times[test] = max(times.get(test, 0), int(seconds))
    return times


def command_for(test, unit_cmd, top_cmd):
    kind, name = test.split(":", 1)
    if kind == "unit":
        return unit_cmd.format(unit=name)
    return top_cmd.format(case=name)


def run_one(row, root, work, unit_cmd, top_cmd, build_cmd, seconds, unchecked):
    copy, problem = prepare(row, root, work, unchecked)
    if copy is None:
        return row["id"], "gone", problem

    command = command_for(row["test"], unit_cmd, top_cmd)
    build = subprocess.run(build_cmd.format(command=command), shell=True, cwd=copy,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "no-build", "does not compile"

    try:
        result = subprocess.run(command, shell=True, cwd=copy, capture_output=True,
                                text=True, timeout=seconds)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", f"no verdict within {seconds} s"
    (copy / "test.log").write_text(result.stdout + result.stderr)

    counts = None
    for line in (result.stdout + result.stderr).splitlines():
        match = SUMMARY.match(line)
        if match:
            counts = (int(match.group(1)), int(match.group(2)))
    if result.returncode != 0 or counts is None or counts[1] > 0:
        shutil.rmtree(copy / "rtl")
        return row["id"], "killed", f"exit {result.returncode}, summary {counts}"
    return row["id"], "survived", f"summary {counts}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--units", default="", help="comma list; empty runs every unit")
    parser.add_argument("--unit-cmd", required=True)
    parser.add_argument("--top-cmd", required=True)
    parser.add_argument("--build-cmd", required=True)
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seconds", type=int, default=900)
    parser.add_argument("--known", default="", help="survivors waived in the README")
    parser.add_argument("--times", default="", help="run times; rows start longest test first")
    parser.add_argument("--rows", default="", help="comma list; empty runs every row")
    parser.add_argument("--no-assert", default="",
                        help="comma list of units run without their RTL assertions")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    work = root / args.work
    work.mkdir(parents=True, exist_ok=True)
    rows = load_table(args.table)
    units = {u for u in args.units.split(",") if u}
    if units:
        rows = [row for row in rows if row["unit"] in units]
    idents = {i for i in args.rows.split(",") if i}
    if idents:
        rows = [row for row in rows if row["id"] in idents]
    unchecked = [u for u in args.no_assert.split(",") if u]
    waivers = load_waivers(args.waivers)

    # A test without a measured time starts first; plusargs are not looked up
    times = load_times(args.times)
    order = sorted(rows, key=lambda row: -times.get(row["test"].split()[0], float("inf")))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, root, work, args.unit_cmd, args.top_cmd,
                               args.build_cmd, args.seconds, unchecked) for row in order]
        outcomes = {f.result()[0]: f.result()[1:] for f in futures}

    killed = failed = 0
    report = []
    for row in rows:
        state, detail = outcomes[row["id"]]
        if state == "killed":
            killed += 1
        elif state == "survived" and row["id"] in waivers:
            state = "proved"
            detail = waivers[row["id"]]
        elif state == "survived" and row["id"] in args.known.split():
            state = "waived"
        else:
            failed += 1
        report.append(f"{row['id']}\t{row['unit']}\t{row['test']}\t{state}\t{detail}")
        print(f"{row['id']:5} {row['unit']:9} {row['test']:16} {state:9} {detail}")
    (work / "results.tsv").write_text("\n".join(report) + "\n")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
