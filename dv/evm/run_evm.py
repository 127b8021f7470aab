#!/usr/bin/env python3
"""Run the EVM cases through the top-level testbench and measure EVM at the output port."""

import argparse
import concurrent.futures
import copy
import json
import math
import os
import pathlib
import re
import subprocess
import sys
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
# The testbench build has its own folder, so that test-top can build beside it.
os.environ.setdefault("VRX_TB_BUILD", str(ROOT / "build" / "evm"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import numpy as np  # noqa: E402

import gen_case  # noqa: E402
import run_top  # noqa: E402
import vrx_model as model  # noqa: E402
import vrx_tx as tx  # noqa: E402

CASE_DIR = ROOT / "dv" / "tests" / "cases"
BUILD_DIR = pathlib.Path(os.environ["VRX_TB_BUILD"]).resolve()
SIM_TIMEOUT_S = 3600

BURST = re.compile(r"^\[\s*\d+\] burst ch (\d) (\S+), (\d+) beats$")
BEAT = re.compile(r"^\s+beat (\d+) 0x([0-9a-f]{16}) keep 0x([0-9a-f]{2})$")
VERDICT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?:: (.*))?$")
WORD_BITS = 16


def evm_cases():
    cases = []
    for path in sorted(CASE_DIR.glob("*.json")):
        spec = json.loads(path.read_text())
        if "evm" in spec:
            cases.append(path)
    return cases


def packet_lists(spec):
    """Every packet list of a case, at the top, per channel and per session."""
    holders = [spec] + spec.get("channels", [])
    holders += [session for holder in list(holders) for session in holder.get("sessions", [])]
    return [holder["packets"] for holder in holders if "packets" in holder]


def exact_channel(spec):
    """The case with the sent waveform sampled in closed form at the drifted instants.

    We do not measure EVM through the sinc resampler, because it smears every OFDM symbol
    boundary over its kernel and, on a single path, already leaves -36 to -44 dB of error
    on the subcarriers. A gen_case without the exact_channel key still resamples, and the
    report then names the resampled channel.
    """
    return dict(spec, exact_channel=True)


def short_form(spec):
    """The case with the overrides of its evm.short section: nsym goes to every packet."""
    short = copy.deepcopy(spec)
    overrides = spec["evm"].get("short", {})
    for key, value in overrides.items():
        if key == "nsym":
            for packets in packet_lists(short):
                for packet in packets:
                    packet["nsym"] = value
        else:
            short[key] = value
    short["full"] = False
    return short


def uncertain_windows(session):
    """(channel, symbol) of every window that the hardware may place a sample apart."""
    keys = set()
    for record in session.receiver.packets:
        if record.get("good"):
            keys |= {(session.plan.number, symbol) for symbol in record.get("uncertain", [])}
    return keys


def expect_lines(case, compare):
    """The model's expectations with bursts turned into skips: the metadata, and every
    equalized symbol or, with compare, those whose window may sit one sample apart.

    The testbench stops at its first mismatch, and these cases must reach the payload.
    F, T and the header are still read from the channel registers at the end. A run of
    skipped bursts, D lines of the model included, becomes one D line, because the
    testbench leaves a D line as soon as the line after it can take the burst.
    """
    uncertain = set()
    for session in case.sessions():
        uncertain |= uncertain_windows(session)
    lines = []
    exempt = 0
    for line in case.expect_lines():
        fields = line.split()
        symbol = fields[0] == "Z"
        skipped = fields[0] == "D"
        count = int(fields[2]) if skipped else 1
        if symbol and compare:
            skip = (int(fields[1]), int(fields[2])) in uncertain
        else:
            skip = symbol or skipped or fields[0] == "M"
        if not skip:
            lines.append(line)
            continue
        exempt += count if symbol or skipped else 0
        last = lines[-1].split() if lines else []
        if last[:2] == ["D", fields[1]]:
            lines[-1] = f"D {fields[1]} {int(last[2]) + count}"
        else:
            lines.append(f"D {fields[1]} {count}")
    return lines, exempt


def generate(spec, out):
    """Write stim.txt and expect.txt as gen_case.py does.

    Returns the case, an error that stops the run, the count of exempt symbols and the
    problems of the intent check. A case with intent problems is still simulated, so that
    a packet whose model EVM is far off its target is measured at the port too, and the
    problems remain failures of the case.
    """
    for stale in ("stim.txt", "expect.txt"):
        (out / stale).unlink(missing_ok=True)
    try:
        case = gen_case.Case(exact_channel(spec))
        problems = case.check_intent()
        stim = case.stim_lines()
    except (ValueError, KeyError, model.MarginalDecision) as error:
        return None, f"model: {error}", 0, []
    if spec["max_cycles"] < case.required_cycles:
        return None, f"max_cycles must be at least {case.required_cycles}", 0, problems
    expect, exempt = expect_lines(case, spec["evm"].get("compare", False))
    stim[0] = f"# generated by run_evm.py from {spec['name']}.json, do not edit"
    (out / "stim.txt").write_text("\n".join(stim) + "\n")
    (out / "expect.txt").write_text("\n".join(expect) + "\n")
    return case, None, exempt, problems


def observed_bursts(text):
    """Equalized-symbol bursts of the verbose log per channel, each a list of z values."""
    bursts = {}
    current = None
    for line in text.splitlines():
        match = BURST.match(line)
        if match:
            channel, kind, beats = int(match.group(1)), match.group(2), int(match.group(3))
            current = [] if kind == "equalized-symbol" else None
            if current is not None:
                bursts.setdefault(channel, []).append(current)
            continue
        match = BEAT.match(line)
        if match and current is not None:
            word = int(match.group(2), 16)
            parts = []
            for index in range(4):
                value = (word >> (WORD_BITS * index)) & 0xFFFF
                parts.append(value - (1 << WORD_BITS) if value & 0x8000 else value)
            current.append(complex(parts[0], parts[1]) / model.EQ_ONE)
            current.append(complex(parts[2], parts[3]) / model.EQ_ONE)
    return bursts


def decibels(error, power):
    return 10 * math.log10(error / power) if error > 0 else -math.inf


def measure(case, bursts, evm):
    """EVM of every capture-mode packet at the port, against the sent points.

    Returns the report lines, the list of failures and the (channel, failure) of every
    packet whose EVM is above the target.
    """
    target = evm["target_db"]
    around = evm.get("around_slip")
    lines = []
    failures = []
    above = []
    for session in case.sessions():
        if not session.plan.eq_capture:
            continue
        channel = session.plan.number
        received = bursts.get(channel, [])
        matches = session.match_packets()
        for record in [p for p in session.receiver.packets if p.get("good")]:
            sent = matches.get(id(record))
            count = record["nsym"]
            symbols, received = received[:count], received[count:]
            if len(symbols) != count:
                failures.append(f"ch {channel}: {len(symbols)} equalized bursts of {count}")
                continue
            errors = []
            powers = []
            data = len(tx.data_subcarriers(sent["m"]))
            for number, (z, bits) in enumerate(zip(symbols, sent["bits"])):
                if len(z) != data:
                    failures.append(f"ch {channel} symbol {number}: {len(z)} values of {data}")
                    break
                points = tx.map_bits(sent["mod"], bits)
                errors.append(float(np.sum(np.abs(np.array(z) - points) ** 2)))
                powers.append(float(np.sum(np.abs(points) ** 2)))
            else:
                errors = np.array(errors)
                powers = np.array(powers)
                value = decibels(errors.sum(), powers.sum())
                expected = [float(np.sum(np.abs(z - tx.map_bits(sent["mod"], bits)) ** 2))
                            for z, bits in zip(record["equalized"], sent["bits"])]
                reference = decibels(sum(expected), powers.sum())
                lines.append(f"ch {channel} M {sent['m']} {gen_case.MODULATION_NAMES[sent['mod']]}"
                             f": EVM {value:.1f} dB over {count} symbols (target {target} dB, "
                             f"model {reference:.1f} dB, {sent.get('channel', 'resampled')} "
                             "channel)")
                if not value <= target:
                    above.append((channel, f"ch {channel}: EVM {value:.1f} dB over {count} "
                                           f"symbols above the target of {target} dB"))
                if around is not None:
                    slips = record.get("slips", [])
                    if not slips:
                        failures.append(f"ch {channel}: the model made no slip to check around")
                    for symbol, step in slips:
                        first = max(symbol - around, 0)
                        last = min(symbol + around + 1, count)
                        local = decibels(errors[first:last].sum(), powers[first:last].sum())
                        what = "slip" if step > 0 else "repeat"
                        lines.append(f"ch {channel}: {what} after symbol {symbol}, EVM "
                                     f"{local:.1f} dB over symbols {first} to {last - 1}")
                        if not local <= target:
                            failures.append(f"ch {channel}: EVM {local:.1f} dB around the "
                                            f"{what} after symbol {symbol}")
    if not lines and not failures:
        failures.append("no capture-mode packet to measure")
    return lines, failures, above


def untracked_receiver(session):
    """The session's receiver run again over the same ring with pilot tracking off."""
    plan = session.plan
    receiver = model.Receiver(session.sf, gen_case.DET_LOG2K, plan.par_thr, plan.s1, plan.s2,
                              plan.llr_shift, plan.index_start, plan.bw, plan.number,
                              plan.cap_k, plan.cap_thr, plan.eq_capture,
                              complete_ofdm=plan.complete_ofdm, strict=False,
                              pilot_tracking=False)
    receiver.run(session.ring)
    return receiver


def untracked_check(case, evm):
    """Show on the model that the case needs pilot tracking.

    Without tracking, the EVM of every capture-mode packet must exceed untracked_above_db
    and the LLRs of every other packet must leave the tolerance against the tracked
    model somewhere. Returns the report lines and the list of failures.
    """
    limit = evm["untracked_above_db"]
    lines = []
    failures = []
    for session in case.sessions():
        channel = session.plan.number
        tracked = [p for p in session.receiver.packets if p.get("good")]
        untracked = [p for p in untracked_receiver(session).packets if p.get("good")]
        if len(untracked) != len(tracked):
            failures.append(f"ch {channel}: the model without tracking received "
                            f"{len(untracked)} packets of {len(tracked)}")
            continue
        matches = session.match_packets()
        for record, other in zip(tracked, untracked):
            sent = matches.get(id(record))
            if "equalized" in record:
                errors = powers = 0.0
                for z, bits in zip(other["equalized"], sent["bits"]):
                    points = tx.map_bits(sent["mod"], bits)
                    errors += float(np.sum(np.abs(z - points) ** 2))
                    powers += float(np.sum(np.abs(points) ** 2))
                value = decibels(errors, powers)
                lines.append(f"ch {channel}: model without tracking, EVM {value:.1f} dB "
                             f"(must exceed {limit} dB)")
                if not value > limit:
                    failures.append(f"ch {channel}: the model meets {limit} dB without "
                                    f"tracking ({value:.1f} dB)")
                continue
            first = None
            outside = 0
            for number, (expected, changed) in enumerate(zip(record["llrs"], other["llrs"])):
                wrong = np.abs(changed - expected) > 2 + np.abs(expected) / 16
                if wrong.any() and first is None:
                    first = number
                outside += int(wrong.sum())
            total = sum(len(values) for values in record["llrs"])
            lines.append(f"ch {channel}: model without tracking, {outside} of {total} LLRs "
                         f"outside the tolerance, the first in symbol {first}")
            if not outside:
                failures.append(f"ch {channel}: the LLRs stay within the tolerance "
                                "without tracking")
    return lines, failures


def run_case(path, form, build_errors):
    """Generate, simulate and measure one case in its short or full form.

    Returns (passed, reason, lines, seconds, misses). misses holds the (check, channel)
    of every intent problem and every channel above the EVM target when nothing else
    failed, and is None otherwise. A case without a short form runs whole.
    """
    start = time.monotonic()
    spec = json.loads(path.read_text())
    spec.setdefault("name", path.stem)
    if spec["name"] != path.stem:
        return False, "name does not match the file name", [], 0.0, None
    if form == "short" and "short" in spec["evm"]:
        spec = short_form(spec)
    else:
        form = "full"
    out = BUILD_DIR / "cases" / f"{path.stem}_{form}"
    out.mkdir(parents=True, exist_ok=True)
    if build_errors.get(spec["build"]):
        return False, build_errors[spec["build"]], [], time.monotonic() - start, None

    case, error, exempt, problems = generate(spec, out)
    if error:
        return False, "; ".join([error] + problems), [], time.monotonic() - start, None
    lines = []
    failures = []
    missed = [f"intent: {problem}" for problem in problems]
    misses = run_top.intent_misses(problems)
    if misses is None:
        failures, missed = missed, []
    if "untracked_above_db" in spec["evm"]:
        lines, untracked = untracked_check(case, spec["evm"])
        failures += untracked
    if exempt and spec["evm"].get("compare", False):
        lines.append(f"{exempt} equalized symbols near a slip decision checked for EVM only")

    name = path.stem
    seed = zlib.crc32(name.encode()) % 1000000 + 1
    cmd = [
        str(BUILD_DIR / spec["build"] / "obj" / "vrx_tb"),
        "+test=case",
        f"+case_dir={out}",
        f"+case_name={name}",
        f"+max_cycles={int(spec['max_cycles'])}",
        f"+sink_ready_pct={int(spec['sink_ready_pct'])}",
        f"+sink_seed={seed}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        "+verbose",
    ]
    try:
        sim = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                             timeout=SIM_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return False, f"wall-clock time-out after {SIM_TIMEOUT_S} s", lines, \
            time.monotonic() - start, None
    text = sim.stdout + sim.stderr
    (out / "sim.log").write_text(" ".join(cmd) + "\n" + text)

    verdicts = [m for m in (VERDICT.match(line) for line in sim.stdout.splitlines()) if m]
    if not verdicts:
        failures.append("no verdict line: " + run_top.last_error(
            text, f"exit status {sim.returncode}"))
    elif verdicts[0].group(1) == "FAILED":
        failures.append("testbench: " + (verdicts[0].group(3) or "no reason given"))
    elif sim.returncode != 0:
        failures.append(f"exit status {sim.returncode} after TEST PASSED")

    measured, problems, above = measure(case, observed_bursts(text), spec["evm"])
    lines += measured
    failures += problems
    missed += [failure for _, failure in above]
    if misses is not None:
        misses |= {("evm", channel) for channel, _ in above}
    return not failures and not missed, "; ".join(failures + missed), lines, \
        time.monotonic() - start, None if failures else misses


def model_figures(path, form):
    """The model's EVM of every capture-mode packet of a case, with the parts that the
    case's complete_ofdm adds and without them."""
    spec = json.loads(path.read_text())
    spec.setdefault("name", path.stem)
    if form == "short" and "short" in spec["evm"]:
        spec = short_form(spec)
    lines = []
    for complete in sorted({bool(spec.get("complete_ofdm", False)), False}, reverse=True):
        spec["complete_ofdm"] = complete
        for channel in spec.get("channels", []):
            channel.pop("complete_ofdm", None)
        case = gen_case.Case(exact_channel(spec))
        label = "complete" if complete else "without earliest path, fine frequency and slip"
        for session in case.sessions():
            matches = session.match_packets()
            for record in [p for p in session.receiver.packets if "equalized" in p]:
                sent = matches[id(record)]
                errors = powers = 0.0
                for z, bits in zip(record["equalized"], sent["bits"]):
                    points = tx.map_bits(sent["mod"], bits)
                    errors += float(np.sum(np.abs(z - points) ** 2))
                    powers += float(np.sum(np.abs(points) ** 2))
                lines.append(f"ch {session.plan.number} {label}: EVM "
                             f"{decibels(errors, powers):.1f} dB over {len(record['equalized'])} "
                             f"symbols, {len(record.get('slips', []))} slips, "
                             f"{sent.get('channel', 'resampled')} channel")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--full", action="store_true",
                        help="run the whole packets instead of the short forms")
    parser.add_argument("--case", help="run this case only")
    parser.add_argument("--jobs", type=int, default=run_top.cpu_count())
    parser.add_argument("--no-build", action="store_true",
                        help="use the testbench already built in the build folder")
    parser.add_argument("--model", action="store_true",
                        help="print the model's EVM of every case without simulating")
    args = parser.parse_args()

    try:
        known = run_top.read_known_failures()
    except (OSError, ValueError) as error:
        print(f"known failures: {error}")
        print("0 passed, 1 failed")
        return 1

    paths = evm_cases()
    if args.case:
        paths = [path for path in paths if path.stem == args.case]
    if not paths:
        print("no EVM cases found")
        print("0 passed, 1 failed")
        return 1
    form = "full" if args.full else "short"

    # Cases marked "ci": false run whole in evm-full only, because even their short
    # form is long. A named case runs in either form.
    skipped = []
    if form == "short" and not args.case:
        skipped = [path for path in paths
                   if json.loads(path.read_text())["evm"].get("ci", True) is False]
        paths = [path for path in paths if path not in skipped]
    for path in skipped:
        print(f"SKIP {path.stem}: whole packet only, runs in evm-full", flush=True)

    if args.model:
        status = 0
        for path in paths:
            try:
                for line in model_figures(path, form):
                    print(f"{path.stem}: {line}", flush=True)
            except (ValueError, KeyError, model.MarginalDecision) as error:
                print(f"{path.stem}: model: {error}", flush=True)
                status = 1
        return status

    variants = sorted({json.loads(path.read_text())["build"] for path in paths})
    build_errors = {}
    for variant in variants:
        if args.no_build:
            binary = BUILD_DIR / variant / "obj" / "vrx_tb"
            build_errors[variant] = None if binary.exists() else f"{binary} not built"
            continue
        build_errors[variant] = run_top.build(variant, args.jobs, run_top.RTL_LIST)
        print(f"build {variant}: {build_errors[variant] or 'built'}", flush=True)

    def planned_cycles(path):
        spec = json.loads(path.read_text())
        if form == "short":
            return spec["evm"].get("short", {}).get("max_cycles", spec["max_cycles"])
        return spec["max_cycles"]

    # Longest cases start first so that they do not finish alone at the end.
    paths.sort(key=planned_cycles, reverse=True)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_top.slotted(run_case), path, form, build_errors): path.stem for path in paths}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            try:
                ok, reason, lines, seconds, misses = future.result()
            except Exception as error:  # a crash in one case is that case's failure
                ok, reason, lines, seconds, misses = False, f"runner error: {error!r}", [], \
                    0.0, None
            for line in lines:
                print(f"  {name}: {line}")
            if ok:
                passed += 1
                note = " (listed as a known failure)" if name in known else ""
                print(f"PASS {name} ({seconds:.0f} s){note}", flush=True)
            else:
                failed += 1
                if run_top.excused(known, name, misses):
                    known_failed += 1
                    reason += f" [known failure: {run_top.named(known[name])}]"
                elif name in known:
                    reason += f" [listed for {run_top.named(known[name])} only]"
                print(f"FAIL {name} ({seconds:.0f} s): {reason}", flush=True)

    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {len(skipped)} skipped"
    if known_failed:
        summary += f" ({known_failed} known)"
    print(summary)
    return 1 if failed > known_failed else 0


if __name__ == "__main__":
    sys.exit(main())
