#!/usr/bin/env python3
"""Build the top-level testbench and run it over the test cases."""

import argparse
import concurrent.futures
import contextlib
import json
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASE_DIR = ROOT / "dv" / "tests" / "cases"
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
# VRX_TB_BUILD moves the build folder, so that two runs can go side by side
BUILD_DIR = pathlib.Path(os.environ.get("VRX_TB_BUILD", ROOT / "build" / "tb")).resolve()
RTL_LIST = ROOT / "rtl" / "vrx.f"
SVA_LIST = ROOT / "dv" / "sva" / "vrx_sva.f"
GEN_CASE = ROOT / "dv" / "model" / "gen_case.py"
# Exit status of gen_case.py --write-anyway for a case whose model misses its intent
INTENT_STATUS = 3

TB_SOURCES = [
    "dv/tb/vrx_axis_source.sv",
    "dv/tb/vrx_apb_master.sv",
    "dv/tb/vrx_llr_sink.sv",
    "dv/tb/vrx_scoreboard.sv",
    "dv/tb/vrx_tb.sv",
]

# 0xC0000000 - 6000 puts the index wrap 6,000 samples after an enable.
BUILDS = {
    "default": {"VRX_TB_NUM_CHANNELS": "8", "VRX_TB_MAX_SF": "12", "VRX_TB_INDEX_START": "32'd0"},
    "wrap": {"VRX_TB_NUM_CHANNELS": "8", "VRX_TB_MAX_SF": "12", "VRX_TB_INDEX_START": "32'd3221219472"},
    "small": {"VRX_TB_NUM_CHANNELS": "1", "VRX_TB_MAX_SF": "8", "VRX_TB_INDEX_START": "32'd0"},
    "six9": {"VRX_TB_NUM_CHANNELS": "6", "VRX_TB_MAX_SF": "9", "VRX_TB_INDEX_START": "32'd0"},
}

# Modes whose stimulus comes from helper cases generated next to the test
HELPER_MODES = {
    "enable_reset": ("other", "before", "after"),
    "irq": ("packet", "header_error", "overflow"),
}

SIM_TIMEOUT_S = 3600
# A full case at SF12 takes most of an hour on an idle machine
SIM_TIMEOUT_FULL_S = 4 * 3600
LARGE_SOURCE_BYTES = 4000000
VERDICT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?:: (.*))?$")

# The model's intent problems by check, as gen_case.py words them after "channel N: "
INTENT_CHECKS = {
    "received": r"\d+ good headers received, \d+ sent",
    "header": r"packet \d+: header [0-9a-f]+, sent [0-9a-f]+",
    "f": r"packet \d+: f \S+, sent \S+",
    "e": r"packet \d+: e \S+, the earliest path comes \d+ samples early",
    "start": r"packet \d+: header start \S+, sent \S+",
    "equalized": r"packet \d+: \d+ equalized symbols off their sent point",
    "bits": r"packet \d+: \d+ hard bit errors",
    "header_errors": r"fewer header errors than bad headers sent",
    "sync_fails": r"fewer sync failures than mismatched sync words sent",
    "captures": r"\d+ captures, \d+ intended",
}
# evm is a channel above the EVM target at the port, measured by run_evm.py
KNOWN_CHECKS = set(INTENT_CHECKS) | {"evm"}
KNOWN_LINE = re.compile(r"(\S+)((?: \w+:\d+(?:,\d+)*)+) -- \S.*")


def cpu_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


@contextlib.contextmanager
def simulation_slot():
    """Hold one of the slots that make test hands out through the pipe named by VRX_SLOTS,
    so that the runners side by side never run more simulations than the machine has cores."""
    path = os.environ.get("VRX_SLOTS")
    if not path:
        yield
        return
    pipe = os.open(path, os.O_RDWR)
    try:
        token = os.read(pipe, 1)
        try:
            yield
        finally:
            os.write(pipe, token)
    finally:
        os.close(pipe)


def slotted(function):
    def run(*arguments):
        with simulation_slot():
            return function(*arguments)
    return run


def last_error(text, fallback):
    lines = [line.strip() for line in text.splitlines() if "%Error" in line or "Error" in line]
    return lines[0] if lines else fallback


