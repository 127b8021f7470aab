#!/usr/bin/env python3
"""Fine down windows from the model's transmitter and channel, as FFT buffers for tb_peak."""

import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import gen_case  # noqa: E402
import vrx_model as model  # noqa: E402
import vrx_track as track  # noqa: E402

STEPS = 64
MANTISSA_LIMIT = 32767

# Channel settings per SF, as the packet cases at that SF use them
SF_SETTINGS = {
    7: {"gap": 48, "sync_word": [16, 32], "lead_in": 300, "tail": 456, "foff": 5},
    10: {"gap": 48, "sync_word": [300, 77], "lead_in": 1500, "tail": 2248, "foff": -13},
}
# Start of the window against the model's fine down window, by sweep step
SHIFTS = (0, 0, -2, -1, 1, 2)
TIMING_FRACTIONS = (0.0, 0.25, 0.5, 0.75)

# A weak path before the strongest, which must give e = 5 at M = 64
WEAK_TAPS = [[0, 0.24, 0.0], [5, 1.0, 0.0]]
WEAK_POINTS = [(-26.5, 0.5, -20), (-25.625, 0.5, -20), (-26.0, 0.0, -20), (5.0, 0.0, 20),
               (5.0, 0.25, 20), (5.25, 0.0, 20), (5.5, 0.5, 20), (-19.563, 0.25, -20)]
# The strongest path first and a late echo, which must give e = 0
LATE_TAPS = [[0, 0.92, 0.0], [5.5, 0.37 * math.cos(1.0), 0.37 * math.sin(1.0)]]
LATE_POINTS = [(-19.563, 0.25, -20), (-26.5, 0.5, -20), (5.0, 0.0, 20)]
M_LIMIT = 8


def packet_spec(sf, foff, delay, ppm=0, taps=()):
    settings = SF_SETTINGS[sf]
    packet = {"lead_in": settings["lead_in"], "mod": "BPSK", "m": 64, "nsym": 1,
              "foff": foff, "delay": delay, "ppm": ppm, "phase": 0.2}
    if taps:
        packet["taps"] = [list(tap) for tap in taps]
    return {
        "name": f"peak_early_sf{sf}", "build": "default", "max_cycles": 1 << 40,
        "sink_ready_pct": 100, "seed": 2600 + sf, "sf": sf, "gap": settings["gap"],
        "sync_word": settings["sync_word"], "par_thr": 160, "gain": 256, "llr_shift": 15,
        "amplitude": 1700000, "tail": settings["tail"], "exact_channel": True,
        "model_strict": False, "packets": [packet],
    }


def fine_window(spec, shift=0):
    """Mantissas of the packet's fine down window, moved by shift samples, as the FFT
    buffer holds them (X = mantissa 2^(e - 4))."""
    case = gen_case.Case(spec)
    records = [p for p in case.receiver.packets if p.get("good")]
    if len(records) != 1 or "early_window" not in records[0]:
        raise ValueError(f"{len(records)} packets received")
    n_chips = case.n_chips
    window = model.Window(case.ring, records[0]["early_window"] + shift, n_chips,
                          model.SIGMA_DOWN)
    exponent = model.block_exponent(window.product)
    scaled = window.spectrum * 2.0 ** (4 - exponent)
    real = np.round(scaled.real).astype(np.int64)
    imag = np.round(scaled.imag).astype(np.int64)
    if max(np.abs(real).max(), np.abs(imag).max()) > MANTISSA_LIMIT:
        raise ValueError("a mantissa leaves 16 bits")
    return real, imag


def double_map(real, imag):
    """The model's map of the stored mantissas, k the peak of the plain power."""
    values = real.astype(np.float64) + 1j * imag.astype(np.float64)
    peak = int(np.argmax(real * real + imag * imag))
    early, _ = track.early_map(values, peak)
    return early, peak


def block(name, kind, expect, real, imag):
    log_length = len(real).bit_length() - 1
    lines = [f"W {log_length} {kind} {expect} {name}"]
    lines += [f"{((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF):08x}" for i, q in zip(real, imag)]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="file of windows for tb_peak")
    args = parser.parse_args()

    lines = []
    problems = []
    worst = -math.inf
    count = 0

    # Single path, every fraction of a bin
    for sf in sorted(SF_SETTINGS):
        for step in range(STEPS):
            foff = SF_SETTINGS[sf]["foff"] + step / STEPS
            delay = TIMING_FRACTIONS[step % len(TIMING_FRACTIONS)]
            shift = SHIFTS[step % len(SHIFTS)]
            name = f"single_sf{sf}_f{step}_t{delay}_s{shift}"
            real, imag = fine_window(packet_spec(sf, foff, delay), shift)
            early, peak = double_map(real, imag)
            values = real + 1j * imag
            magnitude = track.magnitude_estimate(track.windowed_bins(values))
            lobes = [magnitude[(peak - back) % len(values)]
                     for back in range(track.EARLY_FIRST, track.EARLY_LAST + 1)]
            worst = max(worst, 20 * math.log10(max(lobes) / magnitude[peak]))
            if early:
                problems.append(f"{name}: the model's map is {early:#x}")
            lines += block(name, "S", 0, real, imag)
            count += 1

    # Two paths at SF7: the weak early path found, the late echo ignored
    for taps, points, expect, label in ((WEAK_TAPS, WEAK_POINTS, 5, "weak_early"),
                                        (LATE_TAPS, LATE_POINTS, 0, "late_echo")):
        for foff, delay, ppm in points:
            name = f"{label}_f{foff}_t{delay}"
            real, imag = fine_window(packet_spec(7, foff, delay, ppm, taps))
            early, _ = double_map(real, imag)
            if track.earliest_path(early, M_LIMIT * 8) != expect:
                problems.append(f"{name}: the model's map {early:#x} does not give e = {expect}")
            lines += block(name, "E", expect, real, imag)
            count += 1

    for problem in problems:
        print(f"gen_peak: {problem}")
    if problems:
        return 1
    pathlib.Path(args.out).write_text("\n".join(lines) + "\nEND\n")
    print(f"gen_peak: {count} windows, worst single-path bin 2 to 32 below the peak "
          f"{worst:.1f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
