#!/usr/bin/env python3
# ============================================================================
# summary.py
# One line per test of every block, then the totals
# ============================================================================
"""Report the test runs of each block and fail on any unlisted failure.

Each block gives its name, a file of 'build:test:seed:simulator' lines, the
folder that holds each run's <simulator>-<build>-<test>-<seed>.rc and .log,
and its known-issues list.
"""

import argparse
import pathlib
import sys


def read_known(path):
    known = {}
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}: a known issue needs a test, a build and a reason: {line}")
        known[(fields[0], fields[1])] = fields[2]
    return known


def verdict(rc_path, log_path):
    if not rc_path.exists() or not log_path.exists():
        return "NOT RUN", ""
    log = log_path.read_text(errors="replace")
    figures = " ".join(
        line[len("FIGURE "):].strip() for line in log.splitlines() if line.startswith("FIGURE ")
    )
    try:
        rc = int(rc_path.read_text().strip())
    except ValueError:
        return "NOT RUN", figures
    if rc == 124:
        return "TIMEOUT", figures
    if "TEST PASSED" not in log and "TEST FAILED" not in log:
        return "CRASHED", figures
    if rc == 0 and "TEST PASSED" in log and "TEST FAILED" not in log:
        return "PASS", figures
    return "FAIL", figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", nargs=4, action="append", required=True,
                        metavar=("NAME", "TESTS", "RUNS", "KNOWN"),
                        help="block name, test list, run folder and known-issues list")
    args = parser.parse_args()

    passed = 0
    failed = 0
    blocking = 0
    for block, tests, runs, known_path in args.block:
        known = read_known(known_path)
        runs = pathlib.Path(runs)
        for line in pathlib.Path(tests).read_text().split():
            build, test, seed, simulator = line.split(":")
            stem = f"{simulator}-{build}-{test}-{seed}"
            result, figures = verdict(runs / f"{stem}.rc", runs / f"{stem}.log")
            note = ""
            if result == "PASS":
                passed += 1
                if (test, build) in known:
                    note = "(listed as a known issue)"
            else:
                failed += 1
                if (test, build) in known:
                    note = f"(known issue: {known[(test, build)]})"
                else:
                    blocking += 1
            print(f"{result:8} {block:4} {simulator:9} {build:6} {test:15} seed {seed:>3}  {figures} {note}".rstrip())
    print(f"{passed} passed, {failed} failed")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