def build(variant, jobs, rtl_list, sva=True):
    """Verilate and compile one build variant, returning an error text or None."""
    out = BUILD_DIR / variant
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    if not rtl_list.exists():
        log.write_text(f"{rtl_list} not found\n")
        return f"{rtl_list.name} not found"
    # Verilator's precompiled headers go stale across RTL edits, so every build starts clean.
    obj = out / "obj"
    shutil.rmtree(obj, ignore_errors=True)
    cmd = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert",
        "--x-assign", "unique", "--x-initial", "unique",
        "--timescale", "1ps/1ps", "-Wno-fatal",
        "--top-module", "vrx_tb", "-Mdir", str(obj), "-o", "vrx_tb",
    ]
    cmd += [f"+define+{name}={value}" for name, value in BUILDS[variant].items()]
    # Extra Verilator options, such as the coverage build's, empty by default
    cmd += shlex.split(os.environ.get("VRX_COVERAGE_FLAGS", ""))
    cmd += ["-f", str(rtl_list)]
    if sva and SVA_LIST.exists():
        cmd += ["-f", str(SVA_LIST.relative_to(ROOT))]
    cmd += TB_SOURCES
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    text = " ".join(cmd) + "\n" + result.stdout + result.stderr
    if result.returncode != 0 or not (obj / "Vvrx_tb.mk").exists():
        log.write_text(text)
        return "build failed: " + last_error(result.stdout + result.stderr, f"exit status {result.returncode}")

    # The testbench's stimulus loop becomes one coroutine of some 80,000 lines, and gcc
    # spends about five minutes on it at -O2, longer than on the rest of the model. We
    # compile such files at -O1, which halves that. The coroutine runs once per stimulus
    # line, not per clock cycle, so the simulation does not slow down. The precompiled
    # header is built at -O2 and gcc refuses it at -O1, so these files go without it.
    wrapper = ["include Vvrx_tb.mk", "OPT_FAST := -O2"]
    for source in sorted(obj.glob("Vvrx_tb_*.cpp")):
        if source.stat().st_size > LARGE_SOURCE_BYTES and "__Slow" not in source.name:
            target = source.with_suffix(".o").name
            wrapper += [f"{target}: private OPT_FAST := -O1",
                        f"{target}: private VK_PCH_I_FAST :="]
    (obj / "vrx_tb_build.mk").write_text("\n".join(wrapper) + "\n")
    make = ["make", "-C", str(obj), "-f", "vrx_tb_build.mk", "-j", str(jobs)]
    result = subprocess.run(make, capture_output=True, text=True)
    text += "\n".join(wrapper) + "\n" + " ".join(make) + "\n" + result.stdout + result.stderr
    log.write_text(text)
    if result.returncode != 0 or not (obj / "vrx_tb").exists():
        return "build failed: " + last_error(result.stdout + result.stderr, f"exit status {result.returncode}")
    return None


def load_case(path):
    case = json.loads(path.read_text())
    case.setdefault("name", path.stem)
    if case["name"] != path.stem:
        raise ValueError(f"name {case['name']} does not match the file name")
    if case.get("build") not in BUILDS:
        raise ValueError(f"unknown build {case.get('build')!r}")
    patterns = case.get("expect_log", [])
    if not isinstance(patterns, list) or not all(isinstance(item, str) for item in patterns):
        raise ValueError("expect_log must be a list of regular expressions")
    for pattern in patterns:
        try:
            re.compile(pattern)
        except re.error as error:
            raise ValueError(f"expect_log pattern {pattern!r}: {error}") from error
    return case


