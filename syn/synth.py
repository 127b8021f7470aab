#!/usr/bin/env python3
"""Synthesize vrx_top with the asap7 flow, time it at the slow corner and summarize."""

import argparse
import json
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]
BUILD = ROOT / "build" / "synth"


def set_build(folder):
    global BUILD, FLOW_WORK, RESULTS, REPORTS, STA_OUT
    BUILD = folder if folder.is_absolute() else ROOT / folder
    FLOW_WORK = BUILD / "flow"
    RESULTS = FLOW_WORK / "results" / "asap7" / "vrx" / "base"
    REPORTS = FLOW_WORK / "reports" / "asap7" / "vrx" / "base"
    STA_OUT = BUILD / "sta"


set_build(BUILD)

MULT_INSTANCES = 4
SRAM_LIMIT_BITS = 1_250_000
RAM_WRAPPERS = ("vrx_ram_sp", "vrx_ram_1r1w")
MACRO_PREFIXES = ("fakeram", "fakeregfile")
SLANG_ARGS = "-D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions"
PARAMETERS = "-G NUM_CHANNELS=8 -G MAX_SF=12"
WORST_COUNT = 10
UNITS = ("vrx_ingest", "vrx_sched", "vrx_fft", "vrx_peak", "vrx_sync", "vrx_ofdm", "vrx_regs")

problems = []
lines = []
stat_macros = {}


def say(text=""):
    lines.append(text)


def fail(text):
    problems.append(text)
    say(f"FAIL: {text}")


def shown(path):
    return os.path.relpath(path, ROOT)


def run(command, log, **kwargs):
    with open(log, "w") as handle:
        return subprocess.run(
            command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT, **kwargs
        ).returncode


def flow_make(*targets):
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("synth: FLOW_HOME is not set")
    return [
        "make",
        "--no-print-directory",
        "-f",
        f"{flow_home}/Makefile",
        f"DESIGN_CONFIG={ROOT}/syn/config.mk",
        f"WORK_HOME={FLOW_WORK}",
        f"NUM_CORES={os.cpu_count()}",
        *targets,
    ]


def base_name(module):
    return module.split("$")[0]


def is_constant(bits):
    return all(isinstance(bit, str) for bit in bits)


def constant_value(bits):
    text = "".join(reversed(bits))
    return int(text, 2) if re.fullmatch("[01]+", text) else text


def yosys_json(commands, target, log):
    target.unlink(missing_ok=True)
    status = run(["yosys", "-q", "-p", f"{commands}; write_json {target}"], log)
    if status != 0 or not target.exists():
        fail(f"yosys inventory step failed, see {shown(log)}")
        return None
    return json.loads(target.read_text())["modules"]


# Synthesis

def synthesize():
    BUILD.mkdir(parents=True, exist_ok=True)
    log = BUILD / "flow.log"
    status = run(flow_make("synth"), log)
    if status != 0:
        fail(f"flow synthesis stopped (exit {status}), see {shown(log)}")
        text = log.read_text(errors="replace")
        for line in text.splitlines():
            if re.search(r"ERROR|Error:|SYNTH_MEMORY_MAX_BITS|exceeds", line):
                say("  " + line.strip())
        return False
    return True


def library_files():
    output = subprocess.run(
        flow_make("print-LIB_FILES"), capture_output=True, text=True, cwd=ROOT
    ).stdout
    match = re.search(r"^LIB_FILES:\s*(.*)$", output, re.M)
    if not match or not match.group(1).split():
        fail("could not read LIB_FILES from the flow")
        return []
    return match.group(1).split()


# Cells and area

def report_cells(libraries):
    stat = REPORTS / "synth_stat.txt"
    if not stat.exists():
        fail("synth_stat.txt is missing")
        return
    text = stat.read_text()
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    area = re.search(r"Chip area for module '\\?vrx_top':\s*([\d.]+)", text)
    if not cells or not area:
        fail("cell count or area not found in synth_stat.txt")
        return

    # The chip area counts each macro at its liberty area
    macro_count = 0
    liberty_area = 0.0
    for count, name in re.findall(r"^\s*(\d+)\s+\S+\s+(fake\w+)\s*$", text, re.M):
        library = next((lib for lib in libraries if pathlib.Path(lib).stem == name), None)
        match = library and re.search(r"area\s*:\s*([\d.]+)", pathlib.Path(library).read_text())
        if not match:
            fail(f"no area for macro {name}")
            continue
        stat_macros[name] = int(count)
        macro_count += int(count)
        liberty_area += int(count) * float(match.group(1))
    total = float(area.group(1))
    say("Cells and area")
    say(f"  standard cells       {int(cells.group(1)) - macro_count:>10,}   {total - liberty_area:>12,.1f} um^2")
    say(f"  macros               {macro_count:>10,}")
    say()


