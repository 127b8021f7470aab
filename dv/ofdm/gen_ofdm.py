#!/usr/bin/env python3
"""Builds the vrx_ofdm unit test cases.

Each channel sends two training symbols and a few payload symbols, built in
the time domain from the specification (subcarrier map, LFSR, Gray mapping),
through a multipath channel with noise. Payload symbols also carry a common
phase of their own, a timing shift that grows from symbol to symbol and a
small residual frequency offset, which the pilot tracking must remove. The
windows start b = 2 samples inside the prefix, go through numpy's FFT and are
quantized to the mantissas and exponent that the FFT buffer would hold. The
expected LLRs follow the specification's tracking and LLR formulas in float64
from those mantissas. A payload symbol in capture mode expects the equalized
values z = p / |H|^2 in Q3.12 instead, p being the tracked product.

The record of an odd training job carries psi = arg Z, with Z summed from
the mantissas as the specification defines it, and every payload record
carries tau = -M alpha from the tracked slope. Both come with the value that
the channel applied (9/8 of the offset in subcarriers as a phase, and the
timing shift in samples) and the distance from it that the case allows. Every
payload job also gives the common phase theta = arg C, which the testbench
compares with the unit's own.

A packet whose configuration gives first_offset sends four training jobs, as
vrx_sync queues them. Jobs 2 and 3 are the two training windows above, and
jobs 0 and 1 are the same windows as the coarse generator frequency would
have left them, turned by a further first_offset subcarriers of residual and
with exponents of their own. H, psi and the payload values then follow from
jobs 2 and 3 only, while jobs 0 and 1 carry their own H and psi for the
records that close them.

Usage: gen_ofdm.py OUTDIR
"""

import cmath
import math
import os
import sys

import numpy as np

BACKOFF = 2
MANT_LIMIT = 23170  # 2^14 sqrt(2), the block floating point bound
EQ_ONE = 4096.0
EQ_LIMIT = 32767
MOD_BITS = {0: 1, 1: 2, 2: 4}
MOD_AXIS = {0: 1.0, 1: 1.0 / math.sqrt(2.0), 2: 1.0 / math.sqrt(10.0)}
PILOT_LIMIT = 32767
TYPE_TRAINING = 3
TYPE_PAYLOAD = 4


def used_subcarriers(m):
    edge = 3 * m // 8
    return [k for k in range(-edge, edge + 1) if k != 0]


def is_pilot(k):
    return abs(k) % 8 == 4


def training_values(m):
    state = 0x1FF
    values = {}
    for k in used_subcarriers(m):
        out = (state >> 8) & 1
        values[k] = 1 - 2 * out
        state = ((state << 1) & 0x1FF) | (((state >> 8) ^ (state >> 4)) & 1)
    return values


def gray_level(u0, u1):
    return (1 - 2 * u0) * (1 + 2 * u1)


def map_bits(mod, bits):
    if mod == 0:
        return complex(1 - 2 * bits[0], 0)
    if mod == 1:
        return complex(1 - 2 * bits[0], 1 - 2 * bits[1]) / math.sqrt(2.0)
    return complex(gray_level(bits[0], bits[1]), gray_level(bits[2], bits[3])) / math.sqrt(10.0)


