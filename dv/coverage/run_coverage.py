#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points, from the data of make test."""

import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "coverage"
EXCLUSIONS = HERE / "exclusions.txt"
COVER_WAIVERS = HERE / "cover_waivers.txt"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
SVA_DIR = ROOT / "dv" / "sva"
TARGET = 90.0

# Targets of make test that run the Python model alone
NO_RTL = ("test-channel", "test-model", "test-track")
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")
COVER_LABEL = re.compile(r"\b(cover_\w+)\s*:\s*cover\s+property\b")
ANY_COVER = re.compile(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b")


def test_targets():
    return sorted({name for fragment in (ROOT / "dv").glob("*/*.mk")
                   for name in re.findall(r"^(test-[a-z]*):", fragment.read_text(), re.M)})


def known_failures():
    return {line.split()[0] for path in ROOT.glob("dv/*/known_failures.txt")
            for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")}


def check_runs(folder, known):
    """Every simulation that started must have left its coverage file, unless it is a known failure."""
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
    if not data:
        problems.append("no coverage file written")
    return problems


def check_tests(build, results):
    """Each RTL test target of make test must have passed in this build and left its coverage files."""
    known = known_failures()
    errors = []
    for target in test_targets():
        if target in NO_RTL:
            print(f"{target}: simulates no RTL")
            continue
        status = results / f"{target}.rc"
        if not status.exists():
            errors.append(f"{target}: no result from make test in {results}")
        elif status.read_text().strip() != "0":
            errors.append(f"{target}: failed in make test (see {results / (target + '.log')})")
        folder = build / "dat" / target
        if not folder.is_dir():
            errors.append(f"{target}: no coverage folder {folder}")
        else:
            errors += [f"{target}: {problem}" for problem in check_runs(folder, known)]
    return errors


def read_points(merged):
    """Line and branch points in rtl/ as {(file, line, column, type, detail): count}, user points
    as a list of (label, hierarchy, count), and any unparsed lines."""
    points, user, errors = collections.Counter(), [], []
    for number, line in enumerate(merged.read_text().splitlines(), 1):
        if line.startswith("#") and number == 1:
            continue
        match = POINT.match(line)
        if not match:
            errors.append(f"{merged.name}:{number}: cannot parse {line[:80]!r}")
            continue
        fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01")[1:])
        count = int(match.group(2))
        if fields.get("t") == "user":
            user.append((fields.get("o", ""), fields.get("h", ""), count))
            continue
        if fields.get("t") not in ("line", "branch"):
            errors.append(f"{merged.name}:{number}: unexpected point type {fields.get('t')!r}")
            continue
        path = (ROOT / fields["f"]).resolve()
        if path.parent != ROOT / "rtl":
            continue
        key = (f"rtl/{path.name}", int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        # Instances and builds of one module share a source point, covered when any run reaches it
        points[key] = max(points[key], count)
    return points, user, errors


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
    return errors


# Cover points

def sva_labels():
    """Labels of the cover properties in dv/sva, as {label: file}, and the problems found."""
    labels, errors = {}, []
    for path in sorted(SVA_DIR.glob("*.sv")):
        # Comments are dropped so that a label in a comment does not count
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        for match in ANY_COVER.finditer(text):
            label = match.group(1) or ""
            name = f"dv/sva/{path.name}"
            if label.startswith("cover_"):
                if label in labels:
                    errors.append(f"cover point {label} is labelled twice ({labels[label]}, {name})")
                labels[label] = name
            elif path.name.startswith("vrx_cover_"):
                errors.append(f"{name}: a cover property without a cover_ label ({label or 'no label'})")
    return labels, errors


def plan_labels():
    """First column of the list-table in the test plan's section Cover points."""
    lines = TEST_PLAN.read_text().splitlines()
    start = None
    for index in range(len(lines) - 1):
        underline = lines[index + 1].strip()
        if lines[index].strip() == "Cover points" and underline and len(set(underline)) == 1 \
                and underline[0] in "=-~^\"'`#*+" and len(underline) >= len("Cover points"):
            start = index + 2
            break
    if start is None:
        return None, ["the test plan has no section Cover points"]
    labels, errors, header_rows, in_table = [], [], 0, False
    for index in range(start, len(lines)):
        line = lines[index]
        # The section ends at the next title
        if index + 1 < len(lines) and line.strip() and re.fullmatch(r"([=\-~^\"'`#*+])\1{3,}", lines[index + 1].strip()):
            break
        if line.strip().startswith(".. list-table::"):
            in_table = True
            continue
        option = re.match(r"^\s+:header-rows:\s*(\d+)", line)
        if in_table and option:
            header_rows = int(option.group(1))
            continue
        row = re.match(r"^\s*\*\s+-\s+(.*)$", line)
        if in_table and row:
            if header_rows:
                header_rows -= 1
                continue
            label = row.group(1).strip().strip("`").strip()
            if not re.fullmatch(r"cover_\w+", label):
                errors.append(f"test plan, Cover points: {label!r} in the first column is not a cover_ label")
            elif label in labels:
                errors.append(f"test plan, Cover points: {label} is listed twice")
            else:
                labels.append(label)
    if not in_table:
        errors.append("the test plan's section Cover points has no list-table")
    return labels, errors


def read_waivers():
    waivers, errors = {}, []
    if not COVER_WAIVERS.exists():
        return waivers, [f"{COVER_WAIVERS.relative_to(ROOT)} is missing"]
    for number, line in enumerate(COVER_WAIVERS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^(cover_\w+)\s+(\S.*)$", line.strip())
        if not match:
            errors.append(f"cover waivers line {number}: needs a cover_ label and a reason")
        else:
            waivers[match.group(1)] = match.group(2)
    return waivers, errors


def cover_report(user, out):
    labels, errors = sva_labels()
    planned, plan_errors = plan_labels()
    waivers, waiver_errors = read_waivers()
    errors += plan_errors + waiver_errors
    if planned is not None:
        for label in sorted(set(labels) - set(planned)):
            errors.append(f"cover point {label} ({labels[label]}) is not in the test plan's table")
        for label in sorted(set(planned) - set(labels)):
            errors.append(f"cover point {label} of the test plan's table has no cover property in dv/sva")
    for label in sorted(set(waivers) - set(labels)):
        errors.append(f"cover waiver {label} names no cover property")

    # Hits summed over every instance and build, kept apart for the top-level testbench
    found = collections.defaultdict(lambda: [0, 0])
    for label, hierarchy, count in user:
        if label.startswith("cover_"):
            found[label][0 if hierarchy.startswith("vrx_tb.") else 1] += count
    lines = []
    for label in sorted(labels):
        if label not in found:
            verdict = "not in the coverage database"
            errors.append(f"cover point {label} has no point in the coverage database, so its checker "
                          "was not compiled or not bound")
        else:
            top, units = found[label]
            verdict = f"{top + units} hits (top {top}, units {units})"
            if top + units == 0 and label in waivers:
                verdict += f", waived: {waivers[label]}"
            elif top + units == 0:
                verdict += ", NOT HIT"
                errors.append(f"cover point {label} is not hit")
            elif label in waivers:
                errors.append(f"cover waiver {label} is not needed, the point is hit")
        lines.append(f"{label} ({labels[label]}): {verdict}")
    for label in sorted(set(found) - set(labels)):
        errors.append(f"cover point {label} is in the coverage database but not in dv/sva")
    hit = sum(1 for label in labels if sum(found.get(label, (0, 0))) > 0)
    lines.append(f"cover points: {hit} of {len(labels)} hit, {len(waivers)} waived")
    out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "coverage",
                        help="build folder of the coverage run of make test")
    parser.add_argument("--results", type=pathlib.Path,
                        help="folder of the rc files of make test, by default BUILD/test-logs")
    args = parser.parse_args()
    build = args.build.resolve()
    results = (args.results or build / "test-logs").resolve()
    start = time.monotonic()

    errors = check_tests(build, results)
    if (ROOT / "coverage.dat").exists():
        errors.append("a simulation wrote coverage.dat into the repository root")

    data = sorted(str(path) for path in (build / "dat").glob("*/*.dat"))
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    merge = subprocess.run(["verilator_coverage", "--write", str(merged)] + data,
                           cwd=ROOT, capture_output=True, text=True)
    if not data or merge.returncode or not merged.exists():
        errors.append(f"merge of {len(data)} coverage files failed: {merge.stderr.strip()[-300:]}")
    else:
        shutil.rmtree(build / "annotated", ignore_errors=True)
        if subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), "--annotate-min",
                           "1", str(merged)], cwd=ROOT, capture_output=True).returncode:
            errors.append("verilator_coverage --annotate failed")
        points, user, parse_errors = read_points(merged)
        errors += parse_errors
        errors += report(points, build / "coverage.txt", True)
        errors += cover_report(user, build / "cover_points.txt")
    print(f"coverage: {len(data)} coverage files merged in {time.monotonic() - start:.0f} s")
    for error in errors:
        print(f"ERROR {error}")
    print("coverage " + ("FAILED" if errors else "PASSED"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
