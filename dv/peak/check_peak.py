#!/usr/bin/env python3
"""Verdict of test-peak from the simulation log and the list of known failures."""

import argparse
import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent
KNOWN = HERE / "known_failures.txt"

ERRORS = re.compile(r"^peak: (\d+) errors$")
CHECK = re.compile(r"^peak: check (\w+) failed (\d+) times$")
ASSERTION = re.compile(r"Assertion failed in \S*\.u_peak_sva\.(\w+)")


def read_known():
    """{check: reason} from lines of the form `check -- reason`."""
    known = {}
    for number, line in enumerate(KNOWN.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name, separator, reason = line.partition(" -- ")
        if not separator or not reason.strip() or len(name.split()) != 1:
            raise ValueError(f"{KNOWN.name}:{number}: expected `check -- reason`")
        known[name.strip()] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", type=pathlib.Path)
    parser.add_argument("status", type=int, help="exit status of the simulation")
    args = parser.parse_args()

    known = read_known()
    lines = args.log.read_text(errors="replace").splitlines()
    failed = {}
    problems = []

    # The testbench's own errors, and the checks it counts apart
    totals = [int(match.group(1)) for match in map(ERRORS.match, lines) if match]
    if len(totals) != 1:
        problems.append("the log has no error count, so the simulation did not finish")
    elif totals[0]:
        problems.append(f"{totals[0]} testbench errors")
    for match in filter(None, map(CHECK.match, lines)):
        if int(match.group(2)):
            failed[match.group(1)] = int(match.group(2))

    # Failed assertions of the checker, and any other failed assertion or fatal stop
    for line in lines:
        match = ASSERTION.search(line)
        if match:
            failed[match.group(1)] = failed.get(match.group(1), 0) + 1
        elif "Assertion failed" in line or "%Fatal" in line or "%Error" in line:
            problems.append(line.strip())
    if args.status and not problems:
        problems.append(f"exit status {args.status}")

    for name, count in sorted(failed.items()):
        if name in known:
            print(f"known failure {name} ({count} times): {known[name]}")
        else:
            problems.append(f"{name} failed {count} times")
    for name in sorted(set(known) - set(failed)):
        print(f"{name} is listed as a known failure but passed")
    for problem in problems[:20]:
        print(f"test-peak: {problem}")

    if problems:
        print("0 passed, 1 failed")
        return 1
    if failed:
        print("0 passed, 1 failed (1 known)")
    else:
        print("1 passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
