#!/usr/bin/env python3
"""Write plain Verilog models of the asap7 cells from the functions in their Liberty files."""

import argparse
import gzip
import pathlib
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{")
STORAGE = re.compile(r"^\s*(ff|latch)\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{")
OTHER_STATE = re.compile(r"^\s*(statetable|ff_bank|latch_bank|bus|bundle)\s*\(")
ATTRIBUTE = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
STORAGE_KEYS = ("clocked_on", "next_state", "clear", "preset", "clear_preset_var1",
                "clear_preset_var2", "enable", "data_in")
TOKEN = re.compile(r"\s*(?:(\w+)|(.))")


class FunctionParser:
    """Liberty function to Verilog, with ' and ! above ^, ^ above AND and AND above OR.
    AND may be written as *, & or a space."""

    def __init__(self, text):
        self.tokens = [name or symbol for name, symbol in TOKEN.findall(text) if name or symbol.strip()]
        self.position = 0

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else None

    def take(self):
        token = self.peek()
        self.position += 1
        return token

    def parse(self):
        expression = self.sum()
        if self.peek() is not None:
            raise ValueError(f"unexpected {self.peek()!r}")
        return expression

    def sum(self):
        terms = [self.product()]
        while self.peek() in ("+", "|"):
            self.take()
            terms.append(self.product())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    def product(self):
        factors = [self.xor()]
        while self.peek() is not None and self.peek() not in ("+", "|", ")"):
            if self.peek() in ("*", "&"):
                self.take()
            factors.append(self.xor())
        return factors[0] if len(factors) == 1 else "(" + " & ".join(factors) + ")"

    def xor(self):
        operands = [self.unary()]
        while self.peek() == "^":
            self.take()
            operands.append(self.unary())
        return operands[0] if len(operands) == 1 else "(" + " ^ ".join(operands) + ")"

    def unary(self):
        token = self.take()
        if token == "!":
            operand = "~" + self.unary()
        elif token == "(":
            operand = self.sum()
            if self.take() != ")":
                raise ValueError("missing )")
        elif token in ("0", "1"):
            operand = "1'b" + token
        elif token is not None and re.fullmatch(r"[A-Za-z_]\w*", token):
            operand = token
        else:
            raise ValueError(f"unexpected {token!r}")
        while self.peek() == "'":
            self.take()
            operand = "~" + operand
        return operand


def verilog(function):
    return FunctionParser(function).parse()


def read_cells(path):
    """Yield (name, pins, storage, unsupported) for every cell of one Liberty file."""
    opener = gzip.open if path.suffix == ".gz" else open
    depth = 0
    cell = pin = storage = None
    with opener(path, "rt") as lines:
        for line in lines:
            if depth == 1 and (match := CELL.match(line)):
                cell = {"name": match.group(1), "pins": [], "storage": None, "unsupported": None}
            elif cell and depth == 2 and (match := PIN.match(line)):
                pin = {"name": match.group(1), "direction": None, "function": None}
                cell["pins"].append(pin)
            elif cell and depth == 2 and (match := STORAGE.match(line)):
                storage = {"kind": match.group(1), "state": match.group(2), "inverse": match.group(3)}
                cell["storage"] = storage
            elif cell and depth == 2 and (match := OTHER_STATE.match(line)):
                cell["unsupported"] = match.group(1)
            elif pin and depth == 3 and (match := ATTRIBUTE.match(line)):
                if match.group(1) in ("direction", "function"):
                    pin[match.group(1)] = match.group(2).strip()
            elif storage and depth == 3 and (match := ATTRIBUTE.match(line)):
                if match.group(1) in STORAGE_KEYS:
                    storage[match.group(1)] = match.group(2).strip()
            depth += line.count("{") - line.count("}")
            if depth <= 2:
                pin = storage = None
            if depth <= 1 and cell:
                yield cell
                cell = None


def storage_lines(storage):
    """The always block of an ff or latch, and the value of its inverted state."""
    state = storage["state"]
    inverse = f"~{state}"
    lines = [f"  reg {state};"]
    if storage["kind"] == "latch":
        if "enable" not in storage or "data_in" not in storage:
            raise ValueError("latch without enable or data_in")
        lines += [f"  always @* if ({verilog(storage['enable'])}) {state} = {verilog(storage['data_in'])};"]
        return lines, inverse
    if "clocked_on" not in storage or "next_state" not in storage:
        raise ValueError("ff without clocked_on or next_state")
    lines += [f"  wire clock = {verilog(storage['clocked_on'])};"]
    events = ["posedge clock"]
    branches = []
    clear = storage.get("clear")
    preset = storage.get("preset")
    if clear:
        lines += [f"  wire clear = {verilog(clear)};"]
        events.append("posedge clear")
    if preset:
        lines += [f"  wire preset = {verilog(preset)};"]
        events.append("posedge preset")
    if clear and preset:
        levels = {"L": "1'b0", "H": "1'b1"}
        first = storage.get("clear_preset_var1")
        second = storage.get("clear_preset_var2")
        if first not in levels or second not in levels:
            raise ValueError("clear and preset together without an L or H state")
        branches.append(f"if (clear && preset) {state} <= {levels[first]};")
        inverse = f"(clear && preset) ? {levels[second]} : ~{state}"
    if clear:
        branches.append(f"if (clear) {state} <= 1'b0;")
    if preset:
        branches.append(f"if (preset) {state} <= 1'b1;")
    branches.append(f"{state} <= {verilog(storage['next_state'])};")
    lines += [f"  always @({' or '.join(events)})", "    " + "\n    else ".join(branches)]
    return lines, inverse


def cell_module(cell, suffix=""):
    """Verilog of one cell, or raise ValueError when the Liberty does not describe it fully."""
    if cell["unsupported"]:
        raise ValueError(f"{cell['unsupported']} is not modelled")
    pins = [pin for pin in cell["pins"] if pin["direction"] in ("input", "output")]
    inputs = [pin["name"] for pin in pins if pin["direction"] == "input"]
    outputs = [pin for pin in pins if pin["direction"] == "output"]
    if not outputs:
        raise ValueError("no output")
    body = [f"  input {name};" for name in inputs] + [f"  output {pin['name']};" for pin in outputs]
    if cell["storage"]:
        lines, inverse = storage_lines(cell["storage"])
        body += lines + [f"  wire {cell['storage']['inverse']} = {inverse};"]
    for pin in outputs:
        if not pin["function"]:
            raise ValueError(f"output {pin['name']} has no function")
        body.append(f"  assign {pin['name']} = {verilog(pin['function'])};")
    ports = ", ".join(pin["name"] for pin in pins)
    return f"module {cell['name']}{suffix} ({ports});\n" + "\n".join(body) + "\nendmodule\n"


def convert(paths, suffix=""):
    """Map every cell name to its model, inputs, outputs and whether it holds state,
    and every cell that cannot be modelled to the reason."""
    models = {}
    skipped = {}
    for path in paths:
        for cell in read_cells(path):
            if cell["name"] in models or cell["name"] in skipped:
                raise ValueError(f"{cell['name']} is in more than one file")
            try:
                text = cell_module(cell, suffix)
            except ValueError as error:
                skipped[cell["name"]] = str(error)
                continue
            models[cell["name"]] = {
                "text": text,
                "inputs": [pin["name"] for pin in cell["pins"] if pin["direction"] == "input"],
                "outputs": [pin["name"] for pin in cell["pins"] if pin["direction"] == "output"],
                "sequential": cell["storage"] is not None,
            }
    return models, skipped


def write_models(path, models, skipped):
    # Verilator gives this timescale to the files after this one, so it must be the
    # testbench's own default of 1 ps
    text = "// Generated from the Liberty functions of the asap7 cells\n`timescale 1ps / 1ps\n"
    text += "".join(f"// {name} left out: {reason}\n" for name, reason in sorted(skipped.items()))
    text += "\n" + "\n".join(models[name]["text"] for name in sorted(models))
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suffix", default="", help="appended to every module name")
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("liberty", type=pathlib.Path, nargs="+")
    args = parser.parse_args()
    try:
        models, skipped = convert(args.liberty, args.suffix)
    except (OSError, ValueError) as error:
        sys.exit(f"liberty_cells: {error}")
    write_models(args.output, models, skipped)
    print(f"liberty_cells: {len(models)} cells written, {len(skipped)} left out")
    return 0


if __name__ == "__main__":
    sys.exit(main())
