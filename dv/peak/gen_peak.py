#!/usr/bin/env python3
"""Model windows, corners, path-pair and header windows as buffers for tb_peak."""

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
# FRAC field of a window whose FRAC the testbench takes from the formula
NO_FRAC = 99999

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

# Corner spectra, written directly as mantissas rather than taken from a packet. Paths
# sit i bins below the peak, extra bins are absolute, and every map is checked against
# the bits listed. Negative peaks and bins count from L.
PEAK = 8192
TIE = 2048
CORNER_LENGTHS = (64, 128, 4096)
CORNERS = [
    # Y[L-1] cancelled so that i = 2 can pass, and paths at the threshold of 1024, above
    # it, and lifted over it by the B term only
    ("peak0", 0, {1: 2560 + 1024j, 2: TIE, 10: 1024, 16: 1056, 24: 1024 + 272j,
                  26: 1024 + 256j, 32: TIE}, {0: PEAK + 4096j, 1: 1536}, {2, 16, 24, 32}),
    # Bin L-1 level with the main lobe in bin 0, then one step below it
    ("peak1_tie", 1, {1: 4000, 2: 2400}, {1: 8000}, {2}),
    ("peak1_below", 1, {1: 4000, 2: 2368}, {1: 8000}, set()),
    # Bin 0 level with bin L-1, then above it
    ("peak2_tie", 2, {2: TIE, 3: TIE}, {2: PEAK}, {3}),
    ("peak2_above", 2, {1: 2560, 2: TIE, 4: TIE}, {2: PEAK}, {2, 4}),
    # Bin 1 level with bin 0, one step above it, and bins 1 and L-1 around a dip at 0
    ("peak3_tie", 3, {1: 2560, 2: TIE, 3: 1536}, {3: PEAK}, {3}),
    ("peak3_above", 3, {1: 2560, 2: TIE, 3: 1504}, {3: PEAK}, {2}),
    ("peak3_dip", 3, {1: 2560, 2: TIE, 4: TIE}, {3: PEAK}, {2, 4}),
    # The wrapped bin 0 lowers |Y[k]| to 6656, so i = 2 passes at 864 and not at 832. A tie
    # of i = 32 with i = 33 leaves bit 32 clear.
    ("peakL1_over", -1, {1: TIE, 2: 1376, 32: TIE, 33: TIE}, {-1: PEAK, 0: 4096}, {2}),
    ("peakL1_level", -1, {1: TIE, 2: 1344, 32: TIE}, {-1: PEAK, 0: 4096}, {32}),
    ("peakL2", -2, {1: TIE, 2: 1376, 31: TIE, 32: TIE}, {-2: PEAK, -1: 4096, 0: -4096}, {2, 32}),
    # At L = 64 these paths fall on bins 1, 0, L-1 and L-2
    ("peakL33_tie", -33, {31: TIE, 32: TIE}, {-33: PEAK}, {32}),
    ("peakL33_near", -33, {30: TIE, 31: TIE, 33: TIE}, {-33: PEAK}, {31}),
    ("peakL33_far", -33, {30: TIE, 32: TIE, 33: 3072}, {-33: PEAK}, {30}),
    ("peakL34_tie", -34, {30: TIE, 31: TIE}, {-34: PEAK}, {31}),
    ("peakL34_far", -34, {29: TIE, 31: TIE, 32: 3072}, {-34: PEAK}, {29, 32}),
]
# A full-scale window and then a small one with bits at bins 1 and L-1, so that no
# stale level of the first can pass in the second
SMALL = ("small", 3, {1: 320, 2: 256, 4: 256}, {3: 1024}, {2, 4})
STALE_PAIRS = ((64, 64), (4096, 128))

DIRECTIONS = {"U": 1, "D": -1}
PAIR_REACH = track.PATH_LAST
LEAD_PEAK = 12000.0
LEAD_WEAK = ((9, 0.3), (18, 0.25))
LEAD_TRIES = 40
# Fractions of the two paths, tried in turn. Paths on their bins come last, because they
# leave the fraction at q near 0.
LEAD_FRACTIONS = ((0.1, -0.2), (-0.25, 0.15), (0.3, 0.3), (-0.1, -0.35), (0.2, 0.45))
LEAD_ON_BIN = (0.0, 0.0)

# Threshold windows: a second path at distance i with 4 V_i - 3 V_0 set exactly to the
# margin at i = 2, one above (passes), level and one below (both fail). On the side of the
# window's direction every offset up to 28 is tested, and 29 is read but not tested. Paths
# on the other side never lead.
THRESHOLD_MARGINS = (1, 0, -1)
THRESHOLD_SETS = {
    64: {"peaks": (0, 1, 62, 63), "tested": (2, 3, 4, 7, 12, 20, 27, 28), "other": (2, 4, 28),
         "untested": (29,)},
    128: {"peaks": (0, 40, 127), "tested": (2, 5, 16, 28), "other": (3,), "untested": (29,)},
    4096: {"peaks": (0, 4095), "tested": (2, 28), "other": (), "untested": ()},
}
# A second path beyond 2 bins needs only 2 V_i > V_0, so the margins are tried at i = 2
MARGIN_DISTANCES = (2,)

# Clamped estimates at q: the second path more than half a bin beyond q, away from the
# peak at l = 28, whose next bin the pair comparison does not take, and more than half a
# bin back towards the peak at l = 3 and 12 with a pair one farther, so that the bin below
# lies outside {D - 1, D, D + 1}. The margin keeps the datapath's error from pulling the
# estimate inside 1/2. Cases as (l, sense, PAIR).
CLAMP_CASES = ((28, 1, 28), (3, -1, 4), (12, -1, 13))
CLAMP_FRACTIONS = ((0.3, 0.55), (0.2, 0.6), (0.1, 0.52), (0.4, 0.7))
CLAMP_RATIOS = tuple(0.8 + 0.02 * step for step in range(40))
CLAMP_MARGIN = 8
CLAMP_LENGTHS = (64, 128, 4096)
CLAMP_TRIES = 8