def time_symbol(m, values):
    used = used_subcarriers(m)
    n = np.arange(-m // 8, m)
    s = np.zeros(len(n), dtype=complex)
    for k in used:
        s += values.get(k, 0) * np.exp(2j * np.pi * k * n / m)
    return s / math.sqrt(len(used))


def fine_sum(m, first, second):
    """Z = sum Y2 conj(Y1) over the used subcarriers, each component halved and rounded down."""
    z_re = 0
    z_im = 0
    for k in used_subcarriers(m):
        a1, b1 = int(first[0][k % m]), int(first[1][k % m])
        a2, b2 = int(second[0][k % m]), int(second[1][k % m])
        z_re += (a2 * a1 + b2 * b1) >> 1
        z_im += (b2 * a1 - a2 * b1) >> 1
    return z_re, z_im


def round_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def tracking_angles(pilots, indices):
    """theta and alpha in turns from the pilot products c_k at the subcarriers in indices.

    Every c_k is shifted right by the smallest amount that leaves the largest rounded
    component within 16 bits, and rounded half up. S sums the pair products of the shifted
    values, and C sums the shifted values turned back by k alpha.
    """
    largest = max(max(abs(c.real), abs(c.imag)) for c in pilots)
    shift = 0
    while math.floor(largest / 2.0 ** shift + 0.5) > PILOT_LIMIT:
        shift += 1

    def shifted(c):
        return complex(math.floor(c.real / 2.0 ** shift + 0.5), math.floor(c.imag / 2.0 ** shift + 0.5))

    slope = sum(shifted(newer) * np.conj(shifted(older)) for older, newer in zip(pilots, pilots[1:]))
    alpha = np.angle(slope) / (2.0 * math.pi) / 8.0
    common = sum(shifted(c) * cmath.exp(-2j * math.pi * k * alpha) for c, k in zip(pilots, indices))
    return np.angle(common) / (2.0 * math.pi), alpha


def expected_llrs(mod, shift, p, g):
    """Max-log LLRs of one data subcarrier from its tracked product p and g = |H|^2."""
    nbits = MOD_BITS[mod]
    if g == 0.0:
        return [0] * nbits
    z = p / g
    u = z / MOD_AXIS[mod]
    if mod == 0:
        metrics = [u.real]
    elif mod == 1:
        metrics = [u.real, u.imag]
    else:
        metrics = []
        for axis in (u.real, u.imag):
            if abs(axis) <= 2.0:
                first = axis
            else:
                first = 2.0 * axis - 2.0 * np.sign(axis)
            metrics += [first, 2.0 - abs(axis)]
    out = []
    for metric in metrics:
        value = round_away(g * metric * 2.0 ** (-shift))
        out.append(int(max(-127, min(127, value))))
    return out


def expected_equalized(p, g):
    """Re z and Im z of one data subcarrier in Q3.12, z = 0 where H = 0."""
    if g == 0.0:
        return [0, 0]
    z = p / g * EQ_ONE
    return [int(max(-EQ_LIMIT, min(EQ_LIMIT, round_away(part)))) for part in (z.real, z.imag)]


def exact_reciprocal(h_mant):
    """True when |H|^2 of the stored mantissas is zero or a power of two, so 1/|H|^2 is exact."""
    if h_mant.real != int(h_mant.real) or h_mant.imag != int(h_mant.imag):
        return False
    g = int(h_mant.real) ** 2 + int(h_mant.imag) ** 2
    return g & (g - 1) == 0


def quantize(spectrum, exp):
    mant = np.round(spectrum / 2.0 ** (exp - 4))
    re = np.clip(mant.real, -MANT_LIMIT, MANT_LIMIT).astype(int)
    im = np.clip(mant.imag, -MANT_LIMIT, MANT_LIMIT).astype(int)
    return re, im


def needed_exp(spectrum):
    peak = max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag)))
    exp = 0
    while peak / 2.0 ** (exp - 4) > 0.9 * MANT_LIMIT:
        exp += 1
    return exp


def quantize_windows(spectra, exps):
    """Mantissas of the windows at the requested exponents."""
    mants = []
    for spectrum, exp in zip(spectra, exps):
        # A gain per symbol makes the requested exponent the one the transform would report
        spectrum = spectrum * 2.0 ** (exp - needed_exp(spectrum))
        if needed_exp(spectrum) != exp:
            raise ValueError("gain did not reach exponent %d" % exp)
        mants.append(quantize(spectrum, exp))
    return mants


def training_bins(cfg, mants, count):
    """Zero and directed bins of the training windows, then directed payload values."""
    m = cfg["m"]
    used = used_subcarriers(m)
    train = training_values(m)
    for k in cfg.get("zero_bins", []):
        for j in (0, 1):
            mants[j][0][k % m] = 0
            mants[j][1][k % m] = 0

    # Directed bins: Y1 = Y2 = X h and fixed payload values, all on integer mantissas. Flat
    # pilots give every symbol theta = alpha = 0, so the directed values stay unrotated.
    directed_bins = list(cfg.get("directed", []))
    if cfg.get("flat_pilots"):
        directed_bins += [(k, 256, 128) for k in used if is_pilot(k)]
    for k, h_mant, y_mant in directed_bins:
        for j in range(count):
            value = train[k] * h_mant if j < 2 else y_mant
            mants[j][0][k % m] = int(value.real)
            mants[j][1][k % m] = int(value.imag)


def channel_estimate(m, mants, exps):
    """H = X (Y1 + Y2) / 2 in ring units, and the training exponent of the pair."""
    train = training_values(m)

    def true_value(j, k):
        re, im = mants[j]
        return complex(re[k % m], im[k % m]) * 2.0 ** (exps[j] - 4)

    h = {k: train[k] * (true_value(0, k) + true_value(1, k)) / 2.0 for k in used_subcarriers(m)}
    return h, max(exps[0], exps[1])


def training_pair(cfg, base, first_index, mants, exps, residual):
    """The two jobs of one training pair. The second carries H, its psi and the residual applied."""
    m = cfg["m"]
    used = used_subcarriers(m)
    h, train_exp = channel_estimate(m, mants, exps)
    jobs = []
    for j in (0, 1):
        job = dict(base)
        job["exp"] = exps[j]
        job["words"] = [((mants[j][1][b] & 0xFFFF) << 16) | (mants[j][0][b] & 0xFFFF) for b in range(m)]
        job["type"] = TYPE_TRAINING
        job["train_index"] = first_index + j
        job["eq_capture"] = 0
        job["last"] = 0
        job["zero_h"] = int(j == 1 and any(abs(h[k]) == 0 for k in used))
        job["beats"] = 0
        job["llrs"] = []
        job["exact"] = []
        if j == 1:
            job["h"] = [(k % m, h[k].real / 2.0 ** (train_exp - 4), h[k].imag / 2.0 ** (train_exp - 4))
                        for k in used]
            z_re, z_im = fine_sum(m, mants[0], mants[1])
            job["fine"] = (z_re, z_im, 9.0 * residual / 8.0, cfg.get("fine_tolerance", 0.0))
        jobs.append(job)
    return jobs


