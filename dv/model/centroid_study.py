#!/usr/bin/env python3
"""Power centroid C of two close paths against their energy-weighted mean delay."""

import argparse
import functools
import sys

import numpy as np

import vrx_model as model
import vrx_track as track

GAINS = (0.3, 0.5, 0.75)
DELAYS = (0.5, 0.7, 1.0, 1.5, 2.0, 2.5, 3.0)
PHASE_STEPS = 64
FRACTION_STEPS = 8


def centroid_pull(length, fraction, gain, delay, turn):
    """How far C lies from the stronger path towards the later one, in bins, for a window
    that holds the stronger path at bin 40 + fraction and the echo delay bins below it."""
    n = np.arange(length)
    first = 40 + fraction
    samples = np.exp(2j * np.pi * first * n / length) \
        + gain * np.exp(2j * np.pi * turn) * np.exp(2j * np.pi * (first - delay) * n / length)
    spectrum = np.fft.fft(samples)
    peak = int(np.argmax(np.abs(spectrum)))
    numerator, denominator = model.power_centroid(track.path_magnitudes(spectrum), peak)
    return first - (peak + numerator / denominator)


def mean_delay(gain, delay):
    return gain * gain * delay / (1 + gain * gain)


def sweep(length, gain, delay):
    """Smallest and largest pull over the phases of the echo and the fractions."""
    pulls = [centroid_pull(length, step / FRACTION_STEPS, gain, delay, turn / PHASE_STEPS)
             for step in range(FRACTION_STEPS) for turn in range(PHASE_STEPS)]
    return min(pulls), max(pulls)


@functools.lru_cache(maxsize=None)
def spread(length, gain, delay):
    """Largest distance of C from the energy-weighted mean delay of the two paths."""
    low, high = sweep(length, gain, delay)
    mean = mean_delay(gain, delay)
    return max(mean - low, high - mean)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--length", type=int, default=128, help="window length L")
    args = parser.parse_args()

    print(f"L = {args.length}, {PHASE_STEPS} phases of the echo and {FRACTION_STEPS} "
          f"fractions of the stronger path")
    print(f"{'gain':>4}  {'delay':>5}  {'mean delay':>10}  {'C from':>6}  {'C to':>6}  "
          f"{'largest |C - mean|':>18}")
    worst = 0.0
    for gain in GAINS:
        for delay in DELAYS:
            mean = mean_delay(gain, delay)
            low, high = sweep(args.length, gain, delay)
            largest = max(mean - low, high - mean)
            worst = max(worst, largest)
            print(f"{gain:4.2f}  {delay:5.2f}  {mean:10.3f}  {low:6.3f}  {high:6.3f}  "
                  f"{largest:18.3f}")
    print(f"largest |C - mean| over the table: {worst:.3f} bin")
    return 0


if __name__ == "__main__":
    sys.exit(main())
