#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the tests of make test."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "coverage"
EXCLUSIONS = HERE / "exclusions.txt"
TARGET = 90.0

# Targets of make test that run the Python model alone
NO_RTL = ("test-channel", "test-model", "test-track")
# Top-level targets and the variable that passes options to each
TOP_TARGETS = {"test-top": "TOP_FLAGS", "test-frac": "FRAC_FLAGS", "test-evm": "EVM_FLAGS"}
# Build folder variable of each unit fragment, so that the coverage builds stay apart
BUILD_VARIABLES = ("FFT_DIR", "MULT_DIR", "OFDM_BUILD", "PEAK_BUILD", "REGS_DIR",
                   "SCHED_BUILD", "SYNC_BUILD", "INGEST_BUILD", "MODEL_BUILD")
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")


def test_targets():
    return sorted({name for fragment in (ROOT / "dv").glob("*/*.mk")
                   for name in re.findall(r"^(test-[a-z]*):", fragment.read_text(), re.M)})


def run_step(name, command, build, env):
    """Run one target with its own coverage folder and return (name, problems, seconds)."""
    start = time.monotonic()
    folder = build / "dat" / name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    log = build / "logs" / f"{name}.log"
    with open(log, "w") as out:
        status = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                env=dict(env, VRX_COVERAGE_DIR=str(folder))).returncode
    problems = [f"exit status {status}, see {log}"] if status else []
    return name, problems + check_runs(folder), time.monotonic() - start


def check_runs(folder):
    """Every simulation that started must have left its coverage file, unless it is a known failure."""
    known = {line.split()[0] for path in ROOT.glob("dv/*/known_failures.txt")
             for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")}
    problems = []
    runs = {path.stem for path in folder.glob("*.run")}
    data = {path.stem for path in folder.glob("*.dat")}
    for pid in sorted(runs - data):
        command = (folder / f"{pid}.run").read_text().strip()
        case = re.search(r"\+case(?:_name)?=(\S+)", command)
        if case and case.group(1) in known:
            print(f"{folder.name}: {case.group(1)} is a known failure and stopped before writing coverage")
        else:
            problems.append(f"no coverage file from a run that did not reach $finish: {command}")
    if not data and folder.name != "top-build":
        problems.append("no coverage file written")
    return problems


def run_all(build, jobs, only):
    env = dict(os.environ, VRX_TB_BUILD=str(build / "tb"), VRX_COVERAGE_FLAGS=" ".join([
        "--coverage-line", str(HERE / "coverage.vlt"),
        "-CFLAGS", "-DVL_USER_FINISH", str(HERE / "coverage_file.cpp")]))
    make = ["make", "--no-print-directory"]
    make += [f"{variable}={build / variable.lower()}" for variable in BUILD_VARIABLES]
    top_steps, unit_steps = [], []
    for target in [name for name in test_targets() if not only or name in only]:
        if target in NO_RTL:
            print(f"{target}: not run, it simulates no RTL")
        elif target in TOP_TARGETS:
            top_steps.append(target)
        else:
            unit_steps.append((target, make + [target, "INGEST_FLAGS=--jobs 1"]))
    top = [("top-build", [sys.executable, "dv/tb/run_top.py", "--build-only", "--jobs", "2"])] if top_steps else []
    top += [(target, make + [target, f"TOP_BUILD={build / 'tb'}", f"{TOP_TARGETS[target]}=--no-build --jobs 1"])
            for target in top_steps]

    # The top-level lane and the unit lane run side by side, one simulation each
    def lane(steps):
        results = []
        for name, command in steps:
            results.append(run_step(name, command, build, env))
            print(f"{name}: {'; '.join(results[-1][1]) or 'done'} ({results[-1][2]:.0f} s)", flush=True)
        return results
    lanes = [top, unit_steps] if jobs > 1 else [top + unit_steps]
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(lanes)) as pool:
        results = [item for future in [pool.submit(lane, steps) for steps in lanes]
                   for item in future.result()]
    return [f"{name}: {problem}" for name, problems, _ in results for problem in problems]