def build_packet(rng, cfg):
    """Returns the job list of one packet on one channel."""
    m = cfg["m"]
    mod = cfg["mod"]
    nsym = cfg["nsym"]
    used = used_subcarriers(m)
    data = [k for k in used if not is_pilot(k)]
    train = training_values(m)

    symbols = [train, train]
    for j in range(nsym):
        # Common phase and a timing shift of tau samples, which turns subcarrier k by -k tau / M
        tau = cfg["drift"] * (j + 1)
        turn = cmath.exp(1j * cfg["phases"][j])
        values = {}
        for k in used:
            if is_pilot(k):
                values[k] = 1.0
            else:
                bits = rng.integers(0, 2, MOD_BITS[mod])
                values[k] = map_bits(mod, bits)
            values[k] *= turn * cmath.exp(-2j * math.pi * k * tau / m)
        symbols.append(values)

    stream = np.concatenate([time_symbol(m, v) for v in symbols]) * cfg["amplitude"]
    stream = stream * np.exp(2j * np.pi * cfg["cfo"] * np.arange(len(stream)) / m)
    taps = np.array(cfg["taps"], dtype=complex)
    received = np.convolve(stream, taps)[: len(stream)]
    noise = cfg.get("noise", 0.0) * cfg["amplitude"]
    received = received + noise * (
        rng.standard_normal(len(received)) + 1j * rng.standard_normal(len(received))
    ) / math.sqrt(2.0)

    spectra = []
    for j in range(len(symbols)):
        start = j * 9 * m // 8 + m // 8 - BACKOFF
        spectra.append(np.fft.fft(received[start:start + m]))

    exps = cfg["exps"][: len(symbols)]
    mants = quantize_windows(spectra, exps)
    training_bins(cfg, mants, len(symbols))

    def true_value(j, k):
        re, im = mants[j]
        return complex(re[k % m], im[k % m]) * 2.0 ** (exps[j] - 4)

    h, train_exp = channel_estimate(m, mants, exps)

    # First pair: the generator at nu_c runs on from phi0 = 0 at the first window, so both
    # windows turn by the further offset along the same sample count
    if "first_offset" in cfg:
        first_spectra = []
        for j in (0, 1):
            start = j * 9 * m // 8 + m // 8 - BACKOFF
            n = np.arange(m) + j * 9 * m // 8
            turned = received[start:start + m] * np.exp(2j * np.pi * cfg["first_offset"] * n / m)
            first_spectra.append(np.fft.fft(turned))
        first_exps = cfg.get("first_exps", exps[:2])
        first_mants = quantize_windows(first_spectra, first_exps)
        training_bins(cfg, first_mants, 2)

    # Tracked products p_k = Y_k conj(H_k) exp(-j 2 pi (theta + k alpha)), pilots taken in
    # mantissa units like the unit's own products
    pilot_bins = [k for k in used if is_pilot(k)]
    stored_h = {k: complex(round_away(h[k].real / 2.0 ** (train_exp - 4)), round_away(h[k].imag / 2.0 ** (train_exp - 4)))
                for k in pilot_bins}
    tracked = {}
    slopes = {}
    commons = {}
    for j in range(2, len(symbols)):
        mantissa = [complex(mants[j][0][k % m], mants[j][1][k % m]) * np.conj(h[k] / 2.0 ** (train_exp - 4))
                    for k in pilot_bins]
        theta, alpha = tracking_angles(mantissa, pilot_bins)
        # tau and the checked theta follow the pilots with H as stored, rounded to its
        # mantissas, because with a large offset between the training symbols the pilot pairs
        # nearly cancel
        stored = [complex(mants[j][0][k % m], mants[j][1][k % m]) * np.conj(stored_h[k]) for k in pilot_bins]
        commons[j], slopes[j] = tracking_angles(stored, pilot_bins)
        tracked[j] = {k: true_value(j, k) * np.conj(h[k]) * cmath.exp(-2j * math.pi * (theta + k * alpha))
                      for k in data}

    shift = cfg.get("shift")
    if shift is None:
        sample = []
        for j in range(2, len(symbols)):
            for k in data:
                g = abs(h[k]) ** 2
                if g > 0:
                    sample.append(abs(tracked[j][k]) / MOD_AXIS[mod])
        shift = int(round(math.log2(np.percentile(sample, 90) / 60.0)))
        shift = max(0, min(31, shift + cfg.get("shift_offset", 0)))

    base = {"ch": cfg["ch"], "gen": cfg["gen"], "log2n": int(math.log2(m)), "mod": mod, "shift": shift}
    if "first_offset" in cfg:
        first_residual = cfg["cfo"] + cfg["first_offset"]
        jobs = training_pair(cfg, base, 0, first_mants, first_exps, first_residual)
        jobs += training_pair(cfg, base, 2, mants, exps, cfg["cfo"])
        # H left over from the first pair must stand out against the tolerance of the context check
        apart = sum(1 for first, second in zip(jobs[1]["h"], jobs[3]["h"])
                    if max(abs(first[1] - second[1]), abs(first[2] - second[2])) > 2.0)
        if 2 * apart < len(used):
            raise ValueError("first and second pair give nearly the same H on channel %d" % cfg["ch"])
    else:
        jobs = training_pair(cfg, base, 0, mants, exps, cfg["cfo"])
    for j in range(2, len(symbols)):
        job = dict(base)
        job["exp"] = exps[j]
        job["words"] = [((mants[j][1][b] & 0xFFFF) << 16) | (mants[j][0][b] & 0xFFFF) for b in range(m)]
        capture = int(j - 2 in cfg.get("capture_symbols", []))
        llrs = []
        exact = []
        zero = 0
        directed = [entry[0] for entry in cfg.get("directed", [])]
        for k in data:
            if abs(h[k]) == 0:
                zero = 1
            if capture:
                # Directed bins with an exact reciprocal are exact through the whole datapath
                if k in directed and exact_reciprocal(h[k] / 2.0 ** (train_exp - 4)):
                    exact += [len(llrs), len(llrs) + 1]
                llrs += expected_equalized(tracked[j][k], abs(h[k]) ** 2)
            else:
                if k in directed and mod == 0 and len(set(exps)) == 1:
                    exact.append(len(llrs))
                llrs += expected_llrs(mod, shift, tracked[j][k], abs(h[k]) ** 2)
        job["type"] = TYPE_PAYLOAD
        job["train_index"] = 0
        job["eq_capture"] = capture
        job["last"] = int(j == len(symbols) - 1)
        job["zero_h"] = zero
        job["beats"] = len(data) // 2 if capture else (len(llrs) + 7) // 8
        job["llrs"] = llrs
        job["exact"] = exact
        job["drift"] = (-m * slopes[j] * 256.0, cfg["drift"] * (j - 1), cfg.get("drift_tolerance", 0.0))
        job["theta"] = commons[j]
        jobs.append(job)
    return jobs


