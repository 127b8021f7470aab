#!/usr/bin/env python3
"""Run every SymbiYosys proof in dv/formal, or the deliberate test bugs against them."""
import argparse
import concurrent.futures
import configparser
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TOOLS = ["sby", "yosys", "yosys-abc", "yices-smt2", "bitwuzla"]
# Per proof, with the proofs side by side and beside the tests in CI
TIME_LIMIT = 1800


def sections(path):
    """Split an sby file into its sections, keeping the line order."""
    result = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            result[name] = []
        elif name and line.strip() and not line.startswith("#"):
            result[name].append(line.strip())
    return result


def for_task(lines, task):
    """Lines that apply to one task, with their task prefix removed."""
    chosen = []
    for line in lines:
        match = re.match(r"^(\w+):\s*(.*)$", line)
        if match and not re.match(r"^\w+:/", line):
            if match.group(1) == task:
                chosen.append(match.group(2))
        else:
            chosen.append(line)
    return chosen


def proofs():
    """Every proof as (name, sby file, task or None)."""
    found = []
    for path in sorted(HERE.glob("*.sby")):
        tasks = sections(path).get("tasks", [])
        if tasks:
            found += [(f"{path.stem}.{task}", path, task) for task in tasks]
        else:
            found.append((path.stem, path, None))
    return found


def describe(path, task):
    """Engine and depth as the sby file states them."""
    parts = sections(path)
    options = dict(line.split(None, 1) for line in for_task(parts.get("options", []), task))
    engine = " ".join(for_task(parts.get("engines", []), task))
    mode = options.get("mode", "?")
    if mode == "bmc":
        return f"{engine}, bounded to depth {options.get('depth', '20')}"
    if engine.startswith("abc pdr"):
        return f"{engine}, unbounded"
    return f"{engine}, k-induction at depth {options.get('depth', '20')}, unbounded"


def staged_sby(path, rtl, work):
    """Copy of an sby file whose RTL paths point at the given tree."""
    text = path.read_text()
    out = []
    in_files = False
    for line in text.splitlines():
        if re.match(r"^\[(\w+)\]", line):
            in_files = line.strip() == "[files]"
        elif in_files and line.strip():
            source = Path(line.strip())
            if source.parts[:3] == ("..", "..", "rtl"):
                line = str(rtl / Path(*source.parts[3:]))
            else:
                line = str(HERE / source)
        out.append(line)
    staged = work / path.name
    staged.write_text("\n".join(out) + "\n")
    return staged


def run(name, path, task, rtl, build):
    """Run one proof. Returns (passed, summary, seconds)."""
    work = build / name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    staged = staged_sby(path, rtl, work)
    command = ["sby", "-f", "-d", str(work / "run"), str(staged)] + ([task] if task else [])
    start = time.time()
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=TIME_LIMIT)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        (work / "sby.log").write_text(output)
        return False, f"time-out after {TIME_LIMIT} s", time.time() - start
    seconds = time.time() - start
    (work / "sby.log").write_text(output)
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    if not done:
        return False, "sby gave no result", seconds
    status = done[-1][0]
    if status == "PASS" and result.returncode == 0:
        return True, "", seconds
    # An engine can find a counterexample and then fail to write its trace
    if status != "FAIL" and re.search(r"returned FAIL", output):
        status = f"FAIL ({status.lower()} while writing the trace)"
    failed = re.findall(r"failed assertion \S+ at (\S+)", output)
    where = f" at {', '.join(sorted(set(failed)))}" if failed else ""
    return False, f"{status}{where}", seconds


def missing_tools():
    return [tool for tool in TOOLS if shutil.which(tool) is None]


def main_proofs(build, jobs, only=None):
    known = set()
    known_file = HERE / "known_failures.txt"
    for line in known_file.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            known.add(line.split()[0])
    print("known failures: " + (" ".join(sorted(known)) if known else "none"))
    passed = failed = 0
    total = 0.0
    start = time.time()
    # Each proof runs one engine, so they run side by side and report in order
    found = [proof for proof in proofs() if not only or proof[0] in only]
    if not found:
        print(f"no proof named {' '.join(only)}")
        print("0 passed, 1 failed")
        return False
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        results = pool.map(lambda proof: run(proof[0], proof[1], proof[2], ROOT / "rtl", build), found)
        for (name, path, task), (ok, note, seconds) in zip(found, results):
            total += seconds
            label = "PASS" if ok else "FAIL"
            if not ok and name in known:
                label = "FAIL (known)"
            text = f"{label} {name}: {describe(path, task)}, {seconds:.0f} s"
            print(text + (f", {note}" if note else ""), flush=True)
            passed += ok
            failed += not ok
    print(f"total {total:.0f} s, wall time {time.time() - start:.0f} s on {jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return failed == 0


def main_bugs(build):
    """Each deliberate test bug goes into a copy of rtl/, and its proof must fail."""
    table = [line for line in (HERE / "test_bugs.tsv").read_text().splitlines()
             if not line.startswith("#")]
    header = table[0].split("\t")
    named = {name: (path, task) for name, path, task in proofs()}
    passed = failed = 0
    for line in table[1:]:
        if not line.strip():
            continue
        row = dict(zip(header, line.split("\t")))
        tree = build / row["id"] / "rtl"
        shutil.rmtree(tree.parent, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", tree)
        target = tree / row["file"]
        text = target.read_text()
        if text.count(row["old"]) != 1:
            print(f"FAIL {row['id']}: the edit does not match exactly once in {row['file']}")
            failed += 1
            continue
        target.write_text(text.replace(row["old"], row["new"]))
        path, task = named[row["proof"]]
        ok, note, seconds = run(row["proof"], path, task, tree, build / row["id"])
        caught = not ok and note.startswith("FAIL")
        print(f"{'PASS' if caught else 'FAIL'} {row['id']} ({row['file']}) against "
              f"{row['proof']}: {'proof fails' if caught else 'not caught'}, {seconds:.0f} s"
              + (f", {note}" if note else ""), flush=True)
        passed += caught
        failed += not caught
    print(f"{passed} passed, {failed} failed")
    return failed == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bugs", action="store_true", help="run the deliberate test bugs")
    parser.add_argument("--build", default=os.environ.get("FORMAL_BUILD", "build/formal"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="proofs at once")
    parser.add_argument("--only", nargs="+", metavar="PROOF", help="run only these proofs (for mutants)")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    missing = missing_tools()
    if missing:
        print(f"FAIL tools missing: {' '.join(missing)}")
        print("0 passed, 1 failed")
        return 1
    build.mkdir(parents=True, exist_ok=True)
    ok = main_bugs(build / "bugs") if args.bugs else main_proofs(build, args.jobs, args.only)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