# Multipliers, RAMs and ROMs, from the design that was handed to synthesis

def inventory():
    canonical = RESULTS / "1_1_yosys_canonicalize.rtlil"
    if not canonical.exists():
        fail("canonical design from the flow is missing")
        return
    mapped = yosys_json(
        f"read_rtlil {canonical}; delete =A:liberty_cell; proc; opt_clean; memory_collect",
        BUILD / "inventory_macros.json",
        BUILD / "inventory_macros.log",
    )
    # The register-array build gives the logical size of every wrapper
    logical = yosys_json(
        f"read_slang {SLANG_ARGS} {PARAMETERS} -f rtl/vrx.f --top vrx_top; "
        "proc; opt_clean; memory_collect",
        BUILD / "inventory_logical.json",
        BUILD / "inventory_logical.log",
    )
    if mapped is None or logical is None:
        return

    report_multipliers(mapped)
    report_rams(mapped, logical)
    report_roms(mapped)


def report_multipliers(modules):
    instances = [
        name
        for module in modules.values()
        for name, cell in module["cells"].items()
        if base_name(cell["type"]) == "vrx_mult"
    ]
    general = []
    scaled = []
    for name, module in modules.items():
        if base_name(name) == "vrx_mult":
            continue
        for cell in module["cells"].values():
            if cell["type"] != "$mul":
                continue
            a_bits = cell["connections"]["A"]
            b_bits = cell["connections"]["B"]
            where = cell["attributes"].get("src", "?")
            if is_constant(a_bits) or is_constant(b_bits):
                factor = constant_value(a_bits if is_constant(a_bits) else b_bits)
                scaled.append((name.split("$", 1)[-1], where, factor))
            else:
                general.append((name.split("$", 1)[-1], where))

    say("Multipliers")
    say(f"  vrx_mult instances   {len(instances):>10} (required {MULT_INSTANCES})")
    say(f"  $mul of two signals outside vrx_mult {len(general):>4} (required 0)")
    for path, where in general:
        say(f"    {path}  {where}")
    say(f"  $mul by a constant outside vrx_mult  {len(scaled):>4}")
    sites = {}
    for _, where, factor in scaled:
        sites[(where, factor)] = sites.get((where, factor), 0) + 1
    for (where, factor), count in sorted(sites.items()):
        say(f"    x {factor:<6} {where}" + (f" ({count} instances)" if count > 1 else ""))
    say()
    if len(instances) != MULT_INSTANCES:
        fail(f"{len(instances)} vrx_mult instances")
    if general:
        fail(f"{len(general)} multipliers of two signals outside vrx_mult")


def memories(module):
    for cell in module["cells"].values():
        if cell["type"] == "$mem_v2":
            parameters = cell["parameters"]
            yield int(parameters["SIZE"], 2), int(parameters["WIDTH"], 2)


def report_rams(mapped, logical):
    say("SRAM (RAM wrapper instances)")
    say(f"  {'instance':<44} {'depth x width':>14} {'bits':>10}   macros")
    total_logical = 0
    macro_use = {}
    wrappers = [name for name in mapped if base_name(name) in RAM_WRAPPERS]
    if not wrappers:
        fail("no RAM wrapper instances found")
    for name in sorted(wrappers, key=lambda item: item.split("$", 1)[-1]):
        path = name.split("$", 1)[-1]
        arrays = list(memories(logical.get(name, {"cells": {}})))
        if len(arrays) != 1:
            fail(f"no single register array for {path} in the logical build")
            continue
        depth, width = arrays[0]
        bits = depth * width
        total_logical += bits
        macros = {}
        for cell in mapped[name]["cells"].values():
            if cell["type"].startswith(MACRO_PREFIXES):
                macros[cell["type"]] = macros.get(cell["type"], 0) + 1
        for macro, count in macros.items():
            macro_use[macro] = macro_use.get(macro, 0) + count
        placed = ", ".join(f"{count} x {macro}" for macro, count in macros.items())
        say(f"  {path:<44} {f'{depth} x {width}':>14} {bits:>10,}   {placed or 'registers'}")
    say(f"  {'logical bits':<44} {'':>14} {total_logical:>10,}")
    say()
    if total_logical > SRAM_LIMIT_BITS:
        fail(f"logical SRAM {total_logical:,} bits over the budget of {SRAM_LIMIT_BITS:,} bits")
    report_macros(total_logical, macro_use)


