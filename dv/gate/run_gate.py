#!/usr/bin/env python3
"""Gate-level checks on the synthesized netlist of the small build."""

import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

import liberty_cells

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tb"))
import run_top as top_runner  # noqa: E402

NETLIST = ROOT / "build" / "pnr" / "vrx_top" / "results" / "asap7" / "vrx" / "base" / "1_2_yosys.v"
BUILD = ROOT / "build" / "gate"
NUM_CHANNELS = 1
MAX_SF = 8
TOP_CASE = "small_m256"
RESET_TIMEOUT_S = 1800
CELL_TIMEOUT_S = 600
LIBERTY_FAMILIES = ("SIMPLE", "AO", "OA", "INVBUF", "SEQ")
# Compile jobs of the testbench build, kept low because layouts run beside it
GATE_JOBS = 4
SEQUENTIAL_STEPS = 512
VERDICT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?:: (.*))?$")


def platform():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("gate: FLOW_HOME is not set")
    return pathlib.Path(flow_home) / "platforms" / "asap7"


def cell_models():
    folder = platform() / "verilog" / "stdcell"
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


def liberty_files():
    folder = platform() / "lib" / "NLDM"
    files = []
    for family in LIBERTY_FAMILIES:
        found = sorted(folder.glob(f"asap7sc7p5t_{family}_RVT_TT_nldm_*.lib*"))
        if len(found) != 1:
            sys.exit(f"gate: {len(found)} TT Liberty files of the {family} cells in {folder}")
        files += found
    return files


def netlist_cells(netlist):
    """Every module that the netlist instantiates."""
    instance = re.compile(r"^\s*([A-Za-z_]\w*)\s+(?:\\\S+|[A-Za-z_]\w*)\s*\($", re.M)
    return set(instance.findall(netlist.read_text())) - {"module"}


def macro_names():
    names = set()
    for path in macro_models():
        names |= set(re.findall(r"^module\s+(\w+)", path.read_text(), flags=re.M))
    return names


def liberty_models(used):
    """Write the Liberty-derived cell models, or exit if the netlist uses a cell without one."""
    try:
        models, skipped = liberty_cells.convert(liberty_files())
    except (OSError, ValueError) as error:
        sys.exit(f"gate: Liberty cells: {error}")
    missing = sorted(used - set(models) - macro_names())
    if missing:
        reasons = ", ".join(f"{name} ({skipped.get(name, 'not in the Liberty files')})"
                            for name in missing)
        sys.exit(f"gate: no model for {reasons}")
    # Only the compared cells go into the build, so that a cell type missed here cannot
    # slip through unchecked
    path = BUILD / "liberty_cells.v"
    liberty_cells.write_models(path, {name: models[name] for name in used if name in models}, {})
    return path, models


