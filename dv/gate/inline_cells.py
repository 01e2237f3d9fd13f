#!/usr/bin/env python3
import argparse
import gzip
import re
import sys

TOKEN = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([01])|([!*+^()]))")
INSTANCE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


# LIBERTY FUNCTIONS
def read_liberty(path, cells):
    cell = None
    pin = None
    ff = None
    with open_text(path) as stream:
        for line in stream:
            text = line.strip()
            match = re.match(r"cell \((\S+)\)", text)
            if match:
                cell = {"outputs": {}, "ff": None}
                cells[match.group(1)] = cell
                pin = None
                continue
            if cell is None:
                continue
            match = re.match(r"pin \((\w+)\)", text)
            if match:
                pin = match.group(1)
                continue
            match = re.match(r"ff \((\w+),\s*(\w+)\)", text)
            if match:
                ff = {"state": match.group(1), "inverse": match.group(2)}
                cell["ff"] = ff
                pin = None
                continue
            match = re.match(r'(function|next_state|clocked_on) : "(.*)";', text)
            if not match:
                continue
            key, value = match.groups()
            if key == "function" and pin is not None:
                cell["outputs"][pin] = value
            elif key in ("next_state", "clocked_on") and ff is not None:
                ff[key] = value


def translate(function, nets):
    out = []
    position = 0
    previous = None
    while position < len(function):
        match = TOKEN.match(function, position)
        if not match or match.end() == position:
            raise ValueError(f"cannot read function {function!r}")
        position = match.end()
        name, constant, operator = match.groups()
        if name or constant:
            if previous == "operand":
                raise ValueError(f"implicit operator in function {function!r}")
            previous = "operand"
        else:
            previous = "operator" if operator != ")" else "operand"
        if name:
            out.append(f"({nets[name]})")
        elif constant:
            out.append(f"1'b{constant}")
        else:
            out.append({"!": "~", "*": "&", "+": "|"}.get(operator, operator))
    return " ".join(out)


# NETLIST
def inline(netlist, cells, output):
    lines = netlist.read().split("\n")
    index = 0
    replaced = 0
    while index < len(lines):
        line = lines[index]
        match = INSTANCE.match(line)
        if not match or match.group(1) not in cells:
            output.write(line + "\n")
            index += 1
            continue
        kind, name = match.group(1), match.group(2).strip()
        cell = cells[kind]
        nets = {}
        index += 1
        while lines[index] != "  );":
            pin = PIN.match(lines[index])
            if not pin:
                raise ValueError(f"cannot read pin line {lines[index]!r} of {name}")
            if pin.group(2).strip():
                nets[pin.group(1)] = pin.group(2).strip() + " "
            index += 1
        index += 1
        replaced += 1
        ff = cell["ff"]
        if ff:
            base = name.lstrip("\\")
            state = f"\\{base}.{ff['state']} "
            inverse = f"\\{base}.{ff['inverse']} "
            output.write(f"  reg {state};\n  wire {inverse};\n  assign {inverse} = ~{state};\n")
            output.write(f"  always @(posedge {translate(ff['clocked_on'], nets)})\n")
            output.write(f"    {state} <= {translate(ff['next_state'], nets)};\n")
            nets = dict(nets)
            nets[ff["state"]] = state
            nets[ff["inverse"]] = inverse
        for pin, function in cell["outputs"].items():
            if pin in nets:
                output.write(f"  assign {nets[pin]} = {translate(function, nets)};\n")
    return replaced


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--liberty", action="append", required=True)
    args = parser.parse_args()
    cells = {}
    for path in args.liberty:
        read_liberty(path, cells)
    cells = {kind: cell for kind, cell in cells.items() if cell["outputs"] or cell["ff"]}
    with open(args.netlist) as netlist, open(args.output, "w") as output:
        replaced = inline(netlist, cells, output)
    print(f"{replaced} cells replaced by their Liberty functions")


if __name__ == "__main__":
    sys.exit(main())
