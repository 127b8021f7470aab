#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import csv
import json
import os
import pathlib
import queue
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
# Wall-clock limit of one test, build included, on a machine shared with make test
TIMEOUT = 3600

# Make targets as named in the table, and the commands behind them
TARGETS = {
    "formal-out_merge": ["python3", "dv/formal/run_formal.py", "--only", "out_merge.bursts",
                         "out_merge.turns", "--build", "build/formal", "--jobs", "2"],
}
# Rough wall time of each test on a copy, build included, so that the longest start first.
# The eqy proofs come before them, because the longest of them takes most of the run.
TEST_SECONDS = {"formal-out_merge": 300, "test-ofdm": 500, "test-sync": 450, "test-sched": 300,
                "test-regs": 300, "test-fft": 240, "test-ingest": 200, "test-peak": 120}
PROOF_SECONDS = 3600


def cpu_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def default_jobs():
    """Copies at once: one per core, but at most one per 5 GB of memory.

    A copy's unit testbench compile takes up to 2.6 GB (tb_sched), and make test
    runs its own builds beside the mutants, so a copy is given about twice that.
    """
    try:
        with open("/proc/meminfo") as handle:
            total_kb = int(next(line for line in handle if line.startswith("MemTotal")).split()[1])
    except (OSError, StopIteration, ValueError):
        return cpu_count()
    return max(1, min(cpu_count(), total_kb // (5 << 20)))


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


def child_env():
    # Each copy runs its test with the machine to itself as far as its own runners
    # know, and must not take slots of an enclosing make test
    env = dict(os.environ)
    for name in ("VRX_SLOTS", "VRX_COVERAGE_FLAGS", "VRX_COVERAGE_DIR", "VRX_TB_BUILD",
                 "MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(name, None)
    # Copies run side by side, so each builds with one compile job
    env["VRX_BUILD_JOBS"] = "1"
    return env


def run_test(work, test):
    """Run a test on a tree, returning (status, log text), status None on a time-out."""
    command = TARGETS.get(test, ["make", "--no-print-directory", test])
    # The test runs in a session of its own, so that a time-out ends its builds and simulations too
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=child_env(), start_new_session=True)
    try:
        text, _ = process.communicate(timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        text, _ = process.communicate()
        return None, text + f"\nwall-clock time-out after {TIMEOUT} s\n"
    return process.returncode, text


def run_baseline(test):
    work = WORK / f"baseline_{test}"
    copy_tree(work)
    status, text = run_test(work, test)
    (work / "test.log").write_text(text)
    if status is None:
        return False, "wall-clock time-out"
    return status == 0, "" if status == 0 else f"exit status {status}, see {work / 'test.log'}"


def locate(row, lines):
    """Index of the row's line in lines, following a moved line by its unique text, or None."""
    number = int(row["line"]) - 1
    old = json.loads(row["old"])
    if number < len(lines) and old in lines[number]:
        return number
    matches = [index for index, text in enumerate(lines) if old in text]
    return matches[0] if len(matches) == 1 else None


def check_row(row):
    """Where the row's old text is now: (line number or None, note)."""
    path = ROOT / row["file"]
    if not path.is_file():
        return None, f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    found = locate(row, lines)
    if found is None:
        count = sum(json.loads(row["old"]) in text for text in lines)
        return None, ("old text not found" if count == 0 else
                      f"old text found on {count} lines, so the moved line is ambiguous")
    if found + 1 != int(row["line"]):
        return found + 1, f"moved to line {found + 1}"
    return found + 1, ""


def run_one(row):
    work = WORK / row["id"]
    copy_tree(work)
    path = work / row["file"]
    if not path.is_file():
        return "line gone", f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = locate(row, lines)
    if number is None:
        return "line gone", "the old text is not found once in the file"
    old, new = json.loads(row["old"]), json.loads(row["new"])
    lines[number] = lines[number].replace(old, new, 1)
    path.write_text("".join(lines))
    moved = f"(now line {number + 1})" if number + 1 != int(row["line"]) else ""

    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "-f", "rtl/vrx.f", "--top-module", "vrx_top"],
                           cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return "no build", build.stderr[-400:]

    # A mutant proved equivalent is checked by its proof instead of a test
    proof = ROOT / "dv" / "mutants" / f"{row['id']}.eqy"
    if proof.exists():
        result = subprocess.run(["eqy", "-f", str(proof), "-d", "proof"], cwd=work,
                                capture_output=True, text=True, env=child_env())
        (work / "proof.log").write_text(result.stdout + result.stderr)
        if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
            return "proved equivalent", moved
        return "proof failed", result.stdout[-400:]

    status, text = run_test(work, row["test"])
    (work / "test.log").write_text(text)
    if status is None:
        return "survived (wall-clock time-out is no kill)", moved
    if status != 0:
        return "killed", moved
    return "survived", moved


def read_table():
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def check_table(rows):
    """Report where every row's line is now. A row whose old text is gone fails."""
    failed = 0
    for row in rows:
        line, note = check_row(row)
        if line is None:
            failed += 1
            print(f"FAIL {row['id']} {row['file']}:{row['line']}: {note}")
        elif note:
            print(f"MOVED {row['id']} {row['file']}:{row['line']}: {note}")
    print(f"{len(rows) - failed} found, {failed} gone")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="tests and proofs at once")
    parser.add_argument("--check", action="store_true",
                        help="only report rows whose line moved or whose old text is gone")
    parser.add_argument("ids", nargs="*", help="mutant ids to run (all when empty)")
    args = parser.parse_args()
    start = time.monotonic()

    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("0 passed, 1 failed")
        return 1
    if args.check:
        return check_table(rows)

    WORK.mkdir(parents=True, exist_ok=True)

    # Each test must pass on the unmutated tree, so that a broken test or build never
    # counts as a kill. The mutants of a test start as soon as its baseline has passed,
    # and every job waits in one queue, longest first.
    jobs = queue.PriorityQueue()
    lock = threading.Lock()
    results = {}
    pending = {}
    order = iter(range(1 << 30))

    def proved(row):
        return (ROOT / "dv" / "mutants" / f"{row['id']}.eqy").exists()

    for row in rows:
        if proved(row):
            jobs.put((-PROOF_SECONDS, next(order), "mutant", row))
        else:
            pending.setdefault(row["test"], []).append(row)
    for test in pending:
        jobs.put((-TEST_SECONDS.get(test, 300) * 2, next(order), "baseline", test))

    def report(row, verdict, detail):
        waiver = row.get("waiver", "").strip()
        if verdict in ("killed", "proved equivalent"):
            ok = True
        elif verdict.startswith("survived") and waiver:
            ok = True
            verdict += f", waived: {waiver}"
        else:
            ok = False
        with lock:
            results[row["id"]] = ok
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {verdict} {detail}".rstrip(),
                  flush=True)

    def worker():
        while True:
            item = jobs.get()
            if item[2] == "stop":
                return
            _, _, kind, payload = item
            try:
                if kind == "baseline":
                    seconds = time.monotonic()
                    ok, note = run_baseline(payload)
                    with lock:
                        print(f"baseline {payload}: {'pass' if ok else 'FAIL ' + note} "
                              f"({time.monotonic() - seconds:.0f} s)", flush=True)
                    for row in pending[payload]:
                        if ok:
                            jobs.put((-TEST_SECONDS.get(payload, 300), next(order), "mutant", row))
                        else:
                            report(row, "not judged, the test fails unmutated", "")
                else:
                    report(payload, *run_one(payload))
            except Exception as error:  # noqa: BLE001
                # A crash of one job fails it and leaves the others to run
                if kind == "baseline":
                    for row in pending[payload]:
                        report(row, f"not judged, the baseline crashed: {error!r}", "")
                else:
                    report(payload, f"runner error: {error!r}", "")
            finally:
                jobs.task_done()

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    jobs.join()
    # Stop entries sort after every job and never compare with each other
    for _ in threads:
        jobs.put((float("inf"), next(order), "stop", None))
    for thread in threads:
        thread.join()

    passed = sum(1 for row in rows if results.get(row["id"]))
    failed = len(rows) - passed
    print(f"wall time {time.monotonic() - start:.0f} s on {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