def netlist_macros():
    netlist = RESULTS / "1_2_yosys.v"
    if not netlist.exists():
        return {}
    counts = {}
    for name in re.findall(r"^\s*(fake(?:ram|regfile)\w*)\s+\S+\s*\(", netlist.read_text(), re.M):
        counts[name] = counts.get(name, 0) + 1
    return counts


def lef_area(macro):
    lef = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lef" / f"{macro}.lef"
    if not lef.exists():
        return None
    match = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", lef.read_text(), re.M)
    return float(match.group(1)) * float(match.group(2)) if match else None


def report_macros(total_logical, wrapper_macros):
    counts = netlist_macros()
    say("SRAM macros in the netlist (outline area from the platform LEF)")
    say("  macro                 count   bits each       bits   um^2 each        um^2")
    total_count = total_bits = 0
    total_area = 0.0
    for macro, count in sorted(counts.items()):
        depth, width = (int(value) for value in re.findall(r"(\d+)x(\d+)", macro)[0])
        area = lef_area(macro)
        if area is None:
            fail(f"no SIZE for {macro} in the platform LEF")
            continue
        total_count += count
        total_bits += count * depth * width
        total_area += count * area
        say(f"  {macro:<20} {count:>6} {depth * width:>11,} {count * depth * width:>10,}"
            f" {area:>11,.1f} {count * area:>11,.1f}")
    say(f"  {'instantiated':<20} {total_count:>6} {'':>11} {total_bits:>10,} {'':>11}"
        f" {total_area:>11,.1f}")
    if not counts:
        fail("no SRAM macros found in the synthesized netlist")
    if counts != stat_macros:
        fail("the macros of the netlist and of synth_stat.txt differ")
    if counts != wrapper_macros:
        say("  note: synthesis removed macros whose read data reaches no output")
    say(f"  budget {SRAM_LIMIT_BITS:,} bits: instantiated {total_bits:,} bits "
        f"({total_bits / SRAM_LIMIT_BITS:.2f} times the budget), logical {total_logical:,} bits")

    # The delivered build is the macro netlist, so its bits are the ones that count
    if total_bits > SRAM_LIMIT_BITS:
        fail(f"SRAM budget missed: the netlist instantiates {total_bits:,} bits in "
             f"{total_count} macros ({total_area:,.1f} um^2), over the budget of "
             f"{SRAM_LIMIT_BITS:,} bits (logical {total_logical:,} bits)")
    say()


def report_roms(modules):
    say("ROM tables (case ROMs, mapped to logic)")
    total = 0
    for name in sorted(modules):
        if not base_name(name).endswith("_table"):
            continue
        for depth, width in memories(modules[name]):
            total += depth * width
            path = name.split("$", 1)[-1]
            say(f"  {path:<44} {f'{depth} x {width}':>14} {depth * width:>10,}")
    if total == 0:
        fail("no ROM tables found")
    say(f"  {'ROM bits':<44} {'':>14} {total:>10,}")
    say()


# Cells by unit, from a generic synthesis that keeps the hierarchy

def start_units(libraries):
    macros = [lib for lib in libraries if pathlib.Path(lib).name.startswith(MACRO_PREFIXES)]
    if not macros:
        fail("no macro libraries for the per-unit synthesis")
        return None
    BUILD.mkdir(parents=True, exist_ok=True)
    for name in ("units.json", "units_stat.txt"):
        (BUILD / name).unlink(missing_ok=True)
    commands = (
        f"read_liberty -lib {' '.join(macros)}; "
        f"read_slang {SLANG_ARGS} -D VRX_ASAP7_MACROS {PARAMETERS} -f rtl/vrx.f --top vrx_top; "
        f"synth -top vrx_top; tee -q -o {BUILD / 'units_stat.txt'} stat; "
        f"write_json {BUILD / 'units.json'}"
    )
    with open(BUILD / "units.log", "w") as log:
        return subprocess.Popen(["yosys", "-q", "-p", commands], stdout=log,
                                stderr=subprocess.STDOUT, cwd=ROOT)


def is_flop(kind):
    return "DFF" in kind.upper()


