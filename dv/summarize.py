#!/usr/bin/env python3
# ============================================================================
# summarize.py : collect test results into one verdict
# ============================================================================

import pathlib
import re
import sys

SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")


def verdict(log_path, rc_path):
    if not log_path.exists() or not rc_path.exists():
        return False, "no log or exit code"
    rc = rc_path.read_text().strip()
    counts = None
    for line in log_path.read_text(errors="replace").splitlines():
        match = SUMMARY.match(line)
        if match:
            counts = (int(match.group(1)), int(match.group(2)))
    if counts is None:
        return False, f"exit {rc}, no summary line"
    passed, failed = counts
    if rc != "0" or failed or not passed:
        return False, f"exit {rc}, {passed} passed, {failed} failed"
    return True, f"{passed} checks passed"


def main():
    folder = pathlib.Path(sys.argv[1])
    known = set(sys.argv[2:])
    tests = sorted(p.stem for p in folder.glob("*.rc") if not p.stem.startswith("verilate"))
    if not tests:
        print("no test ran")
        print("0 passed, 1 failed")
        return 1

    passed = failed = expected = 0
    for name in tests:
        ok, detail = verdict(folder / f"{name}.log", folder / f"{name}.rc")
        if ok:
            passed += 1
            state = "PASS"
        elif name in known:
            expected += 1
            state = "KNOWN"
        else:
            failed += 1
            state = "FAIL"
        print(f"{state:6} {name:28} {detail}")

    build = folder / "verilate.rc"
    if build.exists() and build.read_text().strip() != "0":
        print(f"{'FAIL':6} {'verilator build':28} see verilate.log")
        failed += 1

    print(f"known failures: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
