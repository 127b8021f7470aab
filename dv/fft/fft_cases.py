#!/usr/bin/env python3
"""Input cases and result check for the FFT engine testbench."""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

RING_LEN = 6144
NUM_CHANNELS = 8
FULL_SCALE = 2.0**14 * math.sqrt(2.0)
BIG = 2**13
EXP_MARGIN = 8

JOB_TYPES = 5
MODE_ROTATE, MODE_UP, MODE_DOWN = range(3)
SIGMA = {MODE_ROTATE: 0, MODE_UP: -1, MODE_DOWN: 1}

READ_NATURAL, READ_REVERSE = range(2)


# Spec arithmetic


def generator_phase(mode, log2n, freq, phase, n):
    """Phase words of samples n, exact in integers modulo 2^32."""
    sigma = SIGMA[mode]
    n = np.asarray(n, dtype=np.int64)
    quad = (n * n) * (1 << (31 - log2n)) - n * (1 << 31)
    nu = freq - (1 << 32) if freq >= (1 << 31) else freq
    return (sigma * quad + nu * n + phase) % (1 << 32)


def quarter_table():
    i = np.arange(1024)
    return np.floor(32767 * np.sin(2 * np.pi * i / 4096) + 0.5).astype(np.int64)


TABLE = quarter_table()


def table_sin(index):
    index = np.asarray(index) % 4096
    quadrant = index >> 10
    offset = index & 1023
    value = np.where(quadrant % 2 == 0, TABLE[offset], TABLE[(1024 - offset) % 1024])
    value = np.where((quadrant % 2 == 1) & (offset == 0), 32767, value)
    return np.where(quadrant >= 2, -value, value)


def round_half_up(value):
    return np.floor(value + 0.5)


def bit_reverse(values, bits):
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def bfp_model(samples, job):
    """Stage outputs and exponent by the block floating point rule.

    Stage 1 follows the load formula exactly. Later stages use table
    twiddles in float64 with half-up rounding. Each scale decision also
    reports its distance from the 2^13 threshold.
    """
    log2n = job["log2n"]
    size = 1 << log2n
    half = size // 2
    n = np.arange(size)
    index = ((generator_phase(job["mode"], log2n, job["freq"], job["phase"], n) + (1 << 19)) >> 20) % 4096
    g = table_sin(index + 1024) + 1j * table_sin(index)
    product = samples * g
    u = product[:half] + product[half:]
    v = product[:half] - product[half:]
    words = np.zeros(size, dtype=complex)
    rev = bit_reverse(np.arange(half), log2n)
    words[rev] = round_half_up(u.real / 2048) + 1j * round_half_up(u.imag / 2048)
    words[rev + 1] = round_half_up(v.real / 2048) + 1j * round_half_up(v.imag / 2048)
    history = [words.copy()]
    exponent = 0
    margin = math.inf
    for stage in range(2, log2n + 1):
        peak = max(np.abs(words.real).max(), np.abs(words.imag).max())
        margin = min(margin, abs(peak - BIG))
        scale = peak >= BIG
        exponent += int(scale)
        span = 1 << (stage - 1)
        j = np.arange(span)
        tw_index = j * (4096 >> stage)
        w = (table_sin(tw_index + 1024) - 1j * table_sin(tw_index)) / 32768.0
        blocks = words.reshape(-1, 2 * span)
        a = blocks[:, :span]
        t = blocks[:, span:] * w
        top = a + t
        bottom = a - t
        divisor = 2.0 if scale else 1.0
        blocks = np.concatenate([top, bottom], axis=1) / divisor
        words = round_half_up(blocks.real) + 1j * round_half_up(blocks.imag)
        words = words.reshape(-1)
        history.append(words.copy())
    return history, exponent, margin


def reference(samples, job):
    n = np.arange(1 << job["log2n"])
    phi = generator_phase(job["mode"], job["log2n"], job["freq"], job["phase"], n)
    g = np.exp(2j * np.pi * phi.astype(np.float64) / 2.0**32)
    return np.fft.fft(samples * g)


def cycle_bound(log2n):
    size = 1 << log2n
    return 4 * size + 2 * size * (log2n - 1) + 24 * log2n + 64


def error_bound(log2n, exponent):
    return math.sqrt(log2n) * (1 + 2.0 ** ((log2n - 1 - exponent) / 2))


