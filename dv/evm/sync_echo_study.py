#!/usr/bin/env python3
"""Outcomes of noise-free packets over two-path channels in the model, by flavour."""

import argparse
import collections
import concurrent.futures
import json
import os
import pathlib
import sys

# One BLAS thread per process, because the pool already runs one process per job
os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import gen_case  # noqa: E402
import vrx_model as model  # noqa: E402

SYNC_WORDS = {7: [16, 32], 8: [16, 32], 9: [300, 77], 12: [1000, 3000]}
TIMING_FRACTIONS = (0.0, 0.25, 0.5, 0.75)
# Delay spread that the OFDM windows serve at each M
SERVED_SPREAD = {64: 6, 128: 13, 256: 27}
SUBCARRIERS = (64, 128, 256)
# Ring of the default build (MAX_SF 12)
RING_LEN = 6144
# Bound of the cases on f and the header start over an echo, in bins and samples
OFFSET_BOUND = 0.3
OUTCOMES = ("received", "received, zero LLRs", "f off", "bit errors", "sync word", "header",
            "other")


def report_channel():
    """The channel of the report, one packet"""
    return [{"sf": 7, "det_log2k": 1, "gap": 40, "lead_in": 341, "delay": 0.513, "foff": 5.176,
             "phase": 0.3, "nsym": 2, "taps": [[0, 0.91, 0.0], [1.292, -0.39, 0.0]]}]


