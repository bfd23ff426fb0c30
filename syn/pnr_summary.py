#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : layout and equivalence results table by unit
# ============================================================================
"""Collects each unit's layout metrics and equivalence status.

Exits 1 when a unit has no finished layout, negative slack at either corner,
a router DRC violation or an unrouted net, and with --require-equiv also
when its equivalence check did not pass.
"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {}


def read_corners(path):
    """Parses the per-corner slack report written after the final step."""
    slack = {}
    unrouted = None
    try:
        lines = path.read_text().splitlines()
    except OSError:
        return slack, unrouted
    for line in lines:
        words = line.split()
        if len(words) == 6 and words[2] == "wns":
            slack[(words[0], words[1])] = (float(words[3]), float(words[5]))
        elif len(words) == 2 and words[0] == "unrouted":
            unrouted = int(words[1])
    return slack, unrouted


def read_run_time(path):
    """Total wall time in seconds from the flow's closing table."""
    try:
        text = path.read_text()
    except OSError:
        return None
    matches = re.findall(r"^Total\s+(\d+)\s+\d+\s*$", text, re.MULTILINE)
    return int(matches[-1]) if matches else None


def read_word(path):
    try:
        return path.read_text().split()[0]
    except (OSError, IndexError):
        return None


def read_status(path):
    try:
        return int(path.read_text().split()[0])
    except (OSError, ValueError, IndexError):
        return None


def unit_row(unit, pnr_dir, equiv_dir, require_equiv):
    name = f"bcy_{unit}"
    base = Path("asap7") / name / "base"
    logs = pnr_dir / unit / "logs" / base
    reports = pnr_dir / unit / "reports" / base

    floorplan = read_json(logs / "2_1_floorplan.json")
    route = read_json(logs / "5_2_route.json")
    final = read_json(logs / "6_report.json")
    slack, unrouted = read_corners(reports / "corners.txt")

    row = {
        "unit": name,
        "cells": floorplan.get("floorplan__design__instance__count__stdcell"),
        "macros": floorplan.get("floorplan__design__instance__count__macros"),
        "final_cells": final.get("finish__design__instance__count__stdcell"),
        "area": final.get("finish__design__instance__area"),
        "drc": route.get("detailedroute__route__drc_errors"),
        "unrouted": unrouted,
        "slack": slack,
        "equiv": read_status(equiv_dir / unit / "status"),
        "equiv_seconds": read_status(equiv_dir / unit / "seconds"),
        "golden_x": read_word(equiv_dir / unit / "golden_x"),
        "seconds": read_run_time(pnr_dir / f"{unit}.log"),
    }

    faults = []
    if not final:
        faults.append("no finished layout")
    for corner in CORNERS:
        for check in CHECKS:
            value = slack.get((corner, check))
            if value is None:
                faults.append(f"no {check} slack at {corner}")
            elif value[0] < 0:
                faults.append(f"{check} {value[0]:.1f} ps at {corner}")
    if row["drc"] != 0:
        faults.append(f"DRC {row['drc']}")
    if unrouted != 0:
        faults.append(f"unrouted {unrouted}")
    if require_equiv and row["equiv"] != 0:
        faults.append(f"equivalence exit {row['equiv']}")
    row["faults"] = faults
    return row


def cell(value, digits=0):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.{digits}f}"
    return str(value)


def format_table(rows):
    header = ["unit", "cells", "macros", "final cells", "area um2"]
    for corner in CORNERS:
        for check in CHECKS:
            header.append(f"{corner} {check} wns/tns")
    header += ["DRC", "unrouted", "equiv", "golden x", "layout s", "equiv s", "result"]

    lines = [header]
    for row in rows:
        line = [row["unit"], cell(row["cells"]), cell(row["macros"]),
                cell(row["final_cells"]), cell(row["area"], 0)]
        for corner in CORNERS:
            for check in CHECKS:
                value = row["slack"].get((corner, check))
                line.append("-" if value is None else f"{value[0]:.1f}/{value[1]:.1f}")
        line += [cell(row["drc"]), cell(row["unrouted"]), cell(row["equiv"]), cell(row["golden_x"]),
                 cell(row["seconds"]), cell(row["equiv_seconds"]), "pass" if not row["faults"] else "; ".join(row["faults"])]
        lines.append(line)

    widths = [max(len(line[i]) for line in lines) for i in range(len(header))]
    return "\n".join("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip()
                     for line in lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pnr", type=Path, required=True, help="layout runs, one folder a unit")
    parser.add_argument("--equiv", type=Path, required=True, help="equivalence runs, one folder a unit")
    parser.add_argument("--require-equiv", action="store_true",
                        help="count a missing or failed equivalence check as a fault")
    parser.add_argument("--out", type=Path, help="file for the table")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = [unit_row(unit, args.pnr, args.equiv, args.require_equiv) for unit in args.units]
    table = format_table(rows)
    print(table)
    if args.out:
        args.out.write_text(table + "\n")
    return 1 if any(row["faults"] for row in rows) else 0


if __name__ == "__main__":
    sys.exit(main())
