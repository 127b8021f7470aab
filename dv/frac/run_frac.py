#!/usr/bin/env python3
"""Fractional offset targets on the RTL: bias, RMS error of F and detection probability."""

import argparse
import concurrent.futures
import math
import multiprocessing
import os
import pathlib
import re
import subprocess
import sys
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
# The testbench build has its own folder, so that test-top can build beside it.
os.environ.setdefault("VRX_TB_BUILD", str(ROOT / "build" / "frac"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import numpy as np  # noqa: E402

import gen_case  # noqa: E402
import run_top  # noqa: E402
import vrx_channel as channel  # noqa: E402
import vrx_model as model  # noqa: E402
import vrx_tx as tx  # noqa: E402

BUILD_DIR = pathlib.Path(os.environ["VRX_TB_BUILD"]).resolve()
SIM_TIMEOUT_S = 4 * 3600

# Targets of the requirements
BIAS_TARGET = 0.02
RMS_TOLERANCE = 0.10
PD_MARGIN_DB = 0.5
PD_LEVEL = 0.9

METADATA = re.compile(r"^METADATA ch=(\d) seq=(\d+) header=([0-9a-f]+) F=(-?\d+) T=(-?\d+) "
                      r"start=(-?\d+) rssi=(-?\d+) snr=(-?\d+)$")
READ = re.compile(r"read register 0x([0-9a-f]{3}) = 0x([0-9a-f]{8})")
VERDICT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?:: (.*))?$")

AMPLITUDE = 1 << 21
CHANNELS = 8
RING_LEN = 6144
# Payload of every packet: the shortest, one BPSK symbol at M = 64
PAYLOAD = {"mod": "BPSK", "m": 64, "nsym": 1}
Q8 = 256.0
# Channels at each of the three RMS SNRs, lowest first. At the highest SNR the
# error of F is only a few steps of its 2^-8-bin rounding, which the
# double-precision model does not round, so the paired ratio there spreads
# most from packet to packet and gets half of the channels.
RMS_CHANNELS = (2, 2, 4)


# Stimulus

def lead_in(rng, n_chips):
    """Noise or silence before a packet, so that its boundary falls anywhere on the grid."""
    return int(rng.integers(n_chips // 2, 3 * n_chips // 2))


def amplitude_for(snr_db):
    """Input scale that keeps signal plus noise near a quarter of full scale in the ring."""
    if snr_db is None:
        return AMPLITUDE
    return int(AMPLITUDE / math.sqrt(1 + 10.0 ** (-snr_db / 10)))


def gap_for(sf):
    """Cycles per sample of each of eight channels, as fast as the FFT and the ring allow.

    The FFT is kept below 80% busy, and every window must wait less than the ring's slack
    behind one job of each channel, with a quarter to spare. At SF12 the ring sets the gap.
    """
    n_chips = 1 << sf
    longest = 2 * n_chips * (sf + 2) + 24 * sf + 64 + -(-4 * n_chips // 7)
    throughput = CHANNELS * 2 * (sf + 2) / 0.8
    latency = 1.25 * CHANNELS * longest / (RING_LEN - n_chips)
    return int(math.ceil(max(throughput, latency)))


def case_spec(name, sf, channels, seed):
    n_chips = 1 << sf
    return {"name": name, "build": "default", "max_cycles": 0, "sink_ready_pct": 100,
            "seed": seed, "sf": sf, "gap": gap_for(sf), "sync_word": [16, 32], "par_thr": 160,
            "gain": 256, "llr_shift": 15, "nco_freq": 0, "amplitude": AMPLITUDE,
            "tail": 3 * n_chips + 200, "model_strict": False, "channels": channels}


def bias_points(count):
    """count pairs (f, delay) with f = 1 + i/64 and the delay fractions in another order.

    Every step of 1/64 of either appears once when count is 64. Fewer points take every
    (64/count)-th step.
    """
    stride = 64 // count
    points = []
    for index in range(count):
        step = index * stride
        points.append((1 + step / 64, ((step * 27) % 64) / 64))
    return points


def bias_case(sf, count, seed, part=0, parts=1):
    """Part part of parts takes every parts-th point, so that long sweeps can run side by side."""
    rng = np.random.default_rng([seed, part])
    points = bias_points(count)[part::parts]
    per_channel = -(-len(points) // CHANNELS)
    channels = []
    for number in range(CHANNELS):
        mine = points[number * per_channel:(number + 1) * per_channel]
        if not mine:
            continue
        packets = [dict(PAYLOAD, lead_in=lead_in(rng, 1 << sf), delay=delay, foff=f)
                   for f, delay in mine]
        channels.append({"channel": number, "packets": packets})
    name = f"bias_sf{sf}" if parts == 1 else f"bias_sf{sf}_part{part}"
    return case_spec(name, sf, channels, seed)


def noisy_packets(rng, sf, count, snr_db, level_db=0.0):
    n_chips = 1 << sf
    return [dict(PAYLOAD, lead_in=lead_in(rng, n_chips), delay=float(rng.uniform()),
                 foff=float(rng.uniform(-4, 4)), level_db=level_db)
            for _ in range(count)]


def rms_snr_of_channel(snrs):
    """SNR of each channel: RMS_CHANNELS channels at each SNR, in order."""
    assert len(snrs) == len(RMS_CHANNELS) and sum(RMS_CHANNELS) == CHANNELS
    return [snr for snr, count in zip(snrs, RMS_CHANNELS) for _ in range(count)]


def rms_case(sf, snrs, per_channel, seed, part=0):
    """RMS_CHANNELS channels at each SNR, per_channel packets on each."""
    rng = np.random.default_rng(seed if part == 0 else [seed, part])
    channels = []
    for number, snr_db in enumerate(rms_snr_of_channel(snrs)):
        channels.append({"channel": number, "snr_db": snr_db, "amplitude": amplitude_for(snr_db),
                         "packets": noisy_packets(rng, sf, per_channel, snr_db)})
    name = f"rms_sf{sf}" if part == 0 else f"rms_sf{sf}_part{part}"
    return case_spec(name, sf, channels, seed)


def pd_case(sf, snr_db, seed, part, level_db=0.0):
    """One packet per channel, so that CH_DETECT above zero marks a detected packet.

    A preamble can be found a second time, by a search window that falls on its
    sync word or on a later preamble chirp, so with more packets per channel the
    count is not a count of packets.
    """
    rng = np.random.default_rng([seed, part])
    channels = [{"channel": number, "snr_db": snr_db, "amplitude": amplitude_for(snr_db),
                 "packets": noisy_packets(rng, sf, 1, snr_db, level_db)}
                for number in range(CHANNELS)]
    return case_spec(f"pd_sf{sf}_part{part}", sf, channels, seed)


# Simulation

def stim_lines(case):
    """The case's stimulus with the channel checks turned into plain reads.

    The noisy runs leave counters and state to chance, so every channel register and
    IRQ_RAW is read with a zero mask and its value taken from the log. The run waits
    for the last packet before it reads them.
    """
    lines = []
    streaming = False
    for line in case.stim_lines():
        fields = line.split()
        if fields[0] == "S":
            streaming = True
        elif fields[0] == "R" and streaming:
            address = int(fields[1], 16)
            if address >= gen_case.CH_BASE or address == gen_case.REG_IRQ_RAW:
                line = f"R {fields[1]} {fields[2]} 00000000"
        elif fields[0] == "F":
            lines.append(f"C {fields[1]}")
        lines.append(line)
    return lines


def simulate(name, case):
    """Run one case on the testbench, returning the log text and an error or None."""
    out = BUILD_DIR / "frac" / name
    out.mkdir(parents=True, exist_ok=True)
    stim = stim_lines(case)
    (out / "stim.txt").write_text("\n".join(stim) + "\n")
    # Every burst is tolerated, and the offsets are judged here from the METADATA lines.
    (out / "expect.txt").write_text("".join(f"D {plan.number} 1000000\n" for plan in case.plans))
    seed = zlib.crc32(name.encode()) % 1000000 + 1
    cycles = 2 * case.required_cycles
    cmd = [str(BUILD_DIR / "default" / "obj" / "vrx_tb"), "+test=case", f"+case_dir={out}",
           f"+case_name={name}", f"+max_cycles={cycles}", "+sink_ready_pct=100",
           f"+sink_seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           "+verbose", "+report_metadata"]
    try:
        sim = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                             timeout=SIM_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "", f"wall-clock time-out after {SIM_TIMEOUT_S} s"
    text = sim.stdout + sim.stderr
    (out / "sim.log").write_text(" ".join(cmd) + "\n" + text)
    verdicts = [VERDICT.match(line) for line in sim.stdout.splitlines()]
    verdicts = [match for match in verdicts if match]
    if not verdicts:
        return text, "no verdict line: " + run_top.last_error(text, f"exit status {sim.returncode}")
    if verdicts[0].group(1) == "FAILED":
        return text, verdicts[0].group(3) or "no reason given"
    if sim.returncode != 0:
        return text, f"exit status {sim.returncode} after TEST PASSED"
    return text, None


def metadata(text):
    """Metadata bursts of the log by channel: header, F and T in 2^-8, start in 2^-8 sample."""
    found = {}
    for line in text.splitlines():
        match = METADATA.match(line.strip())
        if match:
            found.setdefault(int(match.group(1)), []).append({
                "header": int(match.group(3), 16), "f": int(match.group(4)),
                "t": int(match.group(5)), "start": int(match.group(6))})
    return found


def register_reads(text):
    values = {}
    for match in READ.finditer(text):
        values[int(match.group(1), 16)] = int(match.group(2), 16)
    return values


# Matching received packets to sent ones

def double_receiver(session):
    plan = session.plan
    receiver = model.Receiver(session.sf, gen_case.DET_LOG2K, plan.par_thr, plan.s1, plan.s2,
                              plan.llr_shift, plan.index_start, plan.bw, plan.number,
                              plan.cap_k, plan.cap_thr, precision=model.PRECISION_DOUBLE,
                              strict=False)
    receiver.run(session.ring)
    return receiver


def nearest_sent(session, boundary):
    """The sent packet whose first header boundary lies within N/4 of boundary, or None."""
    for sent in session.sent:
        if abs(gen_case.intended_boundary(sent, session.n_chips) - boundary) < session.n_chips / 4:
            return sent
    return None


def by_packet(session, records):
    """Map sent packet numbers to received records that carry a header boundary."""
    found = {}
    for record in records:
        sent = nearest_sent(session, record["boundary"])
        if sent is not None and record["header"] == sent["header"] & 0x3FFFFFF:
            found[sent["number"]] = record
    return found


def model_records(receiver):
    return [{"boundary": p["header_boundary"], "header": p["header"] & 0x3FFFFFF,
             "f": p["f"], "f_report": p.get("f_report"), "t_report": p.get("t_report")}
            for p in receiver.packets if p["good"]]


def rtl_records(bursts):
    return [{"boundary": burst["start"] / Q8, "header": burst["header"], "f": burst["f"] / Q8,
             "f_code": burst["f"], "t_code": burst["t"], "start": burst["start"]}
            for burst in bursts]


# Experiments

class Result:
    def __init__(self, name):
        self.name = name
        self.lines = []
        self.failures = []

    def note(self, text):
        self.lines.append(text)

    def fail(self, text):
        self.failures.append(text)


# Simulations and model runs go to a pool of processes, jobs at a time, and the
# experiments that wait on them are threads.
WORKERS = None


def holding_slot(function, *arguments):
    with run_top.simulation_slot():
        return function(*arguments)


def in_workers(calls):
    futures = [WORKERS.submit(holding_slot, function, *arguments) for function, arguments in calls]
    return [future.result() for future in futures]


def in_worker(function, *arguments):
    return in_workers([(function, arguments)])[0]


def run_bias(sf, count, seed, part=0, parts=1):
    return in_worker(bias_experiment, sf, count, seed, part, parts)


def bias_experiment(sf, count, seed, part, parts):
    """Noise-free sweep of f and of the timing fraction against the 0.02 bin target."""
    result = Result(f"bias SF{sf}" if parts == 1 else f"bias SF{sf} part {part + 1} of {parts}")
    case = gen_case.Case(bias_case(sf, count, seed, part, parts))
    text, error = simulate(case.name, case)
    if error:
        result.fail(f"simulation: {error}")
    received = metadata(text)
    worst = worst_timing = 0.0
    worst_model = worst_model_timing = 0.0
    measured = 0
    for plan in case.plans:
        session = plan.sessions[0]
        rtl = by_packet(session, rtl_records(received.get(plan.number, [])))
        hardware = by_packet(session, model_records(session.receiver))
        for sent in session.sent:
            label = f"ch {plan.number} f {sent['foff']:.6f} delay {sent['delay']:.6f}"
            got = rtl.get(sent["number"])
            if got is None:
                result.fail(f"{label}: no metadata with the sent header near the sent header start")
                continue
            measured += 1
            error_f = got["f"] - sent["foff"]
            worst = max(worst, abs(error_f))
            if abs(error_f) > BIAS_TARGET:
                result.fail(f"{label}: F {got['f']:.4f}, bias {error_f:+.4f} bin")
            # The timing fraction is judged by the header start that OFFSET gives.
            boundary = gen_case.intended_boundary(sent, session.n_chips)
            error_t = got["boundary"] - boundary
            worst_timing = max(worst_timing, abs(error_t))
            if abs(error_t) > BIAS_TARGET:
                result.fail(f"{label}: header start {got['boundary']:.4f}, sent {boundary:.4f}, "
                            f"bias {error_t:+.4f} sample")
            expected = hardware.get(sent["number"])
            if expected is None:
                result.fail(f"{label}: the model lost this packet")
                continue
            worst_model = max(worst_model, abs(expected["f"] - sent["foff"]))
            worst_model_timing = max(worst_model_timing, abs(expected["boundary"] - boundary))
            for key, name in (("f_code", "F"), ("t_code", "T")):
                want = expected[name.lower() + "_report"]
                if abs(got[key] - want) > gen_case.OFFSET_TOLERANCE:
                    result.fail(f"{label}: {name} {got[key]} against the model's {want} "
                                f"(2^-8 units, tolerance {gen_case.OFFSET_TOLERANCE})")
    sent = sum(len(plan.sessions[0].sent) for plan in case.plans)
    result.note(f"worst |F - f| {worst:.4f} bin and worst header start error "
                f"{worst_timing:.4f} sample over {measured} of {sent} packets "
                f"(target {BIAS_TARGET}); model {worst_model:.4f} and {worst_model_timing:.4f}")
    return result


def model_edge_bias(sf, step, seed):
    """Worst noise-free bias of the double-precision model over the whole +-B/4 range."""
    rng = np.random.default_rng(seed)
    n_chips = 1 << sf
    quarter = n_chips // 4
    bands = {}
    lost = 0
    for f in np.arange(-quarter, quarter + step / 2, step):
        delay = float(rng.uniform())
        ring = packet_ring(rng, sf, float(f), delay, None, lead_in(rng, n_chips), full=True)
        receiver = model.Receiver(sf, gen_case.DET_LOG2K, precision=model.PRECISION_DOUBLE,
                                  strict=False)
        receiver.run(ring)
        good = [p for p in receiver.packets if p["good"]]
        if not good:
            lost += 1
            continue
        band = min(int(abs(f) // 8) * 8, quarter - 8)
        bands[band] = max(bands.get(band, 0.0), abs(good[0]["f"] - f))
    return bands, lost


def fixed_delay(x, delay):
    """channel.resample without a clock offset, as one convolution with its kernel."""
    if delay == 0:
        return x.copy()
    half = channel.SINC_HALF_LENGTH
    offsets = np.arange(-half, half + 1)
    kernel = np.sinc(offsets - (1.0 - delay)) * np.kaiser(2 * half + 1, 8.0)
    count = int(np.floor(len(x) + delay))
    return np.convolve(x, kernel[::-1])[half - 1:half - 1 + count]


def packet_ring(rng, sf, foff, delay, snr_db, lead, full=False):
    """Ring samples of one packet (its first 14 N samples unless full) after lead samples."""
    n_chips = 1 << sf
    bits = tx.random_payload(rng, 64, tx.MOD_BPSK, 1)
    wave, _ = tx.packet(sf, 16, 32, tx.MOD_BPSK, 64, bits)
    if not full:
        wave = wave[:14 * n_chips]
    wave = fixed_delay(wave, delay)
    wave = channel.frequency_offset(wave, foff, n_chips, phase=rng.uniform())
    stream = np.zeros(lead + len(wave) + 2 * n_chips, dtype=np.complex128)
    stream[lead:lead + len(wave)] = wave
    if snr_db is not None:
        stream += channel.awgn(rng, len(stream), channel.noise_power(1.0, snr_db))
    x_i, x_q = channel.to_int24(stream, amplitude_for(snr_db))
    y_i, y_q, _ = model.ingest(x_i, x_q, 0, 256)
    return y_i.astype(np.float64) + 1j * y_q.astype(np.float64)


def model_pd(sf, snr_db, trials, seed):
    """Share of trials in which the double-precision model detects the preamble.

    Every SNR draws the same packets and noise, so that the bisection sees a curve that
    only rises with the SNR.
    """
    rng = np.random.default_rng(seed)
    n_chips = 1 << sf
    detected = 0
    for _ in range(trials):
        ring = packet_ring(rng, sf, float(rng.uniform(-4, 4)), float(rng.uniform()), snr_db,
                           lead_in(rng, n_chips))
        receiver = model.Receiver(sf, gen_case.DET_LOG2K, precision=model.PRECISION_DOUBLE,
                                  strict=False)
        receiver.run(ring)
        detected += receiver.counters["detect"] > 0
    return detected / trials


def model_snr90(sf, trials, seed):
    """SNR at which the model detects 90% of the preambles, by bisection to 0.1 dB."""
    # PAR threshold 10 over N bins puts the edge near SNR = 10 log10(N / 10) below zero.
    centre = -10 * math.log10((1 << sf) / 10.0)
    low, high = centre, centre + 10.0
    while high - low > 0.1:
        middle = (low + high) / 2
        if model_pd(sf, middle, trials, seed) >= PD_LEVEL:
            high = middle
        else:
            low = middle
    return round(high, 1)


def rms_part(sf, snrs, per_channel, seed, part):
    """Errors of F on the RTL and on the double-precision model, by SNR, for one simulation."""
    case = gen_case.Case(rms_case(sf, snrs, per_channel, seed, part))
    text, error = simulate(case.name, case)
    received = metadata(text)
    errors = {snr: ([], []) for snr in snrs}
    sent = dict.fromkeys(snrs, 0)
    for plan in case.plans:
        session = plan.sessions[0]
        sent[plan.snr_db] += len(session.sent)
        rtl = by_packet(session, rtl_records(received.get(plan.number, [])))
        double = by_packet(session, model_records(double_receiver(session)))
        for packet in session.sent:
            if packet["number"] in rtl and packet["number"] in double:
                errors[plan.snr_db][0].append(rtl[packet["number"]]["f"] - packet["foff"])
                errors[plan.snr_db][1].append(double[packet["number"]]["f"] - packet["foff"])
    return errors, sent, error and f"{case.name}: simulation: {error}"


def run_rms(sf, snrs, per_channel, seed, parts=1):
    """RMS error of F on the RTL against the double-precision model, same packets and noise."""
    result = Result(f"RMS SF{sf}")
    errors = {snr: ([], []) for snr in snrs}
    sent = dict.fromkeys(snrs, 0)
    for part_errors, part_sent, error in in_workers(
            [(rms_part, (sf, snrs, per_channel, seed, part)) for part in range(parts)]):
        if error:
            result.fail(error)
        for snr in snrs:
            errors[snr][0].extend(part_errors[snr][0])
            errors[snr][1].extend(part_errors[snr][1])
            sent[snr] += part_sent[snr]
    for snr in snrs:
        rtl_errors, model_errors = errors[snr]
        count = len(rtl_errors)
        if count < sent[snr] // 2:
            result.fail(f"SNR {snr:.1f} dB: only {count} of {sent[snr]} packets received by both")
        if count == 0:
            continue
        rtl_rms = math.sqrt(np.mean(np.square(rtl_errors)))
        model_rms = math.sqrt(np.mean(np.square(model_errors)))
        ratio = rtl_rms / model_rms if model_rms > 0 else math.inf
        result.note(f"SNR {snr:5.1f} dB: RMS {rtl_rms:.4f} bin, model {model_rms:.4f} bin, "
                    f"ratio {ratio:.3f} over {count} packets")
        if abs(ratio - 1) > RMS_TOLERANCE:
            result.fail(f"SNR {snr:.1f} dB: RMS {rtl_rms:.4f} is not within "
                        f"{100 * RMS_TOLERANCE:.0f}% of the model's {model_rms:.4f}")
    return result


def clopper_pearson(successes, trials, confidence=0.95):
    """Exact binomial interval, by bisection on the binomial tail sums."""
    def tail_at_least(p):
        return sum(math.comb(trials, k) * p ** k * (1 - p) ** (trials - k)
                   for k in range(successes, trials + 1))

    def tail_at_most(p):
        return sum(math.comb(trials, k) * p ** k * (1 - p) ** (trials - k)
                   for k in range(0, successes + 1))

    def solve(function, target, rising):
        low, high = 0.0, 1.0
        for _ in range(60):
            middle = (low + high) / 2
            if (function(middle) < target) == rising:
                low = middle
            else:
                high = middle
        return (low + high) / 2

    alpha = 1 - confidence
    lower = 0.0 if successes == 0 else solve(tail_at_least, alpha / 2, True)
    upper = 1.0 if successes == trials else solve(tail_at_most, alpha / 2, False)
    return lower, upper


def detected(counts):
    """Channels of a one-packet-per-channel case whose preamble was found at least once."""
    return sum(1 for count in counts if count > 0)


def pd_part(sf, snr, seed, part):
    """Packets detected by the RTL, and by the model at -0.5, 0 and +0.5 dB on the same noise."""
    case = gen_case.Case(pd_case(sf, snr, seed, part))
    text, error = simulate(case.name, case)
    problems = [f"{case.name}: simulation: {error}"] if error else []
    reads = register_reads(text)
    counts = []
    for plan in case.plans:
        address = gen_case.register_address(plan.number, gen_case.CH_DETECT)
        if address not in reads:
            problems.append(f"{case.name} ch {plan.number}: CH_DETECT was not read")
            continue
        counts.append(reads[address])
    band = []
    for level_db in (-PD_MARGIN_DB, 0.0, PD_MARGIN_DB):
        level_case = gen_case.Case(pd_case(sf, snr, seed, part, level_db))
        band.append(detected(double_receiver(plan.sessions[0]).counters["detect"]
                             for plan in level_case.plans))
    return detected(counts), len(case.plans), band, problems


def run_pd(sf, parts, seed, model_trials):
    """Packets detected by the RTL at the model's 90% SNR, between the model's counts at
    -0.5 and +0.5 dB on the same noise."""
    result = Result(f"Pd SF{sf}")
    snr = in_worker(model_snr90, sf, model_trials, seed)
    rtl = trials = 0
    band = [0, 0, 0]
    for part_rtl, part_trials, part_band, problems in in_workers(
            [(pd_part, (sf, snr, seed, part)) for part in range(parts)]):
        rtl += part_rtl
        trials += part_trials
        band = [total + count for total, count in zip(band, part_band)]
        for problem in problems:
            result.fail(problem)
    low, high = clopper_pearson(rtl, trials)
    result.note(f"SNR {snr:.1f} dB (model 90% point over {model_trials} trials per step): "
                f"RTL {rtl} of {trials} packets detected, Pd {rtl / trials:.3f} "
                f"(95% interval {low:.3f} to {high:.3f}); model on the same noise "
                f"{band[0]} at -0.5 dB, {band[1]} at 0 dB, {band[2]} at +0.5 dB")
    # A packet detected at one level can be missed at a higher one on the same noise,
    # so the band runs from the least to the most of the three.
    if not min(band) <= rtl <= max(band):
        result.fail(f"{rtl} detections lie outside the model's {min(band)} to {max(band)}")
    return result


# Plans

def rms_snrs(sf):
    """Three SNRs from just above the 90% detection point to 10 dB above it."""
    centre = -10 * math.log10((1 << sf) / 10.0)
    return [round(centre + offset, 1) for offset in (6.0, 10.0, 16.0)]


def reduced_plan():
    """Bias at SF7 on 16 points and SF8 on 8, RMS (6, 6 and 12 packets) and Pd (64 trials) at SF7 and SF8."""
    return [
        (run_pd, (8, 8, 803, 200)),
        (run_pd, (7, 8, 703, 200)),
        (run_rms, (8, rms_snrs(8), 3, 802)),
        (run_rms, (7, rms_snrs(7), 3, 702)),
        (run_bias, (8, 8, 801)),
        (run_bias, (7, 16, 701)),
    ]


# Bias points of the full run, split into simulations that can run side by side
FULL_BIAS = {7: 64, 8: 64, 9: 64, 10: 64, 11: 64, 12: 64}
FULL_BIAS_PARTS = {7: 1, 8: 1, 9: 1, 10: 1, 11: 2, 12: 4}
# Packets per channel and simulations of the RMS runs, and simulations of the detection
# runs (eight packets each). SF11 and SF12 take fewer packets per simulation, because one
# SF12 packet alone costs about 55 million cycles at the ring-limited input rate.
FULL_RMS = {7: (8, 1), 8: (8, 1), 9: (8, 1), 10: (4, 1), 11: (2, 2), 12: (1, 4)}
FULL_PD = {7: 25, 8: 25, 9: 25, 10: 12, 11: 8, 12: 8}


def full_plan():
    plan = []
    for sf in range(7, 13):
        parts = FULL_BIAS_PARTS[sf]
        for part in range(parts):
            plan.append((run_bias, (sf, FULL_BIAS[sf], 700 + 100 * sf, part, parts)))
        per_channel, rms_parts = FULL_RMS[sf]
        plan.append((run_rms, (sf, rms_snrs(sf), per_channel, 702 + 100 * sf, rms_parts)))
        plan.append((run_pd, (sf, FULL_PD[sf], 703 + 100 * sf, 400)))
    # Longest runs first, so that they do not finish alone at the end
    plan.sort(key=lambda item: -item[1][0])
    return plan


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--full", action="store_true", help="every SF with the full statistics")
    parser.add_argument("--jobs", type=int, default=2, help="simulations at once")
    parser.add_argument("--no-build", action="store_true",
                        help="reuse the testbench already built in the build folder")
    parser.add_argument("--only", help="run the experiments whose name contains this text")
    args = parser.parse_args()
    start = time.monotonic()

    plan = full_plan() if args.full else reduced_plan()
    if args.only:
        plan = [item for item in plan
                if args.only in f"{item[0].__name__[4:]} SF{item[1][0]}".lower()]
    if not plan:
        print("no experiment selected")
        print("0 passed, 1 failed")
        return 1

    if not args.no_build:
        error = run_top.build("default", max(1, args.jobs), run_top.RTL_LIST)
        print(f"build default: {error or 'built'}", flush=True)
        if error:
            print(f"0 passed, {len(plan)} failed")
            return 1

    global WORKERS
    # Spawned rather than forked, because the experiments are threads by then
    WORKERS = concurrent.futures.ProcessPoolExecutor(
        max_workers=max(1, args.jobs), mp_context=multiprocessing.get_context("spawn"))
    passed = failed = 0
    with WORKERS, concurrent.futures.ThreadPoolExecutor(max_workers=len(plan)) as pool:
        futures = [pool.submit(function, *arguments) for function, arguments in plan]
        for future in futures:
            try:
                result = future.result()
            except Exception as error:  # noqa: BLE001
                # A crash of one experiment fails it and leaves the others to report.
                failed += 1
                print(f"FAIL {type(error).__name__}: {error}", flush=True)
                continue
            for line in result.lines:
                print(f"{result.name}: {line}")
            if result.failures:
                failed += 1
                print(f"FAIL {result.name}: {len(result.failures)} problems")
                for line in result.failures[:20]:
                    print(f"  {line}")
            else:
                passed += 1
                print(f"PASS {result.name}", flush=True)

    if args.full:
        bands, lost = model_edge_bias(7, 0.25, 709)
        worst = ", ".join(f"|f| {band}-{band + 8}: {value:.3f}" for band, value in sorted(bands.items()))
        print(f"model, SF7 over +-B/4 in steps of 0.25 bin (noise-free, random timing "
              f"fraction, figure only): worst |F - f| by band {worst}; {lost} packets lost")
    print(f"wall time {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
