#!/usr/bin/env python3
"""Write the EVM case files of the SF, M and spread matrix from the specification's spreads."""

import argparse
import json
import math
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import gen_case  # noqa: E402
import vrx_tx as tx  # noqa: E402

SPEC = ROOT / "doc" / "spec.rst"
CASE_DIR = ROOT / "dv" / "tests" / "cases"
SIZES = (64, 128, 256)
PPMS = (20, -20)
SHORT_SYMBOLS = 32
MARK = "gen_evm_cases.py"

# Channel settings per SF, as the packet cases at that SF use them
SF_SETTINGS = {
    7: {"gap": 48, "sync_word": [16, 32], "gain": 256, "amplitude": 1700000, "lead_in": 300,
        "tail": 456, "foff": 5},
    10: {"gap": 48, "sync_word": [300, 77], "gain": 256, "amplitude": 1700000,
         "lead_in": 1500, "tail": 2248, "foff": -13},
    12: {"gap": 64, "sync_word": [1000, 3000], "gain": 256, "amplitude": 1700000,
         "lead_in": 5000, "tail": 8392, "foff": 37},
}
MODULATION = {64: "QPSK", 128: "QPSK", 256: "QAM16"}
LLR_SHIFT = 15

# Every SF and M of the customer's list, and SF10 at M = 64 only
MATRIX = [(7, m) for m in SIZES] + [(12, m) for m in SIZES] + [(10, 64)]

# SF12 cases that test-evm runs in their short form, one per M. A short SF12 case
# simulates 6.6 million cycles (220 s of CPU), so the other fifteen run whole in
# evm-full only.
CI_SF12 = {(64, "single", 20), (128, "early", -20), (256, "late", 20)}

# Path profiles: a single path, the weaker path first, the weaker path last
PROFILES = {
    "single": lambda spread: [],
    "early": lambda spread: [[0, 0.7, 0.0], [spread, 1.0, 0.0]],
    "late": lambda spread: [[0, 1.0, 0.0], [spread, 0.7, 0.0]],
}

# The weaker first path of 0.7 forms a pair with the later one and is the reference path
# itself, so the windows need no earliest-path advance in any profile
ADVANCE = 0


def section(text, title):
    """Body of one section of the specification, up to the next title."""
    lines = text.splitlines()
    for index, line in enumerate(lines[:-1]):
        underline = lines[index + 1]
        if line.strip() == title and underline and set(underline) <= set("~-=") \
                and len(underline) >= len(title):
            body = []
            for later, next_line in enumerate(lines[index + 2:], index + 2):
                following = lines[later + 1] if later + 1 < len(lines) else ""
                if following and set(following) <= set("~-=") and len(following) >= \
                        len(next_line.strip()) > 0:
                    break
                body.append(next_line)
            return "\n".join(body)
    raise ValueError(f"no section {title!r} in the specification")


def table_spreads(body):
    """Spreads of a list-table whose header names M and a served spread."""
    spreads = {}
    for table in re.split(r"\.\. list-table::", body)[1:]:
        rows = re.split(r"\n\s*\* - ", table)
        cells = [[cell.strip() for cell in re.split(r"\n\s+- ", row)] for row in rows[1:]]
        if not cells:
            continue
        header = [cell.lower() for cell in cells[0]]
        if "m" not in header or not any("spread" in cell for cell in header):
            continue
        m_column = header.index("m")
        column = next(index for index, cell in enumerate(header) if "spread" in cell)
        for row in cells[1:]:
            if len(row) > max(m_column, column):
                size = re.match(r"\d+", row[m_column])
                value = re.match(r"\d+", row[column])
                if size and value:
                    spreads[int(size.group())] = int(value.group())
    return spreads


def sentence_spreads(body):
    """Spreads of the sentence form: served: 6 samples at M = 64, 13 at M = 128 ..."""
    flat = " ".join(body.split())
    match = re.search(r"served:? (\d+) samples at M = 64, (\d+) at M = 128,? and (\d+) at "
                      r"M = 256", flat)
    if not match:
        return {}
    return dict(zip(SIZES, (int(value) for value in match.groups())))


def served_spreads(path=SPEC):
    """Widest delay spread behind the earliest path that the window placement serves,
    per M, as the specification's OFDM windows section gives it."""
    body = section(path.read_text(), "OFDM windows")
    spreads = table_spreads(body) or sentence_spreads(body)
    if sorted(spreads) != list(SIZES):
        raise ValueError("the OFDM windows section gives no served spread for every M; "
                         "update table_spreads or sentence_spreads, or pass --spread")
    return spreads