def interleave(rng, packets):
    """Merges the per-channel job lists in a random order that keeps each list in order."""
    queues = [list(p) for p in packets]
    out = []
    while any(queues):
        live = [i for i, q in enumerate(queues) if q]
        pick = live[rng.integers(0, len(live))]
        out.append(queues[pick].pop(0))
    return out


def write_case(outdir, name, ready_pct, record_pct, stall_max, jobs, peak_pct):
    path = os.path.join(outdir, name)
    os.makedirs(path, exist_ok=True)
    with open(os.path.join(path, "case.txt"), "w") as f:
        f.write("C %d %d %d %d %d\n" % (ready_pct, record_pct, stall_max, peak_pct, len(jobs)))
        for job in jobs:
            f.write("J %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                job["type"], job["ch"], job["gen"], job["log2n"], job["mod"], job["train_index"],
                job["shift"], job["eq_capture"], job["last"], job["exp"], job["zero_h"],
                job["beats"], len(job["llrs"])))
            f.write("B " + " ".join("%08x" % w for w in job["words"]) + "\n")
            if job["llrs"]:
                f.write("E " if job["eq_capture"] else "L ")
                f.write(" ".join(str(v) for v in job["llrs"]) + "\n")
            if job["exact"]:
                f.write("X %d " % len(job["exact"]) + " ".join(str(v) for v in job["exact"]) + "\n")
            if "fine" in job:
                f.write("F %d %d %.9f %.6f\n" % job["fine"])
            if "drift" in job:
                f.write("D %.6f %.6f %.6f\n" % job["drift"])
            if "theta" in job:
                f.write("T %.9f\n" % job["theta"])
            if "h" in job:
                f.write("H %d" % len(job["h"]))
                for b, re, im in job["h"]:
                    f.write(" %d %.6f %.6f" % (b, re, im))
                f.write("\n")
    llr_jobs = [job for job in jobs if not job["eq_capture"]]
    eq_jobs = [job for job in jobs if job["eq_capture"]]
    saturated = sum(1 for job in llr_jobs for v in job["llrs"] if abs(v) == 127)
    clamped = sum(1 for job in eq_jobs for v in job["llrs"] if abs(v) == EQ_LIMIT)
    total = sum(len(job["llrs"]) for job in llr_jobs)
    values = sum(len(job["llrs"]) for job in eq_jobs)
    print("%-16s %3d jobs %6d LLRs %5d saturated %6d z values %4d clamped" % (
        name, len(jobs), total, saturated, values, clamped))