def near_paths(count, seed, quarter, sf=7):
    """1.0 and 0.9 to 1.0 two samples apart, either order, the later path a quarter turn
    ahead as in the report or at any phase. Lead-ins and offsets are drawn for SF 7 and
    scaled to N at other SFs, so every SF sees the same paths."""
    rng = np.random.default_rng([seed, int(quarter)])
    scale = (1 << sf) // 128
    trials = []
    for number in range(count):
        turn = 0.25 if quarter else rng.uniform()
        second = rng.uniform(0.9, 1.0) * np.exp(2j * np.pi * turn)
        first = 1.0
        if number % 2:
            first, second = second, first
        trials.append({"sf": sf, "det_log2k": 1 + number // 2 % 2, "gap": 48,
                       "lead_in": int(rng.integers(100 * scale, 400 * scale)),
                       "delay": TIMING_FRACTIONS[number // 4 % 4],
                       "foff": rng.uniform(-20, 20) * scale,
                       "nsym": 2, "taps": [[0, complex(first).real, complex(first).imag],
                                           [2, complex(second).real, complex(second).imag]]})
    return trials


def near_paths_case(name, seed, channels, per_channel):
    """Top-level case of near-path packets drawn as above at any phase, each channel taking
    per_channel of them in a row"""
    trials = near_paths(channels * per_channel, seed, False)
    spec = {"name": name, "build": "default", "max_cycles": 0, "sink_ready_pct": 100,
            "seed": seed, "sf": 7, "gap": 192, "sync_word": SYNC_WORDS[7], "par_thr": 160,
            "gain": 256, "llr_shift": 15, "amplitude": 1700000, "exact_channel": True,
            "tail": 512, "channels": []}
    for channel in range(channels):
        packets = []
        for trial in trials[channel * per_channel:(channel + 1) * per_channel]:
            packet = {key: trial[key] for key in ("lead_in", "delay", "foff", "nsym", "taps")}
            packet.update({"mod": "QPSK", "m": 64, "offset_tolerance": 0.3, "erasures": True})
            packets.append(packet)
        spec["channels"].append({"channel": channel, "det_log2k": 1 + channel % 2,
                                 "packets": packets})
    return checked(spec)


def single_echoes(sf, count, seed):
    """1.0 and an echo of 0.3 to 0.5 at 0.5 to 3 samples, any phase"""
    rng = np.random.default_rng([seed, sf])
    n_chips = 1 << sf
    trials = []
    for number in range(count):
        echo = rng.uniform(0.3, 0.5) * np.exp(2j * np.pi * rng.uniform())
        trials.append({"sf": sf, "det_log2k": 1 + number % 2, "gap": 48,
                       "lead_in": int(rng.integers(n_chips // 2, 3 * n_chips)),
                       "delay": rng.uniform(), "foff": rng.uniform(-0.2, 0.2) * n_chips,
                       "nsym": 2, "taps": [[0, 1.0, 0.0],
                                           [rng.uniform(0.5, 3.0), echo.real, echo.imag]]})
    return trials


def strong_echo(rng, sf, m, number, order="echo"):
    """1.0 and a path of 0.5 to 0.8 at any phase, 0.5 samples to the spread served at M
    apart, any timing fraction and an offset within 0.24 N. The weaker path is the later
    one in the echo order and the earlier one in the weak-first order."""
    n_chips = 1 << sf
    weak = rng.uniform(0.5, 0.8) * np.exp(2j * np.pi * rng.uniform())
    spread = rng.uniform(0.5, SERVED_SPREAD[m])
    taps = [[0, 1.0, 0.0], [spread, float(weak.real), float(weak.imag)]]
    if order == "weak-first":
        taps = [[0, float(weak.real), float(weak.imag)], [spread, 1.0, 0.0]]
    return {"sf": sf, "m": m, "det_log2k": 1 + number % 2, "gap": 48,
            "lead_in": int(rng.integers(n_chips // 2, 3 * n_chips)),
            "delay": rng.uniform(), "foff": rng.uniform(-0.24, 0.24) * n_chips,
            "phase": rng.uniform(), "nsym": 2, "taps": taps}


def order_seed(seed, order):
    """The echo order keeps the draws it had before the weak-first order was added"""
    return [seed] if order == "echo" else [seed, 1]


def strong_echoes(sf, m, count, seed, order="echo"):
    rng = np.random.default_rng(order_seed(seed, order) + [sf, m])
    return [strong_echo(rng, sf, m, number, order) for number in range(count)]


def strong_echo_case(name, seed, sf, channels, per_channel, order="echo"):
    """Top-level case of two-path packets of one order at one SF, the packets taking
    M = 64, 128 and 256 in turn over the channels. LLR_SHIFT 16 keeps the LLRs of M = 256
    in range."""
    rng = np.random.default_rng(order_seed(seed, order) + [sf])
    n_chips = 1 << sf
    # Search windows alone fill three quarters of the FFT's time. A transform below 256
    # points takes as long as one of 256, so SF 7 needs the longest gap.
    gap = -(-4 * channels * gen_case.job_cycles(sf) // (3 * n_chips * 8)) * 8
    # At SF12 the ring's slack beyond a window must also hold one longest job and a
    # quarter, or a window that waits behind its channel's own job is overwritten. The
    # staggered starts below keep the channels' jobs apart, so this bound is per channel.
    slack = RING_LEN - n_chips
    gap = max(gap, -(-5 * gen_case.job_cycles(sf) // (4 * slack * 8)) * 8)
    spec = {"name": name, "build": "default", "max_cycles": 0, "sink_ready_pct": 100,
            "seed": seed, "sf": sf, "gap": gap, "sync_word": SYNC_WORDS[sf], "par_thr": 160,
            "gain": 256, "llr_shift": 16, "amplitude": 1700000, "exact_channel": True,
            "tail": 2 * n_chips, "channels": []}
    for channel in range(channels):
        packets = []
        for number in range(per_channel):
            m = SUBCARRIERS[(channel * per_channel + number) % len(SUBCARRIERS)]
            trial = strong_echo(rng, sf, m, number, order)
            packet = {key: trial[key] for key in ("lead_in", "delay", "foff", "phase", "taps")}
            packet.update({"mod": "QPSK", "m": m, "nsym": 1, "offset_tolerance": OFFSET_BOUND})
            packets.append(packet)
        # The channels start N/channels samples apart, so that their search windows
        # become ready in turn. At SF12 the ring holds only N/2 samples beyond a
        # window, and the last of three windows ready at once would be overwritten.
        start = channel * (n_chips // channels) * gap + channel * gap // channels
        spec["channels"].append({"channel": channel, "det_log2k": 1 + channel % 2,
                                 "phase": start, "packets": packets})
    return checked(spec)


def checked(spec):
    """The spec with its max_cycles, once the strict model receives every packet as intended"""
    case = gen_case.Case(spec)
    problems = case.check_intent()
    if problems:
        raise ValueError("; ".join(problems))
    case.stim_lines()
    spec["max_cycles"] = -(-case.required_cycles // 100000) * 100000
    return spec


def spec_of(trial, seed):
    sf = trial["sf"]
    packet = {key: trial[key] for key in ("lead_in", "delay", "foff", "nsym", "taps")}
    packet.update({"mod": "QPSK", "m": trial.get("m", 64)})
    if "phase" in trial:
        packet["phase"] = trial["phase"]
    # A lost packet can be detected again on its own later chirps, which keeps the channel
    # out of SEARCH for several windows after the packet, so the tail is long
    return {"name": "sync_echo_study", "build": "default", "max_cycles": 1 << 40,
            "sink_ready_pct": 100, "seed": seed, "sf": sf, "gap": trial["gap"],
            "det_log2k": trial["det_log2k"], "sync_word": SYNC_WORDS[sf], "par_thr": 160,
            "gain": 256, "llr_shift": 15, "amplitude": 1700000, "tail": 12 * (1 << sf),
            "exact_channel": True, "model_strict": False, "packets": [packet]}


def outcome(receiver, bits, sent, n_chips):
    """A zero LLR at a notch of the channel is an erasure, only a wrong sign is an error.
    A packet received with f beyond OFFSET_BOUND counts apart."""
    good = [p for p in receiver.packets if p["good"]]
    if good:
        llrs = good[0].get("llrs", [])
        if len(llrs) != len(bits):
            return "other"
        values = np.concatenate(llrs)
        if np.any((values != 0) & ((values < 0) != (bits.reshape(-1) == 1))):
            return "bit errors"
        if offset_errors(receiver, sent, n_chips)[0] > OFFSET_BOUND:
            return "f off"
        return "received, zero LLRs" if np.any(values == 0) else "received"
    counters = receiver.counters
    if counters["header_error"]:
        return "header"
    if counters["sync_fail"]:
        return "sync word"
    return "other"


def offset_errors(receiver, sent, n_chips):
    """How far f and the header start of a received packet lie from what was sent"""
    good = [p for p in receiver.packets if p["good"]]
    if not good:
        return None
    boundary = gen_case.intended_boundary(sent, n_chips)
    return abs(good[0]["f"] - sent["foff"]), abs(good[0]["header_boundary"] - boundary)


def run_trial(arguments):
    """Outcomes of one packet for each flavour, whether strict refuses it, and the offset
    errors of the strict model"""
    trial, seed = arguments
    case = gen_case.Case(spec_of(trial, seed))
    session = case.sessions()[0]
    bits = session.sent[0]["bits"]
    errors = None
    results = {}
    for precision in (model.PRECISION_HARDWARE, model.PRECISION_DOUBLE):
        receiver = model.Receiver(trial["sf"], trial["det_log2k"], 160, *SYNC_WORDS[trial["sf"]],
                                  15, precision=precision, strict=False)
        receiver.run(session.ring)
        results[precision] = outcome(receiver, bits, session.sent[0], session.n_chips)
    try:
        strict = model.Receiver(trial["sf"], trial["det_log2k"], 160, *SYNC_WORDS[trial["sf"]],
                                15)
        strict.run(session.ring)
        results["strict"] = outcome(strict, bits, session.sent[0], session.n_chips)
        errors = offset_errors(strict, session.sent[0], session.n_chips)
    except model.MarginalDecision:
        results["strict"] = "refused"
    return trial, results, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--near", type=int, nargs=2, default=[200, 400], metavar=("SF7", "SF12"),
                        help="packets over near-equal paths")
    parser.add_argument("--echoes", type=int, nargs=3, default=[200, 100, 40],
                        metavar=("SF7", "SF9", "SF12"), help="packets with a single echo")
    parser.add_argument("--strong", type=int, nargs=3, default=[300, 300, 100],
                        metavar=("SF7", "SF8", "SF12"),
                        help="packets with an echo of 0.5 to 0.8, at each M")
    parser.add_argument("--weak-first", type=int, nargs=3, default=[300, 300, 100],
                        metavar=("SF7", "SF8", "SF12"),
                        help="packets whose first path is 0.5 to 0.8 of a later one, at each M")
    parser.add_argument("--seed", type=int, default=2700)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--show", action="store_true", help="print every packet's outcomes")
    parser.add_argument("--write-case", metavar="PATH",
                        help="write a top-level case on --seed or the first seed after it "
                        "instead")
    parser.add_argument("--case-set", choices=("near", "strong", "weak-first"), default="near",
                        help="near-path packets at SF7, or paths of 0.5 to 0.8 at --case-sf, "
                        "later (strong) or earlier (weak-first) than 1.0")
    parser.add_argument("--case-sf", type=int, choices=(7, 8, 12), default=7)
    parser.add_argument("--case-size", type=int, nargs=2, default=[4, 8],
                        metavar=("CHANNELS", "PACKETS"), help="channels and packets of each")
    parser.add_argument("--case-full", action="store_true",
                        help="mark the case full, so that it runs in test-top-full only")
    args = parser.parse_args()

    # The first seed from --seed on whose packets the strict model accepts and receives
    if args.write_case:
        path = pathlib.Path(args.write_case)
        for seed in range(args.seed, args.seed + 100):
            try:
                if args.case_set in ("strong", "weak-first"):
                    order = "echo" if args.case_set == "strong" else "weak-first"
                    spec = strong_echo_case(path.stem, seed, args.case_sf, *args.case_size,
                                            order)
                else:
                    spec = near_paths_case(path.stem, seed, *args.case_size)
            except (model.MarginalDecision, ValueError) as error:
                print(f"seed {seed}: {error}")
                continue
            command = (f"sync_echo_study.py --write-case {path.name} --case-set {args.case_set} "
                       f"--case-sf {args.case_sf} --case-size {args.case_size[0]} "
                       f"{args.case_size[1]} --seed {seed}"
                       f"{' --case-full' if args.case_full else ''}, do not edit")
            spec = {"name": spec["name"], "generated_by": command,
                    **{key: value for key, value in spec.items() if key != "name"}}
            if args.case_full:
                spec["full"] = True
            path.write_text(json.dumps(spec, indent=2) + "\n")
            print(f"seed {seed}: written to {path}, max_cycles {spec['max_cycles']}")
            return 0
        return 1

    groups = [("report channel", report_channel()),
              ("near paths SF7, quarter turn", near_paths(args.near[0], args.seed, True)),
              ("near paths SF7, any phase", near_paths(args.near[0], args.seed, False)),
              ("near paths SF12, any phase", near_paths(args.near[1], args.seed, False, 12))]
    for sf, count in zip((7, 9, 12), args.echoes):
        groups.append((f"single echo SF{sf}", single_echoes(sf, count, args.seed)))
    for sf, count in zip((7, 8, 12), args.strong):
        for m in SUBCARRIERS:
            groups.append((f"echo of 0.5 to 0.8 SF{sf} M{m}", strong_echoes(sf, m, count,
                                                                             args.seed)))
    for sf, count in zip((7, 8, 12), args.weak_first):
        for m in SUBCARRIERS:
            groups.append((f"weaker first path of 0.5 to 0.8 SF{sf} M{m}",
                           strong_echoes(sf, m, count, args.seed, "weak-first")))
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        for name, trials in groups:
            if not trials:
                continue
            jobs = [(trial, args.seed + number) for number, trial in enumerate(trials)]
            tallies = collections.defaultdict(collections.Counter)
            largest = [0.0, 0.0]
            beyond = 0
            for trial, results, errors in pool.map(run_trial, jobs):
                for key, value in results.items():
                    tallies[key][value] += 1
                if errors:
                    largest = [max(pair) for pair in zip(largest, errors)]
                    beyond += max(errors) > OFFSET_BOUND
                missed = set(results.values()) - {"received", "received, zero LLRs", "refused"}
                if args.show or missed:
                    print(f"  {name}: {trial} {results}", flush=True)
            print(f"{name}, {len(trials)} packets")
            for key in sorted(tallies):
                counts = ", ".join(f"{tallies[key][value]} {value}"
                                   for value in OUTCOMES + ("refused",) if tallies[key][value])
                print(f"  {key}: {counts}")
            print(f"  strict, received: f up to {largest[0]:.3f} bin and header start up to "
                  f"{largest[1]:.3f} sample off, {beyond} beyond {OFFSET_BOUND}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
