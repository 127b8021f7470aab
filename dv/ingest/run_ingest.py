#!/usr/bin/env python3
"""Build and run the vrx_ingest unit tests and the RAM wrapper tests."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_ingest  # noqa: E402

RTL = ["rtl/vrx_ingest.v", "rtl/vrx_mult.v", "rtl/vrx_ram_sp.v", "rtl/vrx_nco_table.v"]
SVA = ["dv/sva/vrx_ingest_sva.sv", "dv/sva/vrx_ingest_bind.sv"]
RAM_SOURCES = ["rtl/vrx_ram_sp.v", "rtl/vrx_ram_1r1w.v", "dv/ingest/ram_test_pkg.sv",
               "dv/ingest/ram_sp_check.sv", "dv/ingest/ram_1r1w_check.sv", "dv/ingest/tb_ram.sv"]
RUN_TIMEOUT = 600
BUILD_TIMEOUT = 900

RAM_BUILDS = {
    "ram_regs": False,
    "ram_macros": True,
}


def verilate(name, top, sources, params, macros, build_dir, jobs):
    obj = os.path.join(build_dir, name)
    shutil.rmtree(obj, ignore_errors=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
           "-Irtl", "--top-module", top, "--Mdir", obj, "-o", "sim",
           "--build-jobs", str(jobs), "-CFLAGS", "-O1"]
    if macros:
        cmd += ["+define+VRX_ASAP7_MACROS", "-y", "syn/models"]
    for key, value in params.items():
        cmd.append(f"-G{key}={value}")
    # Extra Verilator options, such as the coverage build's, empty by default
    cmd += shlex.split(os.environ.get("VRX_COVERAGE_FLAGS", ""))
    cmd += sources
    log = os.path.join(build_dir, f"{name}.build.log")
    try:
        with open(log, "w", encoding="utf-8") as out:
            result = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=BUILD_TIMEOUT, check=False)
        ok = result.returncode == 0 and os.path.exists(os.path.join(obj, "sim"))
    except subprocess.TimeoutExpired:
        ok = False
    return name, ok, log


def run(name, binary, args, build_dir):
    log = os.path.join(build_dir, f"{name}.log")
    try:
        result = subprocess.run([binary] + args, capture_output=True, text=True,
                                timeout=RUN_TIMEOUT, check=False)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output = "wall-clock time-out\n"
        code = -1
    with open(log, "w", encoding="utf-8") as out:
        out.write(output)
    passed = re.search(rf"^TEST PASSED {re.escape(name)}\b.*$", output, re.M)
    if code != 0:
        passed = None
    if passed:
        return True, passed.group(0)
    reason = re.search(r"^TEST FAILED .*$", output, re.M)
    if reason:
        return False, reason.group(0)
    error = re.search(r"^.*%Error.*$", output, re.M)
    lines = output.strip().splitlines()
    detail = error.group(0) if error else (lines[-1] if lines else "no output")
    return False, f"TEST FAILED {name}: exit {code}, {detail}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/ingest")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("tests", nargs="*", help="subset of tests")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    stim_dir = os.path.join(args.build, "stim")
    os.makedirs(stim_dir, exist_ok=True)

    tests = list(gen_ingest.TESTS) + list(RAM_BUILDS)
    if args.tests:
        tests = [t for t in tests if t in args.tests]

    # Builds
    wanted = {}
    for test in tests:
        if test in RAM_BUILDS:
            wanted[test] = ("tb_ram", RAM_SOURCES, {}, RAM_BUILDS[test])
        else:
            build = gen_ingest.TESTS[test][0]
            cfg = gen_ingest.BUILDS[build]
            params = {"NUM_CHANNELS": cfg["NUM_CHANNELS"], "MAX_SF": cfg["MAX_SF"],
                      "INDEX_START": f"32'h{cfg['INDEX_START']:08X}"}
            wanted[build] = ("tb_ingest", RTL + SVA + ["dv/ingest/tb_ingest.sv"], params,
                             cfg["macros"])
    parallel = max(1, min(len(wanted), args.jobs // 2))
    per_build_jobs = max(1, args.jobs // parallel)
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        futures = [pool.submit(verilate, name, top, sources, params, macros, args.build,
                               per_build_jobs)
                   for name, (top, sources, params, macros) in wanted.items()]
        for future in futures:
            name, ok, log = future.result()
            built[name] = ok
            if not ok:
                print(f"BUILD FAILED {name}, see {log}")

    # Runs
    jobs = []
    for test in tests:
        if test in RAM_BUILDS:
            build = test
            run_args = [f"+name={test}"]
        else:
            build = gen_ingest.TESTS[test][0]
            stim = os.path.join(stim_dir, f"{test}.stim")
            with open(stim, "w", encoding="ascii") as out:
                out.write(gen_ingest.generate(test))
            run_args = [f"+stim={stim}", f"+name={test}"]
        jobs.append((test, build, run_args))

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test, build, run_args in jobs:
            if not built.get(build):
                results[test] = (False, f"TEST FAILED {test}: build {build} failed")
                continue
            binary = os.path.join(args.build, build, "sim")
            futures[test] = pool.submit(run, test, binary, run_args, args.build)
        for test, future in futures.items():
            results[test] = future.result()

    passed = failed = 0
    for test, _, _ in jobs:
        ok, line = results[test]
        print(line)
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed == len(tests) and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