def case_plan(case):
    """Return the test mode, the case JSON to generate from, the watchdog and the ready percentage."""
    mode = case.get("tb_test", "case")
    if mode in ("regs", "enable_each"):
        return mode, None, int(case["max_cycles"]), int(case["sink_ready_pct"])
    if mode == "reset":
        source = CASE_DIR / (case["stimulus_case"] + ".json")
        stimulus = load_case(source)
        # The packet runs twice, once cut short by the reset and once in full.
        cycles = int(case.get("max_cycles", 2 * int(stimulus["max_cycles"]) + 20000))
        return mode, source, cycles, int(case["sink_ready_pct"])
    if mode in HELPER_MODES:
        missing = [name for name in HELPER_MODES[mode] if name not in case.get("helpers", {})]
        if missing:
            raise ValueError(f"helpers missing: {', '.join(missing)}")
        return mode, None, int(case["max_cycles"]), int(case["sink_ready_pct"])
    if mode != "case":
        raise ValueError(f"unknown tb_test {mode!r}")
    return mode, CASE_DIR / (case["name"] + ".json"), int(case["max_cycles"]), int(case["sink_ready_pct"])


def generate(source, out, intent=None):
    """Run the model on one case JSON, returning an error text or None.

    With a list for intent, a case whose model misses its intent is still written and its
    problems go to the list, so that the simulation runs and the case fails after it.
    """
    for stale in ("stim.txt", "expect.txt"):
        (out / stale).unlink(missing_ok=True)
    cmd = [sys.executable, str(GEN_CASE), str(source), str(out)]
    if intent is not None:
        cmd.append("--write-anyway")
    gen = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (out / "gen_case.log").write_text(gen.stdout + gen.stderr)
    if intent is not None and gen.returncode == INTENT_STATUS:
        intent += [line.split("intent: ", 1)[1] for line in gen.stderr.splitlines()
                   if "intent: " in line]
        return None
    if gen.returncode != 0:
        tail = (gen.stderr.strip().splitlines() or [f"exit status {gen.returncode}"])[-1]
        return f"gen_case.py failed on {source.name}: {tail}"
    return None


def generate_helpers(case, out):
    """Write each helper case from its base case and overrides, and join their expectations.

    A helper with "cut_status" has its packet marked with an X line, because the test cuts it short.
    """
    expect = []
    for name, spec in case["helpers"].items():
        helper = json.loads((CASE_DIR / (spec["base"] + ".json")).read_text())
        helper.update({key: value for key, value in spec.items() if key not in ("base", "cut_status")})
        helper["name"] = name
        helper["max_cycles"] = max(int(helper.get("max_cycles", 0)), int(case["max_cycles"]))
        folder = out / name
        folder.mkdir(parents=True, exist_ok=True)
        source = folder / (name + ".json")
        source.write_text(json.dumps(helper, indent=2) + "\n")
        error = generate(source, folder)
        if error:
            return error
        lines = (folder / "expect.txt").read_text().splitlines()
        if "cut_status" in spec:
            expect.append(f"X {helper['channel']} {int(spec['cut_status'])}")
        expect += [line for line in lines if line.strip() and not line.startswith("#")]
    (out / "expect.txt").write_text("# joined from the helper cases by run_top.py\n" +
                                    "".join(line + "\n" for line in expect))
    return None


