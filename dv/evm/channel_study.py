#!/usr/bin/env python3
"""Model EVM of the EVM cases under the sinc resampler and under the exact channel."""

import argparse
import json
import math
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import numpy as np  # noqa: E402

import gen_case  # noqa: E402
import vrx_channel as channel  # noqa: E402
import vrx_model as model  # noqa: E402
import vrx_track as track  # noqa: E402
import vrx_tx as tx  # noqa: E402

CASE_DIR = ROOT / "dv" / "tests" / "cases"
STUDY_CASES = ["evm_m64_early_p20", "evm_m64_early_m20", "evm_m64_late_p20",
               "evm_m64_late_m20", "evm_m256_p20", "evm_m256_m20", "evm_sf7_m256_residual"]


def decibels(error, power):
    return 10 * math.log10(error / power) if error > 0 else -math.inf


# Resampler alone

def resampler_error(m, mod, ppm, delay, nsym, seed):
    """Error of resample against the closed form over the payload of a clean packet, in
    dB of the signal power: over the samples within 8 of a symbol boundary, over the
    rest, and over the used subcarriers of FFT windows placed M/8 - b into each symbol
    at the nearest sample, as a receiver with ideal slips would place them."""
    backoff = model.prefix_backoff(m)
    rng = np.random.default_rng(seed)
    sf = 7
    n_chips = 1 << sf
    bits = tx.random_payload(rng, m, mod, nsym)
    wave, header = tx.packet(sf, 16, 32, mod, m, bits)
    resampled = channel.resample(wave, delay, ppm)
    exact = channel.sample_exact(
        lambda t: tx.packet_at(t, sf, 16, 32, mod, m, bits, header), len(wave), (), delay, ppm)
    count = min(len(resampled), len(exact))
    rate = 1 + ppm * 1e-6
    instants = np.arange(count) * rate - delay
    span = 9 * m // 8
    first = 20 * n_chips + 2 * span
    last = 20 * n_chips + (nsym + 2) * span
    inside = (instants >= first) & (instants < last)
    offset = np.mod(instants - 20 * n_chips, span)
    near = np.minimum(offset, span - offset) <= 8
    error = np.abs(resampled[:count] - exact[:count]) ** 2
    power = np.mean(np.abs(exact[:count][inside]) ** 2)
    figures = [decibels(np.mean(error[mask]), power) for mask in (inside & near, inside & ~near)]

    bins = [k % m for k in tx.used_subcarriers(m)]
    window_error = window_power = 0.0
    for symbol in range(2, nsym + 2):
        start = int(round((20 * n_chips + symbol * span + m // 8 - backoff + delay) / rate))
        if start + m > count:
            break
        got = np.fft.fft(resampled[start:start + m])[bins]
        want = np.fft.fft(exact[start:start + m])[bins]
        window_error += float(np.sum(np.abs(got - want) ** 2))
        window_power += float(np.sum(np.abs(want) ** 2))
    figures.append(decibels(window_error, window_power))
    return figures


def tone_error(frequency, ppm):
    """Error of resample on a lasting tone at a fraction of the sample rate, in dB."""
    length = 4096
    n = np.arange(length, dtype=np.float64)
    tone = np.exp(2j * np.pi * frequency * n)
    resampled = channel.resample(tone, 0.0, ppm)
    instants = np.arange(len(resampled)) * (1 + ppm * 1e-6)
    exact = np.exp(2j * np.pi * frequency * instants)
    middle = slice(512, len(resampled) - 512)
    return decibels(np.mean(np.abs(resampled[middle] - exact[middle]) ** 2), 1.0)


# Whole packets through the model

def pilot_angles_after_slope(spectrum, estimate, m):
    """theta from the pilot products turned back by k alpha first, so that an uneven
    |H| across the pilots does not turn the slope into a common phase error."""
    _, pairs = track.pilot_sums(spectrum, estimate, m)
    alpha = track.turns(pairs) / track.PILOT_SPACING
    k = np.array(tx.pilot_subcarriers(m), dtype=np.float64)
    products = track.pilot_products(spectrum, estimate, m)
    common = complex(np.sum(products * np.exp(-2j * np.pi * k * alpha)))
    return track.turns(common), alpha


def build_ring(spec, exact, quantize=True):
    """Ring samples of a one-packet case as gen_case builds them, with the exact channel
    in place of multipath and resample when asked."""
    rng = np.random.default_rng(spec["seed"])
    packet = spec["packets"][0]
    sf = spec["sf"]
    n_chips = 1 << sf
    s1, s2 = spec["sync_word"]
    mod = gen_case.MODULATIONS[packet["mod"]]
    m = packet["m"]
    bits = tx.random_payload(rng, m, mod, packet["nsym"])
    wave, header = tx.packet(sf, s1, s2, mod, m, bits)
    taps = [(delay, complex(re, im)) for delay, re, im in packet.get("taps", [])]
    if exact:
        wave = channel.sample_exact(
            lambda t: tx.packet_at(t, sf, s1, s2, mod, m, bits, header), len(wave), taps,
            packet.get("delay", 0.0), packet.get("ppm", 0.0))
    else:
        wave = channel.multipath(wave, taps)
        wave = channel.resample(wave, packet.get("delay", 0.0), packet.get("ppm", 0.0))
    wave = channel.frequency_offset(wave, packet["foff"], n_chips, phase=rng.uniform())
    if "ofdm_foff" in packet:
        wave = channel.frequency_step(wave, packet["ofdm_foff"], n_chips, 20 * n_chips)
    start = packet.get("lead_in", 0)
    length = start + tx.packet_length(sf, m, packet["nsym"]) + spec.get("tail", 0)
    stream = np.zeros(length + 64, dtype=np.complex128)
    stop = min(start + len(wave), len(stream))
    stream[start:stop] = wave[:stop - start]
    stream = stream[:length]
    if not quantize:
        return stream * spec["amplitude"] * spec["gain"] / float(1 << 22), bits, mod
    x_i, x_q = channel.to_int24(stream, spec["amplitude"])
    y_i, y_q, _ = model.ingest(x_i, x_q, spec.get("nco_freq", 0), spec["gain"])
    return y_i + 1j * y_q, bits, mod


class StudyReceiver(model.Receiver):
    """The model with e taken from the taps as sent when advance is set, and with the
    fraction that rounding the header start left kept for absolute_drift."""

    advance = None
    bias = 0.0

    def ofdm_start(self, context, symbol):
        StudyReceiver.bias = context["header_boundary"] - context["header_start"]
        return super().ofdm_start(context, symbol)

    def earliest_path(self, context):
        if StudyReceiver.advance is None:
            return super().earliest_path(context)
        return StudyReceiver.advance


def absolute_drift(m, alpha):
    """Drift as the slip limit sees it when the limit is taken against the window offset
    from the timing solution rather than from the training windows."""
    return -m * alpha + StudyReceiver.bias


def run_model(spec, ring, precision, true_advance=False):
    StudyReceiver.advance = None
    if true_advance:
        taps = spec["packets"][0].get("taps", [[0, 1.0, 0.0]])
        strongest = max(taps, key=lambda tap: abs(complex(tap[1], tap[2])))[0]
        StudyReceiver.advance = strongest - min(tap[0] for tap in taps)
    receiver = StudyReceiver(spec["sf"], gen_case.DET_LOG2K, spec["par_thr"],
                             spec["sync_word"][0], spec["sync_word"][1], spec["llr_shift"],
                             eq_capture=True, complete_ofdm=True, strict=False,
                             precision=precision)
    receiver.run(ring)
    records = [p for p in receiver.packets if p.get("good") and "equalized" in p]
    if len(records) != 1:
        raise ValueError(f"{len(records)} packets received")
    return records[0]


def packet_figures(record, bits, mod):
    errors = []
    powers = []
    for z, row in zip(record["equalized"], bits):
        points = tx.map_bits(mod, row)
        errors.append(float(np.sum(np.abs(z - points) ** 2)))
        powers.append(float(np.sum(np.abs(points) ** 2)))
    slips = record.get("slips", [])
    forward = sum(1 for _, step in slips if step > 0)
    return {
        "evm": decibels(sum(errors), sum(powers)),
        "slips": forward,
        "repeats": len(slips) - forward,
        "symbols": len(errors),
        "worst": max(decibels(e, p) for e, p in zip(errors, powers)),
        "first": decibels(sum(errors[:16]), sum(powers[:16])),
        "errors": errors,
        "powers": powers,
        "drift": record.get("drift", []),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", action="append", help="run this case only (repeatable)")
    parser.add_argument("--nsym", type=int, help="symbols per packet instead of the case's")
    parser.add_argument("--channel", choices=["sinc", "exact", "both"], default="both")
    parser.add_argument("--limit", type=float, action="append",
                        help="slip limit in samples (repeatable, default 1/2 and 5/8)")
    parser.add_argument("--delay", type=float, help="fractional channel delay in samples")
    parser.add_argument("--backoff", type=int, help="prefix back-off b instead of the model's")
    parser.add_argument("--ideal-ingest", action="store_true",
                        help="skip the 24-bit and 10-bit rounding of the samples")
    parser.add_argument("--precision", choices=[model.PRECISION_HARDWARE,
                                                model.PRECISION_DOUBLE],
                        default=model.PRECISION_HARDWARE)
    parser.add_argument("--resampler", action="store_true",
                        help="measure the resampler alone instead")
    parser.add_argument("--theta-after-slope", action="store_true",
                        help="take theta from the pilots with the slope removed (a proposal)")
    parser.add_argument("--absolute-slip", action="store_true",
                        help="count the fraction left by the timing solution in the drift "
                        "that the slip limit sees (a proposal)")
    parser.add_argument("--true-advance", action="store_true",
                        help="take e from the taps as sent instead of from the path map")
    parser.add_argument("--profile", action="store_true",
                        help="print EVM and drift per block of 64 symbols")
    args = parser.parse_args()
    if args.backoff is not None:
        model.PREFIX_BACKOFF = args.backoff

    if args.resampler:
        for frequency in (0.05, 0.25, 0.375, 0.4375, 0.5):
            print(f"tone at {frequency:.4f} of the sample rate, 20 ppm: error "
                  f"{tone_error(frequency, 20.0):.1f} dB")
        for m, mod in ((64, tx.MOD_QPSK), (256, tx.MOD_QAM16)):
            for ppm in (20.0, -20.0):
                for delay in (0.0, 0.5):
                    near, far, window = resampler_error(m, mod, ppm, delay, 128, 5)
                    print(f"M {m} {ppm:+.0f} ppm delay {delay}: resampler error {near:.1f} dB "
                          f"within 8 samples of a boundary, {far:.1f} dB elsewhere, "
                          f"{window:.1f} dB on the subcarriers of the FFT windows")
        return 0

    # The proposals replace model functions in this process only.
    if args.theta_after_slope:
        track.pilot_angles = pilot_angles_after_slope
    if args.absolute_slip:
        track.drift = absolute_drift
    limits = args.limit or [0.5, 0.625]
    status = 0
    channels = ["sinc", "exact"] if args.channel == "both" else [args.channel]
    for name in args.case or STUDY_CASES:
        spec = json.loads((CASE_DIR / f"{name}.json").read_text())
        if args.nsym:
            spec["packets"][0]["nsym"] = args.nsym
        if args.delay is not None:
            spec["packets"][0]["delay"] = args.delay
        for kind in channels:
            ring, bits, mod = build_ring(spec, kind == "exact", not args.ideal_ingest)
            for limit in limits:
                track.SLIP_LIMIT = limit
                try:
                    record = run_model(spec, ring, args.precision, args.true_advance)
                except (ValueError, KeyError, model.MarginalDecision) as error:
                    print(f"{name} {kind} limit {limit}: model: {error}", flush=True)
                    status = 1
                    continue
                figures = packet_figures(record, bits, mod)
                print(f"{name} {kind} limit {limit}: EVM {figures['evm']:.1f} dB over "
                      f"{figures['symbols']} symbols, first 16 {figures['first']:.1f} dB, "
                      f"worst symbol {figures['worst']:.1f} dB, {figures['slips']} slips, "
                      f"{figures['repeats']} repeats", flush=True)
                if args.profile:
                    errors = np.array(figures["errors"])
                    powers = np.array(figures["powers"])
                    drift = np.array(figures["drift"])
                    for first in range(0, len(errors), 64):
                        block = slice(first, first + 64)
                        print(f"  symbols {first}-{min(first + 64, len(errors)) - 1}: EVM "
                              f"{decibels(errors[block].sum(), powers[block].sum()):.1f} dB, "
                              f"drift {drift[block].min():+.3f} to {drift[block].max():+.3f}")
    return status


if __name__ == "__main__":
    sys.exit(main())