# Down and up windows whose map tells the rule apart from a map counted from q or tested
# against |Y[q]|. Far paths sit 33 to 32 + l bins below k, where the shifted map is clear.
# A path near 0.11 of the strongest lies between |Y[q]|/8 and |Y[k]|/8 for V_l near 0.8 V_0.
MAP_LENGTHS = (64, 128)
MAP_PEAKS = (0, 40)
MAP_FRACTIONS = (0.1, -0.15)
MAP_LEADS = {64: ((2, (33, 34)), (3, (33, 34, 35))), 128: ((2, (33, 34)), (3, (33, 35)),
                                                          (12, (33, 44)), (28, (33, 60)))}
FAR_LEVEL = 0.3
THRESHOLD_BACK = 12
THRESHOLD_LEVELS = tuple(0.08 + 0.002 * step for step in range(31))
# Down windows with a large offset and a third path a few bins beyond q, so that EARLY
# keeps a bit after the shift
DEEP_LEADS = (8, 16, 24, 28)
DEEP_PEAKS = (5, 100)
DEEP_LENGTH = 128
DEEP_BEYOND = ((4, 0.3), (9, 0.2))

# Header windows: noise with a few tones, ties between groups, groups across the wrap and
# power on the bin that two groups share
HEADER_NOISE = 1500
HEADER_RANDOM = {64: 12, 128: 8, 4096: 3}
HEADER_TRIES = 20
# Two groups whose sums differ by one, one of them spread over three bins and the other on
# one bin, so that the carries between the halves of the sums decide. Pairs as (first,
# second, second minus first), group -1 being the last one.
NEAR_PAIRS = ((3, 9, 1), (3, 9, -1), (0, 6, 1), (0, 6, -1), (5, -1, 1), (5, -1, -1),
              (0, -1, -1), (6, 0, 1))
NEAR_LENGTHS = (64, 128, 4096)
NEAR_TRIES = 200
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


def full_scale():
    """Bin 0 at -32768 in both parts and its neighbours near +32767, so that Y[0] reaches
    -49136, with full-scale paths at every other bin below it. Multiples of 32 keep the
    model exact."""
    bins = {0: -32768 - 32768j, 1: 32736 + 32736j, -1: 32736 + 32736j}
    for back in range(2, 34, 2):
        bins[-back] = 32736 - 32768j if back % 4 else -32768 + 32736j
    return bins


def corner(length, peak, paths, extras):
    real = np.zeros(length, dtype=np.int64)
    imag = np.zeros(length, dtype=np.int64)
    for index, value in list(extras.items()) + [(peak - back, v) for back, v in paths.items()]:
        real[index % length] = int(value.real)
        imag[index % length] = int(value.imag)
    return real, imag


def corner_map(name, real, imag, peak, bits):
    """The model's map, which must hold exactly the bits given. The model divides where the
    hardware shifts, so the mantissas must make every division exact."""
    values = real.astype(np.float64) + 1j * imag.astype(np.float64)
    windowed = track.windowed_bins(values)
    larger = np.maximum(np.abs(windowed.real), np.abs(windowed.imag))
    smaller = np.minimum(np.abs(windowed.real), np.abs(windowed.imag))
    if np.any(windowed != np.round(windowed)) or np.any(larger % 8) or np.any(smaller % 2):
        raise ValueError(f"{name}: the windowed bins are not exact in the model")
    early, found = double_map(real, imag)
    power = real * real + imag * imag
    if found != peak or np.count_nonzero(power == power[peak]) != 1:
        raise ValueError(f"{name}: the peak is not bin {peak} alone")
    if bits is not None and early != sum(1 << (back - track.EARLY_FIRST) for back in bits):
        raise ValueError(f"{name}: the model's map is {early:#x}")
    return early


# Integer rendering of the windowed levels and of the map, kept apart from the model


def level_at(real, imag, m):
    length = len(real)
    parts = [abs(int(v[m % length]) - ((int(v[(m - 1) % length]) + int(v[(m + 1) % length])) >> 2))
             for v in (real, imag)]
    larger, smaller = max(parts), min(parts)
    return max(larger, larger - (larger >> 3) + (smaller >> 1))


def integer_map(real, imag, peak, origin=None, reference=None):
    """The map of the bins below origin tested against the level of reference, both the
    peak unless given. The other two only render mistaken designs."""
    origin = peak if origin is None else origin
    reference = peak if reference is None else reference
    levels = [level_at(real, imag, m) for m in range(len(real))]
    length = len(real)
    bits = 0
    for back in range(track.EARLY_FIRST, track.EARLY_LAST + 1):
        level = levels[(origin - back) % length]
        if (8 * level > levels[reference % length]
                and level >= levels[(origin - back + 1) % length]
                and level > levels[(origin - back - 1) % length]):
            bits |= 1 << (back - track.EARLY_FIRST)
    return bits


def estimate_at(real, imag, q):
    """The specification's fractional estimate on bin q in double precision (2^-10 bin),
    before the rounding and the clamp."""
    length = len(real)
    values = values_of(real, imag)
    a, b, c = values[(q - 1) % length], values[q % length], values[(q + 1) % length]
    numerator, divisor = a - c, 2 * b - a - c
    if abs(divisor) == 0:
        return 0.0
    ratio = (numerator * np.conj(divisor)).real / abs(divisor) ** 2
    log_length = length.bit_length() - 1
    return 1024 * (ratio + 13 * ratio * 2.0 ** -(2 * log_length + 2))


def record_frac(real, imag, peak, direction, lead):
    estimate = estimate_at(real, imag, peak + lead * direction)
    return 1024 * lead * direction + max(-512, min(512, math.floor(estimate + 0.5)))


def single_peak(real, imag):
    power = real * real + imag * imag
    peak = int(np.argmax(power))
    return peak if np.count_nonzero(power == power[peak]) == 1 else -1


def in_range(real, imag):
    return max(np.abs(real).max(), np.abs(imag).max()) <= MANTISSA_LIMIT


# Expected values from the model


def values_of(real, imag):
    return real.astype(np.float64) + 1j * imag.astype(np.float64)