# Case construction


def quantize(values):
    re = np.clip(np.round(values.real), -512, 511).astype(np.int64)
    im = np.clip(np.round(values.imag), -512, 511).astype(np.int64)
    return re + 1j * im


def ring_words(samples):
    re = samples.real.astype(np.int64) & 0x3FF
    im = samples.imag.astype(np.int64) & 0x3FF
    return (im << 10) | re


def base_chirp(size):
    n = np.arange(size)
    return np.exp(2j * np.pi * (n * n / (2.0 * size) - n / 2.0))


class CaseSet:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.jobs = []

    def add(self, name, log2n, samples, mode=MODE_ROTATE, freq=0, phase=0, **extra):
        job = {
            "name": name,
            "log2n": log2n,
            "mode": mode,
            "freq": freq % (1 << 32),
            "phase": phase % (1 << 32),
            "channel": int(self.rng.integers(NUM_CHANNELS)),
            "type": int(self.rng.integers(JOB_TYPES)),
            "slot": int(self.rng.integers(RING_LEN)),
            "start": int(self.rng.integers(3 << 30)),
            "abort_after": 0,
            "reset_after": 0,
            "stall_permille": int(self.rng.choice([0, 100, 125, 300])),
            "read_order": READ_NATURAL,
            "read_gap_permille": int(self.rng.choice([0, 0, 200])),
            "expect_peak": None,
            "check_exponent": True,
            "expect_exponent": None,
        }
        job.update(extra)
        job["samples"] = samples
        self.jobs.append(job)
        return job

    def noise(self, size, amplitude):
        values = self.rng.normal(0, amplitude, size) + 1j * self.rng.normal(0, amplitude, size)
        return quantize(values)

    def tone(self, size, amplitude, bins, phase=0.0):
        n = np.arange(size)
        return quantize(amplitude * np.exp(2j * np.pi * (bins * n / size + phase)))

    def chirp(self, size, amplitude, shift, offset, down=False):
        c = base_chirp(size)
        if down:
            c = np.conj(c)
        n = np.arange(size)
        return quantize(amplitude * c * np.exp(2j * np.pi * (shift + offset) * n / size))


