#!/usr/bin/env python3
"""Run the test targets of make test side by side on the machine's cores."""

import argparse
import os
import pathlib
import shlex
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
# Targets that run on the top-level testbench, built once before them
TOP_TARGETS = {"test-top": "TOP_FLAGS", "test-frac": "FRAC_FLAGS", "test-evm": "EVM_FLAGS"}
# Unit targets that run simulations side by side themselves, and how many
UNIT_SLOTS = {"test-ingest": 2}
UNIT_FLAGS = {"test-ingest": ["INGEST_FLAGS=--jobs 2"]}
# Rough wall time of each unit target in seconds, so that the longest start first
UNIT_SECONDS = {"test-ofdm": 600, "test-sync": 500, "test-sched": 300, "test-regs": 300,
                "test-fft": 240, "test-ingest": 240, "test-peak": 120, "test-model": 120,
                "test-mult": 60, "test-channel": 60, "test-track": 30}


def cpu_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


class Slots:
    """Simulation slots shared with the runners below through a named pipe (VRX_SLOTS).

    Every simulation holds one byte of the pipe while it runs, so the targets
    together never run more simulations than there are slots.
    """

    def __init__(self, path, count):
        path.unlink(missing_ok=True)
        os.mkfifo(path)
        self.path = path
        # Opened for both reading and writing, so that neither end ever blocks on open or sees EOF
        self.fd = os.open(path, os.O_RDWR)
        os.write(self.fd, b"s" * count)

    def take(self, count):
        return b"".join(os.read(self.fd, 1) for _ in range(count))

    def give(self, tokens):
        os.write(self.fd, tokens)


def run_target(name, command, env, logs, slots, tokens, results):
    """Run one target, giving back the slot tokens that were taken for it."""
    start = time.monotonic()
    try:
        with open(logs / f"{name}.log", "w") as out:
            out.write(f"$ {shlex.join(command)}\n")
            out.flush()
            status = subprocess.run(command, cwd=ROOT, env=env, stdout=out,
                                    stderr=subprocess.STDOUT).returncode
    finally:
        slots.give(tokens)
    (logs / f"{name}.rc").write_text(f"{status}\n")
    seconds = time.monotonic() - start
    results[name] = (status, seconds)
    print(f"{name}: {'passed' if status == 0 else 'FAILED'} in {seconds:.0f} s", flush=True)
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build",
                        help="build root of every target")
    parser.add_argument("--jobs", type=int, default=0, help="simulations at once, nproc when 0")
    parser.add_argument("--coverage-flags", default="",
                        help="Verilator options of a coverage build; each target then writes "
                        "its coverage files into BUILD/dat/TARGET")
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()
    start = time.monotonic()
    jobs = args.jobs or cpu_count()
    build = args.build.resolve()
    logs = build / "test-logs"
    logs.mkdir(parents=True, exist_ok=True)
    for stale in list(logs.glob("*.log")) + list(logs.glob("*.rc")):
        stale.unlink()
    slots = Slots(logs / "slots.fifo", jobs)

    # The targets run serially inside, whatever the enclosing make was given
    env = {name: value for name, value in os.environ.items()
           if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    # Unit builds hold one slot each, so they compile with few jobs
    env.update(VRX_SLOTS=str(slots.path), VRX_TB_BUILD=str(build / "tb"), VRX_BUILD_JOBS="2",
               VRX_COVERAGE_FLAGS=args.coverage_flags)
    make = ["make", "--no-print-directory", f"BUILD_ROOT={build}",
            f"VRX_COVERAGE_FLAGS={args.coverage_flags}"]

    def target_env(name):
        if not args.coverage_flags:
            return env
        folder = build / "dat" / name
        folder.mkdir(parents=True, exist_ok=True)
        for stale in list(folder.glob("*.dat")) + list(folder.glob("*.run")):
            stale.unlink()
        return dict(env, VRX_COVERAGE_DIR=str(folder))

    results = {}
    threads = []
    top = [name for name in args.targets if name in TOP_TARGETS]
    units = sorted((name for name in args.targets if name not in TOP_TARGETS),
                   key=lambda name: -UNIT_SECONDS.get(name, 300))

    def launch(name, command, tokens):
        threads.append(threading.Thread(target=run_target, args=(
            name, command, target_env(name), logs, slots, tokens, results)))
        threads[-1].start()

    # Every top-level simulation waits for the testbench build, so it starts first
    # with a compile job on most cores. Its three variants end in one long compile
    # each, so it holds one slot per variant and the unit targets share the rest.
    def top_lane(tokens):
        status = run_target("top-build", [sys.executable, "dv/tb/run_top.py", "--build-only",
                                          "--jobs", str(max(1, jobs * 3 // 4))],
                            target_env("top-build"), logs, slots, tokens, results)
        for name in top:
            if status:
                (logs / f"{name}.log").write_text("the top-level testbench did not build, "
                                                  f"see {logs / 'top-build.log'}\n")
                (logs / f"{name}.rc").write_text("1\n")
                results[name] = (1, 0.0)
                continue
            # Each runner has a pool as large as the machine, and its simulations share the slots
            command = make + [name, f"{TOP_TARGETS[name]}=--no-build --jobs {jobs}"]
            if name == "test-top":
                command.append(f"TOP_BUILD={build / 'tb'}")
            launch(name, command, b"")

    if top:
        build_tokens = slots.take(min(jobs, 3))
        threads.append(threading.Thread(target=top_lane, args=(build_tokens,)))
        threads[-1].start()
    # Units start longest first, each when a slot is free
    for name in units:
        launch(name, make + [name] + UNIT_FLAGS.get(name, []),
              slots.take(min(jobs, UNIT_SLOTS.get(name, 1))))
    # The top-level runners add threads of their own, so wait until none is left
    while any(thread.is_alive() for thread in threads):
        for thread in list(threads):
            thread.join()

    os.close(slots.fd)
    slots.path.unlink(missing_ok=True)
    times = [f"{name} {results[name][1]:.0f} s" for name in sorted(results)]
    (logs / "times.txt").write_text("\n".join(times) + "\n")
    print(f"wall time {time.monotonic() - start:.0f} s on {jobs} slots: " + ", ".join(times))
    return 0


if __name__ == "__main__":
    sys.exit(main())