def exact_bins(real, imag):
    """Bins whose windowed magnitude the model forms without rounding."""
    windowed = track.windowed_bins(values_of(real, imag))
    larger = np.maximum(np.abs(windowed.real), np.abs(windowed.imag))
    smaller = np.minimum(np.abs(windowed.real), np.abs(windowed.imag))
    return (windowed == np.round(windowed)) & (larger % 8 == 0) & (smaller % 2 == 0)


def integer_path(real, imag, peak, direction, pair):
    """(l, OTHER) by the path rules on the hardware's integer levels, apart from the model."""
    length = len(real)
    levels = [level_at(real, imag, m) for m in range(length)]
    power = real.astype(np.int64) ** 2 + imag.astype(np.int64) ** 2
    rest = int(power.sum() - power[peak] - power[(peak - 1) % length]
               - power[(peak + 1) % length])
    sides = []
    for sign in (1, -1):
        v = [levels[(peak + sign * i * direction) % length] for i in range(PAIR_REACH + 2)]
        best, found = 0, 0
        for i in range(2, PAIR_REACH + 1):
            top = v[i] >= v[i - 1] and v[i] > v[i + 1] and (i > 2 or 4 * v[2] > 3 * v[0])
            if top and v[i] > best:
                best, found = v[i], i
        sides.append((best, found, v))
    side = 0 if sides[0][0] >= sides[1][0] else 1
    best, found, _ = sides[side]
    other = 0
    if found and 2 * best > levels[peak] and length * best * best > 16 * rest:
        other = -found if side else found
    lead = other if pair == 0 and other > 0 else 0
    if 2 <= pair <= PAIR_REACH:
        span = [i for i in (pair - 1, pair, pair + 1) if 2 <= i <= PAIR_REACH]
        a = max(sides[0][2][i] for i in span)
        b = max(sides[1][2][i] for i in span)
        at = min(i for i in span if sides[0][2][i] == a)
        lead = at if a > b and 4 * a > levels[peak] else 0
    return lead, other


def model_path(real, imag, peak, direction, pair=0):
    """The model's (l, OTHER) of a window with the job's PAIR, or None when the model, which
    forms the magnitudes without the hardware's truncation, decides otherwise than the
    integer levels. Such a window lies too near a threshold to be used."""
    values = values_of(real, imag)
    magnitude = track.path_magnitudes(values)
    power = np.abs(values) ** 2
    other = int(track.other_path(magnitude, power, peak, direction)[0])
    lead = int(track.leading_offset(magnitude, peak, direction, pair, [other])[0])
    if (lead, other) != integer_path(real, imag, peak, direction, pair):
        return None
    return lead, other


def model_lead(real, imag, peak, direction, pair=0):
    found = model_path(real, imag, peak, direction, pair)
    return None if found is None else found[0]


def model_group(real, imag, pair=0):
    power = (real.astype(np.int64) ** 2 + imag.astype(np.int64) ** 2).astype(np.float64)
    return model.header_group(power, 0.0, pair)[0]


def gap_at(real, imag, peak, other):
    """4 V_i - 3 V_0 of the hardware's levels."""
    return 4 * level_at(real, imag, other) - 3 * level_at(real, imag, peak)


def check_map(name, real, imag, peak, lead, problems):
    """The integer map shifted by l, where the model's map is decided."""
    ours = integer_map(real, imag, peak) >> lead
    theirs, close = track.early_map(values_of(real, imag), peak, 1e-3, lead)
    if (ours ^ theirs) & ~close:
        problems.append(f"{name}: map {ours:#x} here, {theirs:#x} in the model")
    return ours


def block(name, kind, mode, expect, lead, real, imag, peak=-1, frac=NO_FRAC, pair=0):
    """One window, with the model's l, OTHER and GROUP for the job's PAIR."""
    log_length = len(real).bit_length() - 1
    group = model_group(real, imag, pair)
    strongest = peak if peak >= 0 else int(np.argmax(real * real + imag * imag))
    found = model_path(real, imag, strongest, DIRECTIONS[mode], pair)
    if found is None or found[0] != lead:
        raise ValueError(f"{name}: the model gives {found}, the window was made for l = {lead}")
    other = found[1]
    lines = [f"W {log_length} {kind} {mode} {expect} {peak} {lead} {frac} {group} {pair} {other} "
             f"{name}"]
    lines += [f"{((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF):08x}" for i, q in zip(real, imag)]
    return lines


def two_paths(length, peak, others, fractions, phases, weak=LEAD_WEAK):
    """Mantissas of a strongest path near bin peak, further paths near the bins of others
    as (bin, ratio to the strongest), and the weak paths below, rounded from the exact
    transform."""
    n = np.arange(length)
    paths = [(peak + fractions[0], 1.0, phases[0])]
    paths += [(other + fractions[1], ratio, phases[1] * (index + 1))
              for index, (other, ratio) in enumerate(others)]
    paths += [(peak - back, amplitude, phases[2] * back) for back, amplitude in weak]
    signal = sum(amplitude * np.exp(1j * (2 * np.pi * position * n / length + phase))
                 for position, amplitude, phase in paths)
    spectrum = np.fft.fft(signal) * (LEAD_PEAK / length)
    return np.round(spectrum.real).astype(np.int64), np.round(spectrum.imag).astype(np.int64)


# Threshold windows


def windowed_parts(real, imag, m):
    length = len(real)
    return [int(v[m % length]) - ((int(v[(m - 1) % length]) + int(v[(m + 1) % length])) >> 2)
            for v in (real, imag)]


