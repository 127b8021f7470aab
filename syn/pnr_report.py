#!/usr/bin/env python3
"""Pass or fail the layouts of make pnr from the flow's reports."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = (("max", "setup"), ("min", "hold"))
FLOW_DIR = pathlib.Path("asap7") / "vrx" / "base"

SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")
ENDPOINT_LINE = re.compile(
    r"^(\S+) \((\S+)\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
ENDPOINT_HEADER = (
    re.compile(r"^(max|min)_delay/(setup|hold) group \S+$"),
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
    re.compile(r"^No paths found\.$"),
)
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.?$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
SDC_DELAY = re.compile(r"^set_(input|output)_delay -?\d+(?:\.\d+)? -clock \[get_clocks \{core_clock\}\]"
                       r"((?: -min| -max)?)(?: -add_delay)? \[get_ports \{(.+?)\}\]$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def sections(text, path, names):
    """Split a vrx_* timing report at its VRX marker lines."""
    found = {}
    current = None
    for line in text.splitlines():
        if line.startswith("VRX "):
            current = line[4:].strip()
            found[current] = []
        elif current is not None:
            found[current].append(line)
    for name in names:
        if name not in found:
            raise ReportError(f"{path}: no section '{name}'")
    return found


def corner_timing(path):
    """Worst slack, TNS and failing endpoints of one corner and one check."""
    parts = sections(read(path), path, ("worst path", "failing endpoints", "end"))

    slacks = [SLACK_LINE.match(line) for line in parts["worst path"]]
    slacks = [match for match in slacks if match]
    if len(slacks) != 1:
        raise ReportError(f"{path}: expected one slack line in the worst path, found {len(slacks)}")
    worst = float(slacks[0].group(1))
    start = [line for line in parts["worst path"] if line.startswith("Startpoint: ")]
    end = [line for line in parts["worst path"] if line.startswith("Endpoint: ")]
    if len(start) != 1 or len(end) != 1:
        raise ReportError(f"{path}: worst path without one start and one end point")

    tns = 0.0
    failing = 0
    for line in parts["failing endpoints"]:
        line = line.strip()
        if not line or any(header.match(line) for header in ENDPOINT_HEADER):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        slack = float(match.group(5))
        if slack < 0:
            tns += slack
            failing += 1
    if (failing > 0) != (worst < 0):
        raise ReportError(f"{path}: worst slack {worst} and {failing} failing endpoints disagree")
    return {
        "worst": worst,
        "tns": tns,
        "failing": failing,
        "start": start[0].split(maxsplit=1)[1],
        "end": end[0].split(maxsplit=1)[1],
    }


def route_violations(path):
    counts = [VIOLATIONS.search(line) for line in read(path).splitlines()]
    counts = [int(match.group(1)) for match in counts if match]
    if not counts:
        raise ReportError(f"{path}: no violation count from the detailed router")
    return counts[-1]


def routing(path):
    parts = sections(read(path), path, ("routing", "end"))
    fields = {}
    for line in parts["routing"]:
        if not line.strip():
            continue
        match = re.match(r"^(nets|unrouted|routed) (\d+)$", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        fields[match.group(1)] = int(match.group(2))
    if set(fields) != {"nets", "unrouted", "routed"}:
        raise ReportError(f"{path}: routing section incomplete")
    return fields


def finish_counts(path):
    """Setup and hold violation counts over all corners from the flow's final report."""
    counts = {}
    for line in read(path).splitlines():
        match = re.match(r"^(setup|hold) violation count (\d+)$", line.strip())
        if match:
            counts[match.group(1)] = int(match.group(2))
    if set(counts) != {"setup", "hold"}:
        raise ReportError(f"{path}: no setup or hold violation count")
    return counts


def cell_count(path):
    for line in read(path).splitlines():
        match = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: no cell count")


def ports(netlist_path, design):
    """Input and output ports of the final netlist, without the clock."""
    text = read(netlist_path)
    module = re.search(r"^module\s+" + re.escape(design) + r"\b(.*?)^endmodule", text, re.S | re.M)
    if not module:
        raise ReportError(f"{netlist_path}: no module {design}")
    result = {"input": set(), "output": set()}
    for match in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\S+?);", module.group(1), re.M):
        kind, _, high, low, name = match.groups()
        if high is None:
            result[kind].add(name)
        else:
            high, low = int(high), int(low)
            for bit in range(min(high, low), max(high, low) + 1):
                result[kind].add(f"{name}[{bit}]")
    if not result["input"] or not result["output"]:
        raise ReportError(f"{netlist_path}: no ports of {design}")
    result["input"].discard("clk")
    return result


