#!/usr/bin/env python3
"""False paths of the model's earliest-path map on a single noise-free path, over one bin."""

import argparse
import concurrent.futures
import math
import os
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import gen_case  # noqa: E402
import vrx_model as model  # noqa: E402
import vrx_track as track  # noqa: E402

# Fractions f + i/64 for i = 0 to 64, both ends of the bin included
STEPS = 64
EARLY_FIRST = 2
EARLY_LAST = 32
TIMING_FRACTIONS = (0.0, 0.25, 0.5)
SIZES = (64, 128, 256)

# Channel settings per SF, as the packet cases at that SF use them
SF_SETTINGS = {
    7: {"gap": 48, "sync_word": [16, 32], "lead_in": 300, "tail": 456, "foff": 5},
    10: {"gap": 48, "sync_word": [300, 77], "lead_in": 1500, "tail": 2248, "foff": -13},
}


def packet_spec(sf, step, timing):
    settings = SF_SETTINGS[sf]
    return {
        "name": f"path_sweep_sf{sf}", "build": "default", "max_cycles": 1 << 40,
        "sink_ready_pct": 100, "seed": 1800 + sf, "sf": sf, "gap": settings["gap"],
        "sync_word": settings["sync_word"], "par_thr": 160, "gain": 256, "llr_shift": 15,
        "amplitude": 1700000, "tail": settings["tail"],
        # Decisions near a threshold are taken as they fall, so that every point gives a map
        "model_strict": False,
        "packets": [{"lead_in": settings["lead_in"], "mod": "BPSK", "m": 64, "nsym": 1,
                     "foff": settings["foff"] + step / STEPS, "delay": timing}],
    }


def paths(path_map):
    """Offsets i of the bits set in a map whose bit i - 2 stands for i, i = 2 to 32."""
    return [back for back in range(EARLY_FIRST, EARLY_LAST + 1)
            if path_map >> (back - EARLY_FIRST) & 1]


def farthest(path_map, m):
    """The largest offset up to M/8 of a map, or 0: e for EARLY, l for LATE."""
    return max([back for back in paths(path_map) if back <= m // 8] + [0])


def strongest_lobe(case, start):
    """The largest magnitude estimate of the windowed bins 2 to 32 below the peak of the
    down window at start, in dB against the peak's."""
    window = model.Window(case.ring, start, case.n_chips, model.SIGMA_DOWN)
    magnitude = track.magnitude_estimate(track.windowed_bins(window.spectrum))
    lobes = [magnitude[(window.peak - back) % case.n_chips]
             for back in range(EARLY_FIRST, EARLY_LAST + 1)]
    return 20 * math.log10(max(lobes) / magnitude[window.peak])


def sweep_point(arguments):
    """(sf, step, timing, {map name: map}, lobe) of the packet's record, or an error text."""
    sf, step, timing = arguments
    case = gen_case.Case(packet_spec(sf, step, timing))
    records = [p for p in case.receiver.packets if p.get("good")]
    if len(records) != 1 or "early" not in records[0]:
        return sf, step, timing, f"{len(records)} packets received", None
    maps = {name: records[0][name] for name in ("early", "late") if name in records[0]}
    return sf, step, timing, maps, strongest_lobe(case, records[0]["early_window"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sf", type=int, action="append", help="SF to sweep (7 and 10)")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    sfs = args.sf or sorted(SF_SETTINGS)

    points = [(sf, step, timing) for sf in sfs for timing in TIMING_FRACTIONS
              for step in range(STEPS + 1)]
    results = {}
    failures = []
    worst = -math.inf
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for sf, step, timing, outcome, lobe in pool.map(sweep_point, points):
            if isinstance(outcome, str):
                failures.append(f"SF{sf} f {SF_SETTINGS[sf]['foff']} + {step}/{STEPS}, "
                                f"timing fraction {timing}: {outcome}")
                continue
            results[(sf, step, timing)] = outcome
            worst = max(worst, lobe)

    # Every map that the model keeps for the OFDM windows must be empty on a single path.
    false_points = 0
    for sf in sfs:
        for timing in TIMING_FRACTIONS:
            rows = [(step, results[(sf, step, timing)]) for step in range(STEPS + 1)
                    if (sf, step, timing) in results]
            marked = [(step, maps) for step, maps in rows if any(maps.values())]
            false_points += len(marked)
            counts = ", ".join(
                f"{sum(1 for _, maps in marked if any(farthest(v, m) for v in maps.values()))}"
                f" with e or l above 0 at M = {m}" for m in SIZES)
            print(f"SF{sf} timing fraction {timing}: {len(marked)} of {len(rows)} fractions "
                  f"set path bits ({counts})")
            for step, maps in marked:
                found = "; ".join(f"{name.upper()} at {paths(value)}"
                                  for name, value in maps.items() if value)
                print(f"  f + {step}/{STEPS}: {found}")
    for failure in failures:
        print(f"FAIL {failure}")
    threshold = 20 * math.log10(1 / track.EARLIEST_PATH_FACTOR)
    print(f"strongest windowed bin 2 to 32 below the peak: {worst:.1f} dB against the "
          f"threshold of {threshold:.1f} dB")
    print(f"{false_points} of {len(points)} single-path packets with a false path, "
          f"{len(failures)} not received")
    passed = not failures and not false_points
    print("1 passed, 0 failed" if passed else "0 passed, 1 failed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