def make_exact(real, imag, m, away):
    """Moves the neighbour `away` so that the neighbours of m sum to a multiple of 4, then
    m itself so that the larger part of Y[m] is a multiple of 8 and the smaller one even.
    The model then forms |Y[m]| exactly."""
    length = len(real)
    for values in (real, imag):
        total = int(values[(m - 1) % length]) + int(values[(m + 1) % length])
        values[away % length] -= total % 4
    parts = windowed_parts(real, imag, m)
    larger = 0 if abs(parts[0]) >= abs(parts[1]) else 1
    for index, step in ((larger, 8), (1 - larger, 2)):
        part = parts[index]
        size = -(-abs(part) // step) * step
        (real, imag)[index][m % length] += (size if part >= 0 else -size) - part
    return bool(exact_bins(real, imag)[m % length])


def blended(real, imag, m):
    """Whether |Y[m]| takes the A - A/8 + B/2 branch, where B moves it one step at a time,
    with some room for B to grow before it passes A."""
    parts = sorted(abs(part) for part in windowed_parts(real, imag, m))
    return 4 * parts[0] > parts[1] and parts[0] + 2 * 32 < parts[1]


def step_smaller(real, imag, m, steps):
    """Moves |Y[m]| by steps through the smaller part of Y[m], two units a step."""
    parts = windowed_parts(real, imag, m)
    index = 0 if abs(parts[0]) < abs(parts[1]) else 1
    sign = 1 if parts[index] >= 0 else -1
    (real, imag)[index][m % len(real)] += 2 * steps * sign


def threshold_window(length, direction, side, distance, target, peak, expected):
    """A window whose second path sits distance bins from the peak on side (+1 above, -1
    below) with 4 V_i - 3 V_0 = target exactly, or None."""
    rng = np.random.default_rng(1000 * length + 100 * distance + 10 * peak + (target & 7)
                                + 7 * direction)
    other = (peak + side * distance) % length
    for fractions in LEAD_FRACTIONS + (LEAD_ON_BIN,):
        for _ in range(LEAD_TRIES // len(LEAD_FRACTIONS)):
            phases = rng.uniform(0, 2 * np.pi, 3)

            # Bisect the ratio to the threshold
            low, high = 0.3, 1.2
            for _ in range(30):
                middle = (low + high) / 2
                real, imag = two_paths(length, peak, [(other, middle)], fractions, phases)
                if gap_at(real, imag, peak, other) > 0:
                    high = middle
                else:
                    low = middle
            real, imag = two_paths(length, peak, [(other, high)], fractions, phases)

            # Both levels exact in the model, then 4 a - 3 b = target - gap with a steps of
            # |Y[q]| and b steps of |Y[k]|
            if not (make_exact(real, imag, peak, peak - side)
                    and make_exact(real, imag, other, other + side)):
                continue
            if not (blended(real, imag, peak) and blended(real, imag, other)):
                continue
            rest = target - gap_at(real, imag, peak, other)
            up = rest % 3
            step_smaller(real, imag, other, up)
            step_smaller(real, imag, peak, (4 * up - rest) // 3)

            exact = exact_bins(real, imag)
            if not (exact[peak] and exact[other] and gap_at(real, imag, peak, other) == target):
                continue
            if (single_peak(real, imag) == peak and in_range(real, imag)
                    and model_lead(real, imag, peak, direction) == expected):
                return real, imag
    return None


def threshold_windows(problems):
    """Second paths on the window's side at the offsets tested, at i = 2 level with
    4 V_2 = 3 V_0 and one step either side, the offset read but not tested, and paths on
    the other side. Peaks at bins 0, 1, L - 2 and L - 1 move q across the wrap."""
    cases = []
    for length, sets in THRESHOLD_SETS.items():
        for mode, direction in DIRECTIONS.items():
            settings = [(direction, distance, target) for distance in sets["tested"]
                        for target in (THRESHOLD_MARGINS if distance in MARGIN_DISTANCES
                                       else (1,))]
            settings += [(direction, distance, 1) for distance in sets["untested"]]
            settings += [(-direction, distance, 1) for distance in sets["other"]]
            for side, distance, target in settings:
                tested = side == direction and distance <= PAIR_REACH
                expected = distance if tested and (target > 0 or distance > 2) else 0
                for peak in sets["peaks"]:
                    where = "up" if side > 0 else "down"
                    name = (f"threshold_{mode}_{where}{distance}_m{target:+d}_k{peak}"
                            f"_L{length}")
                    found = threshold_window(length, direction, side, distance, target, peak,
                                             expected)
                    if found is None:
                        problems.append(f"{name}: no spectrum meets the margin")
                        continue
                    cases.append((name, mode, peak) + found + (expected,))
    return cases


def clamped_windows(problems):
    """The estimate at q beyond 1/2 bin, away from the peak at l = 28 and back towards it
    at l = 3 and 28, at peaks that put q on either side of the wrap."""
    cases = []
    for lead, sense, pair in CLAMP_CASES:
        for length in CLAMP_LENGTHS:
            for mode, direction in DIRECTIONS.items():
                for peak in (0, 5, length - 1):
                    side = "away" if sense > 0 else "back"
                    name = f"clamp_{mode}_l{lead}_{side}_k{peak}_L{length}"
                    other = (peak + lead * direction) % length
                    rng = np.random.default_rng(7000 + length + 10 * peak + direction + 100 * lead
                                                + sense)
                    found = None
                    for fractions in CLAMP_FRACTIONS:
                        for _ in range(CLAMP_TRIES):
                            phases = rng.uniform(0, 2 * np.pi, 3)
                            for ratio in CLAMP_RATIOS:
                                real, imag = two_paths(length, peak, [(other, ratio)],
                                                       (direction * fractions[0],
                                                        sense * direction * fractions[1]), phases)
                                if (single_peak(real, imag) == peak
                                        and sense * direction * estimate_at(real, imag, other)
                                        >= 512 + CLAMP_MARGIN
                                        and in_range(real, imag)
                                        and model_lead(real, imag, peak, direction, pair)
                                        == lead):
                                    found = real, imag
                                    break
                            if found:
                                break
                        if found:
                            break
                    if found is None:
                        problems.append(f"{name}: no spectrum gives a clamped estimate at q")
                        continue
                    cases.append((name, mode, peak) + found + (lead, sense, pair))
    return cases


def lead_near(length, mode, lead, peak, weak, rng):
    """A second path lead bins from the peak in the window's direction at V_l near 0.8 V_0,
    or None."""
    direction = DIRECTIONS[mode]
    other = (peak + lead * direction) % length
    for _ in range(LEAD_TRIES):
        phases = rng.uniform(0, 2 * np.pi, 3)
        low, high = 0.5, 1.2
        for _ in range(30):
            middle = (low + high) / 2
            real, imag = two_paths(length, peak, [(other, middle)], MAP_FRACTIONS, phases, weak)
            if 5 * level_at(real, imag, other) > 4 * level_at(real, imag, peak):
                high = middle
            else:
                low = middle
        real, imag = two_paths(length, peak, [(other, high)], MAP_FRACTIONS, phases, weak)
        if (single_peak(real, imag) == peak and in_range(real, imag)
                and model_lead(real, imag, peak, direction) == lead):
            return real, imag, phases, high
    return None


def map_windows(problems):
    """Far paths in both directions and a path between the two thresholds in down windows.
    Each down window must give a map that the mistaken rules do not."""
    cases = []
    for length in MAP_LENGTHS:
        for peak in MAP_PEAKS:
            for mode, direction in DIRECTIONS.items():
                for lead, backs in MAP_LEADS[length]:
                    for back in backs:
                        name = f"far_{mode}_l{lead}_i{back}_k{peak}_L{length}"
                        rng = np.random.default_rng(9000 + length + 10 * peak + 100 * back + lead)
                        found = lead_near(length, mode, lead, peak,
                                          LEAD_WEAK + ((back, FAR_LEVEL),), rng)
                        if found is None:
                            problems.append(f"{name}: no spectrum gives the offset")
                            continue
                        real, imag = found[:2]
                        origin = peak + lead * direction
                        if mode == "D" and (integer_map(real, imag, peak, origin)
                                            == integer_map(real, imag, peak) >> lead):
                            problems.append(f"{name}: a map counted from q agrees")
                        cases.append((name, mode, peak, real, imag, lead))

                if mode == "U":
                    continue
                for lead, _ in MAP_LEADS[length]:
                    name = f"between_D_l{lead}_k{peak}_L{length}"
                    back = THRESHOLD_BACK if lead < THRESHOLD_BACK else min(lead + 10, 31)
                    rng = np.random.default_rng(9500 + length + 10 * peak + lead)
                    found = lead_near(length, mode, lead, peak, LEAD_WEAK, rng)
                    chosen = None
                    if found is not None:
                        phases, ratio = found[2:]
                        other = (peak - lead) % length
                        for level in THRESHOLD_LEVELS:
                            weak = LEAD_WEAK + ((back, level),)
                            real, imag = two_paths(length, peak, [(other, ratio)], MAP_FRACTIONS,
                                                   phases, weak)
                            wrong = integer_map(real, imag, peak, reference=other) >> lead
                            if (single_peak(real, imag) == peak
                                    and model_lead(real, imag, peak, direction) == lead
                                    and wrong != integer_map(real, imag, peak) >> lead):
                                chosen = real, imag
                                break
                    if chosen is None:
                        problems.append(f"{name}: no path lies between the two thresholds")
                        continue
                    cases.append((name, mode, peak) + chosen + (lead,))
    return cases


def deep_windows(problems):
    """Down windows with a large offset whose shifted map keeps a path beyond q."""
    cases = []
    for lead in DEEP_LEADS:
        for peak in DEEP_PEAKS:
            name = f"deep_D_l{lead}_k{peak}_L{DEEP_LENGTH}"
            rng = np.random.default_rng(9800 + lead + 10 * peak)
            weak = tuple((lead + beyond, level) for beyond, level in DEEP_BEYOND)
            found = lead_near(DEEP_LENGTH, "D", lead, peak, weak, rng)
            if found is None:
                problems.append(f"{name}: no spectrum gives the offset")
                continue
            real, imag = found[:2]
            if integer_map(real, imag, peak) >> lead == 0:
                problems.append(f"{name}: the shifted map is clear")
            cases.append((name, "D", peak, real, imag, lead))
    return cases


# Header windows


def tones(length, paths, rng, noise):
    """Tones at fractional bins as (position, amplitude) over uniform noise in each part."""
    n = np.arange(length)
    signal = sum(amplitude * np.exp(1j * (2 * np.pi * position * n / length
                                          + rng.uniform(0, 2 * np.pi)))
                 for position, amplitude in paths)
    spectrum = np.fft.fft(signal) / length
    real = np.round(spectrum.real).astype(np.int64) + rng.integers(-noise, noise + 1, length)
    imag = np.round(spectrum.imag).astype(np.int64) + rng.integers(-noise, noise + 1, length)
    return real, imag


def placed(length, bins):
    """A spectrum of the given bins only, {bin: value}, negative bins counted from L. Values
    on a grid of 32 keep the model's levels exact."""
    real = np.zeros(length, dtype=np.int64)
    imag = np.zeros(length, dtype=np.int64)
    for index, value in bins.items():
        real[index % length] = int(value.real)
        imag[index % length] = int(value.imag)
    return real, imag


def two_squares(total):
    """(r, s) with r^2 + s^2 = total and both within the mantissas, or None."""
    for real_part in range(min(math.isqrt(total), MANTISSA_LIMIT), -1, -1):
        rest = total - real_part * real_part
        imag_part = math.isqrt(rest)
        if imag_part > MANTISSA_LIMIT or imag_part > real_part:
            return None
        if imag_part * imag_part == rest:
            return real_part, imag_part
    return None


def near_tie(length, first, second, difference, rng):
    """One bin 4 b with a random value and bins 4 a - 1 to 4 a + 1 whose powers add up to
    its power less difference, or None."""
    for _ in range(NEAR_TRIES):
        single = complex(*rng.integers(-30000, 30001, 2))
        spread = {4 * first + offset: complex(*rng.integers(-12000, 12001, 2))
                  for offset in (-1, 1)}
        rest = int(single.real) ** 2 + int(single.imag) ** 2 - difference
        rest -= sum(int(value.real) ** 2 + int(value.imag) ** 2 for value in spread.values())
        parts = two_squares(rest) if rest > 0 else None
        if parts is None:
            continue
        bins = dict(spread)
        bins[4 * first] = complex(*parts)
        bins[4 * second] = single
        real, imag = placed(length, bins)
        peak = int(np.argmax(real * real + imag * imag))
        lead = model_lead(real, imag, peak, 1)
        if lead is not None:
            return real, imag, lead
    return None


def header_windows(problems):
    """Random spectra, then ties, near ties, groups across the wrap and shared bins written
    directly."""
    cases = []
    for length, count in HEADER_RANDOM.items():
        rng = np.random.default_rng(5000 + length)
        for index in range(count):
            found = None
            for _ in range(HEADER_TRIES):
                paths = [(rng.uniform(0, length), rng.uniform(4000, 20000))
                         for _ in range(rng.integers(1, 4))]
                real, imag = tones(length, paths, rng, HEADER_NOISE)
                peak = int(np.argmax(real * real + imag * imag))
                lead = model_lead(real, imag, peak, 1)
                if lead is not None and in_range(real, imag):
                    found = real, imag, lead
                    break
            if found is None:
                problems.append(f"header_random{index}_L{length}: the offset is never decided")
                continue
            cases.append((f"header_random{index}_L{length}",) + found)

    for length in (64, 128):
        last = length // 4 - 1
        pattern = (3200 + 1600j, 9600 - 4800j, 2240 + 640j)
        written = {
            # Equal groups: the lower v must win, also where it is group 0 across the wrap
            "tie_3_9": {4 * 3 + offset: pattern[offset + 1] for offset in (-1, 0, 1)},
            "tie_0_7": {offset: pattern[offset + 1] for offset in (-1, 0, 1)},
            "tie_5_last": {4 * 5 + offset: pattern[offset + 1] for offset in (-1, 0, 1)},
            "tie_0_last": {4 * last + offset: pattern[offset + 1] for offset in (-1, 0, 1)},
            # One bin shared by two groups, alone, and with a neighbour that decides
            "shared_9": {4 * 9 + 2: 12800 + 6400j},
            "shared_last_0": {-2: 12800 + 6400j},
            "shared_9_right": {4 * 9 + 2: 12800 + 6400j, 4 * 9 + 3: 640},
            "shared_9_left": {4 * 9 + 2: 12800 + 6400j, 4 * 9 + 1: 640j},
            "shared_last_right": {-2: 12800 + 6400j, -1: 640},
            # Group 0 from its wrapped bins, and the last group beside it
            "group0_wrapped": {-2: 9600, -1: 12800 + 3200j, 5: 6400},
            "group_last": {-4: 9600 - 3200j, -3: 6400, 1: 6400},
            "group0_head": {0: 6400, 1: 9600, 2: 3200j, -3: 8000},
        }
        for label, bins in written.items():
            if label in ("tie_3_9", "tie_0_7", "tie_5_last", "tie_0_last"):
                second = {"tie_3_9": 9, "tie_0_7": 7, "tie_5_last": last, "tie_0_last": 0}[label]
                bins = dict(bins)
                bins.update({4 * second + offset: pattern[offset + 1] for offset in (-1, 0, 1)})
            real, imag = placed(length, bins)
            peak = int(np.argmax(real * real + imag * imag))
            lead = model_lead(real, imag, peak, 1)
            if lead is None:
                problems.append(f"header_{label}_L{length}: the offset is not decided")
                continue
            cases.append((f"header_{label}_L{length}", real, imag, lead))

    for length in NEAR_LENGTHS:
        rng = np.random.default_rng(6000 + length)
        for first, second, difference in NEAR_PAIRS:
            first %= length // 4
            second %= length // 4
            name = f"header_near_{first}_{second}_{difference:+d}_L{length}"
            found = near_tie(length, first, second, difference, rng)
            if found is None:
                problems.append(f"{name}: no bin has the power asked")
                continue
            cases.append((name,) + found)
    return cases


# Pair windows


PAIR_LENGTHS = (64, 128)
PAIR_PEAK = 21
PAIR_DISTANCES = (3, 5, 12, 27)
PAIR_RATIO = 0.8
PAIR_TRIES = 24
PAIR_FRACTIONS = ((0.1, -0.1), (-0.2, 0.15), (0.25, 0.05), (0.0, 0.0))
WEAK_RATIO = 0.2
NOISE_RATIO = 0.62
NOISE_LEVELS = tuple(40 * step for step in range(1, 60))
NOISE_LENGTH = 128
MERGED_RATIO = 0.75
MERGED_DELAY = 0.7
MERGED_FRACTIONS = tuple(-0.45 + 0.1 * step for step in range(10))
MERGED_PHASES = tuple(2 * np.pi * step / 12 for step in range(12))
MERGED_COUNT = 4
MERGED_MARGIN = 8
HEADER_PAIRS = (5, 6, 9, 17)
HEADER_PAIR_TRIES = 40


def noisy(real, imag, rng, level):
    if level == 0:
        return real, imag
    return (real + rng.integers(-level, level + 1, len(real)),
            imag + rng.integers(-level, level + 1, len(real)))


def centroid_at(real, imag, peak):
    """C of the specification in 2^-10 bin from the integer levels, or None."""
    length = len(real)
    weights = [level_at(real, imag, peak + i) ** 2 for i in range(-3, 4)]
    total = sum(weights)
    if total == 0:
        return None
    return (1024 * sum(i * w for i, w in zip(range(-3, 4), weights))) // total


def pair_search(length, mode, peak, others, rng, pair, want, noise=0, tries=PAIR_TRIES,
                fractions=PAIR_FRACTIONS):
    """Two or more paths at (bin, ratio) and the strongest at peak, over uniform noise,
    whose model decision want accepts, or None."""
    direction = DIRECTIONS[mode]
    for fraction in fractions:
        for _ in range(tries // len(fractions)):
            phases = rng.uniform(0, 2 * np.pi, 3)
            real, imag = two_paths(length, peak, others, (direction * fraction[0],
                                                          direction * fraction[1]),
                                   phases, ())
            real, imag = noisy(real, imag, rng, noise)
            if single_peak(real, imag) != peak or not in_range(real, imag):
                continue
            found = model_path(real, imag, peak, direction, pair)
            if found is not None and want(real, imag, *found):
                return real, imag, found[0]
    return None


def side_levels(real, imag, peak, direction, pair):
    """A, B and V_0 of the pair comparison on the integer levels."""
    length = len(real)
    span = [i for i in (pair - 1, pair, pair + 1) if 2 <= i <= PAIR_REACH]
    a = max(level_at(real, imag, (peak + i * direction) % length) for i in span)
    b = max(level_at(real, imag, (peak - i * direction) % length) for i in span)
    return a, b, level_at(real, imag, peak)


def pair_windows(problems):
    """A second path on either side with PAIR 0, 1 and its distance, a weak one for a
    pair, a path near the noise test, merged paths for the centroid limit."""
    cases = []
    for length in PAIR_LENGTHS:
        for mode, direction in DIRECTIONS.items():
            for side in (1, -1):
                for distance in PAIR_DISTANCES:
                    other = (PAIR_PEAK + side * direction * distance) % length
                    for pair in (0, 1, distance):
                        earlier = side > 0 and pair in (0, distance)
                        lead = distance if earlier else 0
                        name = (f"pair_{mode}_{'up' if side > 0 else 'down'}{distance}_p{pair}"
                                f"_L{length}")
                        rng = np.random.default_rng(11000 + length + 7 * distance + 100 * pair
                                                    + (side > 0) + 2 * (mode == "U"))
                        found = pair_search(length, mode, PAIR_PEAK, [(other, PAIR_RATIO)], rng,
                                            pair, lambda r, i, l, o, want=lead, s=side * distance:
                                            l == want and o == s)
                        if found is None:
                            problems.append(f"{name}: no spectrum gives the decision")
                            continue
                        cases.append((name, mode, PAIR_PEAK) + found + (pair,))

                # A weak path on the u side of a pair: A > B, but not 4 A > V_0
                distance = PAIR_DISTANCES[side > 0]
                other = (PAIR_PEAK + direction * distance) % length
                name = f"pairweak_{mode}_{distance}_s{side}_L{length}"
                rng = np.random.default_rng(12000 + length + distance + 3 * side)

                def weak(r, i, l, o, pair=distance):
                    a, b, v0 = side_levels(r, i, PAIR_PEAK, direction, pair)
                    return l == 0 and a > b and 4 * a <= v0

                found = pair_search(length, mode, PAIR_PEAK, [(other, WEAK_RATIO)], rng, distance,
                                    weak)
                if found is None:
                    problems.append(f"{name}: no spectrum gives A > B below V_0 / 4")
                    continue
                cases.append((name, mode, PAIR_PEAK) + found + (distance,))

    # A path within 6 dB over noise that the noise test keeps out, and one that it passes
    for mode, direction in DIRECTIONS.items():
        for distance in (4, 15):
            other = (PAIR_PEAK + direction * distance) % NOISE_LENGTH
            for passing in (False, True):
                name = f"noise_{mode}_{distance}_{'pass' if passing else 'held'}"
                rng = np.random.default_rng(13000 + distance + 2 * passing + (mode == "U"))
                chosen = None
                for level in NOISE_LEVELS:
                    def close(r, i, l, o, passing=passing):
                        levels = level_at(r, i, other)
                        v0 = level_at(r, i, PAIR_PEAK)
                        return (2 * levels > v0 and (o == distance) == passing
                                and (passing or o == 0))
                    found = pair_search(NOISE_LENGTH, mode, PAIR_PEAK, [(other, NOISE_RATIO)],
                                        rng, 0, close, noise=level, tries=4,
                                        fractions=((0.1, 0.05),))
                    if found is not None:
                        chosen = found
                        if not passing:
                            break
                    elif passing and chosen is not None:
                        break
                if chosen is None:
                    problems.append(f"{name}: no noise level gives the decision")
                    continue
                cases.append((name, mode, PAIR_PEAK) + chosen + (0,))

    # Level paths on both sides, written exactly: the u side takes OTHER, and A = B keeps
    # l = 0 for the pair
    for length in PAIR_LENGTHS:
        for mode, direction in DIRECTIONS.items():
            for distance in (3, 9):
                bins = {PAIR_PEAK: 9600 + 3200j, PAIR_PEAK + distance: 6400 + 3200j,
                        PAIR_PEAK - distance: 3200 + 6400j}
                real, imag = placed(length, bins)
                for pair, lead in ((0, distance), (1, 0), (distance, 0)):
                    name = f"level_{mode}_{distance}_p{pair}_L{length}"
                    found = model_path(real, imag, PAIR_PEAK, direction, pair)
                    if found != (lead, distance):
                        problems.append(f"{name}: the model gives {found}")
                        continue
                    cases.append((name, mode, PAIR_PEAK, real.copy(), imag.copy(), lead, pair))

    # Two paths 0.7 bins apart in opposite phase, where the centroid moves the estimate
    for length in PAIR_LENGTHS:
        for mode, direction in DIRECTIONS.items():
            for pair in (0, 1):
                count = 0
                settings = [(fraction, phase) for phase in MERGED_PHASES
                            for fraction in MERGED_FRACTIONS]
                for fraction, phase in settings:
                    if count == MERGED_COUNT:
                        break
                    n = np.arange(length)
                    tone = PAIR_PEAK + direction * fraction
                    signal = (np.exp(2j * np.pi * tone * n / length)
                              + MERGED_RATIO * np.exp(1j * phase) * np.exp(
                                  2j * np.pi * (tone + direction * MERGED_DELAY) * n / length))
                    spectrum = np.fft.fft(signal * np.exp(0.7j)) * (LEAD_PEAK / length)
                    real = np.round(spectrum.real).astype(np.int64)
                    imag = np.round(spectrum.imag).astype(np.int64)
                    peak = single_peak(real, imag)
                    if peak < 0 or not in_range(real, imag):
                        continue
                    found = model_path(real, imag, peak, direction, pair)
                    centre = centroid_at(real, imag, peak)
                    if found is None or found[0] != 0 or centre is None:
                        continue
                    estimate = max(-512, min(512, math.floor(estimate_at(real, imag, peak) + 0.5)))
                    if abs(estimate - centre) <= 128 + MERGED_MARGIN:
                        continue
                    name = f"merged_{mode}_f{fraction:+.2f}_a{phase:.2f}_p{pair}_L{length}"
                    cases.append((name, mode, peak, real, imag, 0, pair))
                    count += 1
                if count == 0:
                    problems.append(f"merged_{mode}_p{pair}_L{length}: the limit never moves")
    return cases


def header_pair_windows(problems):
    """Header windows with a pair distance D, the earlier path at 4v and the stronger later
    path at 4v - D, where Z_v holds both and S_v only the earlier one."""
    cases = []
    for length in (64, 128, 4096):
        rng = np.random.default_rng(14000 + length)
        for pair in HEADER_PAIRS:
            chosen = None
            for _ in range(HEADER_PAIR_TRIES):
                value = int(rng.integers(0, length // 4))
                first = 4 * value + rng.uniform(-0.4, 0.4)
                real, imag = tones(length, [(first, 12000 * 0.71), (first - pair, 12000)], rng,
                                   HEADER_NOISE // 3)
                if not in_range(real, imag):
                    continue
                peak = int(np.argmax(real * real + imag * imag))
                lead = model_lead(real, imag, peak, 1, pair)
                if (lead is not None and model_group(real, imag, pair) == value
                        and model_group(real, imag, 0) != value):
                    chosen = real, imag, lead
                    break
            if chosen is None:
                problems.append(f"header_pair{pair}_L{length}: no spectrum moves the group")
                continue
            cases.append((f"header_pair{pair}_L{length}",) + chosen + (pair,))
    return cases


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
            magnitude = track.magnitude_estimate(track.windowed_bins(values_of(real, imag)))
            lobes = [magnitude[(peak - back) % len(real)]
                     for back in range(track.EARLY_FIRST, track.EARLY_LAST + 1)]
            worst = max(worst, 20 * math.log10(max(lobes) / magnitude[peak]))
            if early:
                problems.append(f"{name}: the model's map is {early:#x}")
            lead = model_lead(real, imag, peak, DIRECTIONS["D"])
            if lead != 0:
                problems.append(f"{name}: a single path gives a leading offset of {lead}")
            lines += block(name, "S", "D", 0, 0, real, imag)
            count += 1

    # Two paths at SF7: the weak early path found, the late echo ignored
    for taps, points, expect, label in ((WEAK_TAPS, WEAK_POINTS, 5, "weak_early"),
                                        (LATE_TAPS, LATE_POINTS, 0, "late_echo")):
        for foff, delay, ppm in points:
            name = f"{label}_f{foff}_t{delay}"
            real, imag = fine_window(packet_spec(7, foff, delay, ppm, taps))
            early, peak = double_map(real, imag)
            if track.earliest_path(early, M_LIMIT * 8) != expect:
                problems.append(f"{name}: the model's map {early:#x} does not give e = {expect}")
            lead = model_lead(real, imag, peak, DIRECTIONS["D"])
            if lead != 0:
                problems.append(f"{name}: no path is near the strongest, but the offset is {lead}")
            lines += block(name, "E", "D", expect, 0, real, imag)
            count += 1

    # Corners near the wrap, and full-scale windows followed by small ones. The model's map
    # is written unshifted, and the testbench shifts it by the offset.
    corners = []
    for length in CORNER_LENGTHS:
        for label, peak, paths, extras, bits in CORNERS:
            name = f"{label}_L{length}"
            real, imag = corner(length, peak, paths, extras)
            corners.append((name, real, imag, peak % length, bits))
    for full_length, small_length in STALE_PAIRS:
        real, imag = corner(full_length, 0, {}, full_scale())
        corners.append((f"full_L{full_length}", real, imag, 0, None))
        label, peak, paths, extras, bits = SMALL
        real, imag = corner(small_length, peak, paths, extras)
        corners.append((f"{label}_L{small_length}", real, imag, peak, bits))
    for name, real, imag, peak, bits in corners:
        early = corner_map(name, real, imag, peak, bits)
        if integer_map(real, imag, peak) != early:
            problems.append(f"{name}: the integer map {integer_map(real, imag, peak):#x} "
                            f"differs from the model's {early:#x}")
        lead = model_lead(real, imag, peak, DIRECTIONS["D"])
        lines += block(name, "M", "D", early, lead, real, imag, peak)
        count += 1

    # Leading windows carry the shifted map, zero for up windows
    leads = {}
    leading = map_windows(problems) + deep_windows(problems) + threshold_windows(problems)
    for name, mode, peak, real, imag, lead in leading:
        early = check_map(name, real, imag, peak, lead, problems) if mode == "D" else 0
        lines += block(name, "L", mode, early, lead, real, imag, peak)
        leads[lead] = leads.get(lead, 0) + 1
        count += 1

    # Clamped windows also carry FRAC from the formula
    for name, mode, peak, real, imag, lead, sense, pair in clamped_windows(problems):
        direction = DIRECTIONS[mode]
        early = check_map(name, real, imag, peak, lead, problems) if mode == "D" else 0
        frac = record_frac(real, imag, peak, direction, lead)
        if frac != direction * (1024 * lead + 512 * sense):
            problems.append(f"{name}: FRAC {frac} in the generator")
        lines += block(name, "C", mode, early, lead, real, imag, peak, frac, pair)
        leads[lead] = leads.get(lead, 0) + 1
        count += 1

    # Header windows, up-dechirped
    headers = 0
    for name, real, imag, lead in header_windows(problems):
        lines += block(name, "H", "U", 0, lead, real, imag)
        headers += 1
        count += 1
    for name, real, imag, lead, pair in header_pair_windows(problems):
        lines += block(name, "H", "U", 0, lead, real, imag, pair=pair)
        headers += 1
        count += 1

    # Pair windows: OTHER, the pair comparison, the noise test and the centroid limit
    pairs = 0
    for name, mode, peak, real, imag, lead, pair in pair_windows(problems):
        early = check_map(name, real, imag, peak, lead, problems) if mode == "D" else 0
        lines += block(name, "P", mode, early, lead, real, imag, peak, pair=pair)
        pairs += 1
        count += 1

    for problem in problems:
        print(f"gen_peak: {problem}")
    if problems:
        return 1
    pathlib.Path(args.out).write_text("\n".join(lines) + "\nEND\n")
    offsets = ", ".join(f"{lead}: {leads[lead]}" for lead in sorted(leads))
    print(f"gen_peak: {count} windows, worst single-path bin 2 to 32 below the peak "
          f"{worst:.1f} dB, two-path windows by leading offset {offsets}, {headers} header "
          f"windows, {pairs} pair windows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