def config(ch, m, mod, **kw):
    # Impairments come from their own generator, so the payload bits do not depend on them
    impairments = np.random.default_rng(1000 * ch + 10 * m + mod + 7 * kw.get("nsym", 3))
    cfg = {
        "ch": ch,
        "gen": ch & 1,
        "m": m,
        "mod": mod,
        "nsym": 3,
        "amplitude": 100.0,
        "taps": [1.0, 0.35 - 0.2j, 0.1j],
        "noise": 0.05,
        "exps": [0, 0, 0, 0, 0],
        "phases": list(impairments.uniform(-math.pi, math.pi, 8)),
        "drift": float(impairments.uniform(-0.3, 0.3)),
        "cfo": float(impairments.uniform(-0.02, 0.02)),
    }
    cfg.update(kw)
    cfg["exps"] = list(cfg["exps"]) + [cfg["exps"][-1]] * (cfg["nsym"] + 2 - len(cfg["exps"]))
    return cfg


def cases():
    yield "mix_m64", 50, 60, 0, [
        config(0, 64, 0, exps=[3, 5, 4]),
        config(1, 64, 1, exps=[5, 3, 2], taps=[0.8, -0.5j, 0.2, 0.1]),
        config(2, 64, 2, exps=[4, 4, 6, 4], noise=0.02),
    ]
    yield "mix_m128", 70, 40, 0, [
        config(3, 128, 0, exps=[4, 6, 5], gen=1),
        config(4, 128, 1, exps=[6, 4, 4], taps=[0.6, 0.6, 0.3j, -0.2, 0.1]),
        config(5, 128, 2, exps=[5, 5, 7, 5], noise=0.01),
    ]
    yield "mix_m256", 100, 100, 0, [
        config(5, 256, 0, exps=[5, 7, 6], taps=[1.0, 0.0, 0.0, 0.4j]),
        config(6, 256, 1, exps=[7, 5, 5]),
        config(7, 256, 2, exps=[6, 6, 7, 6], noise=0.01),
    ]
    yield "zero_h", 60, 80, 40, [
        config(2, 64, 2, exps=[4, 5, 4], zero_bins=[3, -12]),
        config(0, 128, 1, exps=[5, 5, 5], zero_bins=[20]),
        config(3, 256, 0, exps=[6, 6, 6], zero_bins=[-95, 1]),
    ]
    yield "saturate", 40, 50, 150, [
        config(1, 128, 2, exps=[5, 5, 6], shift_offset=-4, noise=0.08),
        config(2, 64, 1, exps=[4, 4, 4], shift_offset=-8, noise=0.1),
        config(3, 64, 2, exps=[4, 4, 4], shift_offset=-8, noise=0.1),
        config(4, 256, 0, exps=[6, 6, 6], shift=31),
        config(5, 128, 0, exps=[5, 5, 5], shift=0),
    ]
    yield "exponents", 80, 70, 0, [
        config(0, 64, 2, exps=[0, 7, 3], noise=0.01),
        config(1, 64, 1, exps=[7, 0, 0], noise=0.01),
        config(2, 128, 2, exps=[0, 0, 7], noise=0.01),
        config(3, 256, 1, exps=[2, 0, 7, 1, 4], nsym=4),
        config(4, 256, 2, exps=[7, 7, 0], noise=0.01),
    ]
    yield "retrain", 90, 90, 60, [
        config(6, 64, 1, nsym=2, exps=[4, 4, 4], capture_symbols=[1]),
        config(6, 256, 2, nsym=2, exps=[6, 7, 6], gen=1),
        config(1, 128, 0, nsym=3, exps=[5, 5, 5]),
    ]


def all_channels(rng):
    configs = []
    for ch in range(8):
        m = [64, 128, 256][rng.integers(0, 3)]
        mod = int(rng.integers(0, 3))
        base = {64: 4, 128: 5, 256: 6}[m]
        exps = [base + int(rng.integers(0, 2)), base + int(rng.integers(0, 2)), base + int(rng.integers(0, 2))]
        configs.append(config(ch, m, mod, nsym=2, exps=exps, gen=int(rng.integers(0, 2))))
    return configs


