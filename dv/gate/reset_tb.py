#!/usr/bin/env python3
"""Write an Icarus testbench that resets a synthesized unit from unknown state and checks that
its control outputs are known in every cycle after reset."""

import argparse
import re
import sys

DECLARATION = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;")


def fail(message):
    print(f"reset_tb: error: {message}", file=sys.stderr)
    sys.exit(1)


# Read the ports of the unit's module
def read_ports(netlist, module):
    ports = []
    inside = False
    for line in open(netlist):
        if re.match(rf"^module\s+{re.escape(module)}\s*\(", line):
            inside = True
            continue
        if inside and line.startswith("endmodule"):
            break
        if inside:
            match = DECLARATION.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = 1 if high is None else int(high) - int(low) + 1
                ports.append((direction, name.lstrip("\\"), width))
    if not ports:
        fail(f"module {module} or its ports not found in {netlist}")
    return ports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("module")
    parser.add_argument("output")
    parser.add_argument("--data", default="",
                        help="outputs that may stay unknown, by name or as name[high:low]")
    parser.add_argument("--cycles", type=int, default=16, help="cycles checked after reset")
    parser.add_argument("--reset-cycles", type=int, default=4, help="cycles in reset")
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.module)
    widths = {name: width for direction, name, width in ports if direction == "output"}

    # Collect the data bits of each output
    data_bits = {}
    for item in args.data.split():
        match = re.fullmatch(r"(\w+)(?:\[(\d+):(\d+)\])?", item)
        if not match or match.group(1) not in widths:
            fail(f"data output {item} is not an output of {args.module}")
        name = match.group(1)
        high = int(match.group(2)) if match.group(2) else widths[name] - 1
        low = int(match.group(3)) if match.group(3) else 0
        if high >= widths[name] or low > high:
            fail(f"data output {item} is outside {name}[{widths[name] - 1}:0]")
        data_bits.setdefault(name, set()).update(range(low, high + 1))
    data_outputs = {name for name, bits in data_bits.items() if len(bits) == widths[name]}
    clocks = [name for direction, name, _ in ports if direction == "input" and "clk" in name]
    resets = [name for direction, name, _ in ports if direction == "input" and name.startswith("rst")]
    if not clocks or not resets:
        fail(f"{args.module} has no clock or no reset port")
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in clocks + resets]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    controls = [(name, width) for name, width in outputs if name not in data_outputs]

    # Mask out the data bits of outputs that mix control and data
    def control_value(name, width):
        bits = data_bits.get(name, set())
        if not bits:
            return name
        mask = "".join("0" if bit in bits else "1" for bit in range(width - 1, -1, -1))
        return f"({name} & {width}'b{mask})"

    lines = ["`timescale 1ns / 1ps", "", "module tb_reset;", "",
             "  reg clk = 1'b0;", "  reg rst_n = 1'b0;", "  integer cycle;", "  integer errors = 0;",
             "  integer known_from = -1;", "", "  always #5 clk = ~clk;", ""]
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    known = " &&\n      ".join(f"(^{control_value(name, width)} !== 1'bx)" for name, width in controls)
    known = known or "1'b1"
    lines += ["", f"  wire controls_known = {known};"]
    lines += ["", f"  {args.module} dut ("]
    connections = [f"      .{name}(clk)" for name in clocks]
    connections += [f"      .{name}(rst_n)" for name in resets]
    connections += [f"      .{name}({name})" for name, _ in inputs + outputs]
    lines.append(",\n".join(connections))
    # Check every control output, before the first clock edge and after reset
    def checks(indent, when, *arguments):
        block = []
        for name, width in controls:
            block += [f"{indent}if (^{control_value(name, width)} === 1'bx) begin",
                      f"{indent}  $display(\"gate reset: {when}: {name} = %b\", "
                      + ", ".join(arguments + (name,)) + ");",
                      f"{indent}  errors = errors + 1;", f"{indent}end"]
        return block

    lines += ["  );", "", "  initial begin",
              "    $display(\"gate reset: %0d control outputs of " + args.module
              + " checked in reset before the first clock edge and for %0d cycles after reset\", "
              + f"{len(controls)}, {args.cycles});",
              "    #2;"]
    lines += checks("    ", "in reset before the first clock edge")
    lines += [f"    for (cycle = 0; cycle < {args.reset_cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);",
              "      if (!controls_known) known_from = -1;",
              "      else if (known_from < 0) known_from = cycle;", "    end",
              "    if (known_from < 0) $display(\"gate reset: control outputs unknown at the end of "
              "reset\");",
              "    else $display(\"gate reset: control outputs known from reset cycle %0d of "
              + str(args.reset_cycles) + "\", known_from);",
              "    rst_n = 1'b1;",
              f"    for (cycle = 0; cycle < {args.cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    lines += checks("      ", "cycle %0d after reset", "cycle")
    for name, _ in outputs:
        if name in data_bits:
            lines += [f"      if (cycle == {args.cycles - 1} && ^{name} === 1'bx)",
                      f"        $display(\"gate reset: data output {name} = %b\", {name});"]
    lines += ["    end",
              "    if (errors == 0) $display(\"gate reset: PASSED\");",
              "    else $display(\"gate reset: FAILED, %0d unknown control outputs\", errors);",
              "    $finish;", "  end", "", "endmodule", ""]
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines))
    print(f"reset_tb: {len(inputs)} inputs held at zero, {len(controls)} control and "
          f"{len(outputs) - len(controls)} data outputs, testbench {args.output}")


if __name__ == "__main__":
    main()