def run_case(path, build_errors):
    """Generate and simulate one case, returning (passed, reason, seconds, misses).

    misses holds the (check, channel) of every intent problem of the model when the
    testbench passed and nothing else failed, and is None after any other failure.
    Only these misses can be excused by a known-failure line.
    """
    start = time.monotonic()
    name = path.stem
    out = BUILD_DIR / "cases" / name
    out.mkdir(parents=True, exist_ok=True)
    try:
        case = load_case(path)
        mode, source, max_cycles, ready_pct = case_plan(case)
    except (OSError, ValueError, KeyError, TypeError) as error:
        return False, f"bad case description: {error}", time.monotonic() - start, None

    if build_errors.get(case["build"]):
        return False, build_errors[case["build"]], time.monotonic() - start, None

    error = None
    intent = []
    if source is not None:
        error = generate(source, out, intent if mode == "case" else None)
    elif mode in HELPER_MODES:
        error = generate_helpers(case, out)
    if error:
        return False, error, time.monotonic() - start, None

    seed = zlib.crc32(name.encode()) % 1000000 + 1
    timeout = SIM_TIMEOUT_FULL_S if case.get("full") is True else SIM_TIMEOUT_S
    cmd = [
        str(BUILD_DIR / case["build"] / "obj" / "vrx_tb"),
        f"+test={mode}",
        f"+case_dir={out}",
        f"+case_name={name}",
        f"+max_cycles={max_cycles}",
        f"+sink_ready_pct={ready_pct}",
        f"+sink_seed={seed}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
    ]
    try:
        sim = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"wall-clock time-out after {timeout} s", time.monotonic() - start, None
    text = sim.stdout + sim.stderr
    (out / "sim.log").write_text(" ".join(cmd) + "\n" + text)

    verdicts = [VERDICT.match(line) for line in sim.stdout.splitlines()]
    verdicts = [match for match in verdicts if match]
    seconds = time.monotonic() - start
    if not verdicts:
        return False, "no verdict line: " + last_error(text, f"exit status {sim.returncode}"), seconds, None
    verdict = verdicts[0]
    missed = "; intent: " + "; ".join(intent) if intent else ""
    if verdict.group(1) == "FAILED":
        return False, (verdict.group(3) or "no reason given") + missed, seconds, None
    if verdict.group(2) != name:
        return False, f"verdict names {verdict.group(2)}", seconds, None
    if sim.returncode != 0:
        return False, "exit status {} after TEST PASSED: {}".format(
            sim.returncode, last_error(text, "no error text")), seconds, None

    # Every expect_log pattern must match some line of the simulation output
    lines = text.splitlines()
    for pattern in case.get("expect_log", []):
        if not any(re.search(pattern, line) for line in lines):
            return False, f"no output line matches expect_log {pattern!r}" + missed, seconds, None

    # The hardware agreed with the model, but the model missed what the case was sent for
    if intent:
        return False, missed[2:], seconds, intent_misses(intent)
    return True, "", seconds, set()


def read_known_failures():
    """Map every listed case to the set of (check, channel) failures that its line excuses.

    Raises ValueError on a line that does not parse, so that the run fails.
    """
    known = {}
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_LINE.fullmatch(line)
        if not match:
            raise ValueError(f"{KNOWN_FAILURES.name} line {number} does not parse: {line}")
        name = match.group(1)
        if name in known:
            raise ValueError(f"{KNOWN_FAILURES.name} line {number}: {name} is listed twice")
        known[name] = set()
        for item in match.group(2).split():
            check, channels = item.split(":")
            if check not in KNOWN_CHECKS:
                raise ValueError(f"{KNOWN_FAILURES.name} line {number}: unknown check {check}")
            known[name] |= {(check, int(channel)) for channel in channels.split(",")}
    return known


def intent_misses(problems):
    """The (check, channel) of every intent problem, or None if one is not understood."""
    misses = set()
    for problem in problems:
        match = re.fullmatch(r"channel (\d+): (.*)", problem)
        check = match and next((check for check, pattern in INTENT_CHECKS.items()
                                if re.fullmatch(pattern, match.group(2))), None)
        if not check:
            return None
        misses.add((check, int(match.group(1))))
    return misses


def excused(known, name, misses):
    """A listed case is excused when it failed only on misses that its line names."""
    return name in known and bool(misses) and misses <= known[name]