def review_case(cases):
    """Largest stage-5 word written by the last butterfly at L = 64.

    Even samples carry bin 15 of the 32-point sub-transform at 0.3 of the
    odd samples' amplitude, so word 15 and word 47 hold the only large
    values after stage 5, and word 47 is written by butterfly 31. Full scale
    is the largest stored magnitude, 2^14 sqrt(2), which a stage output can
    only approach at an angle of 45 degrees.
    """
    size = 64
    m = np.arange(size // 2)
    best = None
    for amplitude in np.arange(40.0, 511.0, 0.5):
        samples = np.zeros(size, dtype=complex)
        samples[1::2] = amplitude * np.exp(2j * np.pi * (15 * m / 32 + 0.125))
        samples[0::2] = 0.375 * amplitude * np.exp(2j * np.pi * (15 * m / 32 + 0.125))
        samples = quantize(samples)
        job = {"log2n": 6, "mode": MODE_ROTATE, "freq": 0, "phase": 0}
        history, _, _ = bfp_model(samples, job)
        after5 = history[4]
        error = abs(abs(after5[47]) - 0.8 * FULL_SCALE)
        if best is None or error < best[0]:
            best = (error, samples, after5)
    _, samples, after5 = best
    others = np.delete(np.abs(after5), [15, 47])
    assert abs(abs(after5[47]) / FULL_SCALE - 0.8) < 0.01
    assert abs(abs(after5[15]) / FULL_SCALE - 0.3) < 0.02
    assert others.max() < 0.05 * FULL_SCALE
    cases.add("late_max", 6, samples, expect_exponent_stage6=True)


def build(set_name, seed):
    cases = CaseSet(seed)
    rng = cases.rng
    full = set_name == "full"
    sizes = range(6, 13)

    for log2n in sizes:
        size = 1 << log2n
        cases.add(f"tone_centred_{size}", log2n, cases.tone(size, 137, int(rng.integers(size))))
        cases.add(f"noise_{size}", log2n, cases.noise(size, 120))
        cases.add(
            f"chirp_up_{size}",
            log2n,
            cases.chirp(size, 128, int(rng.integers(size)), float(rng.integers(-size // 4, size // 4)) + 0.3),
            mode=MODE_UP,
            expect_peak=True,
        )
        cases.add(
            f"full_scale_{size}",
            log2n,
            rng.choice([-512, 511], size) + 1j * rng.choice([-512, 511], size),
        )
        cases.add(f"small_{size}", log2n, cases.noise(size, 1.5), expect_exponent=0)
        cases.add(f"tone_between_{size}", log2n, cases.tone(size, 300, rng.integers(size) + 0.37, 0.1))
        if full:
            cases.add(f"tone_full_{size}", log2n, cases.tone(size, 511, int(rng.integers(size))))
            for trial in range(3):
                shift = int(rng.integers(size))
                offset = float(rng.integers(-size // 4, size // 4 + 1)) + float(rng.choice([0.0, 0.2, -0.45]))
                cases.add(
                    f"chirp_up_{size}_{trial}",
                    log2n,
                    cases.chirp(size, 128, shift, offset),
                    mode=MODE_UP,
                    expect_peak=True,
                )
            offset = float(rng.integers(-size // 4, size // 4))
            cases.add(
                f"chirp_down_{size}",
                log2n,
                cases.chirp(size, 128, 0, offset, down=True),
                mode=MODE_DOWN,
                expect_peak=True,
            )
            cases.add(f"small_tone_{size}", log2n, cases.tone(size, 2.4, int(rng.integers(size))))

    # Dechirp against the removed frequency (header-style jobs)
    for log2n in (7, 9) if not full else (7, 8, 10, 12):
        size = 1 << log2n
        shift = int(rng.integers(size))
        offset = int(rng.integers(-size // 4, size // 4))
        freq = (-offset * (1 << 32)) // size
        cases.add(
            f"chirp_up_corrected_{size}",
            log2n,
            cases.chirp(size, 128, shift, offset),
            mode=MODE_UP,
            freq=freq,
            phase=int(rng.integers(1 << 32)),
            expect_peak=True,
        )

    # Down-dechirp
    for log2n in (6, 8, 11) if not full else (7, 9, 12):
        size = 1 << log2n
        offset = float(rng.integers(-size // 4, size // 4)) - 0.2
        cases.add(
            f"chirp_down_shift_{size}",
            log2n,
            cases.chirp(size, 160, 0, offset, down=True),
            mode=MODE_DOWN,
            expect_peak=True,
        )

    # Rotation with frequency and phase
    for log2n in (6, 8) if not full else (6, 7, 8, 10):
        size = 1 << log2n
        source = int(rng.integers(size))
        target = int(rng.integers(size))
        freq = ((target - source) * (1 << 32)) // size + int(rng.integers(-2000, 2000))
        cases.add(
            f"rotate_{size}",
            log2n,
            cases.tone(size, 200, source, 0.3),
            mode=MODE_ROTATE,
            freq=freq,
            phase=int(rng.integers(1 << 32)),
            expect_peak=True,
        )

    review_case(cases)

    # Ring wrap and window ends at the ring end
    cases.add("wrap_window_256", 8, cases.noise(256, 100), slot=RING_LEN - 100)
    cases.add("wrap_second_half_1024", 10, cases.noise(1024, 100), slot=RING_LEN - 512)
    cases.add("wrap_last_slot_64", 6, cases.noise(64, 100), slot=RING_LEN - 1)

    # Every job type, for the consumer routing, and read-out variants
    for job_type in range(JOB_TYPES):
        cases.add(f"type_{job_type}", 6, cases.noise(64, 90), type=job_type, read_order=READ_REVERSE)
    cases.add("heavy_stall_512", 9, cases.noise(512, 90), stall_permille=600, read_gap_permille=500)

    # Aborts followed by a new job on the same ring slots
    abort_sizes = (6, 8) if not full else (6, 7, 9, 12)
    for log2n in abort_sizes:
        size = 1 << log2n
        slot = int(rng.integers(RING_LEN))
        channel = int(rng.integers(NUM_CHANNELS))
        points = {"early": 5, "load": 2 * size, "transform": 4 * size + size * (log2n - 1)}
        for where, after in points.items():
            cases.add(
                f"abort_{where}_{size}",
                log2n,
                cases.noise(size, 100),
                slot=slot,
                channel=channel,
                abort_after=after,
                stall_permille=100,
            )
            cases.add(f"after_abort_{where}_{size}", log2n, cases.noise(size, 100), slot=slot, channel=channel)

    # Reset in mid-load and mid-transform, then a new job
    for where, after in {"load": 200, "transform": 1500}.items():
        cases.add(f"reset_{where}_256", 8, cases.noise(256, 100), reset_after=after)
        cases.add(f"after_reset_{where}_256", 8, cases.noise(256, 100))

    if full:
        random_jobs(cases, 120)
    return cases.jobs


def random_jobs(cases, count):
    """Random sizes, modes, words, stalls and abort points."""
    rng = cases.rng
    for index in range(count):
        log2n = int(rng.integers(6, 13)) if rng.random() < 0.3 else int(rng.integers(6, 10))
        size = 1 << log2n
        kind = rng.integers(4)
        if kind == 0:
            samples = cases.noise(size, float(rng.choice([1.0, 10.0, 80.0, 300.0])))
        elif kind == 1:
            amplitude = float(rng.uniform(1, 511))
            samples = cases.tone(size, amplitude, float(rng.uniform(0, size)), float(rng.random()))
        elif kind == 2:
            amplitude = float(rng.uniform(20, 360))
            offset = float(rng.uniform(-size / 4, size / 4))
            samples = cases.chirp(size, amplitude, int(rng.integers(size)), offset)
        else:
            samples = rng.integers(-512, 512, size) + 1j * rng.integers(-512, 512, size)
        extra = {}
        if rng.random() < 0.15:
            extra["abort_after"] = int(rng.integers(1, 4 * size + 2 * size * (log2n - 1)))
        cases.add(
            f"random_{index}_{size}",
            log2n,
            samples,
            mode=int(rng.integers(3)),
            freq=int(rng.integers(1 << 32)),
            phase=int(rng.integers(1 << 32)),
            stall_permille=int(rng.choice([0, 50, 125, 400, 800])),
            read_order=int(rng.integers(2)),
            **extra,
        )


def write_inputs(jobs, folder):
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "jobs.txt", "w") as stream:
        for index, job in enumerate(jobs):
            fields = [
                index,
                job["channel"],
                job["type"],
                job["mode"],
                job["log2n"],
                job["slot"],
                f"{job['freq']:08x}",
                f"{job['phase']:08x}",
                f"{job['start']:08x}",
                job["abort_after"],
                job["reset_after"],
                job["stall_permille"],
                job["read_order"],
                job["read_gap_permille"],
            ]
            stream.write("job " + " ".join(str(f) for f in fields) + "\n")
            for word in ring_words(job["samples"]):
                stream.write(f"{int(word):05x}\n")
        stream.write("end\n")
    meta = []
    for job in jobs:
        entry = {k: v for k, v in job.items() if k != "samples"}
        entry["samples_re"] = job["samples"].real.astype(int).tolist()
        entry["samples_im"] = job["samples"].imag.astype(int).tolist()
        meta.append(entry)
    (folder / "cases.json").write_text(json.dumps(meta))


# Result check


def signed16(values):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 32768, values - 65536, values)


def read_results(path):
    results = {}
    summary = None
    lines = path.read_text().split("\n")
    position = 0
    while position < len(lines):
        line = lines[position].strip()
        position += 1
        if not line:
            continue
        fields = line.split()
        if fields[0] == "result":
            index, status, exponent, cycles, stalls, errors, count = (int(f) for f in fields[1:8])
            words = [int(lines[position + i], 16) for i in range(count)]
            position += count
            results[index] = {
                "status": status,
                "exp": exponent,
                "cycles": cycles,
                "stalls": stalls,
                "errors": errors,
                "words": np.array(words, dtype=np.int64),
            }
        elif fields[0] == "summary":
            summary = {"errors": int(fields[1]), "jobs": int(fields[2])}
        else:
            raise ValueError(f"unparsed result line: {line}")
    return results, summary


def check_job(job, result):
    problems = []
    notes = []
    if result["errors"]:
        problems.append(f"{result['errors']} testbench protocol errors")
    if job["abort_after"]:
        if result["status"] != 1:
            problems.append("job was not aborted")
        return problems, notes
    if job["reset_after"]:
        if result["status"] != 3:
            problems.append("job was not reset")
        return problems, notes
    if result["status"] != 0:
        problems.append(f"status {result['status']}")
        return problems, notes

    log2n = job["log2n"]
    size = 1 << log2n
    samples = np.array(job["samples_re"]) + 1j * np.array(job["samples_im"])
    words = result["words"]
    mant = signed16(words & 0xFFFF) + 1j * signed16(words >> 16)
    exponent = result["exp"]

    if exponent > log2n - 1:
        problems.append(f"exponent {exponent} above {log2n - 1}")
    expected = reference(samples, job) / 2.0 ** (exponent - 4)
    error = np.abs(mant - expected)
    rms = math.sqrt(np.mean(error**2))
    bound = error_bound(log2n, exponent)
    notes.append(f"e={exponent} rms={rms:.3f} max={error.max():.3f} bound={bound:.3f}")
    if rms > bound:
        problems.append(f"rms error {rms:.3f} above {bound:.3f}")
    if error.max() > 4 * bound:
        problems.append(f"bin error {error.max():.3f} above {4 * bound:.3f}")

    limit = cycle_bound(log2n) + result["stalls"]
    notes.append(f"cycles={result['cycles']} limit={limit}")
    if result["cycles"] > limit:
        problems.append(f"{result['cycles']} cycles above {limit}")

    _, model_exponent, margin = bfp_model(samples, job)
    if job.get("expect_exponent") is not None and model_exponent != job["expect_exponent"]:
        problems.append(f"case is not what it claims: model exponent {model_exponent}")
    if job.get("expect_exponent_stage6"):
        history, _, _ = bfp_model(samples, job)
        after5 = history[4]
        if max(np.abs(after5.real).max(), np.abs(after5.imag).max()) < BIG:
            problems.append("case is not what it claims: stage 6 would not scale")
    if margin > EXP_MARGIN:
        notes.append(f"model e={model_exponent}")
        if exponent != model_exponent:
            problems.append(f"exponent {exponent}, block floating point rule gives {model_exponent}")
    else:
        notes.append("exponent not checked, a stage maximum is at the threshold")

    if job.get("expect_peak"):
        reference_peak = int(np.argmax(np.abs(expected)))
        design_peak = int(np.argmax(np.abs(mant)))
        notes.append(f"peak={design_peak}")
        if design_peak != reference_peak:
            problems.append(f"peak bin {design_peak}, expected {reference_peak}")
    return problems, notes


def check(folder):
    meta = json.loads((folder / "cases.json").read_text())
    result_path = folder / "results.txt"
    passed = 0
    failed = 0
    if not result_path.exists():
        print("FAIL no results file, the simulation did not run to its end")
        failed = len(meta)
        print(f"{passed} passed, {failed} failed")
        return 1
    try:
        results, summary = read_results(result_path)
    except (ValueError, IndexError) as problem:
        print(f"FAIL results file unreadable: {problem}")
        print(f"{passed} passed, {len(meta)} failed")
        return 1
    for index, job in enumerate(meta):
        if index not in results:
            print(f"FAIL {job['name']}: no result")
            failed += 1
            continue
        problems, notes = check_job(job, results[index])
        if problems:
            failed += 1
            print(f"FAIL {job['name']}: {'; '.join(problems)} ({', '.join(notes)})")
        else:
            passed += 1
            print(f"pass {job['name']} ({', '.join(notes)})")
    if summary is None:
        print("FAIL no summary line, the simulation did not finish")
        failed += 1
    elif summary["errors"]:
        print(f"FAIL testbench reported {summary['errors']} errors")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    gen = commands.add_parser("gen")
    gen.add_argument("--set", choices=["fast", "full"], required=True)
    gen.add_argument("--seed", type=int, default=20240)
    gen.add_argument("--out", type=pathlib.Path, required=True)
    chk = commands.add_parser("check")
    chk.add_argument("--dir", type=pathlib.Path, required=True)
    args = parser.parse_args()
    if args.command == "gen":
        jobs = build(args.set, args.seed)
        write_inputs(jobs, args.out)
        print(f"{len(jobs)} jobs written")
        return 0
    return check(args.dir)


if __name__ == "__main__":
    sys.exit(main())
