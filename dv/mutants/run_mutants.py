#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import csv
import json
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
TIMEOUT = 1800

# Make targets as named in the table, and the commands behind them
TARGETS = {
    "test-top-smoke": ["make", "--no-print-directory", "test-top-one", "CASE=smoke"],
}


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    (destination / "build").mkdir(parents=True, exist_ok=True)
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def run_baseline(test):
    work = WORK / f"baseline_{test}"
    copy_tree(work)
    command = TARGETS.get(test, ["make", "--no-print-directory", test])
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return False
    (work / "test.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def run_one(row):
    work = WORK / row["id"]
    copy_tree(work)
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    old, new = json.loads(row["old"]), json.loads(row["new"])
    if number >= len(lines) or old not in lines[number]:
        # A line that moved is still the same line when its text is unique
        matches = [index for index, text in enumerate(lines) if old in text]
        if len(matches) != 1:
            return row, "line gone", ""
        number = matches[0]
    lines[number] = lines[number].replace(old, new, 1)
    path.write_text("".join(lines))

    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "-f", "rtl/vrx.f", "--top-module", "vrx_top"],
                           cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return row, "no build", build.stderr[-400:]

    # A mutant proved equivalent is checked by its proof instead of a test
    proof = ROOT / "dv" / "mutants" / f"{row['id']}.eqy"
    if proof.exists():
        result = subprocess.run(["eqy", "-f", str(proof), "-d", "proof"], cwd=work,
                                capture_output=True, text=True)
        (work / "proof.log").write_text(result.stdout + result.stderr)
        if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
            return row, "proved equivalent", ""
        return row, "proof failed", result.stdout[-400:]

    command = TARGETS.get(row["test"], ["make", "--no-print-directory", row["test"]])
    try:
        test = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out is no kill)", ""
    (work / "test.log").write_text(test.stdout + test.stderr)
    if test.returncode != 0:
        return row, "killed", ""
    return row, "survived", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("ids", nargs="*", help="mutant ids to run (all when empty)")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("0 passed, 1 failed")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)

    # Each test must pass on the unmutated tree, so that a broken test or build
    # never counts as a kill
    baseline = {}
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok in zip(tests, pool.map(run_baseline, tests)):
            baseline[test] = ok
            print(f"baseline {test}: {'pass' if ok else 'FAIL'}", flush=True)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        judged = [row for row in rows if baseline[row["test"]]]
        for row in rows:
            if not baseline[row["test"]]:
                failed += 1
                print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: not judged, the test fails unmutated")
        for row, verdict, detail in pool.map(run_one, judged):
            waiver = row.get("waiver", "").strip()
            if verdict in ("killed", "proved equivalent"):
                passed += 1
            elif verdict.startswith("survived") and waiver:
                passed += 1
                verdict += f", waived: {waiver}"
            else:
                failed += 1
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {verdict} {detail}".rstrip())
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