def named(misses):
    checks = sorted({check for check, _ in misses})
    return " ".join(check + ":" + ",".join(str(channel) for other, channel in sorted(misses)
                                          if other == check) for check in checks)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", help="run this case only")
    parser.add_argument("--full", action="store_true", help="also run the cases marked full")
    parser.add_argument("--jobs", type=int, default=cpu_count())
    parser.add_argument("--rtl-list", type=pathlib.Path, default=RTL_LIST,
                        help="RTL file list, paths relative to the repository root")
    parser.add_argument("--no-sva", action="store_true",
                        help="leave out the bound checkers, for a netlist without the RTL hierarchy")
    parser.add_argument("--build-only", action="store_true",
                        help="build every variant that a case names, and run nothing")
    parser.add_argument("--no-build", action="store_true",
                        help="run on the builds already in the build folder")
    args = parser.parse_args()
    start = time.monotonic()

    try:
        known = read_known_failures()
    except (OSError, ValueError) as error:
        print(f"known failures: {error}")
        print("0 passed, 1 failed, 0 skipped")
        return 1

    if args.case:
        paths = [CASE_DIR / (args.case + ".json")]
        if not paths[0].exists():
            print(f"FAIL {args.case}: no such case")
            print("0 passed, 1 failed, 0 skipped")
            return 1
    else:
        paths = sorted(CASE_DIR.glob("*.json"))
    if not paths:
        print("no test cases found")
        print("0 passed, 1 failed, 0 skipped")
        return 1

    # Cases with an evm section are run and measured at the port by dv/evm/run_evm.py.
    measured = []
    if not args.case:
        for path in paths:
            try:
                if "evm" in load_case(path):
                    measured.append(path)
            except (OSError, ValueError, KeyError, TypeError):
                pass
        paths = [path for path in paths if path not in measured]
    for path in measured:
        print(f"SKIP {path.stem}: EVM case, runs in test-evm and evm-full", flush=True)

    # Long cases marked full run only with --full or when named.
    skipped = []
    if not args.full and not args.case:
        for path in paths:
            try:
                if load_case(path).get("full") is True:
                    skipped.append(path)
            except (OSError, ValueError, KeyError, TypeError):
                pass
        paths = [path for path in paths if path not in skipped]
    for path in skipped:
        print(f"SKIP {path.stem}: full case, runs in test-top-full", flush=True)
    skipped += measured

    # A build for test-top, test-frac and test-evm together takes every case
    # that they run, so a build variant of the full cases alone waits for --full
    if args.build_only:
        paths = [path for path in sorted(CASE_DIR.glob("*.json"))
                 if args.full or load_case(path).get("full") is not True]

    variants = set()
    for path in paths:
        try:
            variants.add(load_case(path)["build"])
        except (OSError, ValueError, KeyError, TypeError):
            pass
    build_errors = {}
    build_start = time.monotonic()
    jobs = max(1, args.jobs // max(1, len(variants)))
    if args.no_build:
        for variant in sorted(variants):
            binary = BUILD_DIR / variant / "obj" / "vrx_tb"
            build_errors[variant] = None if binary.exists() else f"{variant} not built"
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(variants))) as pool:
            futures = {pool.submit(build, variant, jobs, args.rtl_list.resolve(), not args.no_sva): variant
                       for variant in sorted(variants)}
            for future in concurrent.futures.as_completed(futures):
                build_errors[futures[future]] = future.result()
                status = "built" if build_errors[futures[future]] is None else build_errors[futures[future]]
                print(f"build {futures[future]}: {status}", flush=True)
    build_seconds = time.monotonic() - build_start
    if args.build_only:
        failed = sum(error is not None for error in build_errors.values())
        print(f"{len(build_errors) - failed} passed, {failed} failed")
        return 1 if failed else 0

    passed = failed = known_failed = 0
    def expected_length(path):
        try:
            return int(load_case(path).get("max_cycles", 0))
        except (OSError, ValueError, KeyError, TypeError):
            return 0

    # Longest cases start first so that they do not finish alone at the end.
    paths.sort(key=expected_length, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(slotted(run_case), path, build_errors): path.stem for path in paths}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            ok, reason, seconds, misses = future.result()
            if ok:
                passed += 1
                note = " (listed as a known failure)" if name in known else ""
                print(f"PASS {name} ({seconds:.0f} s){note}", flush=True)
            elif excused(known, name, misses):
                failed += 1
                known_failed += 1
                print(f"FAIL {name} ({seconds:.0f} s): {reason} "
                      f"[known failure: {named(known[name])}]", flush=True)
            else:
                failed += 1
                note = f" [listed for {named(known[name])} only]" if name in known else ""
                print(f"FAIL {name} ({seconds:.0f} s): {reason}{note}", flush=True)

    # Wall time of the whole run, for the CI time in the README
    print(f"wall time {time.monotonic() - start:.0f} s: build {build_seconds:.0f} s, "
          f"{len(paths)} cases on {args.jobs} jobs")
    summary = f"{passed} passed, {failed} failed, {len(skipped)} skipped"
    if known_failed:
        summary += f" ({known_failed} known)"
    print(summary)
    return 1 if failed > known_failed else 0


if __name__ == "__main__":
    sys.exit(main())
