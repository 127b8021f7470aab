#!/usr/bin/env python3
"""Self-checks of the closed-form transmitter and the exact channel."""

import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import numpy as np  # noqa: E402

import vrx_channel as channel  # noqa: E402
import vrx_tx as tx  # noqa: E402

TOLERANCE = 1e-9


def check(name, passed, detail=""):
    print(f"{'PASS' if passed else 'FAIL'} {name}{': ' + detail if detail else ''}")
    return passed


def packet_case(sf, m, mod, nsym, seed):
    rng = np.random.default_rng(seed)
    bits = tx.random_payload(rng, m, mod, nsym)
    wave, header = tx.packet(sf, 16, 32, mod, m, bits)
    return wave, lambda t: tx.packet_at(t, sf, 16, 32, mod, m, bits, header)


def main():
    results = []

    # Integer instants give the sampled packet
    for sf, m, mod in ((7, 64, tx.MOD_QPSK), (7, 256, tx.MOD_QAM16), (9, 128, tx.MOD_BPSK)):
        wave, sent_at = packet_case(sf, m, mod, 4, sf + m)
        t = np.arange(-8, len(wave) + 8, dtype=np.float64)
        got = sent_at(t)
        error = np.max(np.abs(got[8:-8] - wave))
        outside = np.max(np.abs(np.concatenate([got[:8], got[-8:]])))
        results.append(check(f"packet_at on the samples, SF{sf} M {m}",
                             error < TOLERANCE and outside == 0.0,
                             f"largest error {error:.1e}, outside {outside:.1e}"))

    # Between samples an OFDM symbol is the periodic interpolation of its body, which
    # zero-padding its spectrum gives independently on a quarter-sample grid.
    m = 64
    values = tx.payload_values(m, tx.MOD_QAM16, np.random.default_rng(3).integers(
        0, 2, tx.payload_bit_count(m, tx.MOD_QAM16)))
    body = tx.ofdm_symbol(m, values)[m // 8:]
    spectrum = np.fft.fft(body)
    padded = np.zeros(4 * m, dtype=np.complex128)
    padded[:m // 2] = spectrum[:m // 2]
    padded[-m // 2:] = spectrum[-m // 2:]
    fine = np.fft.ifft(padded) * 4
    t = m // 8 + np.arange(4 * m) / 4.0
    error = np.max(np.abs(tx.ofdm_at(t, m, values) - fine))
    results.append(check("ofdm_at between samples", error < TOLERANCE,
                         f"largest error {error:.1e}"))

    # No clock offset and integer delays give multipath then resample exactly
    wave, sent_at = packet_case(7, 64, tx.MOD_QPSK, 4, 11)
    taps = [(0, 0.7 + 0j), (6, 1.0 + 0j), (3, -0.2 + 0.1j)]
    for delay in (0.0, 5.0):
        reference = channel.resample(channel.multipath(wave, taps), delay, 0.0)
        got = channel.sample_exact(sent_at, len(wave), taps, delay, 0.0)
        error = np.max(np.abs(got - reference)) if len(got) == len(reference) else np.inf
        results.append(check(f"sample_exact against multipath, delay {delay:.0f}",
                             error < TOLERANCE,
                             f"{len(got)} samples of {len(reference)}, largest error "
                             f"{error:.1e}"))

    # At 20 ppm the instants drift by 2e-5 sample per sample
    rate = 1 + 20e-6
    got = channel.sample_exact(sent_at, len(wave), (), 0.0, 20.0)
    instants = np.arange(len(got)) * rate
    error = np.max(np.abs(got - sent_at(instants)))
    last = instants[-1]
    results.append(check("sample_exact at 20 ppm", error < TOLERANCE
                         and abs(last - (len(got) - 1) * rate) < TOLERANCE
                         and last <= len(wave) < last + 2 * rate,
                         f"{len(got)} samples over {len(wave)}"))

    failed = results.count(False)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