def cell_bench(cells, models):
    """Icarus testbench that drives each cell of the platform models and its Liberty model
    with the same inputs and compares the outputs. Combinational cells see every input
    value. Cells with state see a seeded random walk that flips one input at a time, so
    that a clock edge never meets a data change, and are compared wherever the platform
    model is known."""
    lines = ["`timescale 1ns / 1ps", "module vrx_gate_cell_tb;", "  integer errors = 0;",
             "  integer known;", "  integer step;", "  integer position;"]
    checks = []
    for index, name in enumerate(cells):
        inputs = models[name]["inputs"]
        outputs = models[name]["outputs"]
        lines += [f"  reg [{len(inputs) - 1}:0] in_{index};",
                  f"  wire [{len(outputs) - 1}:0] platform_{index};",
                  f"  wire [{len(outputs) - 1}:0] liberty_{index};"]
        for model, result in ((name, "platform"), (name + "_liberty", "liberty")):
            ports = [f".{pin}(in_{index}[{bit}])" for bit, pin in enumerate(inputs)]
            ports += [f".{pin}({result}_{index}[{bit}])" for bit, pin in enumerate(outputs)]
            lines.append(f"  {model} u_{result}_{index} ({', '.join(ports)});")
        mismatch = (f'$display("ERROR {name}: inputs {" ".join(reversed(inputs))} = %b, platform %b, '
                    f'Liberty %b", in_{index}, platform_{index}, liberty_{index});')
        if models[name]["sequential"]:
            checks += [
                "    known = 0;",
                f"    in_{index} = $random;",
                f"    for (step = 0; step < {SEQUENTIAL_STEPS}; step = step + 1) begin",
                f"      position = {{$random}} % {len(inputs)};",
                f"      in_{index}[position] = ~in_{index}[position];",
                "      #1;",
                f"      if (!$isunknown(platform_{index})) begin",
                "        known = known + 1;",
                f"        if (liberty_{index} !== platform_{index}) begin",
                "          errors = errors + 1;",
                f"          {mismatch}",
                "        end",
                "      end",
                "    end",
                f"    if (known < {SEQUENTIAL_STEPS // 2}) begin",
                "      errors = errors + 1;",
                f'      $display("ERROR {name}: platform model known in %0d of {SEQUENTIAL_STEPS} '
                'steps", known);',
                "    end",
            ]
        else:
            checks += [
                f"    for (step = 0; step < {2 ** len(inputs)}; step = step + 1) begin",
                f"      in_{index} = step;",
                "      #1;",
                f"      if ($isunknown(platform_{index}) || liberty_{index} !== platform_{index}) begin",
                "        errors = errors + 1;",
                f"        {mismatch}",
                "      end",
                "    end",
            ]
    lines += ["  initial begin"] + checks + [
        f'    if (errors == 0) $display("TEST PASSED gate_cells");',
        '    else $display("TEST FAILED gate_cells: %0d mismatches", errors);',
        "    $finish;", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def check_cells(used, models):
    """Compare the Liberty models of the cells in the netlist with the platform's models."""
    out = BUILD / "cells"
    out.mkdir(parents=True, exist_ok=True)
    cells = sorted(used & set(models))
    renamed, skipped = liberty_cells.convert(liberty_files(), suffix="_liberty")
    liberty_cells.write_models(out / "liberty_cells.v", renamed, skipped)
    (out / "vrx_gate_cell_tb.v").write_text(cell_bench(cells, models))
    compile_cmd = ["iverilog", "-g2012", "-o", str(out / "sim"), "-s", "vrx_gate_cell_tb",
                   str(out / "vrx_gate_cell_tb.v"), str(out / "liberty_cells.v")]
    compile_cmd += [str(path) for path in cell_models()]
    result = subprocess.run(compile_cmd, capture_output=True, text=True)
    (out / "build.log").write_text(" ".join(compile_cmd) + "\n" + result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stderr[-2000:])
        print("FAIL gate_cells: iverilog failed")
        return False
    try:
        sim = subprocess.run(["vvp", "-n", str(out / "sim")], capture_output=True, text=True,
                             timeout=CELL_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        print(f"FAIL gate_cells: wall-clock time-out after {CELL_TIMEOUT_S} s")
        return False
    (out / "sim.log").write_text(sim.stdout + sim.stderr)
    errors = [line for line in sim.stdout.splitlines() if line.startswith("ERROR")]
    verdicts = [match for match in map(VERDICT.match, sim.stdout.splitlines()) if match]
    for line in errors[:10]:
        print(line)
    if len(verdicts) != 1 or verdicts[0].group(1) != "PASSED" or errors:
        print(f"FAIL gate_cells: Liberty models differ from the platform models, see {out / 'sim.log'}")
        return False
    print(f"PASS gate_cells: {len(cells)} cell types of the netlist match the platform models")
    return True


def build_top(netlist, cells):
    """Verilate and compile the top-level testbench around the netlist, into the folder
    that run_top.py runs the small build from. Returns an error text or None."""
    obj = BUILD / "tb" / "small" / "obj"
    shutil.rmtree(obj, ignore_errors=True)
    obj.mkdir(parents=True)
    log = obj.parent / "build.log"
    cmd = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert",
        "--x-assign", "unique", "--x-initial", "unique",
        "--timescale", "1ps/1ps", "-Wno-fatal",
        "--top-module", "vrx_tb", "-Mdir", str(obj), "-o", "vrx_tb",
        f"+define+VRX_GATE_NUM_CHANNELS={NUM_CHANNELS}", f"+define+VRX_GATE_MAX_SF={MAX_SF}",
    ]
    cmd += [f"+define+{name}={value}" for name, value in top_runner.BUILDS["small"].items()]
    cmd += [str(ROOT / "dv" / "gate" / "vrx_top_gate.sv"), str(netlist), str(cells)]
    cmd += [str(path) for path in macro_models()]
    cmd += [str(ROOT / path) for path in top_runner.TB_SOURCES]
    start = time.monotonic()
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    text = " ".join(cmd) + "\n" + result.stdout + result.stderr
    if result.returncode != 0 or not (obj / "Vvrx_tb.mk").exists():
        log.write_text(text)
        return "verilator failed: " + top_runner.last_error(result.stdout + result.stderr,
                                                         f"exit status {result.returncode}")
    verilated = time.monotonic() - start

    wrapper = ["include Vvrx_tb.mk", "OPT_FAST := -O2"]
    for source in sorted(obj.glob("Vvrx_tb_*.cpp")):
        if source.stat().st_size > top_runner.LARGE_SOURCE_BYTES and "__Slow" not in source.name:
            target = source.with_suffix(".o").name
            wrapper += [f"{target}: private OPT_FAST := -O1", f"{target}: private VK_PCH_I_FAST :="]
    (obj / "vrx_gate_build.mk").write_text("\n".join(wrapper) + "\n")
    make = ["make", "-C", str(obj), "-f", "vrx_gate_build.mk", "-j", str(GATE_JOBS)]
    result = subprocess.run(make, capture_output=True, text=True)
    text += "\n".join(wrapper) + "\n" + " ".join(make) + "\n" + result.stdout + result.stderr
    log.write_text(text)
    if result.returncode != 0 or not (obj / "vrx_tb").exists():
        return "compile failed: " + top_runner.last_error(result.stdout + result.stderr,
                                                       f"exit status {result.returncode}")
    print(f"gate: testbench built, {verilated:.0f} s in Verilator and "
          f"{time.monotonic() - start - verilated:.0f} s in the compiler", flush=True)
    return None


def run_top():
    netlist = renamed_netlist()
    used = netlist_cells(netlist)
    cells, models = liberty_models(used)
    if not check_cells(used, models):
        return 1
    error = build_top(netlist, cells)
    if error:
        print(f"FAIL {TOP_CASE}: {error}, see {BUILD / 'tb' / 'small' / 'build.log'}")
        return 1
    env = dict(os.environ, VRX_TB_BUILD=str(BUILD / "tb"))
    command = [sys.executable, str(ROOT / "dv" / "tb" / "run_top.py"), "--case", TOP_CASE,
               "--no-sva", "--no-build", "--jobs", "1"]
    return subprocess.run(command, cwd=ROOT, env=env).returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("check", choices=("reset", "top"))
    args = parser.parse_args()
    return run_reset() if args.check == "reset" else run_top()


if __name__ == "__main__":
    sys.exit(main())