def report_units(process):
    if process is None:
        return
    status = process.wait()
    log = shown(BUILD / "units.log")
    design = BUILD / "units.json"
    stat = BUILD / "units_stat.txt"
    if status != 0 or not design.exists() or not stat.exists():
        fail(f"per-unit synthesis failed (exit {status}), see {log}")
        return
    modules = json.loads(design.read_text())["modules"]
    if "vrx_top" not in modules:
        fail("per-unit synthesis has no vrx_top")
        return

    def is_instance(kind):
        return kind in modules and not modules[kind].get("attributes", {}).get("blackbox")

    # Totals per instance, folded by path with generate indices as [*]
    rows = {}

    def walk(name, path, label, depth):
        own = flops = 0
        children = []
        for cell_name, cell in modules[name]["cells"].items():
            if is_instance(cell["type"]):
                children.append((cell_name, cell["type"]))
            else:
                own += 1
                flops += is_flop(cell["type"])
        key = re.sub(r"\[\d+\]", "[*]", path)
        row = rows.setdefault(key, {"label": re.sub(r"\[\d+\]", "[*]", label),
                                    "module": base_name(name), "depth": depth, "count": 0,
                                    "own": 0, "total": 0, "flops": 0})
        total = own
        for cell_name, kind in children:
            child_total, child_flops = walk(kind, f"{path}.{cell_name}", cell_name, depth + 1)
            total += child_total
            flops += child_flops
        row["count"] += 1
        row["own"] += own
        row["total"] += total
        row["flops"] += flops
        return total, flops

    block, block_flops = walk("vrx_top", "vrx_top", "vrx_top", 0)

    # Yosys must agree with the sum of the tree
    match = re.search(r"=== design hierarchy ===.*?^\s*(\d+)\s+vrx_top\s*$",
                      stat.read_text(), re.M | re.S)
    if not match:
        fail("block cell count not found in units_stat.txt")
    elif int(match.group(1)) != block:
        fail(f"per-unit cells add up to {block:,}, Yosys counts {int(match.group(1)):,}")
    present = {row["module"] for row in rows.values() if row["depth"] == 1}
    for unit in UNITS:
        if unit not in present:
            fail(f"unit {unit} missing from the per-unit synthesis")
    if block == 0:
        fail("per-unit synthesis has no cells")
        return

    say("Cells by unit (Yosys generic synthesis with the hierarchy kept, internal gate cells)")
    say(f"  {'instance':<46} {'module':<20} {'count':>5} {'cells':>9} {'share':>6}"
        f" {'own':>9} {'flops':>8}")
    for row in rows.values():
        name = "  " * row["depth"] + row["label"]
        say(f"  {name:<46} {row['module']:<20} {row['count']:>5} {row['total']:>9,}"
            f" {100 * row['total'] / block:>5.1f}% {row['own']:>9,} {row['flops']:>8,}")
    say(f"  block: {block:,} cells, {block_flops:,} flops")
    say()


# Timing

def unit_of(name):
    return name.split(".")[0] if "." in name.split("/")[0] else "ports"


def describe(path):
    points = path.get("source_path", [])
    if not points or "slack" not in path:
        return None
    start = path["startpoint"]
    end = path["endpoint"]
    stages = []
    for point in points:
        if point.get("instance") and point["instance"] not in stages:
            stages.append(point["instance"])
    # Registers at either end are not logic levels
    if "/" in start and stages:
        stages = stages[1:]
    if "/" in end and stages:
        stages = stages[:-1]
    return start, end, path["slack"] * 1e12, len(stages)


def load_paths(file):
    if not file.exists() or file.stat().st_size == 0:
        return None
    try:
        return json.loads(file.read_text()).get("checks")
    except json.JSONDecodeError:
        return None


def read_value(file, name):
    if not file.exists():
        return None
    match = re.search(rf"^{name}\s+(-?[\d.]+)\s*$", file.read_text(), re.M)
    return float(match.group(1)) if match else None