def extra_cases():
    # Far past saturation, where only LLRs near a decision boundary stay inside [-127, 127].
    # Flat pilots leave the tracking out, so these cases hold the LLR arithmetic alone.
    untracked = {"flat_pilots": True, "phases": [0.0] * 8, "drift": 0.0, "cfo": 0.0}
    yield "deep_saturate", 60, 60, 300, [
        config(0, 128, 2, exps=[5, 5, 5], noise=0.25, shift_offset=-12, nsym=4, **untracked),
        config(1, 256, 2, exps=[6, 6, 6], noise=0.3, shift_offset=-10, nsym=3, **untracked),
        config(2, 64, 1, exps=[4, 4, 4], noise=0.3, shift_offset=-12, nsym=4, **untracked),
    ]
    # BPSK values that the datapath holds exactly: ties, -128 and the saturation edges
    yield "sat_edges", 70, 70, 0, [
        config(3, 64, 0, exps=[4, 4, 4], shift=8, nsym=2, flat_pilots=True, directed=[
            (1, 256, -128), (2, 255, -128), (3, 256, 127), (5, 255, -127), (6, 128, -1),
            (7, 128, 1), (9, 128, -3), (10, 256j, -128j), (11, 256, 128), (-1, 200, -164),
            (-2, 256, 0), (-3, 1, -1), (-5, 32767, -32768), (-6, -32767 + 32767j, 5 - 3j),
        ]),
        config(4, 256, 0, exps=[6, 6, 6], shift=12, nsym=1, flat_pilots=True, directed=[
            (1, 4096, -2048), (2, 4096, 2047), (3, 4096, -2049), (-96, 4096, -8), (96, 4096, 8),
        ]),
    ]


def capture_cases():
    every = [0, 1, 2, 3]
    # Every M and modulation, with a slow sink
    yield "capture_mix", 25, 60, 200, [
        config(0, 64, 0, exps=[4, 4, 5], capture_symbols=every),
        config(1, 128, 1, exps=[5, 6, 5], capture_symbols=every, taps=[0.8, -0.5j, 0.2, 0.1]),
        config(2, 256, 2, exps=[6, 6, 6], capture_symbols=every, noise=0.02),
        config(3, 64, 2, exps=[5, 4, 4], capture_symbols=[1]),
    ]
    # Symbol and training exponents far apart in both directions
    yield "capture_exponents", 70, 70, 0, [
        config(4, 64, 1, exps=[0, 7, 3], capture_symbols=every, noise=0.01),
        config(5, 128, 2, exps=[7, 0, 0], capture_symbols=every, noise=0.01),
        config(6, 256, 1, exps=[2, 0, 7, 1, 4], nsym=4, capture_symbols=every),
        config(7, 256, 0, exps=[7, 7, 0], capture_symbols=every, noise=0.01),
    ]
    # Zero estimates, deep fades that clamp, and a sink that stalls for long stretches
    yield "capture_zero_h", 40, 50, 400, [
        config(2, 64, 2, exps=[4, 5, 4], zero_bins=[3, -12], capture_symbols=every),
        config(0, 128, 1, exps=[5, 5, 5], zero_bins=[20, -47], capture_symbols=every,
               taps=[0.6, 0.6, 0.3j, -0.2, 0.1]),
        config(3, 256, 0, exps=[6, 6, 6], zero_bins=[-95, 1, 96], capture_symbols=every, noise=0.3),
    ]
    # Values that the datapath holds exactly: ties of both signs, clamping and H = 0
    yield "capture_edges", 60, 60, 0, [
        config(3, 64, 0, exps=[4, 4, 4], nsym=2, capture_symbols=every, zero_bins=[13], flat_pilots=True, directed=[
            (1, 256, 128), (2, 1, 32767), (3, 1, -32768), (5, 8192, 1), (6, 8192, -1),
            (7, 8192, 3), (9, 8192, -3), (10, 256j, 128j), (11, 4096, 32767), (-1, 4096, -32768),
            (-2, 4096, 32767 + 32767j), (-3, 2048, 16384), (-5, 32 + 32j, 7 - 5j), (-6, 1 + 1j, 3),
            (-7, 64, -1), (-9, 16384, -1), (-10, 16384, -2), (-11, 3, 5), (-13, -23170, 23170j),
        ]),
        config(4, 256, 2, exps=[6, 6, 3], nsym=1, capture_symbols=every, flat_pilots=True, directed=[
            (1, 4096, -2048), (2, 4096, 2047), (3, 4096, -2049), (-96, 4096, -8), (96, 4096, 8),
            (5, 1, -1), (6, 1, 32767),
        ]),
    ]


