#!/usr/bin/env python3
"""Gate-level checks on the synthesized netlist of the small build."""

import argparse
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
NETLIST = ROOT / "build" / "pnr" / "vrx_top" / "results" / "asap7" / "vrx" / "base" / "1_2_yosys.v"
BUILD = ROOT / "build" / "gate"
NUM_CHANNELS = 1
MAX_SF = 8
TOP_CASE = "small_m256"
RESET_TIMEOUT_S = 1800
VERDICT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?:: (.*))?$")


def cell_models():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("gate: FLOW_HOME is not set")
    folder = pathlib.Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [path for path in cells if not path.is_file()]
    if len(cells) < 2 or missing:
        sys.exit(f"gate: asap7 cell models not found in {folder}")
    return cells


def renamed_netlist():
    """Copy the netlist with its top renamed, so that a wrapper can take the name vrx_top."""
    if not NETLIST.is_file():
        sys.exit(f"gate: no netlist at {NETLIST}, run make gate-synth")
    text, count = re.subn(r"^module vrx_top\(", "module vrx_top_netlist(", NETLIST.read_text(),
                          flags=re.M)
    if count != 1:
        sys.exit(f"gate: {NETLIST} has {count} vrx_top modules")
    BUILD.mkdir(parents=True, exist_ok=True)
    copy = BUILD / "vrx_top_netlist.v"
    copy.write_text(text)
    return copy


def macro_models():
    return sorted((ROOT / "syn" / "models").glob("*.v"))


def run_reset():
    out = BUILD / "reset"
    out.mkdir(parents=True, exist_ok=True)
    sources = ([ROOT / "dv" / "gate" / "vrx_gate_reset_tb.sv", renamed_netlist()]
               + cell_models() + macro_models())
    compile_cmd = ["iverilog", "-g2012", "-o", str(out / "sim"), "-s", "vrx_gate_reset_tb"]
    compile_cmd += [str(path) for path in sources]
    result = subprocess.run(compile_cmd, capture_output=True, text=True)
    (out / "build.log").write_text(" ".join(compile_cmd) + "\n" + result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stderr[-2000:])
        print("FAIL gate_reset: iverilog failed")
        return 1
    try:
        sim = subprocess.run(["vvp", "-n", str(out / "sim")], capture_output=True, text=True,
                             timeout=RESET_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        print(f"FAIL gate_reset: wall-clock time-out after {RESET_TIMEOUT_S} s")
        return 1
    (out / "sim.log").write_text(sim.stdout + sim.stderr)
    verdicts = [VERDICT.match(line) for line in sim.stdout.splitlines()]
    verdicts = [match for match in verdicts if match]
    errors = [line for line in sim.stdout.splitlines() if line.startswith("ERROR")]
    for line in errors[:10]:
        print(line)
    if len(verdicts) != 1 or verdicts[0].group(2) != "gate_reset":
        print(f"FAIL gate_reset: no verdict line, see {out / 'sim.log'}")
        return 1
    if verdicts[0].group(1) != "PASSED" or errors:
        print(f"FAIL gate_reset: {verdicts[0].group(3)}")
        return 1
    print("PASS gate_reset: every control output known in and after reset, ID read back")
    return 0


def run_top():
    file_list = BUILD / "netlist.f"
    lines = [f"+define+VRX_GATE_NUM_CHANNELS={NUM_CHANNELS}", f"+define+VRX_GATE_MAX_SF={MAX_SF}",
             str(ROOT / "dv" / "gate" / "vrx_top_gate.sv"), str(renamed_netlist())]
    lines += [str(path) for path in cell_models() + macro_models()]
    file_list.write_text("\n".join(lines) + "\n")
    env = dict(os.environ, VRX_TB_BUILD=str(BUILD / "tb"))
    command = [sys.executable, str(ROOT / "dv" / "tb" / "run_top.py"), "--case", TOP_CASE,
               "--rtl-list", str(file_list), "--no-sva", "--jobs", "2"]
    return subprocess.run(command, cwd=ROOT, env=env).returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("check", choices=("reset", "top"))
    args = parser.parse_args()
    return run_reset() if args.check == "reset" else run_top()


if __name__ == "__main__":
    sys.exit(main())