def timing(libraries, units):
    netlist = RESULTS / "1_2_yosys.v"
    if not netlist.exists():
        fail("synthesized netlist is missing")
        return
    STA_OUT.mkdir(parents=True, exist_ok=True)
    for old in STA_OUT.iterdir():
        old.unlink()
    environment = dict(
        os.environ,
        VRX_LIBS=" ".join(libraries),
        VRX_NETLIST=str(netlist),
        VRX_SDC=str(ROOT / "syn" / "constraints.sdc"),
        VRX_OUT=str(STA_OUT),
        VRX_UNITS=" ".join(units),
    )
    log = BUILD / "sta.log"
    status = run(["sta", "-no_init", "-exit", "syn/sta.tcl"], log, env=environment)
    text = log.read_text(errors="replace")
    if status != 0 or "VRX_STA_DONE" not in text:
        fail(f"static timing did not finish, see {shown(log)}")
        return
    for line in text.splitlines():
        if "VRX_ERROR" in line or line.startswith("Error"):
            fail(f"sta: {line.strip()}")

    wns = read_value(STA_OUT / "setup_wns.txt", "wns max")
    tns = read_value(STA_OUT / "setup_tns.txt", "tns max")
    hold = read_value(STA_OUT / "hold_wns.txt", "wns min")
    worst = load_paths(STA_OUT / "setup_worst.json")
    failing = []
    failing_file = STA_OUT / "setup_failing.txt"
    for line in failing_file.read_text().splitlines() if failing_file.exists() else []:
        match = re.match(r"^(\S+) \(\S+\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \(VIOLATED\)", line)
        if match:
            failing.append((match.group(1), float(match.group(2))))
    if None in (wns, tns, hold) or not worst:
        fail("a timing report section is missing or unparsed")
        return

    say("Setup timing at the slow corner (SS, 0.63 V, 100 C), 1,667 ps clock, no wire load")
    say(f"  WNS {wns:>10.1f} ps")
    say(f"  TNS {tns:>10.1f} ps")
    say(f"  failing endpoints {len(failing):,}")
    say(f"  hold WNS {hold:.1f} ps (ideal clock)")
    say()
    say(f"  {WORST_COUNT} worst endpoints")
    say(f"  {'slack':>8} {'depth':>5}  endpoint <- start point")
    for path in worst[:WORST_COUNT]:
        described = describe(path)
        if described is None:
            fail("unparsed path in setup_worst.json")
            continue
        start, end, slack, depth = described
        say(f"  {slack:>8.1f} {depth:>5}  {end} <- {start}")
    say()

    listed = load_paths(STA_OUT / "setup_failing.json") or []
    if failing and not listed:
        fail("failing paths could not be read from setup_failing.json")
    if failing:
        say(f"  failing paths (first {len(listed)} of {len(failing)})")
        say(f"  {'slack':>8} {'depth':>5}  endpoint <- start point")
        for path in listed:
            described = describe(path)
            if described is None:
                fail("unparsed path in setup_failing.json")
                continue
            start, end, slack, depth = described
            say(f"  {slack:>8.1f} {depth:>5}  {end} <- {start}")
        say()

    say("  worst path by endpoint unit")
    say(f"  {'unit':<9} {'failing':>7} {'slack':>8} {'depth':>5}  endpoint <- start point")
    per_unit = {}
    for endpoint, _ in failing:
        per_unit[unit_of(endpoint)] = per_unit.get(unit_of(endpoint), 0) + 1
    for unit in units + ["ports"]:
        paths = load_paths(STA_OUT / f"unit_{unit}.json")
        described = describe(paths[0]) if paths else None
        if described is None:
            fail(f"no timing path found into {unit}")
            continue
        start, end, slack, depth = described
        say(f"  {unit:<9} {per_unit.get(unit, 0):>7} {slack:>8.1f} {depth:>5}  {end} <- {start}")
    say()
    if wns < 0:
        fail(f"setup not met at 600 MHz, WNS {wns:.1f} ps")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=BUILD,
                        help="output folder (default build/synth)")
    parser.add_argument("--units-only", action="store_true",
                        help="run only the per-unit synthesis")
    args = parser.parse_args()
    set_build(args.build)
    BUILD.mkdir(parents=True, exist_ok=True)

    # The per-unit synthesis runs beside the flow
    libraries = library_files()
    cells_by_unit = start_units(libraries)
    if not args.units_only and synthesize():
        report_cells(libraries)
        inventory()
        units = top_units()
        timing(libraries, units)
    report_units(cells_by_unit)
    say("synth: " + ("PASS" if not problems else f"FAIL ({len(problems)} problems)"))
    for problem in problems:
        say(f"  {problem}")
    text = "\n".join(lines) + "\n"
    (BUILD / "report.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


def top_units():
    inventory_file = BUILD / "inventory_macros.json"
    if not inventory_file.exists():
        fail("no design inventory, so the units are unknown")
        return []
    modules = json.loads(inventory_file.read_text())["modules"]
    return sorted(
        name
        for name, cell in modules["vrx_top"]["cells"].items()
        if base_name(cell["type"]).startswith("vrx_")
    )


if __name__ == "__main__":
    sys.exit(main())