def tracking_cases():
    quadrants = [0.0, math.pi / 2, math.pi, -math.pi / 2, 3 * math.pi / 4, -math.pi / 4, 2.0, -2.5]
    # Timing shifts of up to 2.4 samples and frequency offsets of 0.03 subcarrier
    yield "track_drift", 80, 80, 60, [
        config(0, 64, 0, exps=[4, 4, 4], nsym=6, drift=0.4, cfo=0.03, noise=0.01),
        config(1, 128, 1, exps=[5, 5, 5], nsym=5, drift=-0.35, cfo=-0.02, noise=0.01),
        config(2, 256, 2, exps=[6, 6, 6], nsym=4, drift=0.5, cfo=-0.03, noise=0.01),
        config(3, 64, 2, exps=[4, 5, 4], nsym=4, drift=-0.3, cfo=0.01, capture_symbols=[1, 3]),
    ]
    # Common phases on and near the quarter turns, with no timing shift
    yield "track_quadrants", 90, 90, 0, [
        config(4, 64, 1, exps=[4, 4, 4], nsym=8, drift=0.0, cfo=0.0, noise=0.01, phases=quadrants),
        config(5, 256, 0, exps=[6, 6, 6], nsym=8, drift=0.0, cfo=0.0, noise=0.01, phases=quadrants,
               capture_symbols=[0, 2, 5]),
    ]
    # The same far past saturation with tracking, beyond the LLR_SHIFT range that the
    # specification's tracking term covers
    yield "deep_saturate_tracked", 60, 60, 300, [
        config(0, 128, 2, exps=[5, 5, 5], noise=0.25, shift_offset=-12, nsym=4),
        config(1, 256, 2, exps=[6, 6, 6], noise=0.3, shift_offset=-10, nsym=3),
        config(2, 64, 1, exps=[4, 4, 4], noise=0.3, shift_offset=-12, nsym=4),
    ]
    # Training of three channels at once while the peak side keeps the reciprocal busy
    yield "contention", 100, 100, 0, [
        config(5, 256, 1, exps=[6, 6, 6], nsym=1),
        config(6, 128, 2, exps=[5, 6, 5], nsym=1),
        config(7, 64, 0, exps=[4, 4, 4], nsym=1),
        config(0, 64, 2, exps=[4, 5, 4], nsym=1),
        config(1, 128, 0, exps=[5, 5, 5], nsym=1),
    ]


def timing_cases():
    # Every job kind and size with an always-ready sink and no peak requests, for the cycle counts
    yield "cycles", 100, 100, 0, [
        config(0, 64, 1, exps=[4, 4, 4], nsym=2, capture_symbols=[1]),
        config(1, 128, 2, exps=[5, 5, 5], nsym=2, capture_symbols=[1]),
        config(2, 256, 0, exps=[6, 6, 6], nsym=2, capture_symbols=[1]),
    ]


def second_pair_cases():
    # Four training jobs per channel. The first pair keeps up to 0.35 subcarrier of residual
    # offset and exponents of its own, and the second pair, at the corrected frequency, little
    # or none, so H and psi of the first pair are far from those of the second.
    pair = {"noise": 0.01, "fine_tolerance": 2.0 ** -9}
    yield "second_pair", 80, 80, 40, [
        config(0, 64, 1, exps=[4, 4, 4], first_exps=[6, 5], first_offset=0.3, cfo=0.0, **pair),
        config(1, 128, 2, exps=[5, 6, 5], first_exps=[4, 4], first_offset=-0.2, cfo=0.004,
               capture_symbols=[1], **pair),
        config(2, 256, 0, exps=[6, 6, 7], first_exps=[7, 6], first_offset=0.12, cfo=-0.003, **pair),
        config(3, 64, 2, exps=[5, 4, 4], first_exps=[4, 5], first_offset=-0.35, cfo=0.0,
               capture_symbols=[0], **pair),
        config(4, 256, 1, exps=[6, 6, 6], first_exps=[6, 6], first_offset=0.05, cfo=0.001,
               zero_bins=[7, -90], **pair),
    ]
    # Two channels taking turns job by job through all four training jobs and their payload,
    # while the peak side keeps the reciprocal busy
    yield "second_pair_turns", 90, 90, 0, [
        config(5, 128, 1, exps=[5, 5, 5], first_exps=[6, 4], first_offset=0.25, cfo=-0.002, **pair),
        config(6, 128, 2, exps=[4, 5, 5], first_exps=[5, 5], first_offset=-0.3, cfo=0.0,
               capture_symbols=[2], **pair),
    ]


def estimate_cases():
    # Residual offsets of both signs up to near 4/9 subcarrier, where psi approaches a half turn,
    # and training exponents apart in both directions
    fine = {"nsym": 1, "noise": 0.01, "drift": 0.0, "fine_tolerance": 2.0 ** -9}
    yield "fine", 80, 80, 0, [
        config(0, 64, 1, exps=[4, 4, 4], cfo=0.05, **fine),
        config(1, 64, 0, exps=[4, 6, 4], cfo=-0.05, **fine),
        config(2, 128, 2, exps=[5, 5, 5], cfo=0.2, **fine),
        config(3, 128, 1, exps=[6, 4, 5], cfo=-0.2, **fine),
        config(4, 256, 0, exps=[6, 6, 6], cfo=0.35, **fine),
        config(5, 256, 1, exps=[6, 6, 6], cfo=-0.35, **fine),
        config(6, 64, 1, exps=[4, 4, 4], cfo=0.44, **fine),
        config(7, 256, 0, exps=[6, 7, 6], cfo=-0.44, **fine),
    ]
    # Timing drift at M = 64 and 256 past half a sample in both directions, with no offset
    drift = {"noise": 0.01, "cfo": 0.0, "drift_tolerance": 0.05}
    yield "drift", 80, 80, 0, [
        config(0, 64, 1, exps=[4, 4, 4], nsym=6, drift=0.3, **drift),
        config(1, 64, 0, exps=[4, 4, 4], nsym=6, drift=-0.27, **drift),
        config(2, 256, 1, exps=[6, 6, 6], nsym=5, drift=0.41, **drift),
        config(3, 256, 2, exps=[6, 6, 6], nsym=5, drift=-0.45, capture_symbols=[2], **drift),
        config(4, 128, 0, exps=[5, 5, 5], nsym=3, drift=0.17, **drift),
    ]


