#!/usr/bin/env python3
"""List the top-level net of every bit of every unit port of ol_bpu, from the RTLIL that the flow
writes before flattening (1_1_yosys_canonicalize.rtlil)."""

import argparse
import re
import sys

CELL = re.compile(r"\s*cell \\(ol_\w+)\$ol_bpu\.(u_\w+) \\(u_\w+)$")
CONNECT = re.compile(r"\s*connect \\(\S+) (.+)$")
WIRE = re.compile(r"\s*wire (?:width (\d+) )?(?:upto )?(?:offset \d+ )?(?:(input|output|inout) \d+ )?(\S+)$")
CHUNK = re.compile(r"\\(\S+)(?: \[(\d+)(?::(\d+))?\])?|(\d+)'([01xz]+)|(\$\S+)(?: \[(\d+)(?::(\d+))?\])?")


def fail(message):
    print(f"unit_ports: error: {message}", file=sys.stderr)
    sys.exit(1)


# Read wires and unit cells of every module
def read_rtlil(path):
    modules = {}
    module = None
    cell = None
    for line in open(path):
        if line.startswith("module "):
            module = {"wires": {}, "cells": []}
            modules[line.split()[1].lstrip("\\")] = module
            cell = None
        elif line.startswith("end") and cell is None:
            module = None
        elif module is not None:
            match = WIRE.fullmatch(line.rstrip())
            if match:
                width, direction, name = match.groups()
                module["wires"][name.lstrip("\\")] = (int(width or 1), direction)
                continue
            match = CELL.fullmatch(line.rstrip())
            if match:
                cell = {"type": f"{match.group(1)}$ol_bpu.{match.group(2)}",
                        "name": match.group(3), "connections": {}}
                module["cells"].append(cell)
                continue
            if cell is not None:
                if line.strip() == "end":
                    cell = None
                    continue
                match = CONNECT.fullmatch(line.rstrip())
                if match:
                    cell["connections"][match.group(1)] = match.group(2)
    return modules


# Expand a signal to its bits, most significant first
def expand(signal, wires):
    signal = signal.strip()
    parts = [signal]
    if signal.startswith("{"):
        parts = [part.group(0) for part in CHUNK.finditer(signal[1:-1])]
    bits = []
    for part in parts:
        match = CHUNK.fullmatch(part.strip())
        if not match:
            fail(f"cannot read signal {part}")
        name, high, low, width, value, private, private_high, private_low = match.groups()
        if value is not None:
            bits.extend("const" for _ in value)
        elif private is not None:
            count = 1 if private_high is None else int(private_high) - int(private_low or private_high) + 1
            bits.extend("unnamed" for _ in range(count))
        else:
            size = wires[name][0]
            if high is None:
                high, low = size - 1, 0
            else:
                high = int(high)
                low = int(low) if low is not None else high
            for bit in range(high, low - 1, -1):
                bits.append(name if size == 1 else f"{name}[{bit}]")
    return bits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rtlil")
    parser.add_argument("output")
    args = parser.parse_args()

    print(f"unit_ports: reading {args.rtlil}")
    modules = read_rtlil(args.rtlil)
    if "ol_bpu" not in modules:
        fail("module ol_bpu not found")
    top = modules["ol_bpu"]
    lines = []
    for cell in top["cells"]:
        unit = cell["type"].split("$")[0]
        ports = modules[cell["type"]]["wires"]
        for port, signal in cell["connections"].items():
            width, direction = ports[port]
            if direction is None:
                fail(f"{unit}.{port} is not a port")
            bits = expand(signal, top["wires"])
            if len(bits) != width:
                fail(f"{unit}.{port} has {width} bits but {len(bits)} connected")
            lines.append(f"{unit} {cell['name']} {port} {direction} {{{' '.join(bits)}}}")
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    units = sorted({line.split()[0] for line in lines})
    print(f"unit_ports: {len(lines)} ports of {len(units)} units written to {args.output}")


if __name__ == "__main__":
    main()