def case_name(sf, m, profile, ppm):
    return f"evm_sf{sf}_m{m}_{profile}_{'p' if ppm > 0 else 'm'}{abs(ppm)}"


def planned_cycles(sf, gap, samples):
    """Watchdog for a case of that many input samples, above what gen_case requires."""
    job = gen_case.job_cycles(sf)
    cycles = samples * gap * 1.1 + 11 * job + 120000 + 20000
    return int(math.ceil(cycles * 1.05 / 100000.0)) * 100000


def case_spec(sf, m, profile, ppm, spread, seed):
    settings = SF_SETTINGS[sf]
    taps = PROFILES[profile](spread)
    nsym = tx.MAX_SYMBOLS
    longest = max([tap[0] for tap in taps] + [0])
    packet = {"lead_in": settings["lead_in"], "mod": MODULATION[m], "m": m, "nsym": nsym,
              "foff": settings["foff"], "ppm": ppm}
    if taps:
        packet["taps"] = taps
    packet["advance"] = ADVANCE

    def samples(count):
        return settings["lead_in"] + tx.packet_length(sf, m, count) + longest \
            + settings["tail"] + 1

    evm = {"target_db": -35,
           "short": {"nsym": SHORT_SYMBOLS,
                     "max_cycles": planned_cycles(sf, settings["gap"], samples(SHORT_SYMBOLS))}}
    if sf == 12 and (m, profile, ppm) not in CI_SF12:
        evm["ci"] = False
    spec = {
        "generated_by": f"{MARK}, do not edit",
        "exact_channel": True,
        "name": case_name(sf, m, profile, ppm),
        "build": "default",
        "full": True,
        "test_model": "short",
        "max_cycles": planned_cycles(sf, settings["gap"], samples(nsym)),
        "sink_ready_pct": 100,
        "seed": seed,
        "channel": 0,
        "sf": sf,
        "gap": settings["gap"],
        "sync_word": settings["sync_word"],
        "par_thr": 160,
        "gain": settings["gain"],
        "llr_shift": LLR_SHIFT,
        "nco_freq": 0,
        "amplitude": settings["amplitude"],
        "eq_capture": True,
        "complete_ofdm": True,
        "evm": evm,
        "tail": settings["tail"],
        "packets": [packet],
    }
    return spec


def matrix(spreads):
    specs = []
    seed = 1200
    for sf, m in MATRIX:
        for profile in PROFILES:
            for ppm in PPMS:
                seed += 1
                specs.append(case_spec(sf, m, profile, ppm, spreads[m], seed))
    return specs


def write(spec):
    """One key per line where the existing case files have it, the packet on one line."""
    packets = spec["packets"]
    head = {key: value for key, value in spec.items() if key != "packets"}
    lines = ["{"]
    for key, value in head.items():
        lines.append(f"  {json.dumps(key)}: {json.dumps(value)},")
    lines.append('  "packets": [')
    lines.append("    " + ",\n    ".join(json.dumps(packet) for packet in packets))
    lines.append("  ]")
    lines.append("}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spread", action="append", metavar="M=D",
                        help="served spread D at M instead of the specification's")
    parser.add_argument("--check", action="store_true",
                        help="fail when a case file differs from what would be written")
    parser.add_argument("--list", action="store_true", help="print the spreads and names")
    args = parser.parse_args()

    if args.spread:
        spreads = {int(key): int(value) for key, value in
                   (item.split("=") for item in args.spread)}
        if sorted(spreads) != list(SIZES):
            print("--spread needs M = 64, 128 and 256")
            return 1
    else:
        try:
            spreads = served_spreads()
        except ValueError as error:
            print(f"gen_evm_cases: {error}")
            return 1
    specs = matrix(spreads)
    print("served spreads: " + ", ".join(f"{spreads[m]} at M = {m}" for m in SIZES))
    if args.list:
        for spec in specs:
            print(spec["name"])
        return 0

    ours = {spec["name"] for spec in specs}
    stale = [path.name for path in CASE_DIR.glob("evm_sf*.json")
             if path.stem not in ours and MARK in path.read_text()]
    differ = []
    for spec in specs:
        path = CASE_DIR / f"{spec['name']}.json"
        text = write(spec)
        if args.check:
            if not path.exists() or path.read_text() != text:
                differ.append(path.name)
        else:
            path.write_text(text)
    if args.check:
        for name in differ + stale:
            print(f"gen_evm_cases: {name} differs from the specification's spreads")
        return 1 if differ or stale else 0
    for name in stale:
        print(f"gen_evm_cases: {name} is no longer generated, remove it")
    print(f"{len(specs)} case files written")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