def read_points(merged):
    """Return {(file, line, column, type, detail): count} for points in rtl/, and any unparsed lines."""
    points, errors = collections.Counter(), []
    for number, line in enumerate(merged.read_text().splitlines(), 1):
        if line.startswith("#") and number == 1:
            continue
        match = POINT.match(line)
        if not match:
            errors.append(f"{merged.name}:{number}: cannot parse {line[:80]!r}")
            continue
        fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01")[1:])
        if fields.get("t") not in ("line", "branch"):
            errors.append(f"{merged.name}:{number}: unexpected point type {fields.get('t')!r}")
            continue
        path = (ROOT / fields["f"]).resolve()
        if path.parent != ROOT / "rtl":
            continue
        key = (f"rtl/{path.name}", int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        # Instances and builds of one module share a source point, covered when any run reaches it
        points[key] = max(points[key], int(match.group(2)))
    return points, errors


def report(points, out, complete):
    entries, errors = [], []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        match = re.match(r"^(rtl/[\w.]+)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line.strip())
        if line.strip() and not line.startswith("#") and not match:
            errors.append(f"exclusions line {number}: needs a file, optional lines and a reason")
        elif match:
            first = int(match.group(2) or 0)
            entries.append((match.group(1), first, int(match.group(3) or match.group(2) or 1 << 30), number))
    used = collections.Counter()
    files = collections.defaultdict(collections.Counter)
    for (name, line, _, kind, _), count in points.items():
        hits = [entry for entry in entries if entry[0] == name and entry[1] <= line <= entry[2]]
        for entry in hits:
            used[entry[3], count > 0] += 1
        files[name]["excluded" if hits else kind] += 1
        files[name][kind + " hit"] += count > 0 and not hits
    listed = re.findall(r"^(rtl/\S+\.v)$", (ROOT / "rtl" / "vrx.f").read_text(), re.M)
    for name, first, _, number in entries:
        if name not in listed:
            errors.append(f"exclusions line {number}: {name} is not in the RTL file list")
        elif first and not used[number, False] and not used[number, True]:
            errors.append(f"exclusions line {number}: {name} has no coverage point there")
        elif first and not used[number, False]:
            errors.append(f"exclusions line {number}: every point is covered, the entry is not needed")

    def share(hit, total):
        return 100.0 * hit / total if total else 100.0
    rows = []
    for name, counts in files.items():
        total = counts["line"] + counts["branch"]
        rows.append((share(counts["line hit"] + counts["branch hit"], total), name, counts))
    lines = [f"{'file':32} {'lines':>13} {'branches':>13} {'both':>7} {'excluded':>8}"]
    for percent, name, counts in sorted(rows, key=lambda row: row[1]):
        lines.append(f"{name:32} {counts['line hit']:5}/{counts['line']:<5} {counts['branch hit']:5}"
                     f"/{counts['branch']:<5} {percent:6.1f}% {counts['excluded']:8}")
    totals = sum(files.values(), collections.Counter())
    line_share = share(totals["line hit"], totals["line"])
    branch_share = share(totals["branch hit"], totals["branch"])
    lines.append(f"total: lines {totals['line hit']}/{totals['line']} {line_share:.1f}%, branches "
                 f"{totals['branch hit']}/{totals['branch']} {branch_share:.1f}%, "
                 f"{totals['excluded']} points excluded, target {TARGET:.0f}%")
    lines.append("least covered: " + ", ".join(f"{name} {percent:.1f}%" for percent, name, _ in sorted(rows)[:10]))
    missing = sorted(set(listed) - set(files) - {entry[0] for entry in entries if not entry[1]})
    if missing:
        lines.append("rtl files without coverage points: " + ", ".join(missing))
        if complete:
            errors.append(f"{len(missing)} rtl files have no coverage points")
    # Points missed by every build, which the per-instance annotation does not show directly
    uncovered = sorted(f"{key[0]}:{key[1]} {key[3]} {key[4]}" for key, count in points.items() if not count
                       and not any(e[0] == key[0] and e[1] <= key[1] <= e[2] for e in entries))
    out.write_text("\n".join(lines + ["uncovered points:"] + uncovered) + "\n")
    print("\n".join(lines))
    if min(line_share, branch_share) < TARGET:
        errors.append(f"coverage below {TARGET:.0f}%")
    if not complete:
        errors.append("only some test targets ran")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--jobs", type=int, default=2, choices=(1, 2), help="simulations at once")
    parser.add_argument("--target", action="append", help="run only this test target")
    parser.add_argument("--report-only", action="store_true", help="merge and report the last run")
    args = parser.parse_args()
    build = args.build.resolve()
    start = time.monotonic()
    errors = []
    if not args.report_only:
        shutil.rmtree(build, ignore_errors=True)
        (build / "logs").mkdir(parents=True)
        errors += run_all(build, args.jobs, args.target)
    else:
        errors += [f"{folder.name}: {problem}" for folder in sorted((build / "dat").glob("*"))
                   for problem in check_runs(folder)]
    if (ROOT / "coverage.dat").exists():
        errors.append("a simulation wrote coverage.dat into the repository root")

    data = sorted(str(path) for path in (build / "dat").glob("*/*.dat"))
    merged = build / "merged.dat"
    merge = subprocess.run(["verilator_coverage", "--write", str(merged)] + data,
                           cwd=ROOT, capture_output=True, text=True)
    if not data or merge.returncode or not merged.exists():
        errors.append(f"merge of {len(data)} coverage files failed: {merge.stderr.strip()[-300:]}")
    else:
        shutil.rmtree(build / "annotated", ignore_errors=True)
        if subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), "--annotate-min",
                           "1", str(merged)], cwd=ROOT, capture_output=True).returncode:
            errors.append("verilator_coverage --annotate failed")
        points, parse_errors = read_points(merged)
        errors += parse_errors + report(points, build / "coverage.txt", not args.target)
    print(f"coverage: {len(data)} coverage files, wall time {time.monotonic() - start:.0f} s")
    # Cover points would be read from the test plan, which lists none so far
    if re.search(r"cover point", (ROOT / "doc" / "test_plan.rst").read_text(), re.I):
        errors.append("the test plan lists cover points, which this run does not report")
    else:
        print("test plan cover points: the test plan lists none")
    for error in errors:
        print(f"ERROR {error}")
    print("coverage " + ("FAILED" if errors else "PASSED"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
