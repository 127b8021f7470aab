#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table."""

import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "valetudinary"
COUNT = 30

# Unit of each file and the test target that exercises it first
UNITS = {
    "vrx_ingest": "test-ingest",
    "vrx_fft": "test-fft",
    "vrx_peak": "test-peak",
    "vrx_sched": "test-sched",
    "vrx_sync": "test-sync",
    "vrx_ofdm": "test-ofdm",
    "vrx_recip": "test-ofdm",
    "vrx_regs": "test-regs",
    "vrx_out": "test-regs",
}

# Fault operators, tried in this order on each drawn line
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" <= (?=[^;]*\)\s*(begin)?$)", " < "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r">>> 1", ">>> 2"),
    (r"<< 1", "<< 2"),
]

CONTROL = re.compile(r"state|valid|ready|done|busy|enable|active|cancel|pending|count|last|\bif\b|case")


def unit_of(path):
    for prefix, target in UNITS.items():
        if path.name.startswith(prefix):
            return prefix, target
    return None, None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("vrx_*.v")):
        prefix, target = unit_of(path)
        if prefix is None or "table" in path.name:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0].rstrip()
            stripped = code.strip()
            if not stripped or stripped.startswith(("input", "output", "localparam", "parameter", "wire", "reg", "module", "`", ".")):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((kind, path.relative_to(ROOT).as_posix(), number, code, target))
    return rows


def shuffled(lines):
    source = subprocess.run(["bash", "-c", f"yes {SEED} | head -c 1048576"], capture_output=True, check=True).stdout
    source_path = ROOT / "build" / "mutants" / "random_source"
    source_path.parent.mkdir(parents=True, exist_ok=True)
    source_path.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={source_path}"], input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def mutate(code):
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, code, count=1)
        if count:
            return new
    return None


def main():
    adding = "--add" in sys.argv
    count = int(sys.argv[sys.argv.index("--count") + 1]) if "--count" in sys.argv else COUNT
    if TABLE.exists() and not adding:
        sys.exit("mutant table exists; lines are drawn once (use --add to append new draws)")
    existing = []
    if adding and TABLE.exists():
        existing = TABLE.read_text().splitlines()[1:]
    drawn = {f"{row.split(chr(9))[2]}:{row.split(chr(9))[3]}" for row in existing}
    rows = candidates()
    keyed = {f"{row[1]}:{row[2]}": row for row in rows if f"{row[1]}:{row[2]}" not in drawn}
    picked = []
    for kind in ("control", "data"):
        pool = [key for key, row in keyed.items() if row[0] == kind]
        picked += shuffled(pool)[: (count + (kind == "data")) // 2]
    with TABLE.open("w") as table:
        table.write("id\tkind\tfile\tline\told\tnew\ttest\twaiver\n")
        for row in existing:
            table.write(row + "\n")
        first = max([int(row.split(chr(9))[0][1:]) for row in existing], default=0) + 1
        for index, key in enumerate(picked, first):
            kind, file, number, code, target = keyed[key]
            new = mutate(code)
            table.write("\t".join([f"m{index:02d}", kind, file, str(number), json.dumps(code.strip()),
                                    json.dumps(new.strip()), target, ""]) + "\n")
    print(f"wrote {len(picked)} mutants to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