def skew_cases():
    # Two complex taps make |H_k| slope across the band, so a plain sum of the pilot products
    # would put theta off by alpha times the power-weighted mean pilot index
    skew = {"noise": 0.01, "cfo": 0.0, "drift_tolerance": 0.05}
    yield "track_skew", 80, 80, 40, [
        config(0, 64, 2, exps=[4, 4, 4], nsym=4, drift=0.5, taps=[0.7, 0, 0, 0, 0, 0, 1.0j], **skew),
        config(1, 64, 1, exps=[4, 4, 4], nsym=4, drift=-0.5, taps=[1.0j, 0, 0, 0, 0, 0, 0.7], **skew),
        config(2, 256, 2, exps=[6, 6, 6], nsym=3, drift=0.5, taps=[0.7] + [0] * 29 + [1.0j], **skew),
        config(3, 256, 1, exps=[6, 6, 6], nsym=3, drift=-0.6, taps=[0.7] + [0] * 29 + [-1.0j],
               capture_symbols=[2], **skew),
    ]


# Peak-side reciprocal requests, in percent per idle cycle
PEAK_PCT = {"retrain": 100, "second_pair_turns": 100, "exponents": 50, "contention": 100, "track_drift": 30, "cycles": 0}
PEAK_PCT_DEFAULT = 5


def main():
    outdir = sys.argv[1]
    rng = np.random.default_rng(20240611)
    built = []
    for name, ready_pct, record_pct, stall_max, configs in cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        built.append((name, ready_pct, record_pct, stall_max, interleave(rng, packets)))
    packets = [build_packet(rng, cfg) for cfg in all_channels(rng)]
    built.append(("all_channels", 30, 50, 300, interleave(rng, packets)))

    # Same channel twice in one case: the second packet must follow the first
    for name, ready_pct, record_pct, stall_max, jobs in built:
        if name == "retrain":
            first = [j for j in jobs if j["ch"] == 6 and j["gen"] == 0]
            second = [j for j in jobs if j["ch"] == 6 and j["gen"] == 1]
            rest = [j for j in jobs if j["ch"] != 6]
            merged = interleave(rng, [first + second, rest])
            jobs[:] = merged

    for name, ready_pct, record_pct, stall_max, configs in extra_cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        built.append((name, ready_pct, record_pct, stall_max, interleave(rng, packets)))

    # A separate generator keeps the earlier cases unchanged
    rng = np.random.default_rng(20240917)
    for name, ready_pct, record_pct, stall_max, configs in capture_cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        built.append((name, ready_pct, record_pct, stall_max, interleave(rng, packets)))

    rng = np.random.default_rng(20250302)
    for name, ready_pct, record_pct, stall_max, configs in tracking_cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        built.append((name, ready_pct, record_pct, stall_max, interleave(rng, packets)))
    for name, ready_pct, record_pct, stall_max, configs in timing_cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        built.append((name, ready_pct, record_pct, stall_max, [job for packet in packets for job in packet]))

    rng = np.random.default_rng(20261220)
    for name, ready_pct, record_pct, stall_max, configs in estimate_cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        built.append((name, ready_pct, record_pct, stall_max, interleave(rng, packets)))

    rng = np.random.default_rng(20261221)
    for name, ready_pct, record_pct, stall_max, configs in second_pair_cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        if name == "second_pair_turns":
            jobs = [job for group in zip(*packets) for job in group]
        else:
            jobs = interleave(rng, packets)
        built.append((name, ready_pct, record_pct, stall_max, jobs))

    rng = np.random.default_rng(20261222)
    for name, ready_pct, record_pct, stall_max, configs in skew_cases():
        packets = [build_packet(rng, cfg) for cfg in configs]
        built.append((name, ready_pct, record_pct, stall_max, interleave(rng, packets)))

    for name, ready_pct, record_pct, stall_max, jobs in built:
        write_case(outdir, name, ready_pct, record_pct, stall_max, jobs, PEAK_PCT.get(name, PEAK_PCT_DEFAULT))
    with open(os.path.join(outdir, "list.txt"), "w") as f:
        for name in [entry[0] for entry in built]:
            f.write(name + "\n")


if __name__ == "__main__":
    main()
