#!/usr/bin/env python3
"""Wrong window moves of the model at 5 dB SNR, former single-reading rule against the
filtered drift."""

import argparse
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

SF = 7
LEAD_IN = 300
AMPLITUDE = 1900000
GAIN = 256
FOFF = 5
RULES = (track.SLIP_RULE_SINGLE, track.SLIP_RULE_FILTERED)


def build_ring(m, ppm, snr_db, nsym, seed):
    """Ring samples of one QPSK packet on the exact channel, with noise when snr_db is set."""
    rng = np.random.default_rng(seed)
    bits = tx.random_payload(rng, m, tx.MOD_QPSK, nsym)
    wave, header = tx.packet(SF, 16, 32, tx.MOD_QPSK, m, bits)
    wave = channel.sample_exact(
        lambda t: tx.packet_at(t, SF, 16, 32, tx.MOD_QPSK, m, bits, header), len(wave), (),
        0.0, ppm)
    wave = channel.frequency_offset(wave, FOFF, 1 << SF, phase=rng.uniform())
    length = LEAD_IN + tx.packet_length(SF, m, nsym) + 456
    stream = np.zeros(length + 64, dtype=np.complex128)
    stop = min(LEAD_IN + len(wave), len(stream))
    stream[LEAD_IN:stop] = wave[:stop - LEAD_IN]
    stream = stream[:length]
    if snr_db is not None:
        stream += channel.awgn(rng, length, channel.noise_power(1.0, snr_db))
    x_i, x_q = channel.to_int24(stream, AMPLITUDE)
    y_i, y_q, _ = model.ingest(x_i, x_q, 0, GAIN)
    return y_i + 1j * y_q


def receive(ring, rule):
    receiver = model.Receiver(SF, gen_case.DET_LOG2K, 160, 16, 32, 15, complete_ofdm=True,
                              strict=False)
    receiver.slip_rule = rule
    receiver.run(ring)
    records = [p for p in receiver.packets if p.get("good")]
    if len(records) != 1 or "drift" not in records[0]:
        raise ValueError(f"{len(records)} packets received")
    return records[0]


def true_drift(m, ppm, start, symbol):
    """Position of a window inside its OFDM symbol (0 and 1 are training), as sent."""
    rate = 1.0 + ppm * 1e-6
    return (start - LEAD_IN) * rate - (20 * (1 << SF) + symbol * 9 * m // 8)


def moves(record, m, ppm):
    """Every move with the true drift of the window it moves, the largest true drift of
    any payload window, and the mean and RMS scatter of DRIFT about the true drift. The
    drift counts from the mean of the two training windows, as H does, and is positive
    when the window is early. The mean is the packet's own bias, which the noise on the
    training symbols leaves in H."""
    first, _ = record["training_windows"]
    reference = np.mean([true_drift(m, ppm, first + j * 9 * m // 8, j) for j in (0, 1)])
    steps = dict(record.get("slips", []))
    sigma = 0
    largest = 0.0
    found = []
    errors = []
    for symbol in range(len(record["drift"])):
        start = first + (symbol + 2) * 9 * m // 8 + sigma
        drift = reference - true_drift(m, ppm, start, symbol + 2)
        largest = max(largest, abs(drift))
        errors.append(record["drift"][symbol] - drift)
        step = steps.get(symbol - 1, 0)
        if step:
            found.append((symbol - 1, step, drift + step))
        sigma += steps.get(symbol, 0)
    return found, largest, float(np.mean(errors)), float(np.std(errors))


def wrong_moves(found, bias=0.0):
    """Moves that leave the window no nearer its training position, so step x drift of
    the window before the move at most 1/2 sample. With bias, the drift is taken as the
    packet's readings see it."""
    return [(symbol, step, before + bias) for symbol, step, before in found
            if abs(before + bias - step) >= abs(before + bias)]


def check_truth(record, m, ppm):
    """Noise-free DRIFT must read the true drift, or the classification means nothing."""
    first, _ = record["training_windows"]
    reference = np.mean([true_drift(m, ppm, first + j * 9 * m // 8, j) for j in (0, 1)])
    steps = dict(record.get("slips", []))
    sigma = 0
    worst = 0.0
    for symbol, tau in enumerate(record["drift"]):
        start = first + (symbol + 2) * 9 * m // 8 + sigma
        worst = max(worst, abs(tau - (reference - true_drift(m, ppm, start, symbol + 2))))
        sigma += steps.get(symbol, 0)
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=5.0)
    parser.add_argument("--nsym", type=int, default=1024)
    parser.add_argument("--seeds", type=int, default=2, help="packets per M and ppm")
    parser.add_argument("--m", type=int, action="append", choices=[64, 128, 256])
    args = parser.parse_args()

    failures = []
    totals = {rule: [0, 0, 0, 0] for rule in RULES}
    farthest = {rule: 0.0 for rule in RULES}
    for m in args.m or [64, 128, 256]:
        for ppm in (20.0, -20.0):
            clean = receive(build_ring(m, ppm, None, args.nsym, 1), track.SLIP_RULE_FILTERED)
            error = check_truth(clean, m, ppm)
            found, largest, _, _ = moves(clean, m, ppm)
            wrong = wrong_moves(found)
            print(f"M {m} {ppm:+.0f} ppm noise-free, filtered: {len(found)} moves, "
                  f"{len(wrong)} wrong, largest drift {largest:.3f} sample, DRIFT within "
                  f"{error:.3f} sample of the true drift")
            if error > 0.02:
                failures.append(f"M {m} {ppm:+.0f} ppm: noise-free DRIFT {error:.3f} sample "
                                "from the true drift")
            if wrong or largest > 0.7:
                failures.append(f"M {m} {ppm:+.0f} ppm: noise-free filter made {len(wrong)} "
                                f"wrong moves, largest drift {largest:.3f}")
            for seed in range(args.seeds):
                ring = build_ring(m, ppm, args.snr, args.nsym, 100 + seed)
                for rule in RULES:
                    record = receive(ring, rule)
                    found, largest, bias, scatter = moves(record, m, ppm)
                    wrong = wrong_moves(found)
                    own = wrong_moves(found, bias)
                    count = len(record["drift"])
                    for index, value in enumerate((count, len(found), len(wrong), len(own))):
                        totals[rule][index] += value
                    farthest[rule] = max(farthest[rule], largest)
                    print(f"M {m} {ppm:+.0f} ppm seed {100 + seed} {rule:8s}: {len(found):4d} "
                          f"moves, {len(wrong):4d} wrong of {count} symbols "
                          f"({100 * len(wrong) / count:.2f}%), {len(own):4d} against the "
                          f"packet's bias, largest drift {largest:.2f}, DRIFT bias "
                          f"{bias:+.3f} scatter {scatter:.3f} RMS"
                          + (", wrong at drifts " + " ".join(f"{before:+.2f}" for _, _, before
                                                             in wrong)
                             if 0 < len(wrong) <= 4 else ""))
    for rule in RULES:
        count, found, wrong, own = totals[rule]
        print(f"{rule} rule at {args.snr} dB: {wrong} wrong moves of {found} in {count} "
              f"symbols, {100 * wrong / count:.3f}% of symbols, {own} "
              f"({100 * own / count:.3f}%) against each packet's bias, windows within "
              f"{farthest[rule]:.2f} sample of the training position")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
