#!/usr/bin/env python3
# ============================================================================
# run_times.py : measured run times that order the test runs
# ============================================================================

import argparse
import pathlib
import sys


def read_times(folder):
    times = {}
    for path in sorted(folder.glob("*.seconds")):
        text = path.read_text().strip()
        if not text.isdigit():
            sys.exit(f"run_times.py: {path} holds no whole number of seconds")
        times[path.stem] = int(text)
    return times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path, help="test folder after a full make test")
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("dv/run_times.tsv"))
    args = parser.parse_args()

    times = read_times(args.folder)
    if not times:
        sys.exit(f"run_times.py: no run time in {args.folder}")

    # A run that ended without its time would lose its place in the order
    untimed = sorted(p.stem for p in args.folder.glob("*.rc")
                     if p.stem not in times)
    if untimed:
        sys.exit(f"run_times.py: no run time for {' '.join(untimed)}")

    rows = sorted(times.items(), key=lambda item: (-item[1], item[0]))
    lines = ["run\tseconds"] + [f"{name}\t{seconds}" for name, seconds in rows]
    args.out.write_text("\n".join(lines) + "\n")
    print(f"run_times.py: {len(rows)} runs, {sum(times.values())} s in all, "
          f"longest {rows[0][0]} ({rows[0][1]} s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