def port_delays(sdc_path):
    """Ports with a min and a max delay in the SDC that the flow wrote."""
    found = {("input", "-min"): set(), ("input", "-max"): set(),
             ("output", "-min"): set(), ("output", "-max"): set()}
    for line in read(sdc_path).splitlines():
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = SDC_DELAY.match(line.strip())
        if not match:
            raise ReportError(f"{sdc_path}: cannot parse '{line}'")
        kind, bound, names = match.groups()
        bounds = [bound.strip()] if bound else ["-min", "-max"]
        for name in names.split():
            for each in bounds:
                found[(kind, each)].add(name.strip("{}"))
    return found


def run_time(log_dir):
    seconds = 0.0
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def check_layout(work, design):
    reports = work / "reports" / FLOW_DIR
    results = work / "results" / FLOW_DIR
    logs = work / "logs" / FLOW_DIR
    problems = []

    # Reports of an earlier run stay in place when a step fails
    status = read(work / "flow.rc").strip()
    if status != "0":
        raise ReportError(f"the flow stopped (exit {status}), see {work / 'flow.log'}")

    figures = {"cells": cell_count(reports / "synth_stat.txt")}
    figures["drc"] = route_violations(logs / "5_2_route.log")
    if figures["drc"]:
        problems.append(f"{figures['drc']} router DRC violations")
    figures.update(routing(reports / "vrx_routing.rpt"))
    if figures["unrouted"]:
        problems.append(f"{figures['unrouted']} unrouted nets")

    for corner in CORNERS:
        for check, name in CHECKS:
            timing = corner_timing(reports / f"vrx_{corner}_{check}.rpt")
            figures[(corner, name)] = timing
            if timing["worst"] < 0:
                problems.append(f"{name} at {corner}: {timing['worst']:.1f} ps, "
                                f"{timing['failing']} endpoints, {timing['start']} to {timing['end']}")

    counts = finish_counts(reports / "6_finish.rpt")
    for name in ("setup", "hold"):
        ours = sum(figures[(corner, name)]["failing"] for corner in CORNERS)
        if (counts[name] == 0) != (ours == 0):
            problems.append(f"the flow counts {counts[name]} {name} violations, the corner reports {ours}")

    port_names = ports(results / "6_final.v", design)
    delays = port_delays(results / "6_final.sdc")
    for kind in ("input", "output"):
        for bound in ("-min", "-max"):
            missing = sorted(port_names[kind] - delays[(kind, bound)])
            if missing:
                problems.append(f"{len(missing)} {kind}s without {bound} delay, first {missing[0]}")

    figures["minutes"] = run_time(logs) / 60
    return figures, problems


def top_units(top):
    """Module names of the units instantiated in the top level."""
    return set(re.findall(r"^\s*(vrx_\w+)\s+#\(", read(top), re.M))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build/pnr"))
    parser.add_argument("--top", type=pathlib.Path, default=pathlib.Path("rtl/vrx_top.v"))
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    # Every unit of the block must be laid out
    try:
        left_out = sorted(top_units(args.top) - set(args.designs))
    except ReportError as error:
        print(f"pnr: {error}")
        return 1
    if left_out:
        print(f"pnr: units of {args.top.name} not laid out: {' '.join(left_out)}")
        return 1

    rows = ["design       cells   WC setup (WNS/TNS)   WC hold   BC setup (WNS/TNS)   BC hold"
            "   DRC  unrouted  minutes"]
    failed = []
    for design in args.designs:
        try:
            figures, problems = check_layout(args.build / design, design)
        except (ReportError, OSError, ValueError) as error:
            failed.append(design)
            rows.append(f"{design:<12} FAIL {error}")
            continue
        cells = []
        for corner in CORNERS:
            setup = figures[(corner, "setup")]
            hold = figures[(corner, "hold")]
            cells.append(f"{setup['worst']:8.1f}/{setup['tns']:<9.1f}")
            cells.append(f"{hold['worst']:8.1f}")
        rows.append(f"{design:<12} {figures['cells']:6d}  {cells[0]:>19}  {cells[1]:>8}  "
                    f"{cells[2]:>19}  {cells[3]:>8}  {figures['drc']:4d}  {figures['unrouted']:8d}"
                    f"  {figures['minutes']:7.0f}")
        for problem in problems:
            rows.append(f"  FAIL {problem}")
        if problems:
            failed.append(design)

    print("\n".join(rows))
    print(f"{len(args.designs) - len(failed)} passed, {len(failed)} failed"
          + (f": {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
